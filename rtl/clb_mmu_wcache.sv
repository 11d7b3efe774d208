// System MMU walk cache

module clb_mmu_wcache
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WC = 32
) (
  input  logic       i_clk,
  input  logic       i_rst_n,

  // Lookup
  input  logic       i_lookup_valid,
  input  wc_lookup_t i_lookup,
  output logic       o_result_valid,
  output wc_result_t o_result,

  // Fill
  input  logic       i_fill_valid,
  input  wc_entry_t  i_fill,

  // Invalidation
  input  logic       i_inv_valid,
  input  inv_cmd_t   i_inv
);

  localparam int NUM_LEVELS = 4;
  localparam int LEVEL_W = 2;
  localparam int IPA_PAGE_W = IPA_W - PAGE_OFS_W;

  // Page bits below the largest leaf block, taken from the lookup for a leaf hit
  localparam int BLOCK_VPN_W = 2 * LEVEL_BITS;

  // Entry table
  wc_entry_t [NUM_WC-1:0]    entry_r;
  logic [NUM_WC-1:0]         entry_valid;
  logic [NUM_WC-1:0]         inv_kill;

  // Compare stage
  wc_kind_e                  table_kind;
  logic [NUM_WC-1:0]         page_hit;
  logic [NUM_WC-1:0]         table_match;
  logic [NUM_WC-1:0]         leaf_match;
  logic                      s1_valid_r;
  logic [NUM_WC-1:0]         s1_table_r;
  logic [NUM_WC-1:0]         s1_leaf_r;
  logic [BLOCK_VPN_W-1:0]    s1_page_r;

  // Select stage
  logic [NUM_WC-1:0]         table_sel;
  logic [NUM_WC-1:0]         leaf_sel;
  logic [LEVEL_W-1:0]        table_level;
  logic [PPN_W-1:0]          table_ppn;
  logic [LEVEL_W-1:0]        leaf_level;
  logic [PPN_W-1:0]          leaf_ppn;
  logic [1:0]                leaf_s2_ap;
  logic                      leaf_s2_xn;
  logic [PPN_W-1:0]          leaf_block_mask;

  // Result registers
  logic                      result_valid_r;
  logic                      table_hit_r;
  logic                      leaf_hit_r;
  logic [LEVEL_W-1:0]        table_level_r;
  logic [PPN_W-1:0]          table_ppn_r;
  logic [LEVEL_W-1:0]        leaf_level_r;
  logic [PPN_W-1:0]          leaf_ppn_r;
  logic [1:0]                leaf_s2_ap_r;
  logic                      leaf_s2_xn_r;

  // Fill, chosen in one cycle and written in the next
  logic                      pend_valid;
  wc_entry_t                 pend_entry;
  logic [NUM_WC-1:0]         fill_busy;
  logic [NUM_WC-1:0]         fill_match;
  logic                      fill_on_pend;
  logic                      fill_kill;
  logic [NUM_WC-1:0]         alloc_target;
  logic                      pend_kill;

  // Keep the lowest set bit of a vector
  function automatic logic [NUM_WC-1:0] first_set(input logic [NUM_WC-1:0] vec);
    logic [NUM_WC-1:0] below;
    below = vec << 1;
    for (int shift = 1; shift < NUM_WC; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vec & ~below;
  endfunction

  // Page bits below what a descriptor at this level covers
  function automatic logic [VPN_W-1:0] level_vpn_mask(input logic [LEVEL_W-1:0] level);
    case (level)
      2'd0:    return VPN_W'((1 << (3 * LEVEL_BITS)) - 1);
      2'd1:    return VPN_W'((1 << (2 * LEVEL_BITS)) - 1);
      2'd2:    return VPN_W'((1 << LEVEL_BITS) - 1);
      default: return '0;
    endcase
  endfunction

  // Compare a page with an entry's prefix at the entry's level
  function automatic logic prefix_match(input logic [VPN_W-1:0] prefix, input logic [LEVEL_W-1:0] level,
                                        input logic [VPN_W-1:0] page);
    return ((prefix ^ page) & ~level_vpn_mask(level)) == '0;
  endfunction

  // Keep the deepest entries of a match vector, lowest index first
  function automatic logic [NUM_WC-1:0] deepest(input logic [NUM_WC-1:0] match, input wc_entry_t [NUM_WC-1:0] entry);
    logic [NUM_LEVELS-1:0][NUM_WC-1:0] at_level;
    logic [NUM_WC-1:0]                 pick;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int e = 0; e < NUM_WC; e++) begin
        at_level[level][e] = match[e] && (entry[e].level == LEVEL_W'(level));
      end
    end
    pick = at_level[0];
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (|at_level[level]) begin
        pick = at_level[level];
      end
    end
    return first_set(pick);
  endfunction

  // Decide whether an invalidation command removes an entry
  function automatic logic inv_hit(input inv_cmd_t inv, input wc_kind_e kind, input logic [CTX_W-1:0] ctx,
                                   input logic [LEVEL_W-1:0] level, input logic [VPN_W-1:0] prefix);
    logic ctx_hit;
    logic stage1;
    ctx_hit = (ctx == inv.ctx);
    stage1  = (kind == WC_S1_TABLE);
    case (inv.kind)
      INV_ALL: return 1'b1;
      INV_CTX: return ctx_hit;
      INV_VA:  return ctx_hit && stage1;
      // Ignore the command's address bits above the IPA, so that they cannot hide a stage-2 entry
      default: return ctx_hit && (stage1 || prefix_match(prefix, level, VPN_W'(inv.page[IPA_PAGE_W-1:0])));
    endcase
  endfunction

  // Remove the entries that this cycle's command names
  always_comb begin
    for (int e = 0; e < NUM_WC; e++) begin
      inv_kill[e] = i_inv_valid && entry_valid[e] &&
        inv_hit(i_inv, entry_r[e].kind, entry_r[e].ctx, entry_r[e].level, entry_r[e].page);
    end
  end

  // Compare the lookup with every prefix at its entry's level
  assign table_kind = i_lookup.stage2 ? WC_S2_TABLE : WC_S1_TABLE;

  always_comb begin
    for (int e = 0; e < NUM_WC; e++) begin
      page_hit[e] = entry_valid[e]
          && (entry_r[e].ctx == i_lookup.ctx)
          && prefix_match(entry_r[e].page, entry_r[e].level, i_lookup.page);
      table_match[e] = page_hit[e] && (entry_r[e].kind == table_kind);
      leaf_match[e]  = page_hit[e] && (entry_r[e].kind == WC_S2_LEAF) && i_lookup.stage2;
    end
  end

  // Register the matches. An entry rewritten at the end of this cycle is dropped, because the select stage
  // would read its new contents.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_table_r <= '0;
      s1_leaf_r  <= '0;
    end else begin
      s1_valid_r <= i_lookup_valid;
      s1_table_r <= i_lookup_valid ? (table_match & ~fill_busy) : '0;
      s1_leaf_r  <= i_lookup_valid ? (leaf_match & ~fill_busy) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_page_r <= i_lookup.page[BLOCK_VPN_W-1:0];
  end

  // Pick the deepest valid match of each kind
  assign table_sel = deepest(s1_table_r & entry_valid, entry_r);
  assign leaf_sel  = deepest(s1_leaf_r & entry_valid, entry_r);

  // Mux the picked entries
  always_comb begin
    table_level = '0;
    table_ppn   = '0;
    leaf_level  = '0;
    leaf_ppn    = '0;
    leaf_s2_ap  = '0;
    leaf_s2_xn  = 1'b0;
    for (int e = 0; e < NUM_WC; e++) begin
      table_level = table_level | (entry_r[e].level & {LEVEL_W{table_sel[e]}});
      table_ppn   = table_ppn | (entry_r[e].ppn & {PPN_W{table_sel[e]}});
      leaf_level  = leaf_level | (entry_r[e].level & {LEVEL_W{leaf_sel[e]}});
      leaf_ppn    = leaf_ppn | (entry_r[e].ppn & {PPN_W{leaf_sel[e]}});
      leaf_s2_ap  = leaf_s2_ap | (entry_r[e].s2_ap & {2{leaf_sel[e]}});
      leaf_s2_xn  = leaf_s2_xn | (entry_r[e].s2_xn & leaf_sel[e]);
    end
  end

  // Take the page bits below a leaf block from the lookup
  assign leaf_block_mask = PPN_W'(level_vpn_mask(leaf_level));

  // Result registers, with hits on entries that this cycle's command removes suppressed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      table_hit_r    <= 1'b0;
      leaf_hit_r     <= 1'b0;
    end else begin
      result_valid_r <= s1_valid_r;
      table_hit_r    <= s1_valid_r && (|(table_sel & ~inv_kill));
      leaf_hit_r     <= s1_valid_r && (|(leaf_sel & ~inv_kill));
    end
  end

  always_ff @(posedge i_clk) begin
    table_level_r <= table_level;
    table_ppn_r   <= table_ppn;
    leaf_level_r  <= leaf_level;
    leaf_ppn_r    <= (leaf_ppn & ~leaf_block_mask) | (PPN_W'(s1_page_r) & leaf_block_mask);
    leaf_s2_ap_r  <= leaf_s2_ap;
    leaf_s2_xn_r  <= leaf_s2_xn;
  end

  assign o_result_valid       = result_valid_r;
  assign o_result.table_hit   = table_hit_r;
  assign o_result.table_level = table_level_r;
  assign o_result.table_ppn   = table_ppn_r;
  assign o_result.leaf_hit    = leaf_hit_r;
  assign o_result.leaf_level  = leaf_level_r;
  assign o_result.leaf_ppn    = leaf_ppn_r;
  assign o_result.leaf_s2_ap  = leaf_s2_ap_r;
  assign o_result.leaf_s2_xn  = leaf_s2_xn_r;

  // Find a valid entry of the same kind, context, level and prefix
  always_comb begin
    for (int e = 0; e < NUM_WC; e++) begin
      fill_match[e] = entry_valid[e] && !fill_busy[e]
          && (entry_r[e].kind == i_fill.kind)
          && (entry_r[e].ctx == i_fill.ctx)
          && (entry_r[e].level == i_fill.level)
          && prefix_match(entry_r[e].page, i_fill.level, i_fill.page);
    end
  end

  // Send a fill of the pending fill's prefix to the same entry
  assign fill_on_pend = pend_valid
      && (pend_entry.kind == i_fill.kind)
      && (pend_entry.ctx == i_fill.ctx)
      && (pend_entry.level == i_fill.level)
      && prefix_match(pend_entry.page, i_fill.level, i_fill.page);

  // Drop a fill that a command in the same cycle removes
  assign fill_kill = i_inv_valid && inv_hit(i_inv, i_fill.kind, i_fill.ctx, i_fill.level, i_fill.page);

  // Replacement takes an invalid entry first, else a tree pseudo-LRU victim
  clb_mmu_tlb_alloc #(
    .NUM(NUM_WC)
  ) u_alloc (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_match(fill_match),
    .i_free(~entry_valid & ~fill_busy),
    .i_touch(table_sel | leaf_sel),
    .i_write(fill_busy),
    .o_target(alloc_target)
  );

  // Register the fill and keep the valid bits
  clb_mmu_fill #(
    .NUM(NUM_WC),
    .ENTRY_W($bits(wc_entry_t))
  ) u_fill (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_fill_valid(i_fill_valid),
    .i_fill(i_fill),
    .i_fill_kill(fill_kill),
    .i_fill_on_pend(fill_on_pend),
    .i_fill_match(fill_match),
    .i_alloc_target(alloc_target),
    .o_pend_valid(pend_valid),
    .o_pend_entry(pend_entry),
    .i_pend_kill(pend_kill),
    .o_write(fill_busy),
    .i_inv_kill(inv_kill),
    .o_valid(entry_valid)
  );

  // Check the pending fill against this cycle's command as well
  assign pend_kill = i_inv_valid && inv_hit(i_inv, pend_entry.kind, pend_entry.ctx, pend_entry.level, pend_entry.page);

  // Entry contents
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_WC; e++) begin
      if (fill_busy[e]) begin
        entry_r[e] <= pend_entry;
      end
    end
  end

  // Check the fixed latency that the pipeline is built for
  if (WC_LOOKUP_LAT != 2) begin : g_latency_check
    $error("walk cache pipeline assumes WC_LOOKUP_LAT 2");
  end

`ifndef SYNTHESIS
  logic [MAX_CTX-1:0] ctx_present;
  logic [MAX_CTX-1:0] ctx_s1_present;
  logic               inv_ctx_r;
  logic               inv_s1_r;
  logic [CTX_W-1:0]   inv_ctx_num_r;
  logic               lookup_valid_r;
  logic               duplicate;

  // Look for two valid entries with one key, which fill dedup never leaves behind
  always_comb begin
    logic same_key;
    logic same_prefix;
    duplicate = 1'b0;
    for (int i = 0; i < NUM_WC; i++) begin
      for (int j = i + 1; j < NUM_WC; j++) begin
        same_key = (entry_r[i].kind == entry_r[j].kind) && (entry_r[i].ctx == entry_r[j].ctx) &&
          (entry_r[i].level == entry_r[j].level);
        same_prefix = prefix_match(entry_r[i].page, entry_r[i].level, entry_r[j].page);
        if (entry_valid[i] && entry_valid[j] && same_key && same_prefix) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  always_comb begin
    ctx_present    = '0;
    ctx_s1_present = '0;
    for (int e = 0; e < NUM_WC; e++) begin
      if (entry_valid[e]) begin
        ctx_present[entry_r[e].ctx] = 1'b1;
        if (entry_r[e].kind == WC_S1_TABLE) begin
          ctx_s1_present[entry_r[e].ctx] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_ctx_r      <= 1'b0;
      inv_s1_r       <= 1'b0;
      lookup_valid_r <= 1'b0;
    end else begin
      inv_ctx_r      <= i_inv_valid && (i_inv.kind == INV_CTX);
      inv_s1_r       <= i_inv_valid && (i_inv.kind inside {INV_VA, INV_IPA});
      lookup_valid_r <= i_lookup_valid && !i_lookup.stage2;
    end
    inv_ctx_num_r <= i_inv.ctx;
  end

  sel_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(table_sel) && $onehot0(leaf_sel));
  stage1_no_leaf_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_valid_r |=> !o_result.leaf_hit);
  result_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid |-> ##2 o_result_valid);
  no_duplicate_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !duplicate);
  inv_all_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inv_valid && (i_inv.kind == INV_ALL) |=> (entry_valid == '0));
  inv_ctx_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_ctx_r |-> !ctx_present[inv_ctx_num_r]);
  inv_stage1_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_s1_r |-> !ctx_s1_present[inv_ctx_num_r]);
  fill_kind_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> (i_fill.kind inside {WC_S1_TABLE, WC_S2_TABLE, WC_S2_LEAF}));
`endif

endmodule

// System MMU TLB

module clb_mmu_tlb
  import clb_mmu_pkg::*;
#(
  parameter int NUM_TLB = 64,
  parameter int NUM_PORTS = 2
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // Lookups
  input  logic [NUM_PORTS-1:0]                i_lookup_valid,
  input  logic [NUM_PORTS-1:0][CTX_W-1:0]     i_lookup_ctx,
  input  logic [NUM_PORTS-1:0][VPN_W-1:0]     i_lookup_vpn,
  input  logic [NUM_PORTS-1:0][PROT_W-1:0]    i_lookup_prot,
  input  logic [NUM_PORTS-1:0]                i_lookup_write,
  output logic [NUM_PORTS-1:0]                o_lookup_hit,
  output logic [NUM_PORTS-1:0]                o_lookup_perm_ok,
  output logic [NUM_PORTS-1:0]                o_lookup_first_use,
  output logic [NUM_PORTS-1:0][PPN_W-1:0]     o_lookup_ppn,

  // Prefetch probe
  input  logic                                i_probe_valid,
  input  logic [CTX_W-1:0]                    i_probe_ctx,
  input  logic [VPN_W-1:0]                    i_probe_vpn,
  output logic                                o_probe_hit,

  // Fill
  input  logic                                i_fill_valid,
  input  tlb_entry_t                          i_fill,

  // Invalidation
  input  logic                                i_inv_valid,
  input  inv_cmd_t                            i_inv
);

  // Entry table
  tlb_entry_t [NUM_TLB-1:0]            entry_r;
  logic [NUM_TLB-1:0]                  entry_valid;
  logic [NUM_TLB-1:0][CTX_W-1:0]       entry_ctx;
  logic [NUM_TLB-1:0][VPN_W-1:0]       entry_vpn;
  page_size_e [NUM_TLB-1:0]            entry_size;
  logic [NUM_TLB-1:0][PPN_W-1:0]       entry_ppn;
  perm_t [NUM_TLB-1:0]                 entry_perm;
  logic [NUM_TLB-1:0]                  entry_used;

  // Fill, chosen in one cycle and written in the next
  logic                                pend_valid;
  tlb_entry_t                          pend_entry;
  logic [NUM_TLB-1:0]                  fill_busy;
  logic [NUM_TLB-1:0]                  fill_match;
  logic                                fill_on_pend;
  logic                                fill_kill;
  logic [NUM_TLB-1:0]                  alloc_target;
  logic                                pend_kill;

  // Invalidation and the used bits
  logic [NUM_TLB-1:0]                  inv_kill;
  logic [NUM_PORTS:0][NUM_TLB-1:0]     touch_chain;
  logic [NUM_PORTS-1:0][NUM_TLB-1:0]   port_sel;
  logic [NUM_TLB-1:0]                  lookup_touch;

  // Probe
  logic [NUM_TLB-1:0]                  probe_match;
  logic                                probe_pend;

  // Compare two pages outside the free bits of a mask
  function automatic logic page_match(input logic [VPN_W-1:0] page_a, input logic [VPN_W-1:0] page_b,
                                      input logic [VPN_W-1:0] free_mask);
    return ((page_a ^ page_b) & ~free_mask) == '0;
  endfunction

  // Decide whether an invalidation command removes a translation
  function automatic logic inv_hit(input inv_cmd_t inv, input logic [CTX_W-1:0] ctx, input logic [VPN_W-1:0] vpn,
                                   input page_size_e size, input page_size_e s1_size);
    logic ctx_hit;
    ctx_hit = (ctx == inv.ctx);
    case (inv.kind)
      INV_ALL: return 1'b1;
      // Match under the coarser of the two sizes, so that an entry whose sizes disagree still goes
      INV_VA:  return ctx_hit && page_match(vpn, inv.page, size_vpn_mask(s1_size) | size_vpn_mask(size));
      default: return ctx_hit;
    endcase
  endfunction

  // Split the table into fields for the ports
  for (genvar e = 0; e < NUM_TLB; e++) begin : g_field
    assign entry_ctx[e]  = entry_r[e].ctx;
    assign entry_vpn[e]  = entry_r[e].vpn;
    assign entry_size[e] = entry_r[e].size;
    assign entry_ppn[e]  = entry_r[e].ppn;
    assign entry_perm[e] = entry_r[e].perm;
    assign entry_used[e] = entry_r[e].used;
  end

  // Remove the entries that this cycle's command names
  always_comb begin
    for (int e = 0; e < NUM_TLB; e++) begin
      inv_kill[e] = i_inv_valid && entry_valid[e] &&
        inv_hit(i_inv, entry_r[e].ctx, entry_r[e].vpn, entry_r[e].size, entry_r[e].s1_size);
    end
  end

  // Lookup ports
  assign touch_chain[0] = '0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    clb_mmu_tlb_port #(
      .NUM_TLB(NUM_TLB)
    ) u_port (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_entry_ctx(entry_ctx),
      .i_entry_vpn(entry_vpn),
      .i_entry_size(entry_size),
      .i_entry_ppn(entry_ppn),
      .i_entry_perm(entry_perm),
      .i_entry_used(entry_used),
      .i_entry_valid(entry_valid),
      .i_entry_write(fill_busy),
      .i_entry_kill(inv_kill),
      .i_valid(i_lookup_valid[p]),
      .i_ctx(i_lookup_ctx[p]),
      .i_vpn(i_lookup_vpn[p]),
      .i_prot(i_lookup_prot[p]),
      .i_write(i_lookup_write[p]),
      .o_hit(o_lookup_hit[p]),
      .o_perm_ok(o_lookup_perm_ok[p]),
      .o_first_use(o_lookup_first_use[p]),
      .o_ppn(o_lookup_ppn[p]),
      .i_touched(touch_chain[p]),
      .o_touch(touch_chain[p+1]),
      .o_sel(port_sel[p])
    );
  end

  always_comb begin
    lookup_touch = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lookup_touch = lookup_touch | port_sel[p];
    end
  end

  // Find valid entries that hold the fill's page under either size
  always_comb begin
    for (int e = 0; e < NUM_TLB; e++) begin
      fill_match[e] = entry_valid[e] && !fill_busy[e] && (entry_r[e].ctx == i_fill.ctx) &&
        page_match(entry_r[e].vpn, i_fill.vpn, size_vpn_mask(entry_r[e].size) | size_vpn_mask(i_fill.size));
    end
  end

  // Send a fill of the pending fill's page to the same entry
  assign fill_on_pend = pend_valid
      && (pend_entry.ctx == i_fill.ctx)
      && page_match(pend_entry.vpn, i_fill.vpn, size_vpn_mask(pend_entry.size) | size_vpn_mask(i_fill.size));

  // Drop a fill that a command in the same cycle removes
  assign fill_kill = i_inv_valid && inv_hit(i_inv, i_fill.ctx, i_fill.vpn, i_fill.size, i_fill.s1_size);

  // Replacement takes an invalid entry first, else a tree pseudo-LRU victim
  clb_mmu_tlb_alloc #(
    .NUM(NUM_TLB)
  ) u_alloc (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_match(fill_match),
    .i_free(~entry_valid & ~fill_busy),
    .i_touch(lookup_touch),
    .i_write(fill_busy),
    .o_target(alloc_target)
  );

  // Register the fill and keep the valid bits
  clb_mmu_fill #(
    .NUM(NUM_TLB),
    .ENTRY_W($bits(tlb_entry_t))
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
  assign pend_kill = i_inv_valid
      && inv_hit(i_inv, pend_entry.ctx, pend_entry.vpn, pend_entry.size, pend_entry.s1_size);

  // Entry contents and used bits
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_TLB; e++) begin
      if (fill_busy[e]) begin
        entry_r[e] <= pend_entry;
      end else if (touch_chain[NUM_PORTS][e]) begin
        entry_r[e].used <= 1'b1;
      end
    end
  end

  // Probe the table and the pending fill, leaving out what this cycle's command removes
  always_comb begin
    for (int e = 0; e < NUM_TLB; e++) begin
      probe_match[e] = entry_valid[e] && (entry_r[e].ctx == i_probe_ctx) &&
        page_match(entry_r[e].vpn, i_probe_vpn, size_vpn_mask(entry_r[e].size));
    end
  end

  assign probe_pend = pend_valid && (pend_entry.ctx == i_probe_ctx) && page_match(
    pend_entry.vpn, i_probe_vpn, size_vpn_mask(pend_entry.size)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_probe_hit <= 1'b0;
    end else begin
      o_probe_hit <= i_probe_valid && ((|(probe_match & ~inv_kill)) || (probe_pend && !pend_kill));
    end
  end

  // Check the fixed latencies that the pipeline is built for
  if (TLB_LOOKUP_LAT != 2 || TLB_PROBE_LAT != 1) begin : g_latency_check
    $error("TLB pipelines assume TLB_LOOKUP_LAT 2 and TLB_PROBE_LAT 1");
  end

`ifndef SYNTHESIS
  logic [MAX_CTX-1:0] ctx_present;
  logic               inv_ctx_r;
  logic [CTX_W-1:0]   inv_ctx_num_r;
  logic               overlap;

  // Look for two valid entries that translate one page, which fill dedup never leaves behind
  always_comb begin
    logic [VPN_W-1:0] free_mask;
    logic             same_page;
    overlap = 1'b0;
    for (int i = 0; i < NUM_TLB; i++) begin
      for (int j = i + 1; j < NUM_TLB; j++) begin
        free_mask = size_vpn_mask(entry_r[i].size) | size_vpn_mask(entry_r[j].size);
        same_page = page_match(entry_r[i].vpn, entry_r[j].vpn, free_mask);
        if (entry_valid[i] && entry_valid[j] && (entry_r[i].ctx == entry_r[j].ctx) && same_page) begin
          overlap = 1'b1;
        end
      end
    end
  end

  always_comb begin
    ctx_present = '0;
    for (int e = 0; e < NUM_TLB; e++) begin
      if (entry_valid[e]) begin
        ctx_present[entry_r[e].ctx] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_ctx_r <= 1'b0;
    end else begin
      inv_ctx_r <= i_inv_valid && (i_inv.kind inside {INV_CTX, INV_IPA});
    end
    inv_ctx_num_r <= i_inv.ctx;
  end

  no_overlap_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overlap);
  inv_all_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inv_valid && (i_inv.kind == INV_ALL) |=> (entry_valid == '0));
  inv_ctx_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_ctx_r |-> !ctx_present[inv_ctx_num_r]);
  fill_size_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> (i_fill.size inside {PAGE_4K, PAGE_2M, PAGE_1G}) &&
    (i_fill.s1_size inside {PAGE_4K, PAGE_2M, PAGE_1G}));
`endif

endmodule

// MMU TLB, walk cache and invalidation checkers

package clb_mmu_sva_pkg;

  import clb_mmu_pkg::*;

  // Decide from the command table whether a command removes a TLB translation
  function automatic logic tlb_removes(input inv_cmd_t inv, input tlb_entry_t entry);
    case (inv.kind)
      INV_ALL: return 1'b1;
      INV_VA:
        return (entry.ctx == inv.ctx)
            && (((entry.vpn ^ inv.page) & ~size_vpn_mask(entry.s1_size)) == '0);
      default: return entry.ctx == inv.ctx;
    endcase
  endfunction

  // Page bits below what a walk cache entry at a level covers
  function automatic logic [VPN_W-1:0] level_mask(input logic [1:0] level);
    case (level)
      2'd0:    return VPN_W'((1 << (3 * LEVEL_BITS)) - 1);
      2'd1:    return VPN_W'((1 << (2 * LEVEL_BITS)) - 1);
      2'd2:    return VPN_W'((1 << LEVEL_BITS) - 1);
      default: return '0;
    endcase
  endfunction

  // Decide from the command table whether a command removes a walk cache entry
  function automatic logic wc_removes(input inv_cmd_t inv, input wc_entry_t entry);
    logic ctx_hit;
    logic stage1;
    ctx_hit = entry.ctx == inv.ctx;
    stage1  = entry.kind == WC_S1_TABLE;
    case (inv.kind)
      INV_ALL: return 1'b1;
      INV_CTX: return ctx_hit;
      INV_VA:  return ctx_hit && stage1;
      default:
        return ctx_hit && (stage1 || ((((entry.page ^ inv.page) & ~level_mask(entry.level))
            & VPN_W'((1 << (IPA_W - PAGE_OFS_W)) - 1)) == '0));
    endcase
  endfunction

endpackage

// TLB: no overlap, one-hot compares, and no hit on a removed translation
module clb_mmu_tlb_sva
  import clb_mmu_pkg::*;
  import clb_mmu_sva_pkg::*;
#(
  parameter int NUM_TLB = 64,
  parameter int NUM_PORTS = 2,
  parameter int NUM_SHADOW = 2 * NUM_TLB
) (
  input logic                             i_clk,
  input logic                             i_rst_n,
  input logic [NUM_PORTS-1:0][CTX_W-1:0]  i_lookup_ctx,
  input logic [NUM_PORTS-1:0][VPN_W-1:0]  i_lookup_vpn,
  input logic [NUM_PORTS-1:0][PROT_W-1:0] i_lookup_prot,
  input logic [NUM_PORTS-1:0]             i_lookup_write,
  input logic [NUM_PORTS-1:0]             o_lookup_hit,
  input logic [NUM_PORTS-1:0]             o_lookup_perm_ok,
  input logic [NUM_PORTS-1:0][PPN_W-1:0]  o_lookup_ppn,
  input logic                             i_fill_valid,
  input tlb_entry_t                       i_fill,
  input logic                             i_inv_valid,
  input inv_cmd_t                         i_inv,
  input logic [NUM_TLB-1:0]               entry_valid,
  input tlb_entry_t [NUM_TLB-1:0]         entry_r,
  input logic [NUM_PORTS-1:0][NUM_TLB-1:0] i_match
);

  localparam int SHADOW_W = $clog2(NUM_SHADOW);

  // Look for two valid entries that one lookup can match
  logic overlap;

  always_comb begin
    overlap = 1'b0;
    for (int i = 0; i < NUM_TLB; i++) begin
      for (int j = i + 1; j < NUM_TLB; j++) begin
        if (entry_valid[i] && entry_valid[j] && (entry_r[i].ctx == entry_r[j].ctx)
            && (((entry_r[i].vpn ^ entry_r[j].vpn) & ~(size_vpn_mask(entry_r[i].size) | size_vpn_mask(entry_r[j].size))) == '0))
          overlap = 1'b1;
      end
    end
  end

  // Keep the recent fills with a flag for those that a later command removed
  tlb_entry_t [NUM_SHADOW-1:0] shadow_r;
  logic [NUM_SHADOW-1:0]       shadow_valid_r;
  logic [NUM_SHADOW-1:0]       shadow_removed_r;
  logic [SHADOW_W-1:0]         shadow_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r   <= '0;
      shadow_removed_r <= '0;
      shadow_head_r    <= '0;
    end else begin
      for (int s = 0; s < NUM_SHADOW; s++) begin
        if (i_inv_valid && tlb_removes(i_inv, shadow_r[s])) shadow_removed_r[s] <= 1'b1;
      end
      if (i_fill_valid) begin
        shadow_r[shadow_head_r]         <= i_fill;
        shadow_valid_r[shadow_head_r]   <= 1'b1;
        shadow_removed_r[shadow_head_r] <= i_inv_valid && tlb_removes(i_inv, i_fill);
        shadow_head_r                   <= (32'(shadow_head_r) == NUM_SHADOW - 1) ? '0 : shadow_head_r + 1'b1;
      end
    end
  end

  // Carry each lookup to its answer
  logic [NUM_PORTS-1:0][CTX_W-1:0] ctx1_r;
  logic [NUM_PORTS-1:0][CTX_W-1:0] ctx2_r;
  logic [NUM_PORTS-1:0][VPN_W-1:0] vpn1_r;
  logic [NUM_PORTS-1:0][VPN_W-1:0] vpn2_r;
  logic [NUM_PORTS-1:0][PROT_W-1:0] prot1_r;
  logic [NUM_PORTS-1:0][PROT_W-1:0] prot2_r;
  logic [NUM_PORTS-1:0]             write1_r;
  logic [NUM_PORTS-1:0]             write2_r;

  always_ff @(posedge i_clk) begin
    ctx1_r   <= i_lookup_ctx;
    ctx2_r   <= ctx1_r;
    vpn1_r   <= i_lookup_vpn;
    vpn2_r   <= vpn1_r;
    prot1_r  <= i_lookup_prot;
    prot2_r  <= prot1_r;
    write1_r <= i_lookup_write;
    write2_r <= write1_r;
  end

  // Find the newest fill that gives each hit, and check that no command removed it and that the
  // hit carries the lookup's offset bits below the page size and the fill's permission check
  logic [NUM_PORTS-1:0] stale_hit;
  logic [NUM_PORTS-1:0] wrong_hit;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic found;
      logic [VPN_W-1:0] mask;
      int slot;
      found        = 1'b0;
      stale_hit[p] = 1'b0;
      wrong_hit[p] = 1'b0;
      for (int age = 1; age <= NUM_SHADOW; age++) begin
        slot = (int'(shadow_head_r) - age + NUM_SHADOW) % NUM_SHADOW;
        mask = size_vpn_mask(shadow_r[slot].size);
        if (!found && shadow_valid_r[slot] && (shadow_r[slot].ctx == ctx2_r[p])
            && (((shadow_r[slot].vpn ^ vpn2_r[p]) & ~mask) == '0)
            && (((shadow_r[slot].ppn ^ o_lookup_ppn[p]) & ~PPN_W'(mask)) == '0)) begin
          found        = 1'b1;
          stale_hit[p] = shadow_removed_r[slot];
          wrong_hit[p] = (((o_lookup_ppn[p] ^ PPN_W'(vpn2_r[p])) & PPN_W'(mask)) != '0)
                      || (o_lookup_perm_ok[p] != perm_ok(shadow_r[slot].perm, prot2_r[p], write2_r[p]));
        end
      end
    end
  end

  no_overlap_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !overlap)
    else $error("two valid TLB entries match one lookup");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    match_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_match[p]))
      else $error("TLB lookup port %0d matches more than one entry", p);

    removed_hit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_hit[p] |-> !stale_hit[p])
      else $error("TLB lookup port %0d returns a translation that a command removed", p);

    hit_fields_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_hit[p] |-> !wrong_hit[p])
      else $error("TLB lookup port %0d returns wrong offset bits or permission check", p);
  end

endmodule

// Fill target and victim of the TLB and walk cache replacement
module clb_mmu_alloc_sva #(
  parameter int NUM = 64
) (
  input logic           i_clk,
  input logic           i_rst_n,
  input logic [NUM-1:0] i_match,
  input logic [NUM-1:0] i_free,
  input logic [NUM-1:0] i_touch,
  input logic [NUM-1:0] i_write,
  input logic [NUM-1:0] o_target,
  input logic [NUM-1:0] victim
);

  logic [NUM-1:0] touch_r;
  logic [NUM-1:0] write_r;

  always_ff @(posedge i_clk) begin
    touch_r <= i_touch;
    write_r <= i_write;
  end

  target_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot(o_target) && $onehot(victim) && ((o_target & i_write) == '0))
    else $error("fill target or victim not one-hot, or target being written");

  target_order_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_match == '0) || ((o_target & i_match) != '0)) && ((i_match != '0) || (i_free == '0) || ((o_target & i_free) != '0)))
    else $error("fill target skips an entry of the same page or a free entry");

  // Skip the cycle after reset, whose history registers are not yet loaded
  victim_touched_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (i_write == '0) |-> ((victim & touch_r) == '0) && ((touch_r != '0) || ((victim & write_r) == '0)))
    else $error("victim is an entry hit or written in the previous cycle");

endmodule

// Walk cache: no entry returned after a command that removes it
module clb_mmu_wcache_sva
  import clb_mmu_pkg::*;
  import clb_mmu_sva_pkg::*;
#(
  parameter int NUM_WC = 32,
  parameter int NUM_SHADOW = 2 * NUM_WC
) (
  input logic       i_clk,
  input logic       i_rst_n,
  input wc_lookup_t i_lookup,
  input logic       o_result_valid,
  input wc_result_t o_result,
  input logic       i_fill_valid,
  input wc_entry_t  i_fill,
  input logic       i_inv_valid,
  input inv_cmd_t   i_inv
);

  localparam int SHADOW_W = $clog2(NUM_SHADOW);

  wc_entry_t [NUM_SHADOW-1:0] shadow_r;
  logic [NUM_SHADOW-1:0]      shadow_valid_r;
  logic [NUM_SHADOW-1:0]      shadow_removed_r;
  logic [SHADOW_W-1:0]        shadow_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r   <= '0;
      shadow_removed_r <= '0;
      shadow_head_r    <= '0;
    end else begin
      for (int s = 0; s < NUM_SHADOW; s++) begin
        if (i_inv_valid && wc_removes(i_inv, shadow_r[s])) shadow_removed_r[s] <= 1'b1;
      end
      if (i_fill_valid) begin
        shadow_r[shadow_head_r]         <= i_fill;
        shadow_valid_r[shadow_head_r]   <= 1'b1;
        shadow_removed_r[shadow_head_r] <= i_inv_valid && wc_removes(i_inv, i_fill);
        shadow_head_r                   <= (32'(shadow_head_r) == NUM_SHADOW - 1) ? '0 : shadow_head_r + 1'b1;
      end
    end
  end

  wc_lookup_t lookup1_r;
  wc_lookup_t lookup2_r;

  always_ff @(posedge i_clk) begin
    lookup1_r <= i_lookup;
    lookup2_r <= lookup1_r;
  end

  // Find the newest fill that gives each hit and check that no command removed it
  logic stale_table;
  logic stale_leaf;

  always_comb begin
    logic found_table;
    logic found_leaf;
    logic key;
    int slot;
    found_table = 1'b0;
    found_leaf  = 1'b0;
    stale_table = 1'b0;
    stale_leaf  = 1'b0;
    for (int age = 1; age <= NUM_SHADOW; age++) begin
      slot = (int'(shadow_head_r) - age + NUM_SHADOW) % NUM_SHADOW;
      key  = shadow_valid_r[slot] && (shadow_r[slot].ctx == lookup2_r.ctx)
          && (((shadow_r[slot].page ^ lookup2_r.page) & ~level_mask(shadow_r[slot].level)) == '0);
      if (!found_table && key && (shadow_r[slot].kind == (lookup2_r.stage2 ? WC_S2_TABLE : WC_S1_TABLE))
          && (shadow_r[slot].level == o_result.table_level) && (shadow_r[slot].ppn == o_result.table_ppn)) begin
        found_table = 1'b1;
        stale_table = shadow_removed_r[slot];
      end
      if (!found_leaf && key && lookup2_r.stage2 && (shadow_r[slot].kind == WC_S2_LEAF)
          && (shadow_r[slot].level == o_result.leaf_level)
          && (((shadow_r[slot].ppn ^ o_result.leaf_ppn) & ~PPN_W'(level_mask(shadow_r[slot].level))) == '0)) begin
        found_leaf = 1'b1;
        stale_leaf = shadow_removed_r[slot];
      end
    end
  end

  removed_table_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && o_result.table_hit |-> !stale_table)
    else $error("walk cache returns a table entry that a command removed");

  removed_leaf_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && o_result.leaf_hit |-> !stale_leaf)
    else $error("walk cache returns a stage-2 leaf that a command removed");

endmodule

// Translation queue: nothing first presented downstream on a translation that a later command made stale
module clb_mmu_req_inv_sva
  import clb_mmu_pkg::*;
  import clb_mmu_sva_pkg::*;
#(
  parameter int NUM_Q = 16,
  parameter int NUM_EVENTS = 2 * NUM_Q + 8
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_avalid,
  input logic                o_aready,
  input logic [VA_W-1:0]     i_aaddr,
  input logic                o_m_avalid,
  input logic                i_m_aready,
  input logic [PA_W-1:0]     o_m_aaddr,
  input logic                i_inv_valid,
  input logic                i_lookup_hit,
  input logic                i_lookup_perm_ok,
  input logic [PPN_W-1:0]    i_lookup_ppn,
  input logic                i_walk_done_valid,
  input walk_result_t        i_walk_done
);

  localparam int EVENT_W = $clog2(NUM_EVENTS);

  // Keep the recent pages that the queue may issue on, newest last. A TLB answer goes stale at a
  // command in or after its cycle and a walk result at a command after its cycle. An upstream
  // address, which a bypassed burst issues on, never goes stale.
  logic [NUM_EVENTS-1:0][PPN_W-1:0] event_page_r;
  logic [NUM_EVENTS-1:0]            event_valid_r;
  logic [NUM_EVENTS-1:0]            event_bypass_r;
  logic [NUM_EVENTS-1:0]            event_stale_r;
  logic [EVENT_W-1:0]               event_head_r;
  logic                             shown_r;

  function automatic logic [EVENT_W-1:0] next_slot(input logic [EVENT_W-1:0] slot);
    return (32'(slot) == NUM_EVENTS - 1) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    logic [EVENT_W-1:0] head;
    if (!i_rst_n) begin
      event_valid_r <= '0;
      event_stale_r <= '0;
      event_head_r  <= '0;
      shown_r       <= 1'b0;
    end else begin
      shown_r <= o_m_avalid && !i_m_aready;
      if (i_inv_valid) event_stale_r <= event_stale_r | (event_valid_r & ~event_bypass_r);
      head = event_head_r;
      if (i_lookup_hit && i_lookup_perm_ok) begin
        event_page_r[head]   <= i_lookup_ppn;
        event_valid_r[head]  <= 1'b1;
        event_bypass_r[head] <= 1'b0;
        event_stale_r[head]  <= i_inv_valid;
        head = next_slot(head);
      end
      if (i_walk_done_valid) begin
        event_page_r[head]   <= i_walk_done.ppn;
        event_valid_r[head]  <= 1'b1;
        event_bypass_r[head] <= 1'b0;
        event_stale_r[head]  <= 1'b0;
        head = next_slot(head);
      end
      if (i_avalid && o_aready) begin
        event_page_r[head]   <= i_aaddr[PA_W-1:PAGE_OFS_W];
        event_valid_r[head]  <= 1'b1;
        event_bypass_r[head] <= 1'b1;
        event_stale_r[head]  <= 1'b0;
        head = next_slot(head);
      end
      event_head_r <= head;
    end
  end

  // Find the newest page event of each new downstream request
  logic stale_issue;

  always_comb begin
    logic found;
    int slot;
    found       = 1'b0;
    stale_issue = 1'b0;
    for (int age = 1; age <= NUM_EVENTS; age++) begin
      slot = (int'(event_head_r) - age + NUM_EVENTS) % NUM_EVENTS;
      if (!found && event_valid_r[slot] && (event_page_r[slot] == o_m_aaddr[PA_W-1:PAGE_OFS_W])) begin
        found       = 1'b1;
        stale_issue = event_stale_r[slot];
      end
    end
  end

  stale_issue_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_avalid && !shown_r |-> !stale_issue)
    else $error("request issued downstream on a translation that an invalidation made stale");

endmodule

// W decision room: lost only to a push
module clb_mmu_wdat_room_sva (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_dec_valid,
  input logic o_dec_ready
);

  dec_room_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec_ready && !i_dec_valid |=> o_dec_ready)
    else $error("W decision room withdrawn without a push");

endmodule

// Bind to the RTL only, because a gate-level netlist has no units to reach into
`ifndef CLB_NETLIST
bind clb_mmu_tlb clb_mmu_tlb_sva #(
  .NUM_TLB  (NUM_TLB),
  .NUM_PORTS(NUM_PORTS)
) u_tlb_sva (
  .*,
  .i_match({g_port[1].u_port.match, g_port[0].u_port.match})
);

bind clb_mmu_tlb_alloc clb_mmu_alloc_sva #(
  .NUM(NUM)
) u_alloc_sva (.*);

bind clb_mmu_wcache clb_mmu_wcache_sva #(
  .NUM_WC(NUM_WC)
) u_wcache_sva (.*);

bind clb_mmu_req clb_mmu_req_inv_sva #(
  .NUM_Q(NUM_Q)
) u_req_inv_sva (.*);

bind clb_mmu_wdat clb_mmu_wdat_room_sva u_wdat_room_sva (.*);
`endif

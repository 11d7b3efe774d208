// System MMU cover points

module clb_mmu_cover
  import clb_mmu_pkg::*;
/* verilator lint_off UNUSEDSIGNAL */
#(
  parameter int NUM_WALK = 4,
  parameter int NUM_AW = 16,
  parameter int NUM_CTX = 8
) (
  input logic                              i_clk,
  input logic                              i_rst_n,

  // Ports of clb_mmu_top
  input logic                              o_bvalid,
  input logic                              i_bready,
  input logic                              o_rvalid,
  input logic                              i_rready,
  input logic                              i_wlast,
  input logic                              o_m_awvalid,
  input logic                              i_m_awready,
  input logic                              o_m_wvalid,
  input logic                              i_m_wready,
  input logic                              o_m_arvalid,
  input logic                              i_m_arready,
  input logic                              o_walk_arvalid,
  input logic                              i_walk_arready,
  input logic                              i_psel,
  input logic                              i_penable,
  input logic                              i_pwrite,
  input logic [APB_ADDR_W-1:0]             i_paddr,
  input logic [APB_DATA_W-1:0]             i_pwdata,
  input logic [3:0]                        i_pstrb,
  input logic [PROT_W-1:0]                 i_pprot,
  input logic                              o_pslverr,

  // Signals between its units
  input logic                              ar_after_aw,
  input logic [NUM_STREAMS-1:0][CTX_W-1:0] stream_ctx,
  input ctx_cfg_t [NUM_CTX-1:0]            ctx_cfg,
  input logic                              inv_valid,
  input inv_cmd_t                          inv,
  input logic [1:0]                        fault_valid,
  input fault_rec_t [1:0]                  fault
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Each point is a label for the coverage database and a count for the simulator's report. The
  // units' own signals are reached upward through the bind into clb_mmu_top.
`define CLB_MMU_COVER(NAME, EXPR) \
  logic NAME``_hit; \
  int   NAME``_count; \
  assign NAME``_hit = i_rst_n && (EXPR); \
  NAME : cover property (@(posedge i_clk) disable iff (!i_rst_n) NAME``_hit); \
  always_ff @(posedge i_clk) if (NAME``_hit) NAME``_count <= NAME``_count + 1; \
  final if (report) $display("COVER %s %0d", `"NAME`", NAME``_count);

  localparam int LEVELS = 4;
  localparam int KINDS = 8;
  localparam int NONSECURE_BIT = 1;
  localparam int CTX_REGS_END = 'h100 + 'h40 * NUM_CTX;
  localparam int STREAM_REGS_END = 'h040 + 4 * NUM_STREAMS;

  bit report;

  initial report = $test$plusargs("COVER_REPORT");

  // Faults reported to the records, by type, stage, S1WALK and level
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KINDS-1:0][1:0][1:0][LEVELS-1:0] fault_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   global_size_seen;

  always_comb begin
    fault_seen       = '0;
    global_size_seen = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (fault_valid[p]) begin
        fault_seen[fault[p].fault][fault[p].stage2][fault[p].s1walk][fault[p].level] = 1'b1;
        if (fault[p].global_rec && (fault[p].fault == FAULT_ADDR_SIZE)) global_size_seen = 1'b1;
      end
    end
  end

  // Stage 1
  `CLB_MMU_COVER(mmu_fault_s1_trans_l0, fault_seen[FAULT_TRANSLATION][0][0][0])
  `CLB_MMU_COVER(mmu_fault_s1_trans_l1, fault_seen[FAULT_TRANSLATION][0][0][1])
  `CLB_MMU_COVER(mmu_fault_s1_trans_l2, fault_seen[FAULT_TRANSLATION][0][0][2])
  `CLB_MMU_COVER(mmu_fault_s1_trans_l3, fault_seen[FAULT_TRANSLATION][0][0][3])
  `CLB_MMU_COVER(mmu_fault_s1_size_l0, fault_seen[FAULT_ADDR_SIZE][0][0][0])
  `CLB_MMU_COVER(mmu_fault_s1_size_l1, fault_seen[FAULT_ADDR_SIZE][0][0][1])
  `CLB_MMU_COVER(mmu_fault_s1_size_l2, fault_seen[FAULT_ADDR_SIZE][0][0][2])
  `CLB_MMU_COVER(mmu_fault_s1_size_l3, fault_seen[FAULT_ADDR_SIZE][0][0][3])
  `CLB_MMU_COVER(mmu_fault_s1_access_l1, fault_seen[FAULT_ACCESS][0][0][1])
  `CLB_MMU_COVER(mmu_fault_s1_access_l2, fault_seen[FAULT_ACCESS][0][0][2])
  `CLB_MMU_COVER(mmu_fault_s1_access_l3, fault_seen[FAULT_ACCESS][0][0][3])
  `CLB_MMU_COVER(mmu_fault_s1_perm_l1, fault_seen[FAULT_PERMISSION][0][0][1])
  `CLB_MMU_COVER(mmu_fault_s1_perm_l2, fault_seen[FAULT_PERMISSION][0][0][2])
  `CLB_MMU_COVER(mmu_fault_s1_perm_l3, fault_seen[FAULT_PERMISSION][0][0][3])
  `CLB_MMU_COVER(mmu_fault_s1_ext_l0, fault_seen[FAULT_EXTERNAL][0][0][0])
  `CLB_MMU_COVER(mmu_fault_s1_ext_l1, fault_seen[FAULT_EXTERNAL][0][0][1])
  `CLB_MMU_COVER(mmu_fault_s1_ext_l2, fault_seen[FAULT_EXTERNAL][0][0][2])
  `CLB_MMU_COVER(mmu_fault_s1_ext_l3, fault_seen[FAULT_EXTERNAL][0][0][3])

  // Stage 2 on the final IPA
  `CLB_MMU_COVER(mmu_fault_s2_trans_l0, fault_seen[FAULT_TRANSLATION][1][0][0])
  `CLB_MMU_COVER(mmu_fault_s2_trans_l1, fault_seen[FAULT_TRANSLATION][1][0][1])
  `CLB_MMU_COVER(mmu_fault_s2_trans_l2, fault_seen[FAULT_TRANSLATION][1][0][2])
  `CLB_MMU_COVER(mmu_fault_s2_trans_l3, fault_seen[FAULT_TRANSLATION][1][0][3])
  `CLB_MMU_COVER(mmu_fault_s2_size_l0, fault_seen[FAULT_ADDR_SIZE][1][0][0])
  `CLB_MMU_COVER(mmu_fault_s2_size_l1, fault_seen[FAULT_ADDR_SIZE][1][0][1])
  `CLB_MMU_COVER(mmu_fault_s2_size_l2, fault_seen[FAULT_ADDR_SIZE][1][0][2])
  `CLB_MMU_COVER(mmu_fault_s2_size_l3, fault_seen[FAULT_ADDR_SIZE][1][0][3])
  `CLB_MMU_COVER(mmu_fault_s2_access_l1, fault_seen[FAULT_ACCESS][1][0][1])
  `CLB_MMU_COVER(mmu_fault_s2_access_l2, fault_seen[FAULT_ACCESS][1][0][2])
  `CLB_MMU_COVER(mmu_fault_s2_access_l3, fault_seen[FAULT_ACCESS][1][0][3])
  `CLB_MMU_COVER(mmu_fault_s2_perm_l1, fault_seen[FAULT_PERMISSION][1][0][1])
  `CLB_MMU_COVER(mmu_fault_s2_perm_l2, fault_seen[FAULT_PERMISSION][1][0][2])
  `CLB_MMU_COVER(mmu_fault_s2_perm_l3, fault_seen[FAULT_PERMISSION][1][0][3])
  `CLB_MMU_COVER(mmu_fault_s2_ext_l0, fault_seen[FAULT_EXTERNAL][1][0][0])
  `CLB_MMU_COVER(mmu_fault_s2_ext_l1, fault_seen[FAULT_EXTERNAL][1][0][1])
  `CLB_MMU_COVER(mmu_fault_s2_ext_l2, fault_seen[FAULT_EXTERNAL][1][0][2])
  `CLB_MMU_COVER(mmu_fault_s2_ext_l3, fault_seen[FAULT_EXTERNAL][1][0][3])

  // Stage 2 on a stage-1 table address, at any stage-2 level
  `CLB_MMU_COVER(mmu_fault_s1walk_trans, |fault_seen[FAULT_TRANSLATION][1][1])
  `CLB_MMU_COVER(mmu_fault_s1walk_size, |fault_seen[FAULT_ADDR_SIZE][1][1])
  `CLB_MMU_COVER(mmu_fault_s1walk_access, |fault_seen[FAULT_ACCESS][1][1])
  `CLB_MMU_COVER(mmu_fault_s1walk_perm, |fault_seen[FAULT_PERMISSION][1][1])
  `CLB_MMU_COVER(mmu_fault_s1walk_ext, |fault_seen[FAULT_EXTERNAL][1][1])

  // Global record
  `CLB_MMU_COVER(mmu_fault_stream, |fault_seen[FAULT_STREAM])
  `CLB_MMU_COVER(mmu_fault_global_size, global_size_seen)

  // Page and block sizes of the walks that completed
  logic       walk_ok;
  logic [1:0] walk_s1_level;
  logic [1:0] walk_s2_level;
  page_size_e walk_size;

  assign walk_ok       = u_ptw.done_valid && (u_ptw.done_result.fault == FAULT_NONE);
  assign walk_s1_level = u_ptw.done_result.s1_level;
  assign walk_s2_level = u_ptw.done_result.s2_level;
  assign walk_size     = u_ptw.done_result.size;

  `CLB_MMU_COVER(mmu_size_s1_4k, walk_ok && (walk_s1_level == 2'd3))
  `CLB_MMU_COVER(mmu_size_s1_2m, walk_ok && (walk_s1_level == 2'd2))
  `CLB_MMU_COVER(mmu_size_s1_1g, walk_ok && (walk_s1_level == 2'd1))
  `CLB_MMU_COVER(mmu_size_s2_4k, walk_ok && (walk_s2_level == 2'd3))
  `CLB_MMU_COVER(mmu_size_s2_2m, walk_ok && (walk_s2_level == 2'd2))
  `CLB_MMU_COVER(mmu_size_s2_1g, walk_ok && (walk_s2_level == 2'd1))
  `CLB_MMU_COVER(mmu_size_combined_4k, walk_ok && (walk_size == PAGE_4K))
  `CLB_MMU_COVER(mmu_size_combined_2m, walk_ok && (walk_size == PAGE_2M))
  `CLB_MMU_COVER(mmu_size_combined_1g, walk_ok && (walk_size == PAGE_1G))
  `CLB_MMU_COVER(mmu_size_nested_4k, walk_ok && (walk_s1_level != 0) && (walk_s2_level != 0) && (walk_size == PAGE_4K))
  `CLB_MMU_COVER(mmu_size_nested_2m, walk_ok && (walk_s1_level != 0) && (walk_s2_level != 0) && (walk_size == PAGE_2M))
  `CLB_MMU_COVER(mmu_size_nested_1g, walk_ok && (walk_s1_level != 0) && (walk_s2_level != 0) && (walk_size == PAGE_1G))

  // Invalidation of each kind removing a TLB entry, a walk cache entry, a pending cache write, and
  // making a walk in flight stale
  logic [3:0] inv_kind;
  logic       inv_tlb;
  logic       inv_wc;
  logic       inv_fill;
  logic       inv_walk;

  always_comb begin
    for (int k = 0; k < 4; k++) inv_kind[k] = inv_valid && (inv.kind == inv_kind_e'(k));
  end

  assign inv_tlb  = |u_tlb.inv_kill;
  assign inv_wc   = |u_wcache.inv_kill;
  assign inv_fill = (u_tlb.pend_valid && u_tlb.pend_kill) || (u_wcache.pend_valid && u_wcache.pend_kill);
  assign inv_walk = |u_ptw.slot_busy;

  `CLB_MMU_COVER(mmu_inv_all_tlb, inv_kind[INV_ALL] && inv_tlb)
  `CLB_MMU_COVER(mmu_inv_all_wc, inv_kind[INV_ALL] && inv_wc)
  `CLB_MMU_COVER(mmu_inv_all_fill, inv_kind[INV_ALL] && inv_fill)
  `CLB_MMU_COVER(mmu_inv_all_walk, inv_kind[INV_ALL] && inv_walk)
  `CLB_MMU_COVER(mmu_inv_ctx_tlb, inv_kind[INV_CTX] && inv_tlb)
  `CLB_MMU_COVER(mmu_inv_ctx_wc, inv_kind[INV_CTX] && inv_wc)
  `CLB_MMU_COVER(mmu_inv_ctx_fill, inv_kind[INV_CTX] && inv_fill)
  `CLB_MMU_COVER(mmu_inv_ctx_walk, inv_kind[INV_CTX] && inv_walk)
  `CLB_MMU_COVER(mmu_inv_va_tlb, inv_kind[INV_VA] && inv_tlb)
  `CLB_MMU_COVER(mmu_inv_va_wc, inv_kind[INV_VA] && inv_wc)
  `CLB_MMU_COVER(mmu_inv_va_fill, inv_kind[INV_VA] && inv_fill)
  `CLB_MMU_COVER(mmu_inv_va_walk, inv_kind[INV_VA] && inv_walk)
  `CLB_MMU_COVER(mmu_inv_ipa_tlb, inv_kind[INV_IPA] && inv_tlb)
  `CLB_MMU_COVER(mmu_inv_ipa_wc, inv_kind[INV_IPA] && inv_wc)
  `CLB_MMU_COVER(mmu_inv_ipa_fill, inv_kind[INV_IPA] && inv_fill)
  `CLB_MMU_COVER(mmu_inv_ipa_walk, inv_kind[INV_IPA] && inv_walk)

  // SYNC
  `CLB_MMU_COVER(mmu_sync_pending, u_regs.sync_write && u_regs.active_r && !u_regs.pending_r && !u_regs.drained)
  `CLB_MMU_COVER(mmu_sync_pending_ignored, u_regs.sync_write && u_regs.pending_r)
  `CLB_MMU_COVER(mmu_sync_pending_restart, u_regs.drained && u_regs.pending_r)

  // Walk joins and prefetch. A slot counts as a prefetch from its start until a demand request joins it.
  logic [NUM_WALK-1:0] slot_prefetch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_prefetch_r <= '0;
    end else begin
      for (int s = 0; s < NUM_WALK; s++) begin
        if (u_ptw.slot_start[s]) begin
          slot_prefetch_r[s] <= u_ptw.slot_src_pf[s];
        end else if (u_ptw.slot_join[s] || !u_ptw.slot_busy[s]) begin
          slot_prefetch_r[s] <= 1'b0;
        end
      end
    end
  end

  `CLB_MMU_COVER(mmu_walk_join, |(u_ptw.slot_join & ~slot_prefetch_r))
  `CLB_MMU_COVER(mmu_pf_start, u_ptw.pf_start)
  `CLB_MMU_COVER(mmu_pf_hit_later, u_ar.hint_set || u_aw.hint_set)
  `CLB_MMU_COVER(mmu_pf_fault_dropped, u_ptw.done_valid && !u_ptw.done_demand && (u_ptw.done_result.fault != FAULT_NONE))
  `CLB_MMU_COVER(mmu_pf_to_demand, |(u_ptw.slot_join & slot_prefetch_r))
  `CLB_MMU_COVER(mmu_pf_queue_full, &u_ptw.u_prefetch.pf_valid_r)
  `CLB_MMU_COVER(mmu_pf_overflow, u_ptw.u_prefetch.pf_push && u_ptw.u_prefetch.pf_valid_r[NUM_WALK-1] && !u_ptw.u_prefetch.pf_pop)

  // Non-secure writes refused, by the rule that refuses them
  logic [APB_ADDR_W-1:0] apb_addr;
  logic                  apb_refused;
  logic                  apb_ctx_reg;
  logic                  apb_ctx_ns;
  logic                  apb_cfg_ns_after;
  logic                  apb_stream;
  logic [CTX_W-1:0]      apb_stream_old;
  logic [CTX_W-1:0]      apb_stream_new;

  // NS bit of a context, with an absent context taken as secure
  function automatic logic ctx_is_ns(input logic [CTX_W-1:0] c);
    logic ns;
    ns = 1'b0;
    for (int n = 0; n < NUM_CTX; n++) if (c == CTX_W'(n)) ns = ctx_cfg[n].ns;
    return ns;
  endfunction

  assign apb_addr         = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign apb_refused      = i_psel && i_penable && i_pwrite && i_pprot[NONSECURE_BIT] && o_pslverr;
  assign apb_ctx_reg      = (32'(apb_addr) >= 'h100) && (32'(apb_addr) < CTX_REGS_END);
  assign apb_ctx_ns       = ctx_is_ns(CTX_W'((apb_addr - 12'h100) >> 6));
  assign apb_cfg_ns_after = i_pstrb[0] ? i_pwdata[CFG_NS] : 1'b1;
  assign apb_stream       = (32'(apb_addr) >= 'h040) && (32'(apb_addr) < STREAM_REGS_END);
  assign apb_stream_old   = stream_ctx[STREAM_W'((apb_addr - 12'h040) >> 2)];
  assign apb_stream_new   = i_pstrb[0] ? i_pwdata[STREAM_CTX_LO+:CTX_W] : apb_stream_old;

  `CLB_MMU_COVER(mmu_secure_ctrl, apb_refused && (apb_addr == REG_CTRL))
  `CLB_MMU_COVER(mmu_secure_ctx_reg, apb_refused && apb_ctx_reg && !apb_ctx_ns)
  `CLB_MMU_COVER(mmu_secure_cfg_ns_clear, apb_refused && apb_ctx_reg && apb_ctx_ns && (apb_addr[5:0] == 6'h00) && !apb_cfg_ns_after)
  `CLB_MMU_COVER(mmu_secure_stream_old, apb_refused && apb_stream && !ctx_is_ns(apb_stream_old))
  `CLB_MMU_COVER(mmu_secure_stream_new, apb_refused && apb_stream && ctx_is_ns(apb_stream_old) && !ctx_is_ns(apb_stream_new))

  // Ordering
  `CLB_MMU_COVER(mmu_ar_after_aw_hold, ar_after_aw && |(u_ar.ready_vec & ~u_ar.aw_ok))
  `CLB_MMU_COVER(mmu_ar_after_aw_hold_fault, ar_after_aw && |(u_ar.fault_vec & ~u_ar.aw_ok))
  `CLB_MMU_COVER(mmu_w_dropped, u_wdat.drop_take)
  `CLB_MMU_COVER(mmu_w_dropped_burst, u_wdat.drop_take && !i_wlast)

  // Tables and queues full
  `CLB_MMU_COVER(mmu_ar_idt_full, &u_ar.u_idt.valid_r)
  `CLB_MMU_COVER(mmu_aw_idt_full, &u_aw.u_idt.valid_r)
  `CLB_MMU_COVER(mmu_ar_queue_full, &u_ar.entry_valid)
  `CLB_MMU_COVER(mmu_aw_queue_full, &u_aw.entry_valid)
  `CLB_MMU_COVER(mmu_wdec_full, 32'(u_wdat.dec_count_r) == NUM_AW)
  `CLB_MMU_COVER(mmu_rerr_full, 32'(u_resp.rq_count_r) == NUM_AW)
  // Every pending local B holds one of NUM_IDT (= NUM_AW) ID table entries until it is sent, and two
  // of them can sit in the B output register and skid, so the write error queue alone never fills
  `CLB_MMU_COVER(mmu_werr_full, (32'(u_resp.wq_count_r) + 32'(u_resp.u_b_slice.out_valid_r) + 32'(u_resp.u_b_slice.skid_valid_r)) == NUM_AW)

  // Backpressure on every ready input
  `CLB_MMU_COVER(mmu_stall_b, o_bvalid && !i_bready)
  `CLB_MMU_COVER(mmu_stall_r, o_rvalid && !i_rready)
  `CLB_MMU_COVER(mmu_stall_m_aw, o_m_awvalid && !i_m_awready)
  `CLB_MMU_COVER(mmu_stall_m_w, o_m_wvalid && !i_m_wready)
  `CLB_MMU_COVER(mmu_stall_m_ar, o_m_arvalid && !i_m_arready)
  `CLB_MMU_COVER(mmu_stall_walk_ar, o_walk_arvalid && !i_walk_arready)

`undef CLB_MMU_COVER

  // Reset with bursts in the queues or walks in flight, counted through the reset itself
  logic traffic_r;
  logic reset_hit;
  int   reset_count;

  always_ff @(posedge i_clk) begin
    traffic_r <= i_rst_n && ((|u_ar.entry_valid) || (|u_aw.entry_valid) || (|u_ptw.slot_busy));
  end

  assign reset_hit = !i_rst_n && traffic_r;

  mmu_reset_mid_traffic : cover property (@(posedge i_clk) reset_hit);

  always_ff @(posedge i_clk) if (reset_hit) reset_count <= reset_count + 1;

  final if (report) $display("COVER mmu_reset_mid_traffic %0d", reset_count);

endmodule

// Bind to the RTL only, because a gate-level netlist has no units to reach into
`ifndef CLB_NETLIST
bind clb_mmu_top clb_mmu_cover #(
  .NUM_WALK(NUM_WALK),
  .NUM_AW  (NUM_AW),
  .NUM_CTX (NUM_CTX)
) u_cover (.*);
`endif

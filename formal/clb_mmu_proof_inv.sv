// MMU translation queue invalidation proof harness

module clb_mmu_proof_inv
  import clb_mmu_pkg::*;
#(
  parameter bit IS_WRITE = 1'b0,
  parameter int ID_W = 1,
  parameter int NUM_Q = 4,
  parameter int NUM_IDT = 2,
  parameter int NUM_CTX = 2
) (
  input logic                              i_clk,
  input logic                              i_rst_n,
  input logic                              i_avalid,
  input logic [ID_W-1:0]                   i_aid,
  input logic [VA_W-1:0]                   i_aaddr,
  input logic [LEN_W-1:0]                  i_alen,
  input logic [SIZE_W-1:0]                 i_asize,
  input logic [BURST_W-1:0]                i_aburst,
  input logic [PROT_W-1:0]                 i_aprot,
  input logic [USER_W-1:0]                 i_auser,
  input logic                              i_m_aready,
  input logic                              i_enable,
  input logic                              i_ar_after_aw,
  input logic [NUM_STREAMS-1:0]            i_stream_valid,
  input logic [NUM_STREAMS-1:0][CTX_W-1:0] i_stream_ctx,
  input ctx_cfg_t [NUM_CTX-1:0]            i_ctx_cfg,
  input logic                              i_gen,
  input logic                              i_inv_valid,
  input logic [AW_CNT_W-1:0]               i_aw_acc_cnt,
  input logic [AW_CNT_W-1:0]               i_aw_out_cnt,
  input logic                              i_lookup_hit,
  input logic                              i_lookup_perm_ok,
  input logic                              i_lookup_first_use,
  input logic [PPN_W-1:0]                  i_lookup_ppn,
  input logic                              i_walk_ready,
  input logic [WALK_ID_W-1:0]              i_walk_slot,
  input logic                              i_walk_done_valid,
  input logic [WALK_ID_W-1:0]              i_walk_done_slot,
  input walk_result_t                      i_walk_done,
  input logic                              i_err_ready,
  input logic                              i_done_valid,
  input logic [ID_W-1:0]                   i_done_id,
  input logic                              i_wdec_ready,
  input logic [PPN_W-1:0]                  i_mark
);

  logic                 o_aready;
  logic                 o_m_avalid;
  logic [ID_W-1:0]      o_m_aid;
  logic [PA_W-1:0]      o_m_aaddr;
  logic [LEN_W-1:0]     o_m_alen;
  logic [SIZE_W-1:0]    o_m_asize;
  logic [BURST_W-1:0]   o_m_aburst;
  logic [PROT_W-1:0]    o_m_aprot;
  logic [USER_W-1:0]    o_m_auser;
  logic [1:0]           o_gen_busy;
  logic [AW_CNT_W-1:0]  o_aw_acc_cnt;
  logic [AW_CNT_W-1:0]  o_aw_out_cnt;
  logic                 o_lookup_valid;
  logic [CTX_W-1:0]     o_lookup_ctx;
  logic [VPN_W-1:0]     o_lookup_vpn;
  logic [PROT_W-1:0]    o_lookup_prot;
  logic                 o_lookup_write;
  logic                 o_walk_valid;
  walk_req_t            o_walk_req;
  logic                 o_fault_valid;
  fault_rec_t           o_fault;
  logic                 o_err_valid;
  logic [ID_W-1:0]      o_err_id;
  logic [LEN_W-1:0]     o_err_len;
  logic                 o_wdec_valid;
  logic                 o_wdec_drop;

  clb_mmu_req #(
    .ID_W(ID_W),
    .NUM_Q(NUM_Q),
    .NUM_IDT(NUM_IDT),
    .NUM_CTX(NUM_CTX),
    .IS_WRITE(IS_WRITE)
  ) u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_avalid          (i_avalid),
    .o_aready          (o_aready),
    .i_aid             (i_aid),
    .i_aaddr           (i_aaddr),
    .i_alen            (i_alen),
    .i_asize           (i_asize),
    .i_aburst          (i_aburst),
    .i_aprot           (i_aprot),
    .i_auser           (i_auser),
    .o_m_avalid        (o_m_avalid),
    .i_m_aready        (i_m_aready),
    .o_m_aid           (o_m_aid),
    .o_m_aaddr         (o_m_aaddr),
    .o_m_alen          (o_m_alen),
    .o_m_asize         (o_m_asize),
    .o_m_aburst        (o_m_aburst),
    .o_m_aprot         (o_m_aprot),
    .o_m_auser         (o_m_auser),
    .i_enable          (i_enable),
    .i_ar_after_aw     (i_ar_after_aw),
    .i_stream_valid    (i_stream_valid),
    .i_stream_ctx      (i_stream_ctx),
    .i_ctx_cfg         (i_ctx_cfg),
    .i_gen             (i_gen),
    .o_gen_busy        (o_gen_busy),
    .i_inv_valid       (i_inv_valid),
    .o_aw_acc_cnt      (o_aw_acc_cnt),
    .o_aw_out_cnt      (o_aw_out_cnt),
    .i_aw_acc_cnt      (i_aw_acc_cnt),
    .i_aw_out_cnt      (i_aw_out_cnt),
    .o_lookup_valid    (o_lookup_valid),
    .o_lookup_ctx      (o_lookup_ctx),
    .o_lookup_vpn      (o_lookup_vpn),
    .o_lookup_prot     (o_lookup_prot),
    .o_lookup_write    (o_lookup_write),
    .i_lookup_hit      (i_lookup_hit),
    .i_lookup_perm_ok  (i_lookup_perm_ok),
    .i_lookup_first_use(i_lookup_first_use),
    .i_lookup_ppn      (i_lookup_ppn),
    .o_walk_valid      (o_walk_valid),
    .o_walk_req        (o_walk_req),
    .i_walk_ready      (i_walk_ready),
    .i_walk_slot       (i_walk_slot),
    .i_walk_done_valid (i_walk_done_valid),
    .i_walk_done_slot  (i_walk_done_slot),
    .i_walk_done       (i_walk_done),
    .o_fault_valid     (o_fault_valid),
    .o_fault           (o_fault),
    .o_err_valid       (o_err_valid),
    .i_err_ready       (i_err_ready),
    .o_err_id          (o_err_id),
    .o_err_len         (o_err_len),
    .i_done_valid      (i_done_valid),
    .i_done_id         (i_done_id),
    .o_wdec_valid      (o_wdec_valid),
    .o_wdec_drop       (o_wdec_drop),
    .i_wdec_ready      (i_wdec_ready)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Marked translation: the one TLB answer or walk result that carries the marked page, held for
  // the whole run. No bypassed address carries it.
  logic [PPN_W-1:0] mark_r;
  logic             lookup_mark;
  logic             walk_mark;
  logic             lookup_seen_r;
  logic             walk_seen_r;
  logic             stale_r;

  always_ff @(posedge i_clk) mark_r <= i_mark;

  assign lookup_mark = i_lookup_ppn == i_mark;
  assign walk_mark   = i_walk_done.ppn == i_mark;

  always_comb begin
    if (started_r) assume (i_mark == mark_r);
    assume (i_aaddr[PA_W-1:PAGE_OFS_W] != i_mark);
    assume (!(lookup_mark && walk_mark));
    if (lookup_seen_r || walk_seen_r) assume (!lookup_mark && !walk_mark);
  end

  // The W decision FIFO loses room only to this queue's own decisions (clb_mmu_wdat)
  always @(posedge i_clk) begin
    if (started_r && $past(i_rst_n) && $past(i_wdec_ready && !o_wdec_valid)) assume (i_wdec_ready);
  end

  // A command after the marked TLB answer, or after the cycle of the marked walk result, makes the
  // marked translation stale
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_seen_r <= 1'b0;
      walk_seen_r   <= 1'b0;
      stale_r       <= 1'b0;
    end else begin
      if (lookup_mark) lookup_seen_r <= 1'b1;
      if (walk_mark) walk_seen_r <= 1'b1;
      if (i_inv_valid && (lookup_mark || lookup_seen_r || walk_seen_r)) stale_r <= 1'b1;
    end
  end

  // Downstream requests as the port shows them
  logic shown_r;
  logic present_new;
  logic present_mark;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shown_r <= 1'b0;
    else shown_r <= o_m_avalid && !i_m_aready;
  end

  assign present_new  = o_m_avalid && !shown_r;
  assign present_mark = o_m_aaddr[PA_W-1:PAGE_OFS_W] == mark_r;

  // Queue state read by the invariants
  logic [NUM_Q-1:0] held_mark;
  logic [NUM_Q-1:0] held_open;
  logic             out_valid;
  logic             out_pending;
  logic             out_mark;

  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      held_open[i] = u_dut.u_entry.valid_r[i] && (u_dut.ready_vec[i] || u_dut.issued_vec[i]);
      held_mark[i] = held_open[i] && (u_dut.u_entry.xaddr_r[i][PA_W-1:PAGE_OFS_W] == mark_r);
    end
  end

  assign out_valid   = u_dut.u_issue.out_valid_r;
  assign out_pending = u_dut.u_issue.out_pending_r;
  assign out_mark    = u_dut.u_issue.out_addr_r[PA_W-1:PAGE_OFS_W] == mark_r;

  // Witness state
  logic inv_r;
  logic walk_stale_r;
  logic lookup_late_r;
  logic relook_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_r         <= 1'b0;
      walk_stale_r  <= 1'b0;
      lookup_late_r <= 1'b0;
      relook_r      <= 1'b0;
    end else begin
      inv_r <= i_inv_valid;
      if (walk_mark && i_walk_done_valid && (u_dut.u_entry.walk_done_take != '0) && (inv_r || i_inv_valid)) walk_stale_r <= 1'b1;
      if (lookup_mark && i_lookup_hit && i_lookup_perm_ok && (u_dut.result_vec != '0) && inv_r) lookup_late_r <= 1'b1;
      if (stale_r && o_lookup_valid) relook_r <= 1'b1;
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_MMU_PROOF_INV_REQ
      // Nothing is first presented downstream on a translation that a later command made stale
      if (present_new && present_mark) assert (!stale_r);

      // Invariants that make the induction close
      assert ((u_dut.u_issue.o_sel & (u_dut.u_issue.o_sel - 1'b1)) == '0);
      assert ((u_dut.result_pipe_r & (u_dut.result_pipe_r - 1'b1)) == '0);
      if (u_dut.aready_r) assert (!(&u_dut.entry_valid));
      for (int i = 0; i < NUM_Q; i++) begin
        for (int j = 0; j < NUM_Q; j++) begin
          for (int k = 0; k < NUM_Q; k++) begin
            if (u_dut.entry_valid[i] && u_dut.entry_valid[j] && u_dut.entry_valid[k]
                && u_dut.older[i][j] && u_dut.older[j][k]) assert (u_dut.older[i][k]);
          end
        end
      end
      assert ((u_dut.lookup_sel_r & (u_dut.lookup_sel_r - 1'b1)) == '0);
      assert (u_dut.lookup_valid_r == (u_dut.lookup_sel_r != '0));
      assert ((u_dut.result_pipe_r & ~u_dut.lookup_wait_vec) == '0);
      assert ((u_dut.lookup_sel_r & ~u_dut.lookup_wait_vec) == '0);
      assert ((u_dut.result_pipe_r & u_dut.result_sel_r) == '0);
      assert ((u_dut.lookup_sel_r & (u_dut.result_pipe_r | u_dut.result_sel_r)) == '0);
      for (int i = 0; i < NUM_Q; i++) begin
        if (held_mark[i]) assert (u_dut.u_entry.translated_r[i]);
      end
      if (!lookup_seen_r && !walk_seen_r) begin
        assert (held_mark == '0);
        if (out_valid) assert (!out_mark);
      end
      if (stale_r) begin
        assert (lookup_seen_r || walk_seen_r);
        assert (held_mark == '0);
        if (out_valid && out_mark) assert (!out_pending && shown_r);
      end
      if (IS_WRITE && out_valid && !out_pending) assert (i_wdec_ready);
      for (int i = 0; i < NUM_Q; i++) begin
        if (out_pending && u_dut.u_issue.out_sel_r[i]) begin
          assert (u_dut.u_issue.out_addr_r[PA_W-1:PAGE_OFS_W] == u_dut.u_entry.xaddr_r[i][PA_W-1:PAGE_OFS_W]);
          assert (u_dut.u_issue.out_translated_r == u_dut.u_entry.translated_r[i]);
        end
      end

      // Witnesses: a stale walk result taken by its waiting entry and issued, a lookup answered in
      // the cycle after a command and issued, and a stale translation looked up again
      cover (walk_stale_r && present_new && present_mark);
      cover (lookup_late_r && present_new && present_mark);
      cover (relook_r && stale_r && present_new && !present_mark);
`endif
    end
  end

endmodule

// Translation queue proof harness

module clb_mmu_proof_req
  import clb_mmu_pkg::*;
#(
`ifdef CLB_MMU_PROOF_REQ_AW
  parameter bit IS_WRITE = 1'b1,
`else
  parameter bit IS_WRITE = 1'b0,
`endif
  parameter int ID_W = 1,
  parameter int NUM_Q = 4,
  parameter int NUM_IDT = 2,
  parameter int NUM_CTX = 2,
  localparam int MARK_W = 3,
  localparam int NUM_MARK = 1 << MARK_W,
  localparam int NUM_IDS = 1 << ID_W,
  localparam int CNT_W = 8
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
  input logic                              i_ar_after_aw_free,
  input logic [NUM_STREAMS-1:0]            i_stream_valid,
  input logic [NUM_STREAMS-1:0][CTX_W-1:0] i_stream_ctx,
  input ctx_cfg_t [NUM_CTX-1:0]            i_ctx_cfg,
  input logic                              i_gen,
  input logic                              i_inv_valid,
  input logic [AW_CNT_W-1:0]               i_aw_acc_cnt_free,
  input logic [AW_CNT_W-1:0]               i_aw_out_cnt_free,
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
  input logic                              i_wdec_ready_free
);

  localparam logic [2:0] ST_RELOOK = 3'd0;
  localparam logic [2:0] ST_LOOKUP = 3'd1;
  localparam logic [2:0] ST_MISS = 3'd2;
  localparam logic [2:0] ST_WALK_REQ = 3'd3;
  localparam logic [2:0] ST_WALK = 3'd4;
  localparam logic [2:0] ST_READY = 3'd5;
  localparam logic [2:0] ST_FAULT = 3'd6;
  localparam logic [2:0] ST_ISSUED = 3'd7;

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

  // Tie the ports that the top ties for this instance
  logic                 ar_after_aw;
  logic [AW_CNT_W-1:0]  aw_acc_cnt;
  logic [AW_CNT_W-1:0]  aw_out_cnt;
  logic                 wdec_ready;

  assign ar_after_aw = IS_WRITE ? 1'b0 : i_ar_after_aw_free;
  assign aw_acc_cnt  = IS_WRITE ? '0 : i_aw_acc_cnt_free;
  assign aw_out_cnt  = IS_WRITE ? '0 : i_aw_out_cnt_free;
  assign wdec_ready  = IS_WRITE ? i_wdec_ready_free : 1'b0;

  clb_mmu_req #(
    .ID_W(ID_W),
    .NUM_Q(NUM_Q),
    .NUM_IDT(NUM_IDT),
    .NUM_CTX(NUM_CTX),
    .IS_WRITE(IS_WRITE)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_avalid(i_avalid),
    .o_aready(o_aready),
    .i_aid(i_aid),
    .i_aaddr(i_aaddr),
    .i_alen(i_alen),
    .i_asize(i_asize),
    .i_aburst(i_aburst),
    .i_aprot(i_aprot),
    .i_auser(i_auser),
    .o_m_avalid(o_m_avalid),
    .i_m_aready(i_m_aready),
    .o_m_aid(o_m_aid),
    .o_m_aaddr(o_m_aaddr),
    .o_m_alen(o_m_alen),
    .o_m_asize(o_m_asize),
    .o_m_aburst(o_m_aburst),
    .o_m_aprot(o_m_aprot),
    .o_m_auser(o_m_auser),
    .i_enable(i_enable),
    .i_ar_after_aw(ar_after_aw),
    .i_stream_valid(i_stream_valid),
    .i_stream_ctx(i_stream_ctx),
    .i_ctx_cfg(i_ctx_cfg),
    .i_gen(i_gen),
    .o_gen_busy(o_gen_busy),
    .i_inv_valid(i_inv_valid),
    .o_aw_acc_cnt(o_aw_acc_cnt),
    .o_aw_out_cnt(o_aw_out_cnt),
    .i_aw_acc_cnt(aw_acc_cnt),
    .i_aw_out_cnt(aw_out_cnt),
    .o_lookup_valid(o_lookup_valid),
    .o_lookup_ctx(o_lookup_ctx),
    .o_lookup_vpn(o_lookup_vpn),
    .o_lookup_prot(o_lookup_prot),
    .o_lookup_write(o_lookup_write),
    .i_lookup_hit(i_lookup_hit),
    .i_lookup_perm_ok(i_lookup_perm_ok),
    .i_lookup_first_use(i_lookup_first_use),
    .i_lookup_ppn(i_lookup_ppn),
    .o_walk_valid(o_walk_valid),
    .o_walk_req(o_walk_req),
    .i_walk_ready(i_walk_ready),
    .i_walk_slot(i_walk_slot),
    .i_walk_done_valid(i_walk_done_valid),
    .i_walk_done_slot(i_walk_done_slot),
    .i_walk_done(i_walk_done),
    .o_fault_valid(o_fault_valid),
    .o_fault(o_fault),
    .o_err_valid(o_err_valid),
    .i_err_ready(i_err_ready),
    .o_err_id(o_err_id),
    .o_err_len(o_err_len),
    .i_done_valid(i_done_valid),
    .i_done_id(i_done_id),
    .o_wdec_valid(o_wdec_valid),
    .o_wdec_drop(o_wdec_drop),
    .i_wdec_ready(wdec_ready)
  );

  // Reset in the first cycle, and at any time after
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Port events. Each burst carries a mark in AxLEN[2:0], AxADDR[2:0] and AxADDR[14:12], which the
  // queue only passes along, so that the leaving port, the fault report and the walk request name it.
  logic                 accept;
  logic                 issue_out;
  logic                 err_out;
  logic                 report;
  logic [MARK_W-1:0]    mark_in;
  logic [MARK_W-1:0]    mark_issue;
  logic [MARK_W-1:0]    mark_err;
  logic [MARK_W-1:0]    mark_report;
  logic                 walk_out;
  logic [MARK_W-1:0]    mark_walk;
  logic [STREAM_W-1:0]  in_stream;
  logic [CTX_W-1:0]     in_ctx;
  logic                 in_high;
  logic                 in_fault;

  assign accept      = i_avalid && o_aready;
  assign issue_out   = o_m_avalid && i_m_aready;
  assign err_out     = o_err_valid && i_err_ready;
  assign report      = o_fault_valid;
  assign mark_in     = i_alen[MARK_W-1:0];
  assign mark_issue  = o_m_alen[MARK_W-1:0];
  assign mark_err    = o_err_len[MARK_W-1:0];
  assign mark_report = o_fault.va[MARK_W-1:0];
  assign walk_out    = o_walk_valid && i_walk_ready && !o_walk_req.hint;
  assign mark_walk   = o_walk_req.vpn[MARK_W-1:0];

  // Classify the new burst from the configuration ports
  assign in_stream = i_auser[5:3];
  assign in_ctx    = i_stream_ctx[in_stream];
  assign in_high   = i_aaddr[47:40] != '0;

  always_comb begin
    logic translate;
    translate = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (32'(in_ctx) == c) translate = i_ctx_cfg[c].s1_en || i_ctx_cfg[c].s2_en;
    end
    if (!i_enable) in_fault = in_high;
    else if (!i_stream_valid[in_stream]) in_fault = 1'b1;
    else in_fault = !translate && in_high;
  end

  // Shadow of every accepted burst that has not left, and of the bursts outstanding downstream
  logic [NUM_MARK-1:0]                 live_r;
  logic [NUM_MARK-1:0][ID_W-1:0]       id_r;
  logic [NUM_MARK-1:0]                 gen_r;
  logic [NUM_MARK-1:0][NUM_MARK-1:0]   older_r;
  logic [NUM_MARK-1:0]                 reported_r;
  logic [NUM_MARK-1:0]                 cfg_fault_r;
  logic [NUM_MARK-1:0]                 walking_r;
  logic [NUM_MARK-1:0][WALK_ID_W-1:0]  walk_slot_r;
  logic [NUM_MARK-1:0]                 walk_fault_r;
  logic [NUM_IDS-1:0][1:0][CNT_W-1:0]  out_r;
  logic [NUM_IDS-1:0]                  err_sent_r;
  logic                                gen_last_r;
  logic [1:0]                          gen_busy_last_r;
  logic                                wdec_ready_last_r;
  logic                                wdec_push_last_r;
  logic                                up_wait_r;
  logic [ID_W-1:0]                     up_id_r;
  logic [VA_W-1:0]                     up_addr_r;
  logic [LEN_W-1:0]                    up_len_r;
  logic [SIZE_W-1:0]                   up_size_r;
  logic [BURST_W-1:0]                  up_burst_r;
  logic [PROT_W-1:0]                   up_prot_r;
  logic [USER_W-1:0]                   up_user_r;

  logic [NUM_IDS-1:0][1:0]             done_dec;

  // Count a done against the older generation first
  always_comb begin
    for (int x = 0; x < NUM_IDS; x++) begin
      done_dec[x] = '0;
      if (i_done_valid && (32'(i_done_id) == x)) begin
        if (out_r[x][!i_gen] != '0) done_dec[x][!i_gen] = 1'b1;
        else done_dec[x][i_gen] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      older_r     <= '0;
      reported_r  <= '0;
      cfg_fault_r <= '0;
      walking_r   <= '0;
      walk_fault_r <= '0;
      out_r       <= '0;
      err_sent_r  <= '0;
    end else begin
      for (int t = 0; t < NUM_MARK; t++) begin
        if ((issue_out && (mark_issue == MARK_W'(t))) || (err_out && (mark_err == MARK_W'(t)))) begin
          live_r[t]     <= 1'b0;
          older_r[t]    <= '0;
          reported_r[t] <= 1'b0;
          walk_fault_r[t] <= 1'b0;
          for (int u = 0; u < NUM_MARK; u++) older_r[u][t] <= 1'b0;
        end
        if (report && (mark_report == MARK_W'(t))) reported_r[t] <= 1'b1;
      end
      // Follow demand walks by the slot the walker gave them, and note a faulting result
      for (int t = 0; t < NUM_MARK; t++) begin
        if (i_walk_done_valid && walking_r[t] && (walk_slot_r[t] == i_walk_done_slot)) begin
          walking_r[t] <= 1'b0;
          if (i_walk_done.fault != FAULT_NONE) walk_fault_r[t] <= 1'b1;
        end
      end
      if (walk_out) begin
        walking_r[mark_walk]   <= 1'b1;
        walk_slot_r[mark_walk] <= i_walk_slot;
      end
      if (accept) begin
        live_r[mark_in]      <= 1'b1;
        id_r[mark_in]        <= i_aid;
        gen_r[mark_in]       <= i_gen;
        older_r[mark_in]     <= live_r & ~(issue_out ? (NUM_MARK'(1) << mark_issue) : '0)
                                       & ~(err_out ? (NUM_MARK'(1) << mark_err) : '0);
        reported_r[mark_in]  <= 1'b0;
        cfg_fault_r[mark_in] <= in_fault;
        walking_r[mark_in]    <= 1'b0;
        walk_fault_r[mark_in] <= 1'b0;
      end
      for (int x = 0; x < NUM_IDS; x++) begin
        for (int g = 0; g < 2; g++) begin
          out_r[x][g] <= out_r[x][g]
                       + CNT_W'(issue_out && (32'(id_r[mark_issue]) == x) && (32'(gen_r[mark_issue]) == g))
                       + CNT_W'(err_out && (32'(id_r[mark_err]) == x) && (32'(gen_r[mark_err]) == g))
                       - CNT_W'(done_dec[x][g]);
        end
        if (err_out && (32'(id_r[mark_err]) == x)) err_sent_r[x] <= 1'b1;
        else if (i_done_valid && (32'(i_done_id) == x)) err_sent_r[x] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    gen_last_r        <= i_gen;
    gen_busy_last_r   <= o_gen_busy;
    wdec_ready_last_r <= wdec_ready;
    wdec_push_last_r  <= o_wdec_valid;
    up_wait_r         <= i_rst_n && i_avalid && !o_aready;
    up_id_r           <= i_aid;
    up_addr_r         <= i_aaddr;
    up_len_r          <= i_alen;
    up_size_r         <= i_asize;
    up_burst_r        <= i_aburst;
    up_prot_r         <= i_aprot;
    up_user_r         <= i_auser;
  end

  // Neighbours. The upstream master holds a burst until it is taken and marks it with a free mark.
  // The response unit sends a done only for a burst that has left on one of the two ports. The
  // registers flip the generation only once the queue reports the other one idle. The W decision
  // FIFO loses room only to this queue's pushes.
  always_comb begin
    if (i_rst_n && started_r) begin
      if (up_wait_r) begin
        assume (i_avalid && (i_aid == up_id_r) && (i_aaddr == up_addr_r) && (i_alen == up_len_r)
                && (i_asize == up_size_r) && (i_aburst == up_burst_r) && (i_aprot == up_prot_r)
                && (i_auser == up_user_r));
      end
      if (i_avalid) begin
        assume (!live_r[mark_in] && (i_aaddr[MARK_W-1:0] == mark_in));
        assume (i_aaddr[PAGE_OFS_W+:MARK_W] == mark_in);
      end
      if (i_done_valid) assume ((out_r[i_done_id][0] != '0) || (out_r[i_done_id][1] != '0));
      if (i_gen != gen_last_r) assume (!gen_busy_last_r[!gen_last_r]);
      if (IS_WRITE && wdec_ready_last_r && !wdec_push_last_r) assume (wdec_ready);
    end
  end

  // Where each live burst sits in the unit
  logic [NUM_Q-1:0]               q_valid;
  logic [NUM_Q-1:0][MARK_W-1:0]   q_mark;
  logic [NUM_Q-1:0][2:0]          q_state;
  logic                           out_valid;
  logic                           out_pending;
  logic [MARK_W-1:0]              out_mark;
  logic                           err_valid;
  logic [MARK_W-1:0]              err_mark;
  logic [NUM_MARK-1:0]            in_queue;
  logic [NUM_MARK-1:0]            in_out;
  logic [NUM_MARK-1:0]            in_err;
  logic [NUM_IDS-1:0][1:0][CNT_W+1:0] counted;
  logic [NUM_IDS-1:0]             id_in_table;

  always_comb begin
    q_valid     = u_dut.entry_valid;
    out_valid   = u_dut.u_issue.out_valid_r;
    out_pending = u_dut.u_issue.out_pending_r;
    out_mark    = u_dut.u_issue.out_len_r[MARK_W-1:0];
    err_valid   = u_dut.u_fault.err_valid_r;
    err_mark    = u_dut.u_fault.err_len_r[MARK_W-1:0];
    in_queue    = '0;
    in_out      = '0;
    in_err      = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      q_mark[q]  = u_dut.entry_len[q][MARK_W-1:0];
      q_state[q] = u_dut.u_entry.state_r[q];
      if (q_valid[q]) in_queue[q_mark[q]] = 1'b1;
    end
    if (out_valid && !out_pending) in_out[out_mark] = 1'b1;
    if (err_valid) in_err[err_mark] = 1'b1;
    for (int x = 0; x < NUM_IDS; x++) begin
      for (int g = 0; g < 2; g++) begin
        counted[x][g] = (CNT_W + 2)'(out_r[x][g])
                      + (CNT_W + 2)'(out_valid && (32'(u_dut.u_issue.out_id_r) == x) && (32'(u_dut.u_issue.out_gen_r) == g))
                      + (CNT_W + 2)'(err_valid && (32'(id_r[err_mark]) == x) && (32'(gen_r[err_mark]) == g));
      end
      id_in_table[x] = 1'b0;
      for (int k = 0; k < NUM_IDT; k++) begin
        if (u_dut.u_idt.valid_r[k] && (32'(u_dut.u_idt.id_r[k]) == x)) id_in_table[x] = 1'b1;
      end
    end
  end

  // Older live bursts of the same ID, or of any ID for writes
  function automatic logic has_elder(input logic [MARK_W-1:0] mark);
    logic found;
    found = 1'b0;
    for (int u = 0; u < NUM_MARK; u++) begin
      if (live_r[u] && older_r[mark][u] && (IS_WRITE || (id_r[u] == id_r[mark]))) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic onehot0(input logic [NUM_Q-1:0] vec);
    return (vec & (vec - 1'b1)) == '0;
  endfunction

  // One-hot check of a grant against its requests
  function automatic logic grant_ok(input logic [NUM_Q-1:0] req, input logic [NUM_Q-1:0] grant);
    return ((grant & ~req) == '0) && ((req == '0) == (grant == '0)) && ((grant & (grant - 1'b1)) == '0);
  endfunction

  always_comb begin
    if (i_rst_n && started_r) begin
`ifdef CLB_MMU_PROOF_REQ_ONCE
      // A leaving burst was accepted and has not left, once on one port, with its own ID
      if (issue_out) assert (live_r[mark_issue] && (o_m_aid == id_r[mark_issue]));
      if (err_out) assert (live_r[mark_err] && (o_err_id == id_r[mark_err]));
      if (issue_out && err_out) assert (mark_issue != mark_err);
`endif
`ifdef CLB_MMU_PROOF_REQ_ORDER
      // No older burst of the ID, or no older write, is still in the unit when one leaves, and a
      // fault leaves with no burst of its ID outstanding downstream
      if (issue_out) assert (!has_elder(mark_issue));
      if (err_out) begin
        assert (!has_elder(mark_err));
        assert ((out_r[id_r[mark_err]][0] == '0) && (out_r[id_r[mark_err]][1] == '0));
      end
`endif
`ifdef CLB_MMU_PROOF_REQ_FAULT
      // A fault is reported once, leaves only after its report and never goes downstream
      if (report) assert (live_r[mark_report] && !reported_r[mark_report] && (o_fault.id == 8'(id_r[mark_report])));
      if (issue_out) assert (!reported_r[mark_issue] && !cfg_fault_r[mark_issue] && !walk_fault_r[mark_issue]);
      if (err_out) assert (reported_r[mark_err]);
      // Each write takes exactly one W decision, forward with its AW and drop with its fault
      if (IS_WRITE) begin
        assert ((o_wdec_valid && wdec_ready) == (issue_out || err_out));
        if (o_wdec_valid && wdec_ready) assert (o_wdec_drop == err_out);
        assert (!(issue_out && err_out));
      end else begin
        assert (!o_wdec_valid);
      end
`endif
`ifdef CLB_MMU_PROOF_REQ_INV
      // Age matrix and same-ID bits
      for (int i = 0; i < NUM_Q; i++) begin
        assert (!u_dut.u_age.older_r[i][i]);
        for (int j = 0; j < NUM_Q; j++) begin
          if (q_valid[i] && q_valid[j] && (i != j)) begin
            assert (u_dut.u_age.older_r[i][j] != u_dut.u_age.older_r[j][i]);
            assert (u_dut.u_age.older_r[i][j] == older_r[q_mark[i]][q_mark[j]]);
            assert (u_dut.u_age.dep_r[i][j] == (u_dut.u_age.older_r[i][j] && (u_dut.entry_id[i] == u_dut.entry_id[j])));
          end
          if (!q_valid[i] || !q_valid[j]) assert (!u_dut.u_age.older_r[i][j] && !u_dut.u_age.dep_r[i][j]);
          for (int k = 0; k < NUM_Q; k++) begin
            if (u_dut.u_age.older_r[i][j] && u_dut.u_age.older_r[j][k]) assert (u_dut.u_age.older_r[i][k]);
          end
        end
      end
      // ID table counts, one entry per ID with bursts counted, and its fault flag
      for (int k = 0; k < NUM_IDT; k++) begin
        if (u_dut.u_idt.valid_r[k]) begin
          for (int g = 0; g < 2; g++) begin
            assert ((CNT_W + 2)'(u_dut.u_idt.cnt_r[k][g]) == counted[u_dut.u_idt.id_r[k]][g]);
          end
          if (u_dut.u_idt.err_r[k]) assert (({1'b0, u_dut.u_idt.cnt_r[k][0]} + {1'b0, u_dut.u_idt.cnt_r[k][1]}) == (CNT_W + 1)'(1));
          assert (u_dut.u_idt.err_r[k] == (err_sent_r[u_dut.u_idt.id_r[k]]
                                           || (err_valid && (id_r[err_mark] == u_dut.u_idt.id_r[k]))));
        end else begin
          assert (u_dut.u_idt.cnt_r[k] == '0);
        end
      end
      // Bursts of the other generation were all accepted before those of the current one, and an ID
      // has no burst of the current generation outstanding ahead of a live one of the other
      for (int t = 0; t < NUM_MARK; t++) begin
        if (live_r[t] && (gen_r[t] != i_gen)) begin
          assert (out_r[id_r[t]][i_gen] == '0);
          for (int u = 0; u < NUM_MARK; u++) begin
            if (live_r[u] && (gen_r[u] == i_gen)) assert (older_r[u][t]);
          end
        end
      end
      for (int x = 0; x < NUM_IDS; x++) begin
        if ((counted[x][0] != '0) || (counted[x][1] != '0)) assert (id_in_table[x]);
        if (err_sent_r[x]) assert (({1'b0, out_r[x][0]} + {1'b0, out_r[x][1]}) == (CNT_W + 1)'(1));
        if (err_sent_r[x]) assert (!(out_valid && (32'(u_dut.u_issue.out_id_r) == x)) && !(err_valid && (32'(id_r[err_mark]) == x)));
      end
      // One-hot picks: issue, fault hand-off, fault report, re-lookup and walk
      assert (grant_ok(u_dut.u_issue.issue_cand, u_dut.issue_sel));
      assert (grant_ok(u_dut.u_fault.err_cand, u_dut.err_sel));
      assert (grant_ok(u_dut.u_fault.report_cand, u_dut.report_sel));
      assert (grant_ok(u_dut.relook_vec, u_dut.relook_sel));
      assert (grant_ok(u_dut.miss_vec, u_dut.u_walk.oldest_miss));
`endif
`ifndef CLB_MMU_PROOF_REQ_BARE
      // Each live burst sits in exactly one place: an entry, the issue register or the hand-off
      for (int t = 0; t < NUM_MARK; t++) begin
        assert (live_r[t] == (in_queue[t] || in_out[t] || in_err[t]));
        assert (32'(in_queue[t]) + 32'(in_out[t]) + 32'(in_err[t]) <= 1);
        if (!live_r[t]) assert ((older_r[t] == '0) && !reported_r[t] && !walking_r[t] && !walk_fault_r[t]);
        if (walking_r[t]) assert (in_queue[t]);
        assert (!older_r[t][t]);
        for (int u = 0; u < NUM_MARK; u++) begin
          if (live_r[t] && live_r[u] && (t != u)) assert (older_r[t][u] != older_r[u][t]);
          if (!live_r[u]) assert (!older_r[t][u]);
        end
      end
      for (int i = 0; i < NUM_Q; i++) begin
        if (q_valid[i]) begin
          assert (u_dut.entry_id[i] == id_r[q_mark[i]]);
          assert (u_dut.entry_gen[i] == gen_r[q_mark[i]]);
          assert (u_dut.entry_offset[i][MARK_W-1:0] == q_mark[i]);
          assert (u_dut.u_entry.reported_r[i] == (reported_r[q_mark[i]] || (report && (mark_report == q_mark[i]))));
          if (u_dut.u_entry.reported_r[i] || cfg_fault_r[q_mark[i]] || walk_fault_r[q_mark[i]]) assert (q_state[i] == ST_FAULT);
          assert (u_dut.entry_vpn[i][MARK_W-1:0] == q_mark[i]);
          assert (walking_r[q_mark[i]] == (q_state[i] == ST_WALK));
          if (q_state[i] == ST_WALK) assert (walk_slot_r[q_mark[i]] == u_dut.u_entry.slot_r[i]);
          for (int j = 0; j < NUM_Q; j++) begin
            if (q_valid[j] && (i != j)) assert (q_mark[i] != q_mark[j]);
          end
        end
      end
      // The issue register holds the oldest live burst of its ID, or the oldest write
      if (out_valid) begin
        assert (live_r[out_mark] && (u_dut.u_issue.out_id_r == id_r[out_mark]) && (u_dut.u_issue.out_gen_r == gen_r[out_mark]));
        assert (!has_elder(out_mark) && !reported_r[out_mark] && !cfg_fault_r[out_mark] && !walk_fault_r[out_mark]);
        assert (u_dut.u_issue.out_addr_r[MARK_W-1:0] == out_mark);
        for (int q = 0; q < NUM_Q; q++) begin
          if (out_pending && u_dut.u_issue.out_sel_r[q]) assert (q_valid[q] && (q_mark[q] == out_mark));
        end
      end
      if (err_valid) begin
        assert (live_r[err_mark] && (u_dut.u_fault.err_id_r == id_r[err_mark]));
        assert (!has_elder(err_mark) && reported_r[err_mark]);
      end
      // Lookup and walk registers point at entries waiting for them, and a demand walk names its mark
      if (u_dut.u_walk.req_valid_r) assert (u_dut.u_walk.req_vpn_r[MARK_W-1:0] == q_mark[u_dut.u_walk.req_idx_r]);
      assert (onehot0(u_dut.lookup_sel_r) && onehot0(u_dut.result_pipe_r) && onehot0(u_dut.result_sel_r));
      assert ((u_dut.lookup_sel_r & u_dut.result_pipe_r) == '0);
      assert ((u_dut.lookup_sel_r & u_dut.result_sel_r) == '0);
      assert ((u_dut.result_pipe_r & u_dut.result_sel_r) == '0);
      assert ((u_dut.lookup_sel_r | u_dut.result_pipe_r | u_dut.result_sel_r) == u_dut.lookup_wait_vec);
      assert (u_dut.lookup_valid_r == (u_dut.lookup_sel_r != '0));
      for (int q = 0; q < NUM_Q; q++) begin
        assert ((q_valid[q] && (q_state[q] == ST_WALK_REQ))
                == (u_dut.u_walk.req_valid_r && (32'(u_dut.u_walk.req_idx_r) == q)));
      end
      if (report) assert (live_r[mark_report] && in_queue[mark_report] && (o_fault.id == 8'(id_r[mark_report])));
      // The other generation never becomes busy again while the generation holds
      if ((i_gen == gen_last_r) && !gen_busy_last_r[!i_gen]) assert (!o_gen_busy[!i_gen]);
      if (IS_WRITE) begin
        assert (!(out_valid && err_valid));
        assert ((u_dut.aw_acc_cnt_r - u_dut.aw_out_cnt_r) == AW_CNT_W'($countones(live_r) - 32'(err_valid)));
      end
`endif
    end
  end

  // Witnesses
  logic [NUM_IDS-1:0] sent_r;
  logic [NUM_Q-1:0]   ready_same;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
    end else if (issue_out) begin
      sent_r[o_m_aid] <= 1'b1;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      ready_same[q] = u_dut.ready_vec[q] && (IS_WRITE || (u_dut.entry_id[q] == o_err_id));
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
`ifdef CLB_MMU_PROOF_REQ_ORDER
      // A ready burst held by an older one, a fault that holds a ready younger burst, and a fault
      // that waited for the done of a burst of its ID
      cover (IS_WRITE ? ((u_dut.ready_vec & ~u_dut.head_vec) != '0)
                      : ((u_dut.ready_vec & ~u_dut.id_head) != '0));
      cover (err_out && (ready_same != '0));
      cover (err_out && sent_r[o_err_id]);
`elsif CLB_MMU_PROOF_REQ_ONCE
      // Bursts leave with others live, and on both ports in one cycle for reads
      cover (issue_out && ($countones(live_r) >= 4));
      cover (err_out && ($countones(live_r) >= 3));
      if (!IS_WRITE) cover (issue_out && err_out);
`elsif CLB_MMU_PROOF_REQ_FAULT
      // A walk fault and a configuration fault leave, and a write's drop decision goes out
      cover (err_out && walk_fault_r[mark_err]);
      cover (err_out && cfg_fault_r[mark_err]);
      cover (IS_WRITE ? (o_wdec_valid && wdec_ready && o_wdec_drop) : report);
`else
      // The ID table full, with a fault entry, the queue full, two generations counted on one ID and,
      // for writes, a withdrawn AW
      cover (u_dut.u_idt.valid_r == '1);
      cover ((u_dut.u_idt.valid_r & u_dut.u_idt.err_r) != '0);
      cover (q_valid == '1);
      cover ((u_dut.u_idt.cnt_r[0][0] != '0) && (u_dut.u_idt.cnt_r[0][1] != '0));
      if (IS_WRITE) cover (u_dut.out_cancel);
`endif
    end
  end

endmodule

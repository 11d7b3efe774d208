// Read tracker proof harness

module clb_proof_rd_trk
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR),
  localparam int SEQ_W = RD_IDX_W + 1
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input logic                                  i_alloc_rd,
  input logic [RD_IDX_W-1:0]                   i_alloc_rd_idx,
  input line_desc_t                            i_alloc_desc,
  input logic                                  i_alloc_pend,
  input logic [AW_SEQ_W-1:0]                   i_alloc_exit_seq,
  input logic                                  i_alloc_wr,
  input logic [WR_IDX_W-1:0]                   i_alloc_wr_idx,
  input logic                                  i_hold_valid,
  input logic [WR_IDX_W-1:0]                   i_hold_idx,
  input logic [NUM_WR-1:0]                     i_done_vec,
  input logic [AW_SEQ_W-1:0]                   i_split_seq,
  input logic                                  i_stop_rd,
  input logic                                  i_chk_valid,
  input logic [RD_IDX_W-1:0]                   i_chk_idx,
  input logic                                  i_chk_pass,
  input logic                                  i_chk_snoop,
  input logic                                  i_req_ready,
  input logic                                  i_credit_avail,
  input logic [RSP_LANES-1:0]                  i_retry_valid,
  input logic [RSP_LANES-1:0][RD_IDX_W-1:0]    i_retry_idx,
  input logic                                  i_rxdat_valid,
  input rxdat_t                                i_rxdat,
  input logic [DATA_W-1:0]                     i_rxdat_data,
  input logic                                  i_rxdat_seen_valid,
  input logic [RD_IDX_W-1:0]                   i_rxdat_seen_idx,
  input logic                                  i_rline_ready,
  input logic                                  i_rfree_valid,
  input logic [RD_IDX_W-1:0]                   i_rfree_idx,
  input logic [ID_W-1:0]                       i_watch_id
);

  logic                      o_free_valid;
  logic [RD_IDX_W-1:0]       o_free_idx;
  logic                      o_pend_chk_valid;
  logic [RD_IDX_W-1:0]       o_pend_chk_idx;
  logic [LINE_ADDR_W-1:0]    o_pend_chk_line;
  logic [MASTER_W-1:0]       o_pend_chk_master;
  logic [TAG_W-1:0]          o_pend_chk_tag;
  logic                      o_pend_chk_nonsecure;
  logic                      o_pend_any;
  logic                      o_req_valid;
  txreq_t                    o_req;
  logic                      o_req_resend;
  logic                      o_rxdat_ready;
  logic                      o_rline_valid;
  logic [RD_IDX_W-1:0]       o_rline_idx;
  logic [LINE_W-1:0]         o_rline_data;
  logic                      o_rline_err;
  logic                      o_unaccepted;
  logic                      o_unexpected;
  logic [RSP_LANES-1:0]      o_retry_ok;
  logic [NUM_RD-1:0]         o_rd_expect;

  clb_rd_trk #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_dut (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .o_free_valid        (o_free_valid),
    .o_free_idx          (o_free_idx),
    .i_alloc_rd          (i_alloc_rd),
    .i_alloc_rd_idx      (i_alloc_rd_idx),
    .i_alloc_desc        (i_alloc_desc),
    .i_alloc_pend        (i_alloc_pend),
    .i_alloc_exit_seq    (i_alloc_exit_seq),
    .i_alloc_wr          (i_alloc_wr),
    .i_alloc_wr_idx      (i_alloc_wr_idx),
    .i_hold_valid        (i_hold_valid),
    .i_hold_idx          (i_hold_idx),
    .i_done_vec          (i_done_vec),
    .i_split_seq         (i_split_seq),
    .i_stop_rd           (i_stop_rd),
    .o_pend_chk_valid    (o_pend_chk_valid),
    .o_pend_chk_idx      (o_pend_chk_idx),
    .o_pend_chk_line     (o_pend_chk_line),
    .o_pend_chk_master   (o_pend_chk_master),
    .o_pend_chk_tag      (o_pend_chk_tag),
    .o_pend_chk_nonsecure(o_pend_chk_nonsecure),
    .o_pend_any          (o_pend_any),
    .i_chk_valid         (i_chk_valid),
    .i_chk_idx           (i_chk_idx),
    .i_chk_pass          (i_chk_pass),
    .i_chk_snoop         (i_chk_snoop),
    .o_req_valid         (o_req_valid),
    .i_req_ready         (i_req_ready),
    .o_req               (o_req),
    .o_req_resend        (o_req_resend),
    .i_credit_avail      (i_credit_avail),
    .i_retry_valid       (i_retry_valid),
    .i_retry_idx         (i_retry_idx),
    .o_retry_ok          (o_retry_ok),
    .i_rxdat_valid       (i_rxdat_valid),
    .o_rxdat_ready       (o_rxdat_ready),
    .i_rxdat             (i_rxdat),
    .i_rxdat_data        (i_rxdat_data),
    .o_rd_expect         (o_rd_expect),
    .i_rxdat_seen_valid  (i_rxdat_seen_valid),
    .i_rxdat_seen_idx    (i_rxdat_seen_idx),
    .o_rline_valid       (o_rline_valid),
    .i_rline_ready       (i_rline_ready),
    .o_rline_idx         (o_rline_idx),
    .o_rline_data        (o_rline_data),
    .o_rline_err         (o_rline_err),
    .i_rfree_valid       (i_rfree_valid),
    .i_rfree_idx         (i_rfree_idx),
    .o_unaccepted        (o_unaccepted),
    .o_unexpected        (o_unexpected)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Return pick of the order lists
  logic                pick;
  logic [RD_IDX_W-1:0] pick_idx;

  assign pick       = u_dut.u_order.o_ret_valid;
  assign pick_idx   = u_dut.u_order.o_ret_idx;

  // Lines as the neighbours see them
  logic [NUM_RD-1:0] live_r;
  logic [NUM_RD-1:0] need_chk_r;
  logic [NUM_RD-1:0] out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      need_chk_r <= '0;
      out_r      <= '0;
    end else begin
      if (i_chk_valid) need_chk_r[i_chk_idx] <= 1'b0;
      if (o_pend_chk_valid) need_chk_r[o_pend_chk_idx] <= 1'b1;
      if (pick) out_r[pick_idx] <= 1'b1;
      if (i_rfree_valid) begin
        live_r[i_rfree_idx] <= 1'b0;
        out_r[i_rfree_idx]  <= 1'b0;
      end
      if (i_alloc_rd) begin
        live_r[i_alloc_rd_idx]     <= 1'b1;
        need_chk_r[i_alloc_rd_idx] <= !i_alloc_pend;
      end
    end
  end

  // Fields of each line as allocated and checked
  logic [NUM_RD-1:0][LINE_ADDR_W-1:0] line_m;
  logic [NUM_RD-1:0][TAG_W-1:0]       tag_m;
  logic [NUM_RD-1:0][MASTER_W-1:0]    master_m;
  logic [NUM_RD-1:0]                  nonsecure_m;
  logic [NUM_RD-1:0]                  snoop_m;
  logic [RD_IDX_W-1:0]                req_idx;

  assign req_idx = o_req.txn_id[RD_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (i_alloc_rd) begin
      line_m[i_alloc_rd_idx]      <= i_alloc_desc.line;
      tag_m[i_alloc_rd_idx]       <= i_alloc_desc.tag;
      master_m[i_alloc_rd_idx]    <= i_alloc_desc.master;
      nonsecure_m[i_alloc_rd_idx] <= i_alloc_desc.prot[1];
    end
    if (i_chk_valid) snoop_m[i_chk_idx] <= i_chk_snoop;
  end

  // Watched ID, held for the whole run, and the allocation order of its lines
  logic [ID_W-1:0] watch_id_r;

  always_ff @(posedge i_clk) watch_id_r <= i_watch_id;

  always_comb begin
    if (started_r) assume (i_watch_id == watch_id_r);
  end

  logic [NUM_RD-1:0]            watched_r;
  logic [NUM_RD-1:0][SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0]             alloc_cnt_r;
  logic [SEQ_W-1:0]             ret_cnt_r;
  logic                         alloc_watched;
  logic                         ret_watched;

  assign alloc_watched = i_alloc_rd && (i_alloc_desc.id == i_watch_id);
  assign ret_watched   = pick && watched_r[pick_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watched_r   <= '0;
      alloc_cnt_r <= '0;
      ret_cnt_r   <= '0;
    end else begin
      if (i_rfree_valid) watched_r[i_rfree_idx] <= 1'b0;
      if (i_alloc_rd) watched_r[i_alloc_rd_idx] <= alloc_watched;
      if (alloc_watched) alloc_cnt_r <= alloc_cnt_r + 1'b1;
      if (ret_watched) ret_cnt_r <= ret_cnt_r + 1'b1;
    end
    if (alloc_watched) seq_r[i_alloc_rd_idx] <= alloc_cnt_r;
  end

  // Witness: a younger line of the ID completes before an elder
  logic overtaken_r;
  logic elder_waits;

  always_comb begin
    elder_waits = 1'b0;
    for (int t = 0; t < NUM_RD; t++) begin
      for (int u = 0; u < NUM_RD; u++) begin
        if (watched_r[t] && watched_r[u] && u_dut.complete_r[t] && !u_dut.complete_r[u] && !out_r[u]
            && ((seq_r[u] - ret_cnt_r) < (seq_r[t] - ret_cnt_r)))
          elder_waits = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) overtaken_r <= 1'b0;
    else if (elder_waits) overtaken_r <= 1'b1;
  end

  // Order list invariants of the watched ID
  logic [NUM_RD-1:0] queued;
  logic [SEQ_W-1:0]  queued_count;
  logic [SEQ_W-1:0]  list_len;

  assign queued   = watched_r & ~out_r;
  assign list_len = alloc_cnt_r - ret_cnt_r;

  always_comb begin
    queued_count = '0;
    for (int t = 0; t < NUM_RD; t++) queued_count = queued_count + SEQ_W'(queued[t]);
  end

  // Reads sent since allocation, and those of them that a flit has named since
  logic [NUM_RD-1:0] sent_m;
  logic [NUM_RD-1:0] answered_m;
  logic [NUM_RD-1:0] seen_m;

  assign seen_m = i_rxdat_seen_valid ? (NUM_RD'(1) << i_rxdat_seen_idx) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_m     <= '0;
      answered_m <= '0;
    end else begin
      answered_m <= answered_m | (seen_m & sent_m);
      if (o_req_valid && i_req_ready && !o_req_resend) sent_m[req_idx] <= 1'b1;
      if (i_alloc_rd) begin
        sent_m[i_alloc_rd_idx]     <= 1'b0;
        answered_m[i_alloc_rd_idx] <= 1'b0;
      end
      if (i_rfree_valid) begin
        sent_m[i_rfree_idx]     <= 1'b0;
        answered_m[i_rfree_idx] <= 1'b0;
      end
    end
  end

  // Requests taken in the last two cycles, which the home has not yet sampled
  logic                fired_r;
  logic [RD_IDX_W-1:0] fired_idx_r;
  logic                fired2_r;
  logic [RD_IDX_W-1:0] fired2_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fired_r  <= 1'b0;
      fired2_r <= 1'b0;
    end else begin
      fired_r  <= o_req_valid && i_req_ready;
      fired2_r <= fired_r;
    end
    fired_idx_r  <= req_idx;
    fired2_idx_r <= fired_idx_r;
  end

  // Neighbour behaviour
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Allocation takes the offered tracker
      if (i_alloc_rd) assume (o_free_valid && (i_alloc_rd_idx == o_free_idx));

      // Writes are left out, so there are no holds or pending reads
      assume (!i_alloc_wr && !i_hold_valid && !i_alloc_pend && (i_done_vec == '0));

      // One check result per line due for a check
      if (i_chk_valid) assume (need_chk_r[i_chk_idx]);

      // The receive path completes a passing line once, after it was sent
      assume ((u_dut.written_vec & (u_dut.written_vec - 1'b1)) == '0);
      assume ((u_dut.rx_done_vec & ~u_dut.waiting_data) == '0);
      assume ((u_dut.rx_done_vec & u_dut.retry_vec) == '0);
      assume ((u_dut.written_vec & ~(u_dut.rx_done_r & ~u_dut.complete_r)) == '0);

      // Only a line waiting for its data is retried, and only a retried line waits for a resend
      assume ((u_dut.retry_vec & ~u_dut.waiting_data) == '0);
      if (u_dut.resend_pending) assume (u_dut.busy_r[u_dut.resend_idx] && u_dut.retried_r[u_dut.resend_idx]);

      // A line is freed only after it was picked for return
      if (i_rfree_valid) assume (out_r[i_rfree_idx]);

      // A flit enters the RXDAT buffer only for a read tracker that expects data, and not while the
      // home has yet to sample its request
      if (i_rxdat_seen_valid) begin
        assume (32'(i_rxdat_seen_idx) < NUM_RD);
        assume (o_rd_expect[i_rxdat_seen_idx]);
        assume (!(fired_r && (fired_idx_r == i_rxdat_seen_idx)) && !(fired2_r && (fired2_idx_r == i_rxdat_seen_idx)));
      end
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_RD_ORDER
      // A line is picked once, and each ID's lines are picked in allocation order
      if (pick) assert (live_r[pick_idx] && !out_r[pick_idx]);
      if (ret_watched) assert (seq_r[pick_idx] == ret_cnt_r);

      // Tracker behaviour that the order list proof assumes at its ports
      assert (u_dut.u_order.i_busy == live_r);
      if (u_dut.u_order.i_alloc_valid) assert (!live_r[u_dut.u_order.i_alloc_idx]);
      assert ((u_dut.u_order.i_free_vec & (u_dut.u_order.i_free_vec - 1'b1)) == '0);
      assert ((u_dut.u_order.i_free_vec & ~out_r) == '0);

      // Invariants that make the order check inductive
      assert (live_r == u_dut.busy_r);
      assert (out_r == u_dut.picked_r);
      assert (out_r == u_dut.u_order.picked_r);
      assert ((watched_r & ~live_r) == '0);
      assert ((need_chk_r & ~(u_dut.busy_r & ~u_dut.chk_r)) == '0);
      assert ((u_dut.u_pend.pend_r | u_dut.u_pend.chk_due_r | u_dut.hold_r) == '0);
      assert (!u_dut.u_pend.pend_chk_valid_r);
      assert ((u_dut.pass_r & ~u_dut.chk_r) == '0);
      assert ((u_dut.sent_r & ~(u_dut.busy_r & u_dut.pass_r)) == '0);
      assert ((u_dut.retried_r & ~u_dut.sent_r) == '0);
      assert ((u_dut.rx_done_r & ~(u_dut.sent_r & ~u_dut.retried_r)) == '0);
      assert ((u_dut.complete_r & ~(u_dut.busy_r & u_dut.chk_r)) == '0);
      assert ((u_dut.complete_r & u_dut.pass_r & ~u_dut.rx_done_r) == '0);
      assert ((out_r & ~u_dut.complete_r) == '0);
      if (u_dut.lock_r) begin
        assert (live_r[u_dut.lock_idx_r]);
        assert (u_dut.pass_r[u_dut.lock_idx_r] && !u_dut.sent_r[u_dut.lock_idx_r]);
      end
      assert (queued_count == list_len);
      assert (32'(list_len) <= NUM_RD);
      for (int t = 0; t < NUM_RD; t++) begin
        if (live_r[t]) assert (watched_r[t] == (u_dut.u_order.id_r[t] == i_watch_id));
        if (queued[t]) begin
          assert ((seq_r[t] - ret_cnt_r) < list_len);
          assert (u_dut.u_order.head_r[t] == (seq_r[t] == ret_cnt_r));
          assert (u_dut.u_order.tail_r[t] == (seq_r[t] == alloc_cnt_r - 1'b1));
          if (!u_dut.u_order.tail_r[t]) begin
            assert (queued[u_dut.u_order.next_r[t]]);
            assert (seq_r[u_dut.u_order.next_r[t]] == seq_r[t] + 1'b1);
          end
        end
        if (live_r[t] && !out_r[t] && !u_dut.u_order.tail_r[t]) begin
          assert (live_r[u_dut.u_order.next_r[t]] && !out_r[u_dut.u_order.next_r[t]] && !u_dut.u_order.head_r[u_dut.u_order.next_r[t]]);
          assert (u_dut.u_order.id_r[u_dut.u_order.next_r[t]] == u_dut.u_order.id_r[t]);
        end
        for (int u = 0; u < NUM_RD; u++) begin
          if ((t != u) && live_r[t] && !out_r[t] && !u_dut.u_order.tail_r[t] && live_r[u] && !out_r[u] && !u_dut.u_order.tail_r[u])
            assert (u_dut.u_order.next_r[t] != u_dut.u_order.next_r[u]);
          if ((t != u) && queued[t] && queued[u]) assert (seq_r[t] != seq_r[u]);
          if ((t != u) && u_dut.u_order.tail_r[t] && u_dut.u_order.tail_r[u]) assert (u_dut.u_order.id_r[t] != u_dut.u_order.id_r[u]);
        end
      end
      cover (ret_watched && overtaken_r && (ret_cnt_r == SEQ_W'(1)));
`endif

`ifdef CLB_PROOF_RD_TAG
      // Every request carries the fields of its line as allocated, and the opcode of its check
      if (o_req_valid) begin
        assert (live_r[req_idx]);
        assert ((u_dut.chk_r[req_idx] && u_dut.pass_r[req_idx]) || (i_chk_valid && (i_chk_idx == req_idx) && i_chk_pass));
        assert (o_req.txn_id[TXN_ID_W-1:RD_IDX_W] == '0);
        assert (o_req.tag == tag_m[req_idx]);
        assert (o_req.line == line_m[req_idx]);
        assert (o_req.master == master_m[req_idx]);
        assert (o_req.non_secure == nonsecure_m[req_idx]);
        if (i_chk_valid && (i_chk_idx == req_idx)) assert (o_req.op == (i_chk_snoop ? OP_READ_ONCE : OP_READ_NO_SNOOP));
        else assert (o_req.op == (snoop_m[req_idx] ? OP_READ_ONCE : OP_READ_NO_SNOOP));
      end
      for (int t = 0; t < NUM_RD; t++) begin
        if (live_r[t]) begin
          assert (u_dut.tag_r[t] == tag_m[t]);
          assert (u_dut.line_r[t] == line_m[t]);
          assert (u_dut.master_r[t] == master_m[t]);
          assert (u_dut.non_secure_r[t] == nonsecure_m[t]);
          if (u_dut.chk_r[t]) assert (u_dut.snoop_r[t] == snoop_m[t]);
        end
      end
      cover (o_req_valid && i_req_ready && (o_req.tag != '0) && !o_req_resend);
`endif

`ifdef CLB_PROOF_RD_RETRY
      // No retry is taken for a read that a flit has named since its request, or beside one
      for (int l = 0; l < RSP_LANES; l++) begin
        if (o_retry_ok[l]) begin
          assert (!answered_m[i_retry_idx[l]]);
          assert (!seen_m[i_retry_idx[l]]);
        end
      end

      // Data is expected only for a read sent since its allocation
      assert ((o_rd_expect & ~sent_m) == '0);

      // Invariants that make the check inductive
      assert (sent_m == u_dut.sent_r);
      assert (answered_m == u_dut.answered_r);
      assert ((answered_m & ~sent_m) == '0);

      // Witnesses: a retry of a waiting first request refused after a flit, and beside one
      cover (i_retry_valid[0] && u_dut.waiting_data[i_retry_idx[0]] && !u_dut.resent_r[i_retry_idx[0]]
             && answered_m[i_retry_idx[0]] && !o_retry_ok[0]);
      cover (i_retry_valid[0] && u_dut.waiting_data[i_retry_idx[0]] && !u_dut.resent_r[i_retry_idx[0]]
             && !answered_m[i_retry_idx[0]] && seen_m[i_retry_idx[0]] && !o_retry_ok[0]);
`endif
    end
  end

endmodule

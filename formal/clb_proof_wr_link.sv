// Link proof harness, write side

module clb_proof_wr_link
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  parameter int ACK_GAP = 2,
  localparam int STRB_W = DATA_W / 8,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR),
  localparam int BEATS_PER_LINE = LINE_W / DATA_W
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_txreq_lcrd,
  input logic                   i_txdat_lcrd,
  input logic                   i_txrsp_lcrd,
  input logic [RSP_LANES-1:0]   i_rxrsp_valid,
  input rxrsp_t [RSP_LANES-1:0] i_rxrsp,
  input logic                   i_wr_req_valid,
  input txreq_t                 i_wr_req,
  input logic                   i_wr_req_resend,
  input logic [RSP_LANES-1:0]   i_wr_retry_ok,
  input logic                   i_wline_valid,
  input logic [WR_IDX_W-1:0]    i_wline_idx,
  input logic [DBID_W-1:0]      i_wline_dbid,
  input logic                   i_ack_valid,
  input txrsp_t                 i_ack
);

  logic                         o_txreq_valid;
  txreq_t                       o_txreq;
  logic                         o_txdat_valid;
  txdat_t                       o_txdat;
  logic [DATA_W-1:0]            o_txdat_data;
  logic [STRB_W-1:0]            o_txdat_be;
  logic                         o_txrsp_valid;
  txrsp_t                       o_txrsp;
  logic [RSP_LANES-1:0]         o_rxrsp_lcrd;
  logic                         o_rxdat_lcrd;
  logic                         o_rd_req_ready;
  logic                         o_rd_credit_avail;
  logic                         o_wr_req_ready;
  logic                         o_wr_credit_avail;
  logic [RSP_LANES-1:0]         o_wr_rsp_valid;
  rxrsp_t [RSP_LANES-1:0]       o_wr_rsp;
  logic [RSP_LANES-1:0]         o_rd_retry_valid;
  logic [RSP_LANES-1:0][RD_IDX_W-1:0] o_rd_retry_idx;
  logic                         o_rxdat_valid;
  rxdat_t                       o_rxdat;
  logic [DATA_W-1:0]            o_rxdat_data;
  logic                         o_rxdat_seen_valid;
  logic [RD_IDX_W-1:0]          o_rxdat_seen_idx;
  logic                         o_wline_ready;
  logic                         o_wline_delivered_valid;
  logic [WR_IDX_W-1:0]          o_wline_delivered_idx;
  logic                         o_ack_ready;
  logic                         o_link_err;

  clb_link #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .o_txreq_valid    (o_txreq_valid),
    .o_txreq          (o_txreq),
    .i_txreq_lcrd     (i_txreq_lcrd),
    .o_txdat_valid    (o_txdat_valid),
    .o_txdat          (o_txdat),
    .o_txdat_data     (o_txdat_data),
    .o_txdat_be       (o_txdat_be),
    .i_txdat_lcrd     (i_txdat_lcrd),
    .o_txrsp_valid    (o_txrsp_valid),
    .o_txrsp          (o_txrsp),
    .i_txrsp_lcrd     (i_txrsp_lcrd),
    .i_rxrsp_valid    (i_rxrsp_valid),
    .i_rxrsp          (i_rxrsp),
    .o_rxrsp_lcrd     (o_rxrsp_lcrd),
    .i_rxdat_valid    (1'b0),
    .i_rxdat          ('0),
    .i_rxdat_data     ('0),
    .o_rxdat_lcrd     (o_rxdat_lcrd),
    .i_rd_req_valid   (1'b0),
    .o_rd_req_ready   (o_rd_req_ready),
    .i_rd_req         ('0),
    .i_rd_req_resend  (1'b0),
    .o_rd_credit_avail(o_rd_credit_avail),
    .i_wr_req_valid   (i_wr_req_valid),
    .o_wr_req_ready   (o_wr_req_ready),
    .i_wr_req         (i_wr_req),
    .i_wr_req_resend  (i_wr_req_resend),
    .o_wr_credit_avail(o_wr_credit_avail),
    .o_wr_rsp_valid   (o_wr_rsp_valid),
    .o_wr_rsp         (o_wr_rsp),
    .o_rd_retry_valid (o_rd_retry_valid),
    .o_rd_retry_idx   (o_rd_retry_idx),
    .i_rd_retry_ok    ('0),
    .i_wr_retry_ok    (i_wr_retry_ok),
    .o_rxdat_valid    (o_rxdat_valid),
    .i_rxdat_ready    (1'b1),
    .o_rxdat          (o_rxdat),
    .o_rxdat_data     (o_rxdat_data),
    .i_rd_expect      ('0),
    .o_rxdat_seen_valid(o_rxdat_seen_valid),
    .o_rxdat_seen_idx (o_rxdat_seen_idx),
    .i_wline_valid    (i_wline_valid),
    .o_wline_ready    (o_wline_ready),
    .i_wline_idx      (i_wline_idx),
    .i_wline_dbid     (i_wline_dbid),
    .i_wline_data     ('0),
    .i_wline_strb     ('0),
    .o_wline_delivered_valid(o_wline_delivered_valid),
    .o_wline_delivered_idx  (o_wline_delivered_idx),
    .i_ack_valid      (i_ack_valid),
    .o_ack_ready      (o_ack_ready),
    .i_ack            (i_ack),
    .o_link_err       (o_link_err)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Credits the home sees the bridge hold
  logic [LCRD_W-1:0] txreq_credits_r;
  logic [LCRD_W-1:0] txdat_credits_r;
  logic [LCRD_W-1:0] txrsp_credits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txreq_credits_r <= '0;
      txdat_credits_r <= '0;
      txrsp_credits_r <= '0;
    end else begin
      txreq_credits_r <= txreq_credits_r + LCRD_W'(i_txreq_lcrd) - LCRD_W'(o_txreq_valid);
      txdat_credits_r <= txdat_credits_r + LCRD_W'(i_txdat_lcrd) - LCRD_W'(o_txdat_valid);
      txrsp_credits_r <= txrsp_credits_r + LCRD_W'(i_txrsp_lcrd) - LCRD_W'(o_txrsp_valid);
    end
  end

  // Neighbour behaviour: the home keeps the credit limit, the trackers hold an offer until a
  // resend takes the place of a new request, and a tracker takes only retries routed to it
  logic   wr_wait_r;
  logic   wline_wait_r;
  logic   ack_wait_r;
  txreq_t wr_req_r;
  logic   wr_resend_r;
  logic [WR_IDX_W-1:0] wline_idx_r;
  logic [DBID_W-1:0] wline_dbid_r;
  txrsp_t ack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_wait_r    <= 1'b0;
      wline_wait_r <= 1'b0;
      ack_wait_r   <= 1'b0;
    end else begin
      wr_wait_r    <= i_wr_req_valid && !o_wr_req_ready;
      wline_wait_r <= i_wline_valid && !o_wline_ready;
      ack_wait_r   <= i_ack_valid && !o_ack_ready;
    end
    wr_req_r     <= i_wr_req;
    wr_resend_r  <= i_wr_req_resend;
    wline_idx_r  <= i_wline_idx;
    wline_dbid_r <= i_wline_dbid;
    ack_r        <= i_ack;
  end

  always_comb begin
    if (!i_rst_n) begin
      assume (!i_txreq_lcrd && !i_txdat_lcrd && !i_txrsp_lcrd && (i_rxrsp_valid == '0));
      assume (!i_wr_req_valid && !i_wline_valid && !i_ack_valid);
    end
    if (i_txreq_lcrd) assume (txreq_credits_r - LCRD_W'(o_txreq_valid) != LCRD_W'(LCRD_MAX));
    if (i_txdat_lcrd) assume (txdat_credits_r - LCRD_W'(o_txdat_valid) != LCRD_W'(LCRD_MAX));
    if (i_txrsp_lcrd) assume (txrsp_credits_r - LCRD_W'(o_txrsp_valid) != LCRD_W'(LCRD_MAX));
    if (wr_wait_r) assume (i_wr_req_valid && (((i_wr_req == wr_req_r) && (i_wr_req_resend == wr_resend_r))
                                              || (i_wr_req_resend && !wr_resend_r)));
    for (int l = 0; l < RSP_LANES; l++) begin
      if (i_wr_retry_ok[l]) assume (o_wr_rsp_valid[l] && (o_wr_rsp[l].kind == RSP_RETRY));
    end
    if (wline_wait_r) assume (i_wline_valid && (i_wline_idx == wline_idx_r) && (i_wline_dbid == wline_dbid_r));
    if (ack_wait_r) assume (i_ack_valid && (i_ack == ack_r));
    if (i_wr_req_valid && i_wr_req_resend) assume (o_wr_credit_avail && !i_wr_req.allow_retry);
`ifdef CLB_PROOF_WR_ACKGAP
    // The home of the acknowledge-time check returns a TXRSP credit whenever the bridge holds none
    if (txrsp_credits_r == '0) assume (i_txrsp_lcrd);
`endif
  end

  // Shadow of what each channel owes
  logic                  req_take_r;
  txreq_t                req_taken_r;
  logic                  req_take2_r;
  txreq_t                req_taken2_r;
  logic                  ack_take_r;
  txrsp_t                ack_taken_r;
  logic [RSP_LANES-1:0]  rsp_in_r;
  rxrsp_t [RSP_LANES-1:0] rsp_taken_r;
  logic [DBID_W-1:0]     line_dbid_r;
  logic [DBID_W-1:0]     flit_dbid_r;
  logic [WR_IDX_W-1:0]   line_idx_r;
  logic [WR_IDX_W-1:0]   flit_idx_r;
  logic                  last_flit_r;
  logic [WR_IDX_W-1:0]   last_flit_idx_r;
  logic [3:0]            owed_r;
  logic [1:0]            flits_r;
  logic [3:0]            ack_stall_r;
  logic                  wline_take;

  assign wline_take = i_wline_valid && o_wline_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_take_r  <= 1'b0;
      req_take2_r <= 1'b0;
      ack_take_r  <= 1'b0;
      last_flit_r <= 1'b0;
      rsp_in_r    <= '0;
      owed_r      <= '0;
      flits_r     <= '0;
      ack_stall_r <= '0;
    end else begin
      req_take_r  <= i_wr_req_valid && o_wr_req_ready;
      req_take2_r <= req_take_r;
      ack_take_r  <= i_ack_valid && o_ack_ready;
      last_flit_r <= o_txdat_valid && o_txdat.last;
      rsp_in_r    <= i_rxrsp_valid;
      owed_r      <= owed_r + (wline_take ? 4'(BEATS_PER_LINE) : 4'd0) - 4'(o_txdat_valid);
      flits_r     <= flits_r + 2'(o_txdat_valid);
      ack_stall_r <= o_ack_ready ? '0 : ack_stall_r + 1'b1;
    end
    req_taken_r  <= i_wr_req;
    req_taken2_r <= req_taken_r;
    ack_taken_r  <= i_ack;
    rsp_taken_r  <= i_rxrsp;
    if (wline_take) line_dbid_r <= i_wline_dbid;
    flit_dbid_r <= line_dbid_r;
    if (wline_take) line_idx_r <= i_wline_idx;
    flit_idx_r      <= line_idx_r;
    last_flit_idx_r <= flit_idx_r;
  end

  // Write responses that reach the trackers: not for a request taken in the two cycles before,
  // which the home had not sampled when the response was sampled
  logic [RSP_LANES-1:0] rsp_for_wr;

  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      rsp_for_wr[l] = rsp_in_r[l] && rsp_taken_r[l].txn_id[TXN_ID_W-1]
                    && !(req_take_r && (rsp_taken_r[l].txn_id == req_taken_r.txn_id))
                    && !(req_take2_r && (rsp_taken_r[l].txn_id == req_taken2_r.txn_id))
                    && (32'(rsp_taken_r[l].txn_id[TXN_IDX_W-1:0]) < NUM_WR)
                    && ((rsp_taken_r[l].kind == RSP_WRITE_GRANT) || (rsp_taken_r[l].kind == RSP_COMP)
                        || ((rsp_taken_r[l].kind == RSP_RETRY) && (rsp_taken_r[l].cls == CLASS_WRITE)));
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_WR_LINK
      // Each write request, CompAck and response passes once, unchanged, one cycle later
      assert (o_txreq_valid == req_take_r);
      if (o_txreq_valid) assert (o_txreq == req_taken_r);
      assert (o_txrsp_valid == ack_take_r);
      if (o_txrsp_valid) assert (o_txrsp == ack_taken_r);
      assert (o_wr_rsp_valid == rsp_for_wr);
      for (int l = 0; l < RSP_LANES; l++) begin
        if (o_wr_rsp_valid[l]) assert (o_wr_rsp[l] == rsp_taken_r[l]);
      end

      // Each line taken for a grant leaves as one packet of its beats, in order, with its DBID
      if (o_txdat_valid) begin
        assert (owed_r != '0);
        assert (o_txdat.dbid == flit_dbid_r);
        assert (o_txdat.beat == BEAT_NUM_W'(flits_r));
        assert (o_txdat.last == (32'(flits_r) == BEATS_PER_LINE - 1));
      end

      // The flit registers and the line walk agree with the shadow
      assert (32'(owed_r) == (u_dut.line_valid_r ? BEATS_PER_LINE - 32'(u_dut.beat_r) : 0) + 32'(o_txdat_valid));
      assert (32'(u_dut.beat_r) == ((32'(flits_r) + 32'(o_txdat_valid)) % BEATS_PER_LINE));
      if (u_dut.line_valid_r) assert (u_dut.line_dbid_r == line_dbid_r);
      if (!u_dut.line_valid_r) assert (u_dut.beat_r == '0);
      if (o_txdat_valid) assert (o_txdat.dbid == flit_dbid_r);

      // A line is reported delivered, with its tracker, in the cycle after its last flit is on TXDAT
      assert (o_wline_delivered_valid == last_flit_r);
      if (o_wline_delivered_valid) assert (o_wline_delivered_idx == last_flit_idx_r);
      if (u_dut.line_valid_r) assert (u_dut.line_idx_r == line_idx_r);
      if (o_txdat_valid) assert (u_dut.txdat_idx_r == flit_idx_r);
`endif
`ifdef CLB_PROOF_WR_ACKGAP
      // The CompAck port is never closed for more than ACK_GAP cycles in a row
      assert (32'(ack_stall_r) <= ACK_GAP);
      if (32'(ack_stall_r) == ACK_GAP) assert (o_ack_ready);
      assert (32'(u_dut.u_txrsp_lcrd.count_r) + 32'(o_txrsp_valid) == 32'(txrsp_credits_r));
`endif
    end
  end

  // Witnesses
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_WR_LINK
      cover (o_txdat_valid && o_txdat.last && (owed_r > 4'(BEATS_PER_LINE)));
      cover (o_txreq_valid && o_txrsp_valid && (o_wr_rsp_valid == 2'b11));
      cover (o_wline_delivered_valid && o_txdat_valid && (o_txdat.beat == 0));
      cover (rsp_in_r[0] && rsp_taken_r[0].txn_id[TXN_ID_W-1] && (rsp_taken_r[0].kind == RSP_WRITE_GRANT)
             && req_take2_r && (rsp_taken_r[0].txn_id == req_taken2_r.txn_id) && !o_wr_rsp_valid[0]);
`endif
`ifdef CLB_PROOF_WR_ACKGAP
      cover (32'(ack_stall_r) == ACK_GAP);
`endif
    end
  end

endmodule

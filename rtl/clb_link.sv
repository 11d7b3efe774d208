// Coherent link port

module clb_link
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  localparam int STRB_W = DATA_W / 8,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // TXREQ
  output logic                 o_txreq_valid,
  output txreq_t               o_txreq,
  input  logic                 i_txreq_lcrd,

  // TXDAT
  output logic                 o_txdat_valid,
  output txdat_t               o_txdat,
  output logic [DATA_W-1:0]    o_txdat_data,
  output logic [STRB_W-1:0]    o_txdat_be,
  input  logic                 i_txdat_lcrd,

  // TXRSP
  output logic                 o_txrsp_valid,
  output txrsp_t               o_txrsp,
  input  logic                 i_txrsp_lcrd,

  // RXRSP
  input  logic [RSP_LANES-1:0] i_rxrsp_valid,
  input  rxrsp_t [RSP_LANES-1:0] i_rxrsp,
  output logic [RSP_LANES-1:0] o_rxrsp_lcrd,

  // RXDAT
  input  logic                 i_rxdat_valid,
  input  rxdat_t               i_rxdat,
  input  logic [DATA_W-1:0]    i_rxdat_data,
  output logic                 o_rxdat_lcrd,

  // Read requests
  input  logic                 i_rd_req_valid,
  output logic                 o_rd_req_ready,
  input  txreq_t               i_rd_req,
  input  logic                 i_rd_req_resend,
  output logic                 o_rd_credit_avail,

  // Write requests
  input  logic                 i_wr_req_valid,
  output logic                 o_wr_req_ready,
  input  txreq_t               i_wr_req,
  input  logic                 i_wr_req_resend,
  output logic                 o_wr_credit_avail,

  // Responses to the trackers
  output logic [RSP_LANES-1:0] o_wr_rsp_valid,
  output rxrsp_t [RSP_LANES-1:0] o_wr_rsp,
  output logic [RSP_LANES-1:0] o_rd_retry_valid,
  output logic [RSP_LANES-1:0][RD_IDX_W-1:0] o_rd_retry_idx,

  // Retries that the trackers took
  input  logic [RSP_LANES-1:0] i_rd_retry_ok,
  input  logic [RSP_LANES-1:0] i_wr_retry_ok,

  // Read data to the read tracker
  output logic                 o_rxdat_valid,
  input  logic                 i_rxdat_ready,
  output rxdat_t               o_rxdat,
  output logic [DATA_W-1:0]    o_rxdat_data,

  // Reads that may take a data flit now, and the read flit entering the RXDAT buffer
  input  logic [NUM_RD-1:0]    i_rd_expect,
  output logic                 o_rxdat_seen_valid,
  output logic [RD_IDX_W-1:0]  o_rxdat_seen_idx,

  // Write lines from the write buffer
  input  logic                 i_wline_valid,
  output logic                 o_wline_ready,
  input  logic [WR_IDX_W-1:0]  i_wline_idx,
  input  logic [DBID_W-1:0]    i_wline_dbid,
  input  logic [LINE_W-1:0]    i_wline_data,
  input  logic [LINE_STRB_W-1:0] i_wline_strb,

  // Write line whose last flit the home sampled at this cycle's opening edge
  output logic                 o_wline_delivered_valid,
  output logic [WR_IDX_W-1:0]  o_wline_delivered_idx,

  // CompAck
  input  logic                 i_ack_valid,
  output logic                 o_ack_ready,
  input  txrsp_t               i_ack,

  // Unexpected response seen
  output logic                 o_link_err
);


  localparam int BEATS_PER_LINE = LINE_W / DATA_W;
  localparam int BEAT_IDX_W = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  localparam int RXDAT_HDR_W = $bits(rxdat_t);
  localparam int RXDAT_ENTRY_W = RXDAT_HDR_W + DATA_W;

  // TXREQ
  logic       txreq_avail;
  logic       rd_credit_avail;
  logic       wr_credit_avail;
  logic       rd_resend_ok;
  logic       wr_resend_ok;
  logic       resend_any;
  logic       rd_cand;
  logic       wr_cand;
  logic       pick_rd;
  logic       pick_wr;
  logic       rd_take;
  logic       wr_take;
  logic       txreq_take;
  logic       prefer_wr_r;
  logic       txreq_valid_r;
  txreq_t     txreq_r;

  // Requests taken one and two cycles ago, which the home has not sampled before this cycle
  logic [1:0]                req_recent_valid;
  logic [1:0]                req_recent_write;
  logic [1:0][TXN_IDX_W-1:0] req_recent_idx;
  logic                      req_sampled_valid_r;
  logic                      req_sampled_write_r;
  logic [TXN_IDX_W-1:0]      req_sampled_idx_r;

  // TXDAT
  logic                                  txdat_avail;
  logic                                  line_valid_r;
  logic [BEATS_PER_LINE-1:0][DATA_W-1:0] line_data_r;
  logic [BEATS_PER_LINE-1:0][STRB_W-1:0] line_strb_r;
  logic [DBID_W-1:0]                     line_dbid_r;
  logic [WR_IDX_W-1:0]                   line_idx_r;
  logic [BEAT_IDX_W-1:0]                 beat_r;
  logic                                  beat_last;
  logic                                  dat_send;
  logic                                  wline_take;
  logic                                  txdat_valid_r;
  txdat_t                                txdat_r;
  logic [DATA_W-1:0]                     txdat_data_r;
  logic [STRB_W-1:0]                     txdat_be_r;
  logic [WR_IDX_W-1:0]                   txdat_idx_r;
  logic                                  delivered_valid_r;
  logic [WR_IDX_W-1:0]                   delivered_idx_r;

  // TXRSP
  logic       txrsp_avail;
  logic       ack_take;
  logic       txrsp_valid_r;
  txrsp_t     txrsp_r;

  // RXDAT
  logic                     rxdat_in_valid_r;
  rxdat_t                   rxdat_in_r;
  logic [DATA_W-1:0]        rxdat_in_data_r;
  logic [TXN_IDX_W-1:0]     rxdat_in_idx;
  logic                     rxdat_read;
  logic                     rxdat_expected;
  logic                     rxdat_early;
  logic                     rxdat_drop;
  logic                     rxdat_push;
  logic                     rxdat_pop;
  logic                     rxdat_empty;
  logic                     rxdat_full;
  logic [RXDAT_ENTRY_W-1:0] rxdat_head;
  logic [1:0]               rxdat_free;

  // Errors and reset exit
  logic       run_r;
  logic       rsp_err;
  logic       link_err_r;

  // Pick resends with a class credit first, then alternate
  assign rd_resend_ok = i_rd_req_valid && i_rd_req_resend && rd_credit_avail;
  assign wr_resend_ok = i_wr_req_valid && i_wr_req_resend && wr_credit_avail;
  assign resend_any   = rd_resend_ok || wr_resend_ok;
  assign rd_cand      = resend_any ? rd_resend_ok : (i_rd_req_valid && !i_rd_req_resend);
  assign wr_cand      = resend_any ? wr_resend_ok : (i_wr_req_valid && !i_wr_req_resend);
  assign pick_wr      = wr_cand && (!rd_cand || prefer_wr_r);
  assign pick_rd      = rd_cand && !pick_wr;

  assign rd_take    = txreq_avail && pick_rd;
  assign wr_take    = txreq_avail && pick_wr;
  assign txreq_take = rd_take || wr_take;

  assign o_rd_req_ready = rd_take;
  assign o_wr_req_ready = wr_take;

  clb_link_lcrd u_txreq_lcrd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_lcrd (i_txreq_lcrd),
    .i_take (txreq_take),
    .o_avail(txreq_avail)
  );

  // Register the request flit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txreq_valid_r <= 1'b0;
      prefer_wr_r   <= 1'b0;
    end else begin
      txreq_valid_r <= txreq_take;
      if (txreq_take) begin
        prefer_wr_r <= rd_take;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (txreq_take) begin
      txreq_r <= wr_take ? i_wr_req : i_rd_req;
    end
  end

  assign o_txreq_valid = i_rst_n && txreq_valid_r;
  assign o_txreq       = txreq_r;

  // Keep the request one more cycle, until the home has sampled it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_sampled_valid_r <= 1'b0;
    end else begin
      req_sampled_valid_r <= txreq_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (txreq_valid_r) begin
      req_sampled_write_r <= txreq_r.txn_id[TXN_ID_W-1];
      req_sampled_idx_r   <= txreq_r.txn_id[TXN_IDX_W-1:0];
    end
  end

  // The request register is the first stage: the request is on TXREQ in this cycle
  assign req_recent_valid = {req_sampled_valid_r, txreq_valid_r};
  assign req_recent_write = {req_sampled_write_r, txreq_r.txn_id[TXN_ID_W-1]};
  assign req_recent_idx   = {req_sampled_idx_r, txreq_r.txn_id[TXN_IDX_W-1:0]};

  // Hold one write line and walk its beats
  assign beat_last     = (beat_r == BEAT_IDX_W'(BEATS_PER_LINE - 1));
  assign dat_send      = line_valid_r && txdat_avail;
  assign o_wline_ready = run_r && (!line_valid_r || (dat_send && beat_last));
  assign wline_take    = i_wline_valid && o_wline_ready;

  clb_link_lcrd u_txdat_lcrd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_lcrd (i_txdat_lcrd),
    .i_take (dat_send),
    .o_avail(txdat_avail)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
      beat_r       <= '0;
    end else begin
      if (wline_take) begin
        line_valid_r <= 1'b1;
      end else if (dat_send && beat_last) begin
        line_valid_r <= 1'b0;
      end
      if (dat_send) begin
        beat_r <= beat_last ? '0 : beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wline_take) begin
      line_data_r <= i_wline_data;
      line_strb_r <= i_wline_strb;
      line_dbid_r <= i_wline_dbid;
      line_idx_r  <= i_wline_idx;
    end
  end

  // Register the data flit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txdat_valid_r <= 1'b0;
    end else begin
      txdat_valid_r <= dat_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dat_send) begin
      txdat_r.dbid <= line_dbid_r;
      txdat_r.beat <= BEAT_NUM_W'(beat_r);
      txdat_r.last <= beat_last;
      txdat_data_r <= line_data_r[beat_r];
      txdat_be_r   <= line_strb_r[beat_r];
      txdat_idx_r  <= line_idx_r;
    end
  end

  assign o_txdat_valid = i_rst_n && txdat_valid_r;
  assign o_txdat       = txdat_r;
  assign o_txdat_data  = txdat_data_r;
  assign o_txdat_be    = txdat_be_r;

  // Report a line delivered once the home has sampled its last flit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivered_valid_r <= 1'b0;
    end else begin
      delivered_valid_r <= txdat_valid_r && txdat_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (txdat_valid_r && txdat_r.last) begin
      delivered_idx_r <= txdat_idx_r;
    end
  end

  assign o_wline_delivered_valid = delivered_valid_r;
  assign o_wline_delivered_idx   = delivered_idx_r;

  // Send CompAck while a credit is held
  assign o_ack_ready = txrsp_avail;
  assign ack_take    = i_ack_valid && txrsp_avail;

  clb_link_lcrd u_txrsp_lcrd (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_lcrd (i_txrsp_lcrd),
    .i_take (ack_take),
    .o_avail(txrsp_avail)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txrsp_valid_r <= 1'b0;
    end else begin
      txrsp_valid_r <= ack_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_take) begin
      txrsp_r <= i_ack;
    end
  end

  assign o_txrsp_valid = i_rst_n && txrsp_valid_r;
  assign o_txrsp       = txrsp_r;

  // Decode responses
  clb_link_rsp #(
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_rsp (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_rxrsp_valid     (i_rxrsp_valid),
    .i_rxrsp           (i_rxrsp),
    .o_rxrsp_lcrd      (o_rxrsp_lcrd),
    .i_req_recent_valid(req_recent_valid),
    .i_req_recent_write(req_recent_write),
    .i_req_recent_idx  (req_recent_idx),
    .i_rd_resend_take  (rd_take && i_rd_req_resend),
    .i_wr_resend_take  (wr_take && i_wr_req_resend),
    .o_rd_credit_avail (rd_credit_avail),
    .o_wr_credit_avail (wr_credit_avail),
    .o_wr_rsp_valid    (o_wr_rsp_valid),
    .o_wr_rsp          (o_wr_rsp),
    .o_rd_retry_valid  (o_rd_retry_valid),
    .o_rd_retry_idx    (o_rd_retry_idx),
    .i_rd_retry_ok     (i_rd_retry_ok),
    .i_wr_retry_ok     (i_wr_retry_ok),
    .o_err             (rsp_err)
  );

  assign o_rd_credit_avail = rd_credit_avail;
  assign o_wr_credit_avail = wr_credit_avail;

  // Register read data on input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxdat_in_valid_r <= 1'b0;
    end else begin
      rxdat_in_valid_r <= i_rxdat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rxdat_valid) begin
      rxdat_in_r      <= i_rxdat;
      rxdat_in_data_r <= i_rxdat_data;
    end
  end

  // Judge each flit against the read tracker state of the cycle that its sampling edge opens. The
  // tracker shows a read as sent from the cycle after the link takes its request, two edges before
  // the home samples it, so a flit whose request is on TXREQ in this or the last cycle is refused too.
  assign rxdat_in_idx   = rxdat_in_r.txn_id[TXN_IDX_W-1:0];
  assign rxdat_read     = !rxdat_in_r.txn_id[TXN_ID_W-1] && (rxdat_in_idx < TXN_IDX_W'(NUM_RD));
  assign rxdat_expected = onehot_bit(onehot_vec_t'(i_rd_expect), onehot_idx_t'(rxdat_in_idx));

  always_comb begin
    rxdat_early = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (req_recent_valid[s] && !req_recent_write[s] && (req_recent_idx[s] == rxdat_in_idx)) begin
        rxdat_early = 1'b1;
      end
    end
  end

  // Drop data for a write, an unknown transaction, or a read that cannot take data yet
  assign rxdat_drop = rxdat_in_valid_r && !(rxdat_read && rxdat_expected && !rxdat_early);
  assign rxdat_push = rxdat_in_valid_r && !rxdat_drop;
  assign rxdat_pop  = !rxdat_empty && i_rxdat_ready;

  // Name each read flit to the read tracker as it enters the buffer
  assign o_rxdat_seen_valid = rxdat_push;
  assign o_rxdat_seen_idx   = rxdat_in_r.txn_id[RD_IDX_W-1:0];

  // Credits bound the occupancy, so the count is left open
  /* verilator lint_off PINCONNECTEMPTY */
  clb_fifo #(
    .WIDTH(RXDAT_ENTRY_W),
    .DEPTH(RXDAT_CREDITS)
  ) u_rxdat_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (rxdat_push),
    .i_data ({rxdat_in_r, rxdat_in_data_r}),
    .o_full (rxdat_full),
    .i_pop  (rxdat_pop),
    .o_data (rxdat_head),
    .o_empty(rxdat_empty),
    .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_rxdat_valid = !rxdat_empty;
  assign o_rxdat       = rxdat_head[RXDAT_ENTRY_W-1:DATA_W];
  assign o_rxdat_data  = rxdat_head[DATA_W-1:0];

  // Return a data credit per flit popped or dropped
  assign rxdat_free = 2'(rxdat_pop) + 2'(rxdat_drop);

  clb_link_return #(
    .CREDITS (RXDAT_CREDITS),
    .MAX_FREE(2)
  ) u_rxdat_return (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_free (rxdat_free),
    .o_lcrd (o_rxdat_lcrd)
  );

  // Flag dropped flits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_err_r <= 1'b0;
    end else begin
      link_err_r <= rsp_err || rxdat_drop;
    end
  end

  // Keep the line ready low until reset is released
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign o_link_err = link_err_r;

`ifndef SYNTHESIS
  logic [TXN_ID_W-1:0] take_txn;

  assign take_txn = wr_take ? i_wr_req.txn_id : i_rd_req.txn_id;

  one_req_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rd_req_ready && o_wr_req_ready));
  rd_ready_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_ready |-> i_rd_req_valid);
  wr_ready_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_req_ready |-> i_wr_req_valid);
  rd_resend_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_req_valid && i_rd_req_resend) |-> o_rd_credit_avail);
  wr_resend_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_req_valid && i_wr_req_resend) |-> o_wr_credit_avail);
  rd_resend_retry_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_take && i_rd_req_resend) |-> !i_rd_req.allow_retry);
  wr_resend_retry_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_take && i_wr_req_resend) |-> !i_wr_req.allow_retry);
  wline_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wline_valid && !o_wline_ready) |=> (i_wline_valid && $stable(
    {i_wline_idx, i_wline_dbid}
  )));
  ack_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ack_valid && !o_ack_ready) |=> (i_ack_valid && $stable(
    i_ack
  )));
  rxdat_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rxdat_valid && !i_rxdat_ready) |=> (o_rxdat_valid && $stable(
    o_rxdat
  ) && $stable(
    o_rxdat_data
  )));
  rxdat_seen_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rxdat_seen_valid |-> (32'(o_rxdat_seen_idx) < NUM_RD));
  rxdat_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rxdat_push |-> (!rxdat_full || rxdat_pop));
  line_whole_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (line_valid_r && !(dat_send && beat_last)) |=> (line_valid_r && $stable(
    line_dbid_r
  )));
  for (genvar l = 0; l < RSP_LANES; l++) begin : g_wr_rsp_idx
    wr_rsp_idx_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_rsp_valid[l] |-> (32'(o_wr_rsp[l].txn_id[TXN_IDX_W-1:0]) < (32'(1) << WR_IDX_W)));
  end
  dat_first_beat_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wline_take |=> (beat_r == '0));

  // A response reaches a tracker only if sampled after the home sampled its request
  for (genvar l = 0; l < RSP_LANES; l++) begin : g_rsp_after_req
    wr_rsp_after_req_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_rsp_valid[l] && $past(i_rst_n) && $past(i_rst_n, 2))
      |-> !($past(txreq_take) && ($past(take_txn) == o_wr_rsp[l].txn_id))
          && !($past(txreq_take, 2) && ($past(take_txn, 2) == o_wr_rsp[l].txn_id)));
    rd_retry_after_req_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_retry_valid[l] && $past(i_rst_n) && $past(i_rst_n, 2))
      |-> !($past(txreq_take) && ($past(take_txn) == TXN_ID_W'(o_rd_retry_idx[l])))
          && !($past(txreq_take, 2) && ($past(take_txn, 2) == TXN_ID_W'(o_rd_retry_idx[l]))));
  end

  // A read flit enters the buffer only for a read waiting for data whose request the home has sampled
  rxdat_push_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rxdat_push |-> i_rd_expect[o_rxdat_seen_idx]);
  rxdat_push_after_req_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rxdat_push && $past(i_rst_n) && $past(i_rst_n, 2))
    |-> !($past(txreq_take) && ($past(take_txn) == rxdat_in_r.txn_id))
        && !($past(txreq_take, 2) && ($past(take_txn, 2) == rxdat_in_r.txn_id)));

  // A line is reported delivered in the cycle after its last flit is on TXDAT
  delivered_after_last_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wline_delivered_valid |-> $past(o_txdat_valid && o_txdat.last));
`endif

endmodule

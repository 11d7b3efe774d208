// Read retries and read data

module clb_rd_receive
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  localparam int RD_IDX_W = $clog2(NUM_RD)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // Trackers with a first request out and no data taken yet, and those of them that are not
  // re-sent and have had no flit sampled
  input  logic [NUM_RD-1:0]    i_waiting_data,
  input  logic [NUM_RD-1:0]    i_retry_open,

  // Read flit entering the link's RXDAT buffer
  input  logic                 i_rxdat_seen_valid,
  input  logic [RD_IDX_W-1:0]  i_rxdat_seen_idx,

  // Read retries
  input  logic [RSP_LANES-1:0] i_retry_valid,
  input  logic [RSP_LANES-1:0][RD_IDX_W-1:0] i_retry_idx,
  output logic [RSP_LANES-1:0] o_retry_ok,
  output logic [NUM_RD-1:0]    o_retry_vec,

  // Oldest retried tracker, taken when its request is re-sent
  output logic                 o_resend_valid,
  output logic [RD_IDX_W-1:0]  o_resend_idx,
  input  logic                 i_resend_take,

  // Read data flits
  input  logic                 i_rxdat_valid,
  output logic                 o_rxdat_ready,
  input  rxdat_t               i_rxdat,
  input  logic [DATA_W-1:0]    i_rxdat_data,
  output logic [NUM_RD-1:0]    o_rx_done_vec,

  // Line written to the reorder buffer
  output logic [NUM_RD-1:0]    o_written_vec,
  output logic                 o_written_err,

  // Return of a picked line
  output logic                 o_ret_space,
  input  logic                 i_ret_valid,
  input  logic [RD_IDX_W-1:0]  i_ret_idx,
  input  logic                 i_ret_fail,
  input  logic                 i_ret_err,

  // Lines in ID order to the R sequencer
  output logic                 o_rline_valid,
  input  logic                 i_rline_ready,
  output logic [RD_IDX_W-1:0]  o_rline_idx,
  output logic [LINE_W-1:0]    o_rline_data,
  output logic                 o_rline_err,

  // Unexpected retry or flit seen
  output logic                 o_unexpected
);

  localparam int RETRY_DEPTH = (NUM_RD + 1) / 2;
  localparam int RETRY_CNT_W = $clog2(RETRY_DEPTH + 1);

  typedef logic [NUM_RD-1:0] rd_vec_t;

  // Retry queue, two banks written alternately so that two retries can enter in one cycle
  logic [RSP_LANES-1:0]  retry_ok;
  logic [RSP_LANES-1:0]  retry_bad;
  logic                  retry_wsel_r;
  logic                  retry_rsel_r;
  logic [1:0]            retry_push;
  logic [RD_IDX_W-1:0]   retry_push_idx [2];
  logic [1:0]            retry_pop;
  logic [RD_IDX_W-1:0]   retry_head [2];
  logic [1:0]            retry_empty;
  logic [1:0]            retry_full;
  logic [RETRY_CNT_W-1:0] retry_count [2];

  // Read data
  logic [RD_IDX_W-1:0]   flit_idx;
  logic                  flit_in_range;
  logic                  flit_good;
  logic                  flit_fire;
  logic                  flit_ready;
  logic                  pkt_open;
  logic [RD_IDX_W-1:0]   pkt_idx;
  logic                  pkt_final;
  logic [BEAT_NUM_W-1:0] pkt_beat;
  logic                  written;
  logic [RD_IDX_W-1:0]   written_idx;

  logic                  unexpected_r;

  // ---------------------------------------------------------------------------------------------
  // Retries

  // Take a retry only for a first request that has no data yet. A flit sampled at the same edge as
  // the retry is still in the link's input register and marks its read answered only in the next
  // cycle, so it is compared here.
  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      retry_ok[l] = i_retry_valid[l] && (32'(i_retry_idx[l]) < NUM_RD) &&
        onehot_bit(onehot_vec_t'(i_retry_open), onehot_idx_t'(i_retry_idx[l])) &&
        !(i_rxdat_seen_valid && (i_rxdat_seen_idx == i_retry_idx[l])) &&
        !(pkt_open && (pkt_idx == i_retry_idx[l]));
    end
    if (retry_ok[0] && (i_retry_idx[1] == i_retry_idx[0])) begin
      retry_ok[1] = 1'b0;
    end
    retry_bad = i_retry_valid & ~retry_ok;
  end

  assign o_retry_ok  = retry_ok;
  assign o_retry_vec = rd_vec_t'(onehot_decode(retry_ok[0], onehot_idx_t'(i_retry_idx[0]))) |
                       rd_vec_t'(onehot_decode(retry_ok[1], onehot_idx_t'(i_retry_idx[1])));

  // Spread the retries of one cycle over both banks in arrival order
  always_comb begin
    retry_push        = '0;
    retry_push_idx[0] = i_retry_idx[0];
    retry_push_idx[1] = i_retry_idx[0];
    if (retry_ok[0] && retry_ok[1]) begin
      retry_push                    = 2'b11;
      retry_push_idx[retry_wsel_r]  = i_retry_idx[0];
      retry_push_idx[!retry_wsel_r] = i_retry_idx[1];
    end else if (retry_ok != '0) begin
      retry_push[retry_wsel_r]     = 1'b1;
      retry_push_idx[retry_wsel_r] = retry_ok[0] ? i_retry_idx[0] : i_retry_idx[1];
    end
  end

  assign retry_pop[0] = i_resend_take && !retry_rsel_r;
  assign retry_pop[1] = i_resend_take && retry_rsel_r;

  for (genvar q = 0; q < 2; q++) begin : g_retry_queue
    clb_fifo #(
      .WIDTH(RD_IDX_W),
      .DEPTH(RETRY_DEPTH)
    ) u_retry_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (retry_push[q]),
      .i_data (retry_push_idx[q]),
      .o_full (retry_full[q]),
      .i_pop  (retry_pop[q]),
      .o_data (retry_head[q]),
      .o_empty(retry_empty[q]),
      .o_count(retry_count[q])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_wsel_r <= 1'b0;
      retry_rsel_r <= 1'b0;
    end else begin
      if (retry_ok[0] != retry_ok[1]) begin
        retry_wsel_r <= !retry_wsel_r;
      end
      if (retry_pop != '0) begin
        retry_rsel_r <= !retry_rsel_r;
      end
    end
  end

  assign o_resend_idx   = retry_rsel_r ? retry_head[1] : retry_head[0];
  assign o_resend_valid = retry_rsel_r ? !retry_empty[1] : !retry_empty[0];

  // ---------------------------------------------------------------------------------------------
  // Read data

  assign flit_idx      = i_rxdat.txn_id[RD_IDX_W-1:0];
  assign flit_in_range = (i_rxdat.txn_id[TXN_ID_W-1:RD_IDX_W] == '0) && (32'(flit_idx) < NUM_RD);
  // Take a flit only as the next beat of its packet, so a stray flit never opens one
  assign flit_good     = flit_in_range && (i_rxdat.beat == pkt_beat) &&
                         (pkt_open ? (flit_idx == pkt_idx) :
                                     onehot_bit(onehot_vec_t'(i_waiting_data), onehot_idx_t'(flit_idx)));
  assign flit_fire     = i_rxdat_valid && o_rxdat_ready;
  assign o_rxdat_ready = flit_ready && i_rst_n;
  assign o_rx_done_vec = rd_vec_t'(onehot_decode(flit_fire && flit_good && pkt_final,
                                                 onehot_idx_t'(flit_idx)));
  assign o_written_vec = rd_vec_t'(onehot_decode(written, onehot_idx_t'(written_idx)));

  clb_rd_rob #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD)
  ) u_rob (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .o_flit_ready      (flit_ready),
    .i_flit_valid      (flit_fire && flit_good),
    .i_flit_idx        (flit_idx),
    .i_flit_beat       (i_rxdat.beat),
    .i_flit_err        (i_rxdat.err),
    .i_flit_data       (i_rxdat_data),
    .o_pkt_open        (pkt_open),
    .o_pkt_idx         (pkt_idx),
    .o_pkt_final       (pkt_final),
    .o_pkt_beat        (pkt_beat),
    .o_line_written    (written),
    .o_line_written_idx(written_idx),
    .o_line_written_err(o_written_err),
    .o_ret_space       (o_ret_space),
    .i_ret_valid       (i_ret_valid),
    .i_ret_idx         (i_ret_idx),
    .i_ret_fail        (i_ret_fail),
    .i_ret_err         (i_ret_err),
    .o_rline_valid     (o_rline_valid),
    .i_rline_ready     (i_rline_ready),
    .o_rline_idx       (o_rline_idx),
    .o_rline_data      (o_rline_data),
    .o_rline_err       (o_rline_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Status

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unexpected_r <= 1'b0;
    end else begin
      unexpected_r <= (flit_fire && !flit_good) || (retry_bad != '0);
    end
  end

  assign o_unexpected = unexpected_r;

`ifndef SYNTHESIS
  retry_balance_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (retry_full & retry_push & ~retry_pop) == '0);
  retry_spread_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (retry_count[0] == retry_count[1]) ||
    (retry_count[retry_rsel_r] == retry_count[!retry_rsel_r] + 1'b1));
  resend_queued_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resend_take |-> o_resend_valid);
  for (genvar l = 0; l < RSP_LANES; l++) begin : g_retry_checks
    retry_open_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retry_ok[l] |-> i_retry_open[i_retry_idx[l]]);
    retry_beside_flit_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retry_ok[l] |-> !(i_rxdat_seen_valid && (i_rxdat_seen_idx == i_retry_idx[l])));
  end
  rxdat_last_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flit_fire && flit_good) |-> (i_rxdat.last == pkt_final));
`endif

endmodule

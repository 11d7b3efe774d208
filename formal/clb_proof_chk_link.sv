// Link request mux proof harness

module clb_proof_chk_link
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  localparam int STRB_W = DATA_W / 8,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_txreq_lcrd,
  input logic i_txdat_lcrd,
  input logic i_txrsp_lcrd,
  input logic [RSP_LANES-1:0] i_rxrsp_valid,
  input rxrsp_t [RSP_LANES-1:0] i_rxrsp,
  input logic i_rxdat_valid,
  input rxdat_t i_rxdat,
  input logic [DATA_W-1:0] i_rxdat_data,
  input logic i_rd_req_valid,
  input txreq_t i_rd_req,
  input logic i_rd_req_resend,
  input logic i_wr_req_valid,
  input txreq_t i_wr_req,
  input logic i_wr_req_resend,
  input logic [RSP_LANES-1:0] i_rd_retry_ok,
  input logic [RSP_LANES-1:0] i_wr_retry_ok,
  input logic i_rxdat_ready,
  input logic [NUM_RD-1:0] i_rd_expect,
  input logic i_wline_valid,
  input logic [WR_IDX_W-1:0] i_wline_idx,
  input logic [DBID_W-1:0] i_wline_dbid,
  input logic [LINE_W-1:0] i_wline_data,
  input logic [LINE_STRB_W-1:0] i_wline_strb,
  input logic i_ack_valid,
  input txrsp_t i_ack
);

  logic o_txreq_valid;
  txreq_t o_txreq;
  logic o_txdat_valid;
  txdat_t o_txdat;
  logic [DATA_W-1:0] o_txdat_data;
  logic [STRB_W-1:0] o_txdat_be;
  logic o_txrsp_valid;
  txrsp_t o_txrsp;
  logic [RSP_LANES-1:0] o_rxrsp_lcrd;
  logic o_rxdat_lcrd;
  logic o_rd_req_ready;
  logic o_rd_credit_avail;
  logic o_wr_req_ready;
  logic o_wr_credit_avail;
  logic [RSP_LANES-1:0] o_wr_rsp_valid;
  rxrsp_t [RSP_LANES-1:0] o_wr_rsp;
  logic [RSP_LANES-1:0] o_rd_retry_valid;
  logic [RSP_LANES-1:0][RD_IDX_W-1:0] o_rd_retry_idx;
  logic o_rxdat_valid;
  rxdat_t o_rxdat;
  logic [DATA_W-1:0] o_rxdat_data;
  logic o_rxdat_seen_valid;
  logic [RD_IDX_W-1:0] o_rxdat_seen_idx;
  logic o_wline_ready;
  logic o_wline_delivered_valid;
  logic [WR_IDX_W-1:0] o_wline_delivered_idx;
  logic o_ack_ready;
  logic o_link_err;

  clb_link #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .o_txreq_valid     (o_txreq_valid),
    .o_txreq           (o_txreq),
    .i_txreq_lcrd      (i_txreq_lcrd),
    .o_txdat_valid     (o_txdat_valid),
    .o_txdat           (o_txdat),
    .o_txdat_data      (o_txdat_data),
    .o_txdat_be        (o_txdat_be),
    .i_txdat_lcrd      (i_txdat_lcrd),
    .o_txrsp_valid     (o_txrsp_valid),
    .o_txrsp           (o_txrsp),
    .i_txrsp_lcrd      (i_txrsp_lcrd),
    .i_rxrsp_valid     (i_rxrsp_valid),
    .i_rxrsp           (i_rxrsp),
    .o_rxrsp_lcrd      (o_rxrsp_lcrd),
    .i_rxdat_valid     (i_rxdat_valid),
    .i_rxdat           (i_rxdat),
    .i_rxdat_data      (i_rxdat_data),
    .o_rxdat_lcrd      (o_rxdat_lcrd),
    .i_rd_req_valid    (i_rd_req_valid),
    .o_rd_req_ready    (o_rd_req_ready),
    .i_rd_req          (i_rd_req),
    .i_rd_req_resend   (i_rd_req_resend),
    .o_rd_credit_avail (o_rd_credit_avail),
    .i_wr_req_valid    (i_wr_req_valid),
    .o_wr_req_ready    (o_wr_req_ready),
    .i_wr_req          (i_wr_req),
    .i_wr_req_resend   (i_wr_req_resend),
    .o_wr_credit_avail (o_wr_credit_avail),
    .o_wr_rsp_valid    (o_wr_rsp_valid),
    .o_wr_rsp          (o_wr_rsp),
    .o_rd_retry_valid  (o_rd_retry_valid),
    .o_rd_retry_idx    (o_rd_retry_idx),
    .i_rd_retry_ok     (i_rd_retry_ok),
    .i_wr_retry_ok     (i_wr_retry_ok),
    .o_rxdat_valid     (o_rxdat_valid),
    .i_rxdat_ready     (i_rxdat_ready),
    .o_rxdat           (o_rxdat),
    .o_rxdat_data      (o_rxdat_data),
    .i_rd_expect       (i_rd_expect),
    .o_rxdat_seen_valid(o_rxdat_seen_valid),
    .o_rxdat_seen_idx  (o_rxdat_seen_idx),
    .i_wline_valid     (i_wline_valid),
    .o_wline_ready     (o_wline_ready),
    .i_wline_idx       (i_wline_idx),
    .i_wline_dbid      (i_wline_dbid),
    .i_wline_data      (i_wline_data),
    .i_wline_strb      (i_wline_strb),
    .o_wline_delivered_valid(o_wline_delivered_valid),
    .o_wline_delivered_idx  (o_wline_delivered_idx),
    .i_ack_valid       (i_ack_valid),
    .o_ack_ready       (o_ack_ready),
    .i_ack             (i_ack),
    .o_link_err        (o_link_err)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
  end

  // Trackers take only the retries routed to them
  always_comb begin
    assume ((i_rd_retry_ok & ~o_rd_retry_valid) == '0);
    for (int l = 0; l < RSP_LANES; l++) begin
      if (i_wr_retry_ok[l]) assume (o_wr_rsp_valid[l] && (o_wr_rsp[l].kind == RSP_RETRY));
    end
  end

  // Requests taken in the last two cycles
  logic   taken_r;
  txreq_t taken_req_r;
  logic   taken2_r;
  txreq_t taken2_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r  <= 1'b0;
      taken2_r <= 1'b0;
    end else begin
      taken_r  <= o_rd_req_ready || o_wr_req_ready;
      taken2_r <= taken_r;
    end
    taken_req_r  <= o_wr_req_ready ? i_wr_req : i_rd_req;
    taken2_req_r <= taken_req_r;
  end

  // Flit sampled at the last edge, and whether it names a read tracker
  logic                any_sampled_r;
  logic                sampled_r;
  logic [RD_IDX_W-1:0] sampled_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_sampled_r <= 1'b0;
      sampled_r     <= 1'b0;
    end else begin
      any_sampled_r <= i_rxdat_valid;
      sampled_r     <= i_rxdat_valid && !i_rxdat.txn_id[TXN_IDX_W] && (32'(i_rxdat.txn_id[TXN_IDX_W-1:0]) < NUM_RD);
    end
    sampled_idx_r <= i_rxdat.txn_id[RD_IDX_W-1:0];
  end

  // Read request of the sampled flit on TXREQ now or in the last cycle, not yet seen by the home
  logic sampled_early;

  assign sampled_early = (taken_r && !taken_req_r.txn_id[TXN_IDX_W]
                          && (taken_req_r.txn_id[TXN_IDX_W-1:0] == TXN_IDX_W'(sampled_idx_r)))
                      || (taken2_r && !taken2_req_r.txn_id[TXN_IDX_W]
                          && (taken2_req_r.txn_id[TXN_IDX_W-1:0] == TXN_IDX_W'(sampled_idx_r)));

  // Flit dropped in the last cycle
  logic dropped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dropped_r <= 1'b0;
    else dropped_r <= any_sampled_r && !o_rxdat_seen_valid;
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // A request is taken only when offered, one at a time, and sent unchanged in the next cycle
      if (o_rd_req_ready) assert (i_rd_req_valid);
      if (o_wr_req_ready) assert (i_wr_req_valid);
      assert (!(o_rd_req_ready && o_wr_req_ready));
      assert (o_txreq_valid == taken_r);
      if (o_txreq_valid) assert (o_txreq == taken_req_r);
      cover (o_txreq_valid && (o_txreq.tag != '0) && !o_txreq.txn_id[TXN_IDX_W]);

      // A read flit sampled on RXDAT is reported to the read tracker in the next cycle exactly when
      // its read expects data and its request was not on TXREQ then or in the cycle before
      assert (o_rxdat_seen_valid == (sampled_r && i_rd_expect[sampled_idx_r] && !sampled_early));
      if (o_rxdat_seen_valid) assert (o_rxdat_seen_idx == sampled_idx_r);
      if (dropped_r) assert (o_link_err);
      cover (o_rxdat_seen_valid && (o_rxdat_seen_idx != '0) && o_rxdat_valid);
      cover (sampled_r && i_rd_expect[sampled_idx_r] && taken2_r && !taken_r && sampled_early && !o_rxdat_seen_valid);
    end
  end

endmodule

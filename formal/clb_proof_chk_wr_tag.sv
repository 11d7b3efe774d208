// Write request field proof harness

module clb_proof_chk_wr_tag
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int NUM_WR = 4,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_strong,
  input logic                   i_alloc_wr,
  input logic [WR_IDX_W-1:0]    i_alloc_wr_idx,
  input line_desc_t             i_alloc_desc,
  input logic                   i_hold_valid,
  input logic [WR_IDX_W-1:0]    i_hold_idx,
  input logic                   i_chk_valid,
  input logic [WR_IDX_W-1:0]    i_chk_idx,
  input logic                   i_chk_pass,
  input logic                   i_chk_snoop,
  input logic                   i_wdata_valid,
  input logic [WR_IDX_W-1:0]    i_wdata_idx,
  input logic                   i_wdata_full,
  input logic                   i_req_ready,
  input logic                   i_credit_avail,
  input logic [RSP_LANES-1:0]   i_rsp_valid,
  input rxrsp_t [RSP_LANES-1:0] i_rsp,
  input logic                   i_dsend_ready,
  input logic                   i_wline_delivered_valid,
  input logic [WR_IDX_W-1:0]    i_wline_delivered_idx,
  input logic                   i_ack_ready
);

  logic                o_free_valid;
  logic [WR_IDX_W-1:0] o_free_idx;
  logic                o_req_valid;
  txreq_t              o_req;
  logic                o_req_resend;
  logic                o_dsend_valid;
  logic [WR_IDX_W-1:0] o_dsend_idx;
  logic [DBID_W-1:0]   o_dsend_dbid;
  logic                o_ack_valid;
  txrsp_t              o_ack;
  logic                o_wdone_valid;
  logic [BT_IDX_W-1:0] o_wdone_bt_idx;
  logic                o_wdone_err;
  logic                o_wdone_last;
  logic [NUM_WR-1:0]   o_geq_vec;
  logic [NUM_WR-1:0]   o_done_vec;
  logic                o_wait_data;
  logic                o_unaccepted;
  logic                o_busy;
  logic                o_unexpected;
  logic [RSP_LANES-1:0] o_retry_ok;

  clb_wr_trk #(
    .NUM_WR(NUM_WR)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_strong      (i_strong),
    .o_free_valid  (o_free_valid),
    .o_free_idx    (o_free_idx),
    .i_alloc_wr    (i_alloc_wr),
    .i_alloc_wr_idx(i_alloc_wr_idx),
    .i_alloc_desc  (i_alloc_desc),
    .i_hold_valid  (i_hold_valid),
    .i_hold_idx    (i_hold_idx),
    .i_chk_valid   (i_chk_valid),
    .i_chk_idx     (i_chk_idx),
    .i_chk_pass    (i_chk_pass),
    .i_chk_snoop   (i_chk_snoop),
    .i_wdata_valid (i_wdata_valid),
    .i_wdata_idx   (i_wdata_idx),
    .i_wdata_full  (i_wdata_full),
    .o_req_valid   (o_req_valid),
    .i_req_ready   (i_req_ready),
    .o_req         (o_req),
    .o_req_resend  (o_req_resend),
    .i_credit_avail(i_credit_avail),
    .i_rsp_valid   (i_rsp_valid),
    .i_rsp         (i_rsp),
    .o_retry_ok    (o_retry_ok),
    .o_dsend_valid (o_dsend_valid),
    .i_dsend_ready (i_dsend_ready),
    .o_dsend_idx   (o_dsend_idx),
    .o_dsend_dbid  (o_dsend_dbid),
    .i_wline_delivered_valid(i_wline_delivered_valid),
    .i_wline_delivered_idx  (i_wline_delivered_idx),
    .o_ack_valid   (o_ack_valid),
    .i_ack_ready   (i_ack_ready),
    .o_ack         (o_ack),
    .o_wdone_valid (o_wdone_valid),
    .o_wdone_bt_idx(o_wdone_bt_idx),
    .o_wdone_err   (o_wdone_err),
    .o_wdone_last  (o_wdone_last),
    .o_geq_vec     (o_geq_vec),
    .o_done_vec    (o_done_vec),
    .o_wait_data   (o_wait_data),
    .o_unaccepted  (o_unaccepted),
    .o_busy        (o_busy),
    .o_unexpected  (o_unexpected)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Fields of each line as allocated
  logic [NUM_WR-1:0]                  seen_r;
  logic [NUM_WR-1:0][LINE_ADDR_W-1:0] line_m;
  logic [NUM_WR-1:0][TAG_W-1:0]       tag_m;
  logic [NUM_WR-1:0][MASTER_W-1:0]    master_m;
  logic [NUM_WR-1:0]                  nonsecure_m;
  logic [WR_IDX_W-1:0]                req_idx;

  assign req_idx = o_req.txn_id[WR_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seen_r <= '0;
    else if (i_alloc_wr) seen_r[i_alloc_wr_idx] <= 1'b1;
    if (i_alloc_wr) begin
      line_m[i_alloc_wr_idx]      <= i_alloc_desc.line;
      tag_m[i_alloc_wr_idx]       <= i_alloc_desc.tag;
      master_m[i_alloc_wr_idx]    <= i_alloc_desc.master;
      nonsecure_m[i_alloc_wr_idx] <= i_alloc_desc.prot[1];
    end
  end

  // Allocation takes the offered tracker
  always @(posedge i_clk) begin
    if (i_rst_n && i_alloc_wr) assume (o_free_valid && (i_alloc_wr_idx == o_free_idx));
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Every request carries the fields of its line as allocated
      if (o_req_valid) begin
        assert (seen_r[req_idx]);
        assert (o_req.txn_id[TXN_ID_W-1:WR_IDX_W] == {1'b1, {(TXN_IDX_W - WR_IDX_W) {1'b0}}});
        assert (o_req.tag == tag_m[req_idx]);
        assert (o_req.line == line_m[req_idx]);
        assert (o_req.master == master_m[req_idx]);
        assert (o_req.non_secure == nonsecure_m[req_idx]);
        assert (op_is_write(o_req.op));
      end

      // Invariants that make the check inductive
      assert ((u_dut.valid_r & ~seen_r) == '0);
      for (int i = 0; i < NUM_WR; i++) begin
        for (int j = 0; j < NUM_WR; j++) begin
          for (int k = 0; k < NUM_WR; k++) begin
            if ((i != j) && (j != k) && (i != k) && u_dut.u_age.older_than[j][i] && u_dut.u_age.older_than[k][j])
              assert (u_dut.u_age.older_than[k][i]);
          end
        end
      end
      if (u_dut.u_req.req_held_r) assert (seen_r[u_dut.u_req.req_held_idx_r]);
      for (int t = 0; t < NUM_WR; t++) begin
        if (seen_r[t]) begin
          assert (u_dut.tag_r[t] == tag_m[t]);
          assert (u_dut.line_r[t] == line_m[t]);
          assert (u_dut.master_r[t] == master_m[t]);
          assert (u_dut.non_secure_r[t] == nonsecure_m[t]);
        end
      end
      cover (o_req_valid && i_req_ready && (o_req.tag != '0));
    end
  end

endmodule

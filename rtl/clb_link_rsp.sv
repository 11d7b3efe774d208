// Response lanes and protocol credits

module clb_link_rsp
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  localparam int RD_IDX_W = $clog2(NUM_RD)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // RXRSP
  input  logic [RSP_LANES-1:0] i_rxrsp_valid,
  input  rxrsp_t [RSP_LANES-1:0] i_rxrsp,
  output logic [RSP_LANES-1:0] o_rxrsp_lcrd,

  // Requests on TXREQ in this cycle and sampled by the home at this cycle's opening edge
  input  logic [1:0]                i_req_recent_valid,
  input  logic [1:0]                i_req_recent_write,
  input  logic [1:0][TXN_IDX_W-1:0] i_req_recent_idx,

  // Protocol credits, used by resends on TXREQ
  input  logic                 i_rd_resend_take,
  input  logic                 i_wr_resend_take,
  output logic                 o_rd_credit_avail,
  output logic                 o_wr_credit_avail,

  // Routed responses
  output logic [RSP_LANES-1:0] o_wr_rsp_valid,
  output rxrsp_t [RSP_LANES-1:0] o_wr_rsp,
  output logic [RSP_LANES-1:0] o_rd_retry_valid,
  output logic [RSP_LANES-1:0][RD_IDX_W-1:0] o_rd_retry_idx,

  // Routed retries that a tracker took, in the same cycle
  input  logic [RSP_LANES-1:0] i_rd_retry_ok,
  input  logic [RSP_LANES-1:0] i_wr_retry_ok,

  // Unexpected response dropped this cycle
  output logic                 o_err
);

  localparam int NUM_CLASSES = 2;
  localparam int MAX_TRK = (NUM_RD > NUM_WR) ? NUM_RD : NUM_WR;
  localparam int CNT_W = $clog2(MAX_TRK + 1);

  logic [RSP_LANES-1:0]   lane_valid_r;
  rxrsp_t [RSP_LANES-1:0] lane_r;

  logic [RSP_LANES-1:0]   lane_write_txn;
  logic [RSP_LANES-1:0]   lane_rd_idx_ok;
  logic [RSP_LANES-1:0]   lane_wr_idx_ok;
  logic [RSP_LANES-1:0]   lane_is_retry;
  logic [RSP_LANES-1:0]   lane_is_grant;
  logic [RSP_LANES-1:0]   lane_is_wr_rsp;
  logic [RSP_LANES-1:0]   lane_retry_ok;
  logic [RSP_LANES-1:0]   lane_early;
  logic [RSP_LANES-1:0]   lane_err;

  logic [NUM_CLASSES-1:0][RSP_LANES-1:0] retry_taken_r;
  logic [RSP_LANES-1:0]                  grant_valid_r;
  req_class_e [RSP_LANES-1:0]            grant_cls_r;
  logic [RSP_LANES-1:0]                  lane_grant_ok;
  logic [RSP_LANES-1:0]                  grant_err;

  logic [NUM_CLASSES-1:0][CNT_W-1:0] retry_cnt_r;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] retry_cnt_nxt;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] credit_cnt_r;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] credit_cnt_nxt;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] retry_avail;
  logic [NUM_CLASSES-1:0][CNT_W-1:0] grant_used;
  logic [NUM_CLASSES-1:0]            resend_take;
  logic [NUM_CLASSES-1:0]            grant_early;

  // Register each lane on input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= '0;
    end else begin
      lane_valid_r <= i_rxrsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < RSP_LANES; l++) begin
      if (i_rxrsp_valid[l]) begin
        lane_r[l] <= i_rxrsp[l];
      end
    end
  end

  // Decode kind against the transaction ID
  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      lane_write_txn[l] = lane_r[l].txn_id[TXN_ID_W-1];
      lane_rd_idx_ok[l] = lane_r[l].txn_id[TXN_IDX_W-1:0] < TXN_IDX_W'(NUM_RD);
      lane_wr_idx_ok[l] = lane_r[l].txn_id[TXN_IDX_W-1:0] < TXN_IDX_W'(NUM_WR);
      lane_is_retry[l]  = lane_valid_r[l] && (lane_r[l].kind == RSP_RETRY);
      lane_is_grant[l]  = lane_valid_r[l] && (lane_r[l].kind == RSP_CREDIT_GRANT);
      lane_is_wr_rsp[l] = lane_valid_r[l]
                          && ((lane_r[l].kind == RSP_WRITE_GRANT) || (lane_r[l].kind == RSP_COMP));
      lane_retry_ok[l]  = lane_is_retry[l]
                          && ((lane_r[l].cls == CLASS_WRITE) == lane_write_txn[l])
                          && (lane_write_txn[l] ? lane_wr_idx_ok[l] : lane_rd_idx_ok[l]);
    end
  end

  // Find responses sampled no later than the home sampled their request. The tracker state
  // already shows such a request as sent, so the lane is dropped here.
  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      lane_early[l] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (i_req_recent_valid[s] && (i_req_recent_write[s] == lane_write_txn[l])
            && (i_req_recent_idx[s] == lane_r[l].txn_id[TXN_IDX_W-1:0])) begin
          lane_early[l] = 1'b1;
        end
      end
    end
  end

  // Route to the trackers, leaving credit grants to the next stage
  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      o_wr_rsp_valid[l]   = ((lane_is_wr_rsp[l] && lane_write_txn[l] && lane_wr_idx_ok[l])
                             || (lane_retry_ok[l] && lane_write_txn[l])) && !lane_early[l];
      o_wr_rsp[l]         = lane_r[l];
      o_rd_retry_valid[l] = lane_retry_ok[l] && !lane_write_txn[l] && !lane_early[l];
      o_rd_retry_idx[l]   = lane_r[l].txn_id[RD_IDX_W-1:0];
      lane_err[l]         = lane_valid_r[l] && !o_wr_rsp_valid[l] && !o_rd_retry_valid[l]
                            && !lane_is_grant[l];
    end
  end

  // Count a retry only once its tracker has taken it. The verdict is registered to keep the
  // tracker state out of the counter path, and the grants wait a cycle with it, so that a grant
  // still meets a retry that arrived in its own cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_taken_r <= '0;
      grant_valid_r <= '0;
    end else begin
      retry_taken_r[CLASS_READ]  <= i_rd_retry_ok & o_rd_retry_valid;
      retry_taken_r[CLASS_WRITE] <= i_wr_retry_ok & o_wr_rsp_valid & lane_is_retry;
      grant_valid_r              <= lane_is_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < RSP_LANES; l++) begin
      if (lane_is_grant[l]) begin
        grant_cls_r[l] <= lane_r[l].cls;
      end
    end
  end

  // Count retries of each class taken before or beside a grant
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      retry_avail[c] = retry_cnt_r[c];
      for (int l = 0; l < RSP_LANES; l++) begin
        if (retry_taken_r[c][l]) begin
          retry_avail[c] = retry_avail[c] + 1'b1;
        end
      end
    end
  end

  // Accept a credit grant only against an outstanding retry
  always_comb begin
    grant_used = '0;
    lane_grant_ok = '0;
    for (int l = 0; l < RSP_LANES; l++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (grant_valid_r[l] && (grant_cls_r[l] == req_class_e'(c)) && (retry_avail[c] > grant_used[c])) begin
          lane_grant_ok[l] = 1'b1;
          grant_used[c] = grant_used[c] + 1'b1;
        end
      end
      grant_err[l] = grant_valid_r[l] && !lane_grant_ok[l];
    end
  end

  assign o_err = |{lane_err, grant_err};

  // Outstanding retries and protocol credits per class
  assign resend_take[CLASS_READ]  = i_rd_resend_take;
  assign resend_take[CLASS_WRITE] = i_wr_resend_take;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      retry_cnt_nxt[c]  = retry_avail[c] - grant_used[c];
      credit_cnt_nxt[c] = credit_cnt_r[c] + grant_used[c] - CNT_W'(resend_take[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_cnt_r  <= '0;
      credit_cnt_r <= '0;
    end else begin
      retry_cnt_r  <= retry_cnt_nxt;
      credit_cnt_r <= credit_cnt_nxt;
    end
  end

  // Use an accepted grant in its own cycle, from registers only
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      grant_early[c] = 1'b0;
      for (int l = 0; l < RSP_LANES; l++) begin
        if (grant_valid_r[l] && (grant_cls_r[l] == req_class_e'(c))
            && ((retry_cnt_r[c] != '0) || (retry_taken_r[c] != '0))) begin
          grant_early[c] = 1'b1;
        end
      end
    end
  end

  assign o_rd_credit_avail = (credit_cnt_r[CLASS_READ] != '0) || grant_early[CLASS_READ];
  assign o_wr_credit_avail = (credit_cnt_r[CLASS_WRITE] != '0) || grant_early[CLASS_WRITE];

  // Return one credit per lane for every flit consumed
  for (genvar l = 0; l < RSP_LANES; l++) begin : g_lane_return
    clb_link_return #(
      .CREDITS (RXRSP_CREDITS),
      .MAX_FREE(1)
    ) u_return (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_free (lane_valid_r[l]),
      .o_lcrd (o_rxrsp_lcrd[l])
    );
  end

`ifndef SYNTHESIS
  logic [NUM_CLASSES-1:0] grant_used_any;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      grant_used_any[c] = (grant_used[c] != '0);
    end
  end

  rd_resend_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_resend_take |-> o_rd_credit_avail);
  wr_resend_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resend_take |-> o_wr_credit_avail);
  early_used_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant_early & ~grant_used_any) == '0);
  route_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wr_rsp_valid & o_rd_retry_valid) == '0);
  rd_taken_routed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_retry_ok & ~o_rd_retry_valid) == '0);
  wr_taken_routed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr_retry_ok & ~(o_wr_rsp_valid & lane_is_retry)) == '0);
  early_dropped_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((lane_valid_r & lane_early & ~lane_is_grant) & ~lane_err) == '0);
`endif

endmodule

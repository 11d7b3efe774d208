// Write response check

module clb_wr_rsp
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int NUM_WR = 64,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // WriteGrant, Comp and write Retry from the link
  input  logic [RSP_LANES-1:0]   i_rsp_valid,
  input  rxrsp_t [RSP_LANES-1:0] i_rsp,

  // Tracker state
  input  logic [NUM_WR-1:0]      i_valid,
  input  logic [NUM_WR-1:0]      i_outstanding,
  input  logic [NUM_WR-1:0]      i_allow_retry,
  input  logic [NUM_WR-1:0]      i_granted,
  input  logic [NUM_WR-1:0]      i_delivered,
  input  logic [NUM_WR-1:0]      i_comp,

  // Responses taken, one per tracker at most
  output logic [NUM_WR-1:0]      o_grant_vec,
  output logic [NUM_WR-1:0]      o_comp_vec,
  output logic [NUM_WR-1:0]      o_comp_err_vec,
  output logic [NUM_WR-1:0]      o_retry_vec,
  output logic [NUM_WR-1:0]      o_lane0_grant_vec,
  output logic [RSP_LANES-1:0]   o_retry_ok,

  // A response was dropped
  output logic                   o_unexpected
);

  logic [RSP_LANES-1:0][NUM_WR-1:0]   lane_vec;
  logic [RSP_LANES-1:0][WR_IDX_W-1:0] lane_idx;
  logic [RSP_LANES-1:0]               lane_in_range;
  logic [RSP_LANES-1:0][NUM_WR-1:0]   state_grant;
  logic [RSP_LANES-1:0][NUM_WR-1:0]   state_comp;
  logic [RSP_LANES-1:0][NUM_WR-1:0]   state_retry;
  logic [RSP_LANES-1:0][NUM_WR-1:0]   lane_keep;
  logic [RSP_LANES-1:0][NUM_WR-1:0]   lane_grant;
  logic [RSP_LANES-1:0][NUM_WR-1:0]   lane_comp;
  logic [RSP_LANES-1:0][NUM_WR-1:0]   lane_retry;
  logic [RSP_LANES-1:0]               lane_drop;
  logic [NUM_WR-1:0]                  grant_vec;
  logic [NUM_WR-1:0]                  comp_vec;
  logic [NUM_WR-1:0]                  retry_vec;
  logic [NUM_WR-1:0]                  err_vec;
  logic                               unexpected_r;

  // Check each response against the state of its tracker. The checks are made per tracker,
  // because a Comp taken here is acknowledged in the same cycle.
  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      lane_idx[l]      = i_rsp[l].txn_id[WR_IDX_W-1:0];
      lane_in_range[l] = i_rsp[l].txn_id[TXN_ID_W-1] &&
                         (i_rsp[l].txn_id[TXN_IDX_W-1:0] < TXN_IDX_W'(NUM_WR));
      lane_vec[l]      = NUM_WR'(onehot_decode(i_rsp_valid[l] && lane_in_range[l], onehot_idx_t'(lane_idx[l])));

      state_grant[l] = lane_vec[l] & {NUM_WR{i_rsp[l].kind == RSP_WRITE_GRANT}} &
                       i_valid & i_outstanding & ~i_granted;
      state_comp[l]  = lane_vec[l] & {NUM_WR{i_rsp[l].kind == RSP_COMP}} & i_valid & i_granted & i_delivered &
                       ~i_comp;
      state_retry[l] = lane_vec[l] & {NUM_WR{i_rsp[l].kind == RSP_RETRY}} &
                       i_valid & i_outstanding & i_allow_retry & ~i_granted;
    end
  end

  // Drop a lane 1 response whose tracker takes its lane 0 response in the same cycle. The mask
  // is made per tracker to keep index compares and reductions off the take path.
  assign lane_keep[0] = '1;
  assign lane_keep[1] = ~(state_grant[0] | state_comp[0] | state_retry[0]);

  // Take the responses that pass, one per tracker at most
  always_comb begin
    grant_vec = '0;
    comp_vec  = '0;
    retry_vec = '0;
    err_vec   = '0;
    for (int l = 0; l < RSP_LANES; l++) begin
      lane_grant[l] = state_grant[l] & lane_keep[l];
      lane_comp[l]  = state_comp[l] & lane_keep[l];
      lane_retry[l] = state_retry[l] & lane_keep[l];

      grant_vec    = grant_vec | lane_grant[l];
      comp_vec     = comp_vec | lane_comp[l];
      retry_vec    = retry_vec | lane_retry[l];
      err_vec      = err_vec | (lane_comp[l] & {NUM_WR{i_rsp[l].err}});
      lane_drop[l] = i_rsp_valid[l] && !(|(lane_grant[l] | lane_comp[l] | lane_retry[l]));
    end
  end

  assign o_grant_vec       = grant_vec;
  assign o_comp_vec        = comp_vec;
  assign o_comp_err_vec    = err_vec;
  assign o_retry_vec       = retry_vec;
  assign o_lane0_grant_vec = lane_grant[0];

  // Report the retries taken, per lane
  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      o_retry_ok[l] = |lane_retry[l];
    end
  end

  // Flag a dropped response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unexpected_r <= 1'b0;
    end else begin
      unexpected_r <= |lane_drop;
    end
  end

  assign o_unexpected = unexpected_r;

`ifndef SYNTHESIS
  one_response_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((grant_vec & comp_vec) | (grant_vec & retry_vec) | (comp_vec & retry_vec)) == '0);
  err_with_comp_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (err_vec & ~comp_vec) == '0);
`endif

endmodule

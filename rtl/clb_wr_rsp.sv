// Write response check

module clb_wr_rsp
  import clb_pkg::*;
  import clb_link_pkg::*;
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
  input  logic [NUM_WR-1:0]      i_comp,

  // Responses taken, one per tracker at most
  output logic [NUM_WR-1:0]      o_grant_vec,
  output logic [NUM_WR-1:0]      o_comp_vec,
  output logic [NUM_WR-1:0]      o_retry_vec,
  output logic [NUM_WR-1:0]      o_lane0_grant_vec,
  output logic [NUM_WR-1:0]      o_lane0_comp_vec,

  // A response was dropped
  output logic                   o_unexpected
);

  logic [RSP_LANES-1:0][NUM_WR-1:0]   lane_vec;
  logic [RSP_LANES-1:0][WR_IDX_W-1:0] lane_idx;
  logic [RSP_LANES-1:0]               lane_in_range;
  logic [RSP_LANES-1:0]               lane_take;
  logic [RSP_LANES-1:0]               lane_drop;
  logic [NUM_WR-1:0]                  grant_vec;
  logic [NUM_WR-1:0]                  comp_vec;
  logic [NUM_WR-1:0]                  retry_vec;
  logic [NUM_WR-1:0]                  lane0_grant_vec;
  logic [NUM_WR-1:0]                  lane0_comp_vec;
  logic                               unexpected_r;

  // Decode an index when enabled
  function automatic logic [NUM_WR-1:0] decode(input logic enable, input logic [WR_IDX_W-1:0] idx);
    logic [NUM_WR-1:0] vec;
    vec = '0;
    vec[idx] = enable;
    return vec;
  endfunction

  // Check each response against the state of its tracker
  always_comb begin
    grant_vec       = '0;
    comp_vec        = '0;
    retry_vec       = '0;
    lane0_grant_vec = '0;
    lane0_comp_vec  = '0;
    for (int l = 0; l < RSP_LANES; l++) begin
      lane_idx[l]      = i_rsp[l].txn_id[WR_IDX_W-1:0];
      lane_in_range[l] = i_rsp[l].txn_id[TXN_ID_W-1] &&
                         (i_rsp[l].txn_id[TXN_IDX_W-1:0] < TXN_IDX_W'(NUM_WR));
      lane_vec[l]      = decode(i_rsp_valid[l] && lane_in_range[l], lane_idx[l]);
      unique case (i_rsp[l].kind)
        RSP_WRITE_GRANT: begin
          lane_take[l] = |(lane_vec[l] & i_valid & i_outstanding & ~i_granted);
        end
        RSP_COMP: begin
          lane_take[l] = |(lane_vec[l] & i_valid & i_granted & ~i_comp);
        end
        RSP_RETRY: begin
          lane_take[l] = |(lane_vec[l] & i_valid & i_outstanding & i_allow_retry & ~i_granted);
        end
        default: begin
          lane_take[l] = 1'b0;
        end
      endcase

      // Two responses for one tracker in a cycle never come from a legal home
      if ((l > 0) && i_rsp_valid[0] && (lane_idx[0] == lane_idx[l])) begin
        lane_take[l] = 1'b0;
      end

      lane_drop[l] = i_rsp_valid[l] && !lane_take[l];
      if (lane_take[l]) begin
        unique case (i_rsp[l].kind)
          RSP_WRITE_GRANT: grant_vec = grant_vec | lane_vec[l];
          RSP_COMP:        comp_vec = comp_vec | lane_vec[l];
          RSP_RETRY:       retry_vec = retry_vec | lane_vec[l];
          default:         ;
        endcase
        if (l == 0) begin
          lane0_grant_vec = (i_rsp[0].kind == RSP_WRITE_GRANT) ? lane_vec[0] : '0;
          lane0_comp_vec  = (i_rsp[0].kind == RSP_COMP) ? lane_vec[0] : '0;
        end
      end
    end
  end

  assign o_grant_vec       = grant_vec;
  assign o_comp_vec        = comp_vec;
  assign o_retry_vec       = retry_vec;
  assign o_lane0_grant_vec = lane0_grant_vec;
  assign o_lane0_comp_vec  = lane0_comp_vec;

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
  lane0_taken_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((lane0_grant_vec & ~grant_vec) | (lane0_comp_vec & ~comp_vec)) == '0);
`endif

endmodule

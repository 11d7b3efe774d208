// Read trackers and reorder buffer

module clb_rd_trk
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // Free tracker offer and allocation
  output logic                 o_free_valid,
  output logic [RD_IDX_W-1:0]  o_free_idx,
  input  logic                 i_alloc_rd,
  input  logic [RD_IDX_W-1:0]  i_alloc_rd_idx,
  input  line_desc_t           i_alloc_desc,

  // Strong-mode hazard, valid in the allocation cycle
  input  logic                 i_hold_valid,
  input  logic [WR_IDX_W-1:0]  i_hold_idx,
  input  logic [NUM_WR-1:0]    i_done_vec,

  // Check result
  input  logic                 i_chk_valid,
  input  logic [RD_IDX_W-1:0]  i_chk_idx,
  input  logic                 i_chk_pass,
  input  logic                 i_chk_snoop,

  // Request to TXREQ; a resend needs a read credit
  output logic                 o_req_valid,
  input  logic                 i_req_ready,
  output txreq_t               o_req,
  output logic                 o_req_resend,
  input  logic                 i_credit_avail,

  // Read retries
  input  logic [RSP_LANES-1:0] i_retry_valid,
  input  logic [RSP_LANES-1:0][RD_IDX_W-1:0] i_retry_idx,

  // Read data flits
  input  logic                 i_rxdat_valid,
  output logic                 o_rxdat_ready,
  input  rxdat_t               i_rxdat,
  input  logic [DATA_W-1:0]    i_rxdat_data,

  // Lines in ID order to the R sequencer
  output logic                 o_rline_valid,
  input  logic                 i_rline_ready,
  output logic [RD_IDX_W-1:0]  o_rline_idx,
  output logic [LINE_W-1:0]    o_rline_data,
  output logic                 o_rline_err,

  // Tracker freed after its last beat
  input  logic                 i_rfree_valid,
  input  logic [RD_IDX_W-1:0]  i_rfree_idx,

  // Status
  output logic                 o_unaccepted,
  output logic                 o_unexpected
);

endmodule

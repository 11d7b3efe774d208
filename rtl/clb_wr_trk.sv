// Write trackers and ordering chains

module clb_wr_trk
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int NUM_WR = 64,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  input  logic                 i_strong,

  // Free tracker offer and allocation
  output logic                 o_free_valid,
  output logic [WR_IDX_W-1:0]  o_free_idx,
  input  logic                 i_alloc_wr,
  input  logic [WR_IDX_W-1:0]  i_alloc_wr_idx,
  input  line_desc_t           i_alloc_desc,

  // Same-line hold, valid in the allocation cycle
  input  logic                 i_hold_valid,
  input  logic [WR_IDX_W-1:0]  i_hold_idx,

  // Check result
  input  logic                 i_chk_valid,
  input  logic [WR_IDX_W-1:0]  i_chk_idx,
  input  logic                 i_chk_pass,
  input  logic                 i_chk_snoop,

  // Line data complete
  input  logic                 i_wdata_valid,
  input  logic [WR_IDX_W-1:0]  i_wdata_idx,
  input  logic                 i_wdata_full,

  // Request to TXREQ; a resend needs a write credit
  output logic                 o_req_valid,
  input  logic                 i_req_ready,
  output txreq_t               o_req,
  output logic                 o_req_resend,
  input  logic                 i_credit_avail,

  // Write responses: WriteGrant, Comp and write Retry
  input  logic [RSP_LANES-1:0] i_rsp_valid,
  input  rxrsp_t [RSP_LANES-1:0] i_rsp,

  // Data send commands
  output logic                 o_dsend_valid,
  input  logic                 i_dsend_ready,
  output logic [WR_IDX_W-1:0]  o_dsend_idx,
  output logic [DBID_W-1:0]    o_dsend_dbid,

  // CompAck
  output logic                 o_ack_valid,
  input  logic                 i_ack_ready,
  output txrsp_t               o_ack,

  // Line done, at most one a cycle
  output logic                 o_wdone_valid,
  output logic [BT_IDX_W-1:0]  o_wdone_bt_idx,
  output logic                 o_wdone_err,
  output logic                 o_wdone_last,

  // Event broadcasts
  output logic [NUM_WR-1:0]    o_geq_vec,
  output logic [NUM_WR-1:0]    o_done_vec,

  // Status
  output logic                 o_wait_data,
  output logic                 o_unaccepted,
  output logic                 o_busy,
  output logic                 o_unexpected
);

endmodule

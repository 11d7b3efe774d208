// Coherent link port

module clb_link
  import clb_pkg::*;
  import clb_link_pkg::*;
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

  // Read data to the read tracker
  output logic                 o_rxdat_valid,
  input  logic                 i_rxdat_ready,
  output rxdat_t               o_rxdat,
  output logic [DATA_W-1:0]    o_rxdat_data,

  // Write lines from the write buffer
  input  logic                 i_wline_valid,
  output logic                 o_wline_ready,
  input  logic [DBID_W-1:0]    i_wline_dbid,
  input  logic [LINE_W-1:0]    i_wline_data,
  input  logic [LINE_STRB_W-1:0] i_wline_strb,

  // CompAck
  input  logic                 i_ack_valid,
  output logic                 o_ack_ready,
  input  txrsp_t               i_ack,

  // Unexpected response seen
  output logic                 o_link_err
);

endmodule

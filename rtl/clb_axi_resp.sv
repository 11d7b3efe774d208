// R sequencer and B table

module clb_axi_resp
  import clb_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  localparam int RD_IDX_W = $clog2(NUM_RD)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // Read lines as they are allocated
  input  logic                i_alloc_rd,
  input  logic [RD_IDX_W-1:0] i_alloc_rd_idx,
  input  line_desc_t          i_alloc_desc,

  // B table entry reserved at AW acceptance
  output logic                o_bt_free_valid,
  output logic [BT_IDX_W-1:0] o_bt_free_idx,
  input  logic                i_bt_alloc,
  input  logic [ID_W-1:0]     i_bt_alloc_id,

  // Write lines done, in chain order
  input  logic                i_wdone_valid,
  input  logic [BT_IDX_W-1:0] i_wdone_bt_idx,
  input  logic                i_wdone_err,
  input  logic                i_wdone_last,

  // B
  output logic                o_bvalid,
  input  logic                i_bready,
  output logic [ID_W-1:0]     o_bid,
  output logic [RESP_W-1:0]   o_bresp,

  // Read lines in ID order
  input  logic                i_rline_valid,
  output logic                o_rline_ready,
  input  logic [RD_IDX_W-1:0] i_rline_idx,
  input  logic [LINE_W-1:0]   i_rline_data,
  input  logic                i_rline_err,

  // R
  output logic                o_rvalid,
  input  logic                i_rready,
  output logic [ID_W-1:0]     o_rid,
  output logic [DATA_W-1:0]   o_rdata,
  output logic [RESP_W-1:0]   o_rresp,
  output logic                o_rlast,

  // Read tracker freed after its last beat
  output logic                o_rfree_valid,
  output logic [RD_IDX_W-1:0] o_rfree_idx
);

endmodule

// W line assembly and write buffer

module clb_axi_wdat
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_WR = 64,
  localparam int STRB_W = DATA_W / 8,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // W
  input  logic                   i_wvalid,
  output logic                   o_wready,
  input  logic [DATA_W-1:0]      i_wdata,
  input  logic [STRB_W-1:0]      i_wstrb,
  input  logic                   i_wlast,

  // Burst geometry, pushed at AW acceptance
  input  logic                   i_aw_push,
  output logic                   o_aw_space,
  input  logic [11:0]            i_aw_addr,
  input  logic [LEN_W-1:0]       i_aw_len,
  input  logic [SIZE_W-1:0]      i_aw_size,
  input  logic [BURST_W-1:0]     i_aw_burst,

  // Write buffer slots, in allocation order
  input  logic                   i_alloc_wr,
  input  logic [WR_IDX_W-1:0]    i_alloc_wr_idx,

  // Line data complete
  output logic                   o_wdata_valid,
  output logic [WR_IDX_W-1:0]    o_wdata_idx,
  output logic                   o_wdata_full,

  // Data send commands
  input  logic                   i_dsend_valid,
  output logic                   o_dsend_ready,
  input  logic [WR_IDX_W-1:0]    i_dsend_idx,
  input  logic [DBID_W-1:0]      i_dsend_dbid,

  // Lines to the link
  output logic                   o_wline_valid,
  input  logic                   i_wline_ready,
  output logic [DBID_W-1:0]      o_wline_dbid,
  output logic [LINE_W-1:0]      o_wline_data,
  output logic [LINE_STRB_W-1:0] o_wline_strb
);

endmodule

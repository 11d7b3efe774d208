// AXI slave port

module clb_axi_in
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
  input  logic                i_clk,
  input  logic                i_rst_n,

  // AW
  input  logic                i_awvalid,
  output logic                o_awready,
  input  logic [ID_W-1:0]     i_awid,
  input  logic [ADDR_W-1:0]   i_awaddr,
  input  logic [LEN_W-1:0]    i_awlen,
  input  logic [SIZE_W-1:0]   i_awsize,
  input  logic [BURST_W-1:0]  i_awburst,
  input  logic [PROT_W-1:0]   i_awprot,
  input  logic [USER_W-1:0]   i_awuser,

  // W
  input  logic                i_wvalid,
  output logic                o_wready,
  input  logic [DATA_W-1:0]   i_wdata,
  input  logic [STRB_W-1:0]   i_wstrb,
  input  logic                i_wlast,

  // B
  output logic                o_bvalid,
  input  logic                i_bready,
  output logic [ID_W-1:0]     o_bid,
  output logic [RESP_W-1:0]   o_bresp,

  // AR
  input  logic                i_arvalid,
  output logic                o_arready,
  input  logic [ID_W-1:0]     i_arid,
  input  logic [ADDR_W-1:0]   i_araddr,
  input  logic [LEN_W-1:0]    i_arlen,
  input  logic [SIZE_W-1:0]   i_arsize,
  input  logic [BURST_W-1:0]  i_arburst,
  input  logic [PROT_W-1:0]   i_arprot,
  input  logic [USER_W-1:0]   i_aruser,

  // R
  output logic                o_rvalid,
  input  logic                i_rready,
  output logic [ID_W-1:0]     o_rid,
  output logic [DATA_W-1:0]   o_rdata,
  output logic [RESP_W-1:0]   o_rresp,
  output logic                o_rlast,

  // Mode and commit control from the checker
  input  logic                i_strong,
  input  logic                i_stop_rd,
  input  logic                i_stop_wr,

  // Free tracker offers
  input  logic                i_rd_free_valid,
  input  logic [RD_IDX_W-1:0] i_rd_free_idx,
  input  logic                i_wr_free_valid,
  input  logic [WR_IDX_W-1:0] i_wr_free_idx,

  // Allocation bus, at most one line a cycle
  output logic                o_alloc_rd,
  output logic                o_alloc_wr,
  output logic [RD_IDX_W-1:0] o_alloc_rd_idx,
  output logic [WR_IDX_W-1:0] o_alloc_wr_idx,
  output line_desc_t          o_alloc_desc,

  // Write line data complete, to the write tracker
  output logic                o_wdata_valid,
  output logic [WR_IDX_W-1:0] o_wdata_idx,
  output logic                o_wdata_full,

  // Data send commands from the write tracker
  input  logic                i_dsend_valid,
  output logic                o_dsend_ready,
  input  logic [WR_IDX_W-1:0] i_dsend_idx,
  input  logic [DBID_W-1:0]   i_dsend_dbid,

  // Write lines to the link
  output logic                o_wline_valid,
  input  logic                i_wline_ready,
  output logic [DBID_W-1:0]   o_wline_dbid,
  output logic [LINE_W-1:0]   o_wline_data,
  output logic [LINE_STRB_W-1:0] o_wline_strb,

  // Write lines done, in chain order
  input  logic                i_wdone_valid,
  input  logic [BT_IDX_W-1:0] i_wdone_bt_idx,
  input  logic                i_wdone_err,
  input  logic                i_wdone_last,

  // Read lines in ID order from the read tracker
  input  logic                i_rline_valid,
  output logic                o_rline_ready,
  input  logic [RD_IDX_W-1:0] i_rline_idx,
  input  logic [LINE_W-1:0]   i_rline_data,
  input  logic                i_rline_err,

  // Read tracker freed after its last beat
  output logic                o_rfree_valid,
  output logic [RD_IDX_W-1:0] o_rfree_idx
);

endmodule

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
  output logic                o_alloc_rd_pend,
  output logic [AW_SEQ_W-1:0] o_alloc_exit_seq,

  // Pending reads
  output logic [AW_SEQ_W-1:0] o_split_seq,
  input  logic                i_pend_chk,
  input  logic                i_rd_pend,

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
  output logic [WR_IDX_W-1:0] o_wline_idx,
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

  // Request side to W assembly
  logic                aw_space;
  logic                aw_push;
  logic [11:0]         aw_addr;
  logic [LEN_W-1:0]    aw_len;
  logic [SIZE_W-1:0]   aw_size;
  logic [BURST_W-1:0]  aw_burst;

  // Request side to B table
  logic                bt_free_valid;
  logic [BT_IDX_W-1:0] bt_free_idx;
  logic                bt_alloc;
  logic [ID_W-1:0]     bt_alloc_id;

  // AR and AW queues, splitters and allocation bus
  clb_axi_req #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_req (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_awvalid       (i_awvalid),
    .o_awready       (o_awready),
    .i_awid          (i_awid),
    .i_awaddr        (i_awaddr),
    .i_awlen         (i_awlen),
    .i_awsize        (i_awsize),
    .i_awburst       (i_awburst),
    .i_awprot        (i_awprot),
    .i_awuser        (i_awuser),
    .i_arvalid       (i_arvalid),
    .o_arready       (o_arready),
    .i_arid          (i_arid),
    .i_araddr        (i_araddr),
    .i_arlen         (i_arlen),
    .i_arsize        (i_arsize),
    .i_arburst       (i_arburst),
    .i_arprot        (i_arprot),
    .i_aruser        (i_aruser),
    .i_strong        (i_strong),
    .i_stop_rd       (i_stop_rd),
    .i_stop_wr       (i_stop_wr),
    .i_rd_free_valid (i_rd_free_valid),
    .i_rd_free_idx   (i_rd_free_idx),
    .i_wr_free_valid (i_wr_free_valid),
    .i_wr_free_idx   (i_wr_free_idx),
    .o_alloc_rd      (o_alloc_rd),
    .o_alloc_wr      (o_alloc_wr),
    .o_alloc_rd_idx  (o_alloc_rd_idx),
    .o_alloc_wr_idx  (o_alloc_wr_idx),
    .o_alloc_desc    (o_alloc_desc),
    .o_alloc_rd_pend (o_alloc_rd_pend),
    .o_alloc_exit_seq(o_alloc_exit_seq),
    .o_split_seq     (o_split_seq),
    .i_pend_chk      (i_pend_chk),
    .i_rd_pend       (i_rd_pend),
    .i_bt_free_valid (bt_free_valid),
    .i_bt_free_idx   (bt_free_idx),
    .o_bt_alloc      (bt_alloc),
    .o_bt_alloc_id   (bt_alloc_id),
    .i_aw_space      (aw_space),
    .o_aw_push       (aw_push),
    .o_aw_addr       (aw_addr),
    .o_aw_len        (aw_len),
    .o_aw_size       (aw_size),
    .o_aw_burst      (aw_burst)
  );

  // W line assembly and write buffer
  clb_axi_wdat #(
    .DATA_W(DATA_W),
    .NUM_WR(NUM_WR)
  ) u_wdat (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_wvalid      (i_wvalid),
    .o_wready      (o_wready),
    .i_wdata       (i_wdata),
    .i_wstrb       (i_wstrb),
    .i_wlast       (i_wlast),
    .i_aw_push     (aw_push),
    .o_aw_space    (aw_space),
    .i_aw_addr     (aw_addr),
    .i_aw_len      (aw_len),
    .i_aw_size     (aw_size),
    .i_aw_burst    (aw_burst),
    .i_alloc_wr    (o_alloc_wr),
    .i_alloc_wr_idx(o_alloc_wr_idx),
    .o_wdata_valid (o_wdata_valid),
    .o_wdata_idx   (o_wdata_idx),
    .o_wdata_full  (o_wdata_full),
    .i_dsend_valid (i_dsend_valid),
    .o_dsend_ready (o_dsend_ready),
    .i_dsend_idx   (i_dsend_idx),
    .i_dsend_dbid  (i_dsend_dbid),
    .o_wline_valid (o_wline_valid),
    .i_wline_ready (i_wline_ready),
    .o_wline_idx   (o_wline_idx),
    .o_wline_dbid  (o_wline_dbid),
    .o_wline_data  (o_wline_data),
    .o_wline_strb  (o_wline_strb)
  );

  // R sequencer and B table
  clb_axi_resp #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_resp (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_alloc_rd     (o_alloc_rd),
    .i_alloc_rd_idx (o_alloc_rd_idx),
    .i_alloc_desc   (o_alloc_desc),
    .o_bt_free_valid(bt_free_valid),
    .o_bt_free_idx  (bt_free_idx),
    .i_bt_alloc     (bt_alloc),
    .i_bt_alloc_id  (bt_alloc_id),
    .i_wdone_valid  (i_wdone_valid),
    .i_wdone_bt_idx (i_wdone_bt_idx),
    .i_wdone_err    (i_wdone_err),
    .i_wdone_last   (i_wdone_last),
    .o_bvalid       (o_bvalid),
    .i_bready       (i_bready),
    .o_bid          (o_bid),
    .o_bresp        (o_bresp),
    .i_rline_valid  (i_rline_valid),
    .o_rline_ready  (o_rline_ready),
    .i_rline_idx    (i_rline_idx),
    .i_rline_data   (i_rline_data),
    .i_rline_err    (i_rline_err),
    .o_rvalid       (o_rvalid),
    .i_rready       (i_rready),
    .o_rid          (o_rid),
    .o_rdata        (o_rdata),
    .o_rresp        (o_rresp),
    .o_rlast        (o_rlast),
    .o_rfree_valid  (o_rfree_valid),
    .o_rfree_idx    (o_rfree_idx)
  );

endmodule

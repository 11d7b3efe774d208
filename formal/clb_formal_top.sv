// Formal harness around the bridge

module clb_formal_top
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  parameter int NUM_REGIONS = 2,
  parameter int NUM_IDS = 2,
  parameter int ACK_BOUND = 8,
  parameter bit BOUNDED = 1'b0,
  parameter bit DATA_TAGS = 1'b0,
  parameter bit HOLD_WDATA = 1'b0,
  parameter bit READS = 1'b1,
  parameter bit WRITES = 1'b1,
  localparam int STRB_W = DATA_W / 8,
  localparam int OUT_W = 4
) (
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_awvalid,
  input logic [ID_W-1:0]         i_awid,
  input logic [ADDR_W-1:0]       i_awaddr,
  input logic [LEN_W-1:0]        i_awlen,
  input logic [SIZE_W-1:0]       i_awsize,
  input logic [BURST_W-1:0]      i_awburst,
  input logic [PROT_W-1:0]       i_awprot,
  input logic [USER_W-1:0]       i_awuser,
  input logic                    i_wvalid,
  input logic [DATA_W-1:0]       i_wdata,
  input logic [STRB_W-1:0]       i_wstrb,
  input logic                    i_wlast,
  input logic                    i_bready,
  input logic                    i_arvalid,
  input logic [ID_W-1:0]         i_arid,
  input logic [ADDR_W-1:0]       i_araddr,
  input logic [LEN_W-1:0]        i_arlen,
  input logic [SIZE_W-1:0]       i_arsize,
  input logic [BURST_W-1:0]      i_arburst,
  input logic [PROT_W-1:0]       i_arprot,
  input logic [USER_W-1:0]       i_aruser,
  input logic                    i_rready,
  input logic                    i_psel,
  input logic                    i_penable,
  input logic                    i_pwrite,
  input logic [APB_ADDR_W-1:0]   i_paddr,
  input logic [APB_DATA_W-1:0]   i_pwdata,
  input logic [3:0]              i_pstrb,
  input logic [PROT_W-1:0]       i_pprot,
  input logic                    i_txreq_lcrd,
  input logic                    i_txdat_lcrd,
  input logic                    i_txrsp_lcrd,
  input logic [RSP_LANES-1:0]    i_rxrsp_valid,
  input rxrsp_t [RSP_LANES-1:0]  i_rxrsp,
  input logic                    i_rxdat_valid,
  input rxdat_t                  i_rxdat,
  input logic [DATA_W-1:0]       i_rxdat_data,
  input logic                    i_pick_wr,
  input logic                    i_pick_ar
);

  // Bridge outputs
  logic                    o_awready;
  logic                    o_wready;
  logic                    o_bvalid;
  logic [ID_W-1:0]         o_bid;
  logic [RESP_W-1:0]       o_bresp;
  logic                    o_arready;
  logic                    o_rvalid;
  logic [ID_W-1:0]         o_rid;
  logic [DATA_W-1:0]       o_rdata;
  logic [RESP_W-1:0]       o_rresp;
  logic                    o_rlast;
  logic                    o_pready;
  logic [APB_DATA_W-1:0]   o_prdata;
  logic                    o_pslverr;
  logic                    o_irq;
  logic                    o_txreq_valid;
  txreq_t                  o_txreq;
  logic                    o_txdat_valid;
  txdat_t                  o_txdat;
  logic [DATA_W-1:0]       o_txdat_data;
  logic [STRB_W-1:0]       o_txdat_be;
  logic                    o_txrsp_valid;
  txrsp_t                  o_txrsp;
  logic [RSP_LANES-1:0]    o_rxrsp_lcrd;
  logic                    o_rxdat_lcrd;

  // Channels of the class under test
  logic                    awvalid;
  logic                    wvalid;
  logic                    arvalid;
  logic                    rxdat_valid;

  // Home state
  logic [NUM_WR-1:0][2:0]        wr_state;
  logic [NUM_WR-1:0][DBID_W-1:0] wr_dbid;
  logic [NUM_WR-1:0]             dat_event;
  logic [NUM_WR-1:0]             ack_event;
  logic [NUM_IDS-1:0][OUT_W-1:0] ar_out;
  logic [LCRD_W-1:0]             txrsp_credits;

  // Tie off the unused class so that its state drops out of the model
  assign awvalid     = WRITES && i_awvalid;
  assign wvalid      = WRITES && i_wvalid;
  assign arvalid     = READS && i_arvalid;
  assign rxdat_valid = READS && i_rxdat_valid;

  clb_top #(
    .DATA_W     (DATA_W),
    .NUM_RD     (NUM_RD),
    .NUM_WR     (NUM_WR),
    .NUM_REGIONS(NUM_REGIONS)
  ) u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_awvalid    (awvalid),
    .o_awready    (o_awready),
    .i_awid       (i_awid),
    .i_awaddr     (i_awaddr),
    .i_awlen      (i_awlen),
    .i_awsize     (i_awsize),
    .i_awburst    (i_awburst),
    .i_awprot     (i_awprot),
    .i_awuser     (i_awuser),
    .i_wvalid     (wvalid),
    .o_wready     (o_wready),
    .i_wdata      (i_wdata),
    .i_wstrb      (i_wstrb),
    .i_wlast      (i_wlast),
    .o_bvalid     (o_bvalid),
    .i_bready     (i_bready),
    .o_bid        (o_bid),
    .o_bresp      (o_bresp),
    .i_arvalid    (arvalid),
    .o_arready    (o_arready),
    .i_arid       (i_arid),
    .i_araddr     (i_araddr),
    .i_arlen      (i_arlen),
    .i_arsize     (i_arsize),
    .i_arburst    (i_arburst),
    .i_arprot     (i_arprot),
    .i_aruser     (i_aruser),
    .o_rvalid     (o_rvalid),
    .i_rready     (i_rready),
    .o_rid        (o_rid),
    .o_rdata      (o_rdata),
    .o_rresp      (o_rresp),
    .o_rlast      (o_rlast),
    .i_psel       (i_psel),
    .i_penable    (i_penable),
    .i_pwrite     (i_pwrite),
    .i_paddr      (i_paddr),
    .i_pwdata     (i_pwdata),
    .i_pstrb      (i_pstrb),
    .i_pprot      (i_pprot),
    .o_pready     (o_pready),
    .o_prdata     (o_prdata),
    .o_pslverr    (o_pslverr),
    .o_irq        (o_irq),
    .o_txreq_valid(o_txreq_valid),
    .o_txreq      (o_txreq),
    .i_txreq_lcrd (i_txreq_lcrd),
    .o_txdat_valid(o_txdat_valid),
    .o_txdat      (o_txdat),
    .o_txdat_data (o_txdat_data),
    .o_txdat_be   (o_txdat_be),
    .i_txdat_lcrd (i_txdat_lcrd),
    .o_txrsp_valid(o_txrsp_valid),
    .o_txrsp      (o_txrsp),
    .i_txrsp_lcrd (i_txrsp_lcrd),
    .i_rxrsp_valid(i_rxrsp_valid),
    .i_rxrsp      (i_rxrsp),
    .o_rxrsp_lcrd (o_rxrsp_lcrd),
    .i_rxdat_valid(rxdat_valid),
    .i_rxdat      (i_rxdat),
    .i_rxdat_data (i_rxdat_data),
    .o_rxdat_lcrd (o_rxdat_lcrd)
  );

  clb_formal_env #(
    .DATA_W (DATA_W),
    .NUM_RD (NUM_RD),
    .NUM_WR (NUM_WR),
    .NUM_IDS(NUM_IDS),
    .BOUNDED   (BOUNDED),
    .DATA_TAGS (DATA_TAGS),
    .HOLD_WDATA(HOLD_WDATA),
    .READS     (READS),
    .WRITES    (WRITES)
  ) u_env (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_awvalid      (awvalid),
    .o_awready      (o_awready),
    .i_awid         (i_awid),
    .i_awaddr       (i_awaddr),
    .i_awlen        (i_awlen),
    .i_awsize       (i_awsize),
    .i_awburst      (i_awburst),
    .i_awprot       (i_awprot),
    .i_awuser       (i_awuser),
    .i_wvalid       (wvalid),
    .o_wready       (o_wready),
    .i_wdata        (i_wdata),
    .i_wstrb        (i_wstrb),
    .i_wlast        (i_wlast),
    .o_bvalid       (o_bvalid),
    .i_bready       (i_bready),
    .o_bid          (o_bid),
    .i_arvalid      (arvalid),
    .o_arready      (o_arready),
    .i_arid         (i_arid),
    .i_araddr       (i_araddr),
    .i_arlen        (i_arlen),
    .i_arsize       (i_arsize),
    .i_arburst      (i_arburst),
    .i_arprot       (i_arprot),
    .i_aruser       (i_aruser),
    .o_rvalid       (o_rvalid),
    .i_rready       (i_rready),
    .o_rid          (o_rid),
    .o_rlast        (o_rlast),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_pready       (o_pready),
    .o_txreq_valid  (o_txreq_valid),
    .o_txreq        (o_txreq),
    .i_txreq_lcrd   (i_txreq_lcrd),
    .o_txdat_valid  (o_txdat_valid),
    .o_txdat        (o_txdat),
    .i_txdat_lcrd   (i_txdat_lcrd),
    .o_txrsp_valid  (o_txrsp_valid),
    .o_txrsp        (o_txrsp),
    .i_txrsp_lcrd   (i_txrsp_lcrd),
    .i_rxrsp_valid  (i_rxrsp_valid),
    .i_rxrsp        (i_rxrsp),
    .o_rxrsp_lcrd   (o_rxrsp_lcrd),
    .i_rxdat_valid  (rxdat_valid),
    .i_rxdat        (i_rxdat),
    .i_rxdat_data   (i_rxdat_data),
    .o_rxdat_lcrd   (o_rxdat_lcrd),
    .o_wr_state     (wr_state),
    .o_wr_dbid      (wr_dbid),
    .o_dat_event    (dat_event),
    .o_ack_event    (ack_event),
    .o_ar_out       (ar_out),
    .o_txrsp_credits(txrsp_credits)
  );

  // Region table and ordering mode, symbolic and fixed after reset
  localparam int MASK_W = NUM_MASTERS;
  localparam int TABLE_W = NUM_REGIONS * (3 + TAG_W + MASK_W + LINE_ADDR_W + LINE_ADDR_W + 1) + 1;

  logic               table_held_r = 1'b0;
  logic [TABLE_W-1:0] table_r;
  logic [TABLE_W-1:0] table_now;

  assign table_now = {u_dut.u_check.u_regs.active_enable_r, u_dut.u_check.u_regs.active_secure_r,
                      u_dut.u_check.u_regs.active_snooped_r, u_dut.u_check.u_regs.active_tag_r,
                      u_dut.u_check.u_regs.active_mask_r, u_dut.u_check.u_regs.active_base_r,
                      u_dut.u_check.u_regs.active_limit_r, u_dut.u_check.u_regs.active_strong_r};

  always_ff @(posedge i_clk) begin
    table_held_r <= 1'b1;
    table_r      <= table_now;
  end

  always_comb begin
    if (table_held_r) assume (table_now == table_r);
    assume (!i_psel);
  end

  clb_formal_mon #(
    .DATA_W     (DATA_W),
    .NUM_RD     (NUM_RD),
    .NUM_WR     (NUM_WR),
    .NUM_REGIONS(NUM_REGIONS),
    .NUM_IDS    (NUM_IDS),
    .ACK_BOUND  (ACK_BOUND)
  ) u_mon (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_pick_wr      (i_pick_wr),
    .i_pick_ar      (i_pick_ar),
    .i_awvalid      (awvalid),
    .o_awready      (o_awready),
    .i_awid         (i_awid),
    .o_bvalid       (o_bvalid),
    .i_bready       (i_bready),
    .o_bid          (o_bid),
    .i_arvalid      (arvalid),
    .o_arready      (o_arready),
    .i_arid         (i_arid),
    .i_araddr       (i_araddr),
    .i_arlen        (i_arlen),
    .i_arsize       (i_arsize),
    .i_arburst      (i_arburst),
    .o_rvalid       (o_rvalid),
    .i_rready       (i_rready),
    .o_rid          (o_rid),
    .o_rdata        (o_rdata),
    .o_rresp        (o_rresp),
    .o_rlast        (o_rlast),
    .o_txreq_valid  (o_txreq_valid),
    .o_txreq        (o_txreq),
    .o_txdat_valid  (o_txdat_valid),
    .o_txdat        (o_txdat),
    .o_txrsp_valid  (o_txrsp_valid),
    .o_txrsp        (o_txrsp),
    .i_alloc_rd     (u_dut.alloc_rd),
    .i_alloc_wr     (u_dut.alloc_wr),
    .i_alloc_rd_idx (u_dut.alloc_rd_idx),
    .i_alloc_wr_idx (u_dut.alloc_wr_idx),
    .i_alloc_desc   (u_dut.alloc_desc),
    .i_strong       (u_dut.strong_mode),
    .i_region_enable(u_dut.u_check.u_regs.active_enable_r),
    .i_region_secure(u_dut.u_check.u_regs.active_secure_r),
    .i_region_tag   (u_dut.u_check.u_regs.active_tag_r),
    .i_region_mask  (u_dut.u_check.u_regs.active_mask_r),
    .i_region_base  (u_dut.u_check.u_regs.active_base_r),
    .i_region_limit (u_dut.u_check.u_regs.active_limit_r),
    .i_wr_state     (wr_state),
    .i_dat_event    (dat_event),
    .i_ack_event    (ack_event),
    .i_ar_out       (ar_out)
  );

endmodule

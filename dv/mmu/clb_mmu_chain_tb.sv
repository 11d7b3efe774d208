// System MMU driving the bridge

// The shared tasks leave out the downstream slave model, which the bridge replaces here
`define CLB_MMU_CHAIN

module clb_mmu_chain_tb
  import clb_mmu_pkg::*;
  import clb_mmu_ref_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int ID_W = 8,
  parameter int NUM_TLB = 64,
  parameter int NUM_WC = 32,
  parameter int NUM_WALK = 4,
  parameter int NUM_AR = 16,
  parameter int NUM_AW = 16,
  parameter int NUM_IDT = 16,
  parameter int NUM_CTX = 8,
  localparam int NUM_RD = (DATA_W == 128) ? 48 : 96,
  localparam int NUM_WR = (DATA_W == 128) ? 32 : 64,
  localparam int NUM_REGIONS = (DATA_W == 128) ? 16 : 32,
  localparam int STRB_W = DATA_W / 8,
  localparam int DATA_BYTES = DATA_W / 8
);

  localparam bit TRACK_WRITTEN = 0;
  localparam string DOWNSTREAM_NAME = "home";

  `include "clb_mmu_harness.svh"

  // Bridge and home node below the MMU
  logic                                 txreq_valid;
  clb_link_pkg::txreq_t                 txreq;
  logic                                 txreq_lcrd;
  logic                                 txdat_valid;
  clb_link_pkg::txdat_t                 txdat;
  logic [DATA_W-1:0]                    txdat_data;
  logic [STRB_W-1:0]                    txdat_be;
  logic                                 txdat_lcrd;
  logic                                 txrsp_valid;
  clb_link_pkg::txrsp_t                 txrsp;
  logic                                 txrsp_lcrd;
  logic [clb_link_pkg::RSP_LANES-1:0]   rxrsp_valid;
  clb_link_pkg::rxrsp_t [clb_link_pkg::RSP_LANES-1:0] rxrsp;
  logic [clb_link_pkg::RSP_LANES-1:0]   rxrsp_lcrd;
  logic                                 rxdat_valid;
  clb_link_pkg::rxdat_t                 rxdat;
  logic [DATA_W-1:0]                    rxdat_data;
  logic                                 rxdat_lcrd;
  logic [31:0]                          bridge_prdata;
  logic                                 bridge_pready;
  logic                                 bridge_pslverr;
  logic                                 bridge_irq;

  clb_top #(
    .DATA_W      (DATA_W),
    .NUM_RD      (NUM_RD),
    .NUM_WR      (NUM_WR),
    .NUM_REGIONS (NUM_REGIONS)
  ) u_bridge (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_awvalid     (d_awvalid),
    .o_awready     (d_awready),
    .i_awid        (d_awid),
    .i_awaddr      (d_awaddr),
    .i_awlen       (d_awlen),
    .i_awsize      (d_awsize),
    .i_awburst     (d_awburst),
    .i_awprot      (d_awprot),
    .i_awuser      (d_awuser),
    .i_wvalid      (d_wvalid),
    .o_wready      (d_wready),
    .i_wdata       (d_wdata),
    .i_wstrb       (d_wstrb),
    .i_wlast       (d_wlast),
    .o_bvalid      (d_bvalid),
    .i_bready      (d_bready),
    .o_bid         (d_bid),
    .o_bresp       (d_bresp),
    .i_arvalid     (d_arvalid),
    .o_arready     (d_arready),
    .i_arid        (d_arid),
    .i_araddr      (d_araddr),
    .i_arlen       (d_arlen),
    .i_arsize      (d_arsize),
    .i_arburst     (d_arburst),
    .i_arprot      (d_arprot),
    .i_aruser      (d_aruser),
    .o_rvalid      (d_rvalid),
    .i_rready      (d_rready),
    .o_rid         (d_rid),
    .o_rdata       (d_rdata),
    .o_rresp       (d_rresp),
    .o_rlast       (d_rlast),
    .i_psel        (1'b0),
    .i_penable     (1'b0),
    .i_pwrite      (1'b0),
    .i_paddr       (12'h0),
    .i_pwdata      (32'h0),
    .i_pstrb       (4'h0),
    .i_pprot       (3'h0),
    .o_pready      (bridge_pready),
    .o_prdata      (bridge_prdata),
    .o_pslverr     (bridge_pslverr),
    .o_irq         (bridge_irq),
    .o_txreq_valid (txreq_valid),
    .o_txreq       (txreq),
    .i_txreq_lcrd  (txreq_lcrd),
    .o_txdat_valid (txdat_valid),
    .o_txdat       (txdat),
    .o_txdat_data  (txdat_data),
    .o_txdat_be    (txdat_be),
    .i_txdat_lcrd  (txdat_lcrd),
    .o_txrsp_valid (txrsp_valid),
    .o_txrsp       (txrsp),
    .i_txrsp_lcrd  (txrsp_lcrd),
    .i_rxrsp_valid (rxrsp_valid),
    .i_rxrsp       (rxrsp),
    .o_rxrsp_lcrd  (rxrsp_lcrd),
    .i_rxdat_valid (rxdat_valid),
    .i_rxdat       (rxdat),
    .i_rxdat_data  (rxdat_data),
    .o_rxdat_lcrd  (rxdat_lcrd)
  );

  clb_home #(
    .DATA_W (DATA_W),
    .NUM_RD (NUM_RD),
    .NUM_WR (NUM_WR)
  ) u_home (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_txreq_valid (txreq_valid),
    .i_txreq       (txreq),
    .o_txreq_lcrd  (txreq_lcrd),
    .i_txdat_valid (txdat_valid),
    .i_txdat       (txdat),
    .i_txdat_data  (txdat_data),
    .i_txdat_be    (txdat_be),
    .o_txdat_lcrd  (txdat_lcrd),
    .i_txrsp_valid (txrsp_valid),
    .i_txrsp       (txrsp),
    .o_txrsp_lcrd  (txrsp_lcrd),
    .o_rxrsp_valid (rxrsp_valid),
    .o_rxrsp       (rxrsp),
    .i_rxrsp_lcrd  (rxrsp_lcrd),
    .o_rxdat_valid (rxdat_valid),
    .o_rxdat       (rxdat),
    .o_rxdat_data  (rxdat_data),
    .i_rxdat_lcrd  (rxdat_lcrd)
  );

  // The home node's memory is the image under test
  function automatic void attach_memory();
  endfunction

  function automatic bit [7:0] image_byte(u64_t addr);
    return u_home.mem_peek(40'(addr));
  endfunction

  function automatic bit slave_idle();
    return u_home.idle();
  endfunction

  function automatic void slave_flush();
  endfunction

  function automatic int downstream_errors();
    return u_home.errors();
  endfunction

  function automatic string downstream_counts();
    return "";
  endfunction

  // Translated traffic through the bridge in two modes, checked in the home's memory
  task automatic test_chain();
    random_knobs();
    set_ctrl(1);
    wins.delete();
    setup_mode(MODE_NESTED, 0, 0, 1, 1, 1);
    setup_mode(MODE_S1, 1, 1, 1, 0, 0);
    for (int round = 0; round < 3; round++) begin
      random_traffic(150, 8, 50, 0);
      invalidate(INV_ALL);
      sync_wait();
    end
    wait_idle();
    check_all_records();
  endtask


  task automatic run_top_test(input string name, output bit found);
    found = 1;
    case (name)
      "mmu_chain": test_chain();
      default: found = 0;
    endcase
  endtask

endmodule

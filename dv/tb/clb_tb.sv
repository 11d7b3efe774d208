// Bridge top-level testbench

module clb_tb
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_ref_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  parameter int NUM_REGIONS = 32,
  localparam int STRB_W = DATA_W / 8,
  localparam int DATA_BYTES = DATA_W / 8,
  localparam int BEATS_PER_LINE = 512 / DATA_W
);

  // Clock, reset and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // AXI
  logic                   awvalid;
  logic                   awready;
  logic [ID_W-1:0]        awid;
  logic [ADDR_W-1:0]      awaddr;
  logic [LEN_W-1:0]       awlen;
  logic [SIZE_W-1:0]      awsize;
  logic [BURST_W-1:0]     awburst;
  logic [PROT_W-1:0]      awprot;
  logic [USER_W-1:0]      awuser;
  logic                   wvalid;
  logic                   wready;
  logic [DATA_W-1:0]      wdata;
  logic [STRB_W-1:0]      wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [ID_W-1:0]        bid;
  logic [RESP_W-1:0]      bresp;
  logic                   arvalid;
  logic                   arready;
  logic [ID_W-1:0]        arid;
  logic [ADDR_W-1:0]      araddr;
  logic [LEN_W-1:0]       arlen;
  logic [SIZE_W-1:0]      arsize;
  logic [BURST_W-1:0]     arburst;
  logic [PROT_W-1:0]      arprot;
  logic [USER_W-1:0]      aruser;
  logic                   rvalid;
  logic                   rready;
  logic [ID_W-1:0]        rid;
  logic [DATA_W-1:0]      rdata;
  logic [RESP_W-1:0]      rresp;
  logic                   rlast;

  // APB
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [APB_ADDR_W-1:0]  paddr;
  logic [APB_DATA_W-1:0]  pwdata;
  logic [3:0]             pstrb;
  logic [PROT_W-1:0]      pprot;
  logic                   pready;
  logic [APB_DATA_W-1:0]  prdata;
  logic                   pslverr;
  logic                   irq;

  // Link
  logic                   txreq_valid;
  txreq_t                 txreq;
  logic                   txreq_lcrd;
  logic                   txdat_valid;
  txdat_t                 txdat;
  logic [DATA_W-1:0]      txdat_data;
  logic [STRB_W-1:0]      txdat_be;
  logic                   txdat_lcrd;
  logic                   txrsp_valid;
  txrsp_t                 txrsp;
  logic                   txrsp_lcrd;
  logic [RSP_LANES-1:0]   rxrsp_valid;
  rxrsp_t [RSP_LANES-1:0] rxrsp;
  logic [RSP_LANES-1:0]   rxrsp_lcrd;
  logic                   rxdat_valid;
  rxdat_t                 rxdat;
  logic [DATA_W-1:0]      rxdat_data;
  logic                   rxdat_lcrd;

  clb_top #(
    .DATA_W      (DATA_W),
    .NUM_RD      (NUM_RD),
    .NUM_WR      (NUM_WR),
    .NUM_REGIONS (NUM_REGIONS)
  ) u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_awvalid     (awvalid),
    .o_awready     (awready),
    .i_awid        (awid),
    .i_awaddr      (awaddr),
    .i_awlen       (awlen),
    .i_awsize      (awsize),
    .i_awburst     (awburst),
    .i_awprot      (awprot),
    .i_awuser      (awuser),
    .i_wvalid      (wvalid),
    .o_wready      (wready),
    .i_wdata       (wdata),
    .i_wstrb       (wstrb),
    .i_wlast       (wlast),
    .o_bvalid      (bvalid),
    .i_bready      (bready),
    .o_bid         (bid),
    .o_bresp       (bresp),
    .i_arvalid     (arvalid),
    .o_arready     (arready),
    .i_arid        (arid),
    .i_araddr      (araddr),
    .i_arlen       (arlen),
    .i_arsize      (arsize),
    .i_arburst     (arburst),
    .i_arprot      (arprot),
    .i_aruser      (aruser),
    .o_rvalid      (rvalid),
    .i_rready      (rready),
    .o_rid         (rid),
    .o_rdata       (rdata),
    .o_rresp       (rresp),
    .o_rlast       (rlast),
    .i_psel        (psel),
    .i_penable     (penable),
    .i_pwrite      (pwrite),
    .i_paddr       (paddr),
    .i_pwdata      (pwdata),
    .i_pstrb       (pstrb),
    .i_pprot       (pprot),
    .o_pready      (pready),
    .o_prdata      (prdata),
    .o_pslverr     (pslverr),
    .o_irq         (irq),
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

  // Write tracker occupancy, reported by the performance tests
  // A netlist has no tracker hierarchy, so gate-level runs leave the probe out.
`ifndef CLB_NETLIST
  clb_wr_occupancy #(
    .NUM_WR (NUM_WR)
  ) u_wr_occ (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_valid      (u_dut.u_wr_trk.valid_r),
    .i_checked    (u_dut.u_wr_trk.checked_r),
    .i_pass       (u_dut.u_wr_trk.pass_r),
    .i_data       (u_dut.u_wr_trk.data_r),
    .i_elder_sent (u_dut.u_wr_trk.elder_sent_r),
    .i_hold       (u_dut.u_wr_trk.hold_r),
    .i_sent       (u_dut.u_wr_trk.sent_r),
    .i_retried    (u_dut.u_wr_trk.retried_r),
    .i_granted    (u_dut.u_wr_trk.granted_r),
    .i_comp       (u_dut.u_wr_trk.comp_r),
    .i_elder_done (u_dut.u_wr_trk.elder_done_r),
    .i_done       (u_dut.u_wr_trk.o_done_vec),
    .i_dbid       (u_dut.u_wr_trk.dbid_r),
    .i_txdat_valid(txdat_valid),
    .i_txdat      (txdat)
  );
`endif

  clb_axi_master #(
    .DATA_W (DATA_W)
  ) u_axi (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_awvalid (awvalid),
    .i_awready (awready),
    .o_awid    (awid),
    .o_awaddr  (awaddr),
    .o_awlen   (awlen),
    .o_awsize  (awsize),
    .o_awburst (awburst),
    .o_awprot  (awprot),
    .o_awuser  (awuser),
    .o_wvalid  (wvalid),
    .i_wready  (wready),
    .o_wdata   (wdata),
    .o_wstrb   (wstrb),
    .o_wlast   (wlast),
    .i_bvalid  (bvalid),
    .o_bready  (bready),
    .o_arvalid (arvalid),
    .i_arready (arready),
    .o_arid    (arid),
    .o_araddr  (araddr),
    .o_arlen   (arlen),
    .o_arsize  (arsize),
    .o_arburst (arburst),
    .o_arprot  (arprot),
    .o_aruser  (aruser),
    .i_rvalid  (rvalid),
    .o_rready  (rready),
    .i_rid     (rid),
    .i_rlast   (rlast)
  );

  clb_apb_master u_apb (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_pready  (pready),
    .i_prdata  (prdata),
    .i_pslverr (pslverr)
  );

  // Test plan cover points
`ifndef CLB_NETLIST
  clb_cover #(
    .DATA_W      (DATA_W),
    .NUM_RD      (NUM_RD),
    .NUM_WR      (NUM_WR),
    .NUM_REGIONS (NUM_REGIONS)
  ) u_cover (
    .i_clk   (clk),
    .i_rst_n (rst_n)
  );
`endif

  // Reference model and error count
  clb_ref_model model;
  int error_count;
  string test_name;

  function automatic void tb_error(string msg);
    error_count++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic int total_errors();
    return error_count + model.errors + u_home.errors();
  endfunction

  `include "clb_scoreboard.svh"

  `include "clb_tb_tasks.svh"

  // Watchdog
  always @(posedge clk) begin
    if (cycle == watchdog) begin
      $display("[%0d] ERROR watchdog: test %s still running after %0d cycles", cycle, test_name, watchdog);
      $display("  model outstanding %0d, bfm busy %0b, home idle %0b", model.outstanding, u_axi.busy(),
               u_home.idle());
      $display("TEST %s FAIL (%0d errors)", test_name, total_errors() + 1);
      $fatal(1, "watchdog");
    end
  end

  `include "clb_tests.svh"
  `include "clb_tests_link.svh"
  `include "clb_tests_ext.svh"
  `include "clb_tests_commit.svh"
  `include "clb_tests_mut.svh"
  `include "clb_tests_pend.svh"
  `include "clb_tests_cov.svh"
  `include "clb_tests_fail_wait.svh"
  `include "clb_tests_early.svh"

  // Test dispatcher
  initial begin
    bit found;
    rst_n = 1'b0;
    cycle = 0;
    error_count = 0;
    model = new(DATA_BYTES, NUM_RD, NUM_WR, NUM_REGIONS);
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 400000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "test_smoke";
    $display("TEST %s starting (DATA_W %0d, NUM_RD %0d, NUM_WR %0d, NUM_REGIONS %0d)", test_name, DATA_W,
             NUM_RD, NUM_WR, NUM_REGIONS);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_tb_test(test_name, found);
    if (!found) run_link_test(test_name, found);
    if (!found) run_ext_test(test_name, found);
    if (!found) run_commit_test(test_name, found);
    if (!found) run_mut_test(test_name, found);
    if (!found) run_pend_test(test_name, found);
    if (!found) run_cov_test(test_name, found);
    if (!found) run_fail_wait_test(test_name, found);
    if (!found) run_early_test(test_name, found);
    if (!found) begin
      $display("TEST %s FAIL (unknown test)", test_name);
      $fatal(1, "unknown test %s", test_name);
    end else begin
      end_checks();
      if (total_errors() == 0) begin
        $display("TEST %s PASS", test_name);
        $finish;
      end else begin
        $display("TEST %s FAIL (%0d errors)", test_name, total_errors());
        $fatal(1, "test failed");
      end
    end
  end

endmodule

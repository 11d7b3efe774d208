// Home node top-level testbench

module clb_hn_tb
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
  import clb_hn_ref_pkg::*;
  import clb_hn_agent_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_IO = 2,
  parameter int NUM_CPU = 4,
  parameter int NUM_HT = 128,
  parameter int NUM_EVT = 8,
  parameter int SF_SETS = 2048,
  parameter int SF_WAYS = 8,
  localparam int STRB_W = DATA_W / 8,
  localparam int BEATS = LINE_W / DATA_W
);

  // Clock, reset and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog;
  longint reset_end;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // I/O ports
  logic   [NUM_IO-1:0]                io_txreq_valid;
  txreq_t [NUM_IO-1:0]                io_txreq;
  logic   [NUM_IO-1:0]                io_txreq_lcrd;
  logic   [NUM_IO-1:0]                io_txdat_valid;
  txdat_t [NUM_IO-1:0]                io_txdat;
  logic   [NUM_IO-1:0][DATA_W-1:0]    io_txdat_data;
  logic   [NUM_IO-1:0][STRB_W-1:0]    io_txdat_be;
  logic   [NUM_IO-1:0]                io_txdat_lcrd;
  logic   [NUM_IO-1:0]                io_txrsp_valid;
  txrsp_t [NUM_IO-1:0]                io_txrsp;
  logic   [NUM_IO-1:0]                io_txrsp_lcrd;
  logic   [NUM_IO-1:0][RSP_LANES-1:0] io_rxrsp_valid;
  rxrsp_t [NUM_IO-1:0][RSP_LANES-1:0] io_rxrsp;
  logic   [NUM_IO-1:0][RSP_LANES-1:0] io_rxrsp_lcrd;
  logic   [NUM_IO-1:0]                io_rxdat_valid;
  rxdat_t [NUM_IO-1:0]                io_rxdat;
  logic   [NUM_IO-1:0][DATA_W-1:0]    io_rxdat_data;
  logic   [NUM_IO-1:0]                io_rxdat_lcrd;

  // Cache ports
  logic   [NUM_CPU-1:0]               cpu_txreq_valid;
  creq_t  [NUM_CPU-1:0]               cpu_txreq;
  logic   [NUM_CPU-1:0]               cpu_txreq_lcrd;
  logic   [NUM_CPU-1:0]               cpu_txdat_valid;
  cdat_t  [NUM_CPU-1:0]               cpu_txdat;
  logic   [NUM_CPU-1:0][DATA_W-1:0]   cpu_txdat_data;
  logic   [NUM_CPU-1:0][STRB_W-1:0]   cpu_txdat_be;
  logic   [NUM_CPU-1:0]               cpu_txdat_lcrd;
  logic   [NUM_CPU-1:0]               cpu_txrsp_valid;
  crsp_t  [NUM_CPU-1:0]               cpu_txrsp;
  logic   [NUM_CPU-1:0]               cpu_txrsp_lcrd;
  logic   [NUM_CPU-1:0]               cpu_rxrsp_valid;
  chrsp_t [NUM_CPU-1:0]               cpu_rxrsp;
  logic   [NUM_CPU-1:0]               cpu_rxrsp_lcrd;
  logic   [NUM_CPU-1:0]               cpu_rxdat_valid;
  chdat_t [NUM_CPU-1:0]               cpu_rxdat;
  logic   [NUM_CPU-1:0][DATA_W-1:0]   cpu_rxdat_data;
  logic   [NUM_CPU-1:0]               cpu_rxdat_lcrd;
  logic   [NUM_CPU-1:0]               cpu_rxsnp_valid;
  csnp_t  [NUM_CPU-1:0]               cpu_rxsnp;
  logic   [NUM_CPU-1:0]               cpu_rxsnp_lcrd;

  // Memory
  logic                  m_awvalid;
  logic                  m_awready;
  logic [MEM_ID_W-1:0]   m_awid;
  logic [ADDR_W-1:0]     m_awaddr;
  logic [LEN_W-1:0]      m_awlen;
  logic [SIZE_W-1:0]     m_awsize;
  logic [BURST_W-1:0]    m_awburst;
  logic [PROT_W-1:0]     m_awprot;
  logic [MEM_USER_W-1:0] m_awuser;
  logic                  m_wvalid;
  logic                  m_wready;
  logic [DATA_W-1:0]     m_wdata;
  logic [STRB_W-1:0]     m_wstrb;
  logic                  m_wlast;
  logic                  m_bvalid;
  logic                  m_bready;
  logic [MEM_ID_W-1:0]   m_bid;
  logic [RESP_W-1:0]     m_bresp;
  logic                  m_arvalid;
  logic                  m_arready;
  logic [MEM_ID_W-1:0]   m_arid;
  logic [ADDR_W-1:0]     m_araddr;
  logic [LEN_W-1:0]      m_arlen;
  logic [SIZE_W-1:0]     m_arsize;
  logic [BURST_W-1:0]    m_arburst;
  logic [PROT_W-1:0]     m_arprot;
  logic [MEM_USER_W-1:0] m_aruser;
  logic                  m_rvalid;
  logic                  m_rready;
  logic [MEM_ID_W-1:0]   m_rid;
  logic [DATA_W-1:0]     m_rdata;
  logic [RESP_W-1:0]     m_rresp;
  logic                  m_rlast;

  // APB
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [11:0]           paddr;
  logic [31:0]           pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [31:0]           prdata;
  logic                  pslverr;
  logic                  irq;

  clb_hn_top #(
    .DATA_W (DATA_W),
    .NUM_IO (NUM_IO),
    .NUM_CPU(NUM_CPU),
    .NUM_HT (NUM_HT),
    .NUM_EVT(NUM_EVT),
    .SF_SETS(SF_SETS),
    .SF_WAYS(SF_WAYS)
  ) u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_io_txreq_valid (io_txreq_valid),
    .i_io_txreq       (io_txreq),
    .o_io_txreq_lcrd  (io_txreq_lcrd),
    .i_io_txdat_valid (io_txdat_valid),
    .i_io_txdat       (io_txdat),
    .i_io_txdat_data  (io_txdat_data),
    .i_io_txdat_be    (io_txdat_be),
    .o_io_txdat_lcrd  (io_txdat_lcrd),
    .i_io_txrsp_valid (io_txrsp_valid),
    .i_io_txrsp       (io_txrsp),
    .o_io_txrsp_lcrd  (io_txrsp_lcrd),
    .o_io_rxrsp_valid (io_rxrsp_valid),
    .o_io_rxrsp       (io_rxrsp),
    .i_io_rxrsp_lcrd  (io_rxrsp_lcrd),
    .o_io_rxdat_valid (io_rxdat_valid),
    .o_io_rxdat       (io_rxdat),
    .o_io_rxdat_data  (io_rxdat_data),
    .i_io_rxdat_lcrd  (io_rxdat_lcrd),
    .i_cpu_txreq_valid(cpu_txreq_valid),
    .i_cpu_txreq      (cpu_txreq),
    .o_cpu_txreq_lcrd (cpu_txreq_lcrd),
    .i_cpu_txdat_valid(cpu_txdat_valid),
    .i_cpu_txdat      (cpu_txdat),
    .i_cpu_txdat_data (cpu_txdat_data),
    .i_cpu_txdat_be   (cpu_txdat_be),
    .o_cpu_txdat_lcrd (cpu_txdat_lcrd),
    .i_cpu_txrsp_valid(cpu_txrsp_valid),
    .i_cpu_txrsp      (cpu_txrsp),
    .o_cpu_txrsp_lcrd (cpu_txrsp_lcrd),
    .o_cpu_rxrsp_valid(cpu_rxrsp_valid),
    .o_cpu_rxrsp      (cpu_rxrsp),
    .i_cpu_rxrsp_lcrd (cpu_rxrsp_lcrd),
    .o_cpu_rxdat_valid(cpu_rxdat_valid),
    .o_cpu_rxdat      (cpu_rxdat),
    .o_cpu_rxdat_data (cpu_rxdat_data),
    .i_cpu_rxdat_lcrd (cpu_rxdat_lcrd),
    .o_cpu_rxsnp_valid(cpu_rxsnp_valid),
    .o_cpu_rxsnp      (cpu_rxsnp),
    .i_cpu_rxsnp_lcrd (cpu_rxsnp_lcrd),
    .o_m_awvalid      (m_awvalid),
    .i_m_awready      (m_awready),
    .o_m_awid         (m_awid),
    .o_m_awaddr       (m_awaddr),
    .o_m_awlen        (m_awlen),
    .o_m_awsize       (m_awsize),
    .o_m_awburst      (m_awburst),
    .o_m_awprot       (m_awprot),
    .o_m_awuser       (m_awuser),
    .o_m_wvalid       (m_wvalid),
    .i_m_wready       (m_wready),
    .o_m_wdata        (m_wdata),
    .o_m_wstrb        (m_wstrb),
    .o_m_wlast        (m_wlast),
    .i_m_bvalid       (m_bvalid),
    .o_m_bready       (m_bready),
    .i_m_bid          (m_bid),
    .i_m_bresp        (m_bresp),
    .o_m_arvalid      (m_arvalid),
    .i_m_arready      (m_arready),
    .o_m_arid         (m_arid),
    .o_m_araddr       (m_araddr),
    .o_m_arlen        (m_arlen),
    .o_m_arsize       (m_arsize),
    .o_m_arburst      (m_arburst),
    .o_m_arprot       (m_arprot),
    .o_m_aruser       (m_aruser),
    .i_m_rvalid       (m_rvalid),
    .o_m_rready       (m_rready),
    .i_m_rid          (m_rid),
    .i_m_rdata        (m_rdata),
    .i_m_rresp        (m_rresp),
    .i_m_rlast        (m_rlast),
    .i_psel           (psel),
    .i_penable        (penable),
    .i_pwrite         (pwrite),
    .i_paddr          (paddr),
    .i_pwdata         (pwdata),
    .i_pstrb          (pstrb),
    .i_pprot          (pprot),
    .o_pready         (pready),
    .o_prdata         (prdata),
    .o_pslverr        (pslverr),
    .o_irq            (irq)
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

  // Valid and ready rules of the memory channels the home drives
  clb_mmu_hs_check #(.W(MEM_ID_W + ADDR_W + LEN_W + SIZE_W + BURST_W + PROT_W + MEM_USER_W), .NAME("memory AW")) u_chk_aw (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (m_awvalid),
    .i_ready   (m_awready),
    .i_payload ({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awprot, m_awuser})
  );

  // Only the bytes a W beat enables must be known
  logic [DATA_W-1:0] w_lanes;

  always_comb begin
    for (int i = 0; i < STRB_W; i++) w_lanes[8*i+:8] = {8{m_wstrb[i] === 1'b1}};
  end

  // Report unknown bits on bytes a beat leaves disabled, which AXI allows
  always @(posedge clk)
    if (rst_n && m_wvalid && $isunknown(m_wdata & ~w_lanes))
      $display("[%0d] memory W beat with unknown bits on bytes WSTRB %h leaves disabled", cycle, m_wstrb);

  clb_mmu_hs_check #(.W(DATA_W + STRB_W + 1), .NAME("memory W")) u_chk_w (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (m_wvalid),
    .i_ready   (m_wready),
    .i_payload ({m_wdata & w_lanes, m_wstrb, m_wlast})
  );

  clb_mmu_hs_check #(.W(MEM_ID_W + ADDR_W + LEN_W + SIZE_W + BURST_W + PROT_W + MEM_USER_W), .NAME("memory AR")) u_chk_ar (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (m_arvalid),
    .i_ready   (m_arready),
    .i_payload ({m_arid, m_araddr, m_arlen, m_arsize, m_arburst, m_arprot, m_aruser})
  );

  // Models and partners
  clb_hn_memory   mem;
  clb_hn_model    model;
  clb_hn_pressure bp;
  clb_hn_slave    slave;
  clb_hn_cache    caches[$];
  clb_hn_io       ios[$];
  laddr_t         watched[$];
  bit             env_ready;
  string          test_name;
  int             seed;

  function automatic void tb_error(string msg);
    fail(msg);
  endfunction

  // Credits the home handed out, for the sweep check
  longint first_credit;

  function automatic bit any_home_credit();
    return |io_txreq_lcrd || |io_txdat_lcrd || |io_txrsp_lcrd || |cpu_txreq_lcrd || |cpu_txdat_lcrd ||
           |cpu_txrsp_lcrd;
  endfunction

  // Check outputs low in every reset cycle, the first included, where an unknown value fails too.
  // The outputs are read in the active region of the edge, before the edge updates any register, so
  // the first cycle shows what the home drives before it has sampled the reset. The checked cycles are
  // counted for the reset tests.
  bit     reset_before = 1'b0;
  longint reset_cycles_checked;
  longint reset_first_cycles_checked;

  function automatic string outputs_not_low();
    string s;
    s = "";
    if (io_rxrsp_valid !== '0) s = {s, $sformatf(" o_io_rxrsp_valid %b", io_rxrsp_valid)};
    if (io_rxdat_valid !== '0) s = {s, $sformatf(" o_io_rxdat_valid %b", io_rxdat_valid)};
    if (io_txreq_lcrd !== '0) s = {s, $sformatf(" o_io_txreq_lcrd %b", io_txreq_lcrd)};
    if (io_txdat_lcrd !== '0) s = {s, $sformatf(" o_io_txdat_lcrd %b", io_txdat_lcrd)};
    if (io_txrsp_lcrd !== '0) s = {s, $sformatf(" o_io_txrsp_lcrd %b", io_txrsp_lcrd)};
    if (cpu_rxrsp_valid !== '0) s = {s, $sformatf(" o_cpu_rxrsp_valid %b", cpu_rxrsp_valid)};
    if (cpu_rxdat_valid !== '0) s = {s, $sformatf(" o_cpu_rxdat_valid %b", cpu_rxdat_valid)};
    if (cpu_rxsnp_valid !== '0) s = {s, $sformatf(" o_cpu_rxsnp_valid %b", cpu_rxsnp_valid)};
    if (cpu_txreq_lcrd !== '0) s = {s, $sformatf(" o_cpu_txreq_lcrd %b", cpu_txreq_lcrd)};
    if (cpu_txdat_lcrd !== '0) s = {s, $sformatf(" o_cpu_txdat_lcrd %b", cpu_txdat_lcrd)};
    if (cpu_txrsp_lcrd !== '0) s = {s, $sformatf(" o_cpu_txrsp_lcrd %b", cpu_txrsp_lcrd)};
    if (m_awvalid !== 1'b0) s = {s, $sformatf(" o_m_awvalid %b", m_awvalid)};
    if (m_wvalid !== 1'b0) s = {s, $sformatf(" o_m_wvalid %b", m_wvalid)};
    if (m_arvalid !== 1'b0) s = {s, $sformatf(" o_m_arvalid %b", m_arvalid)};
    if (m_rready !== 1'b0) s = {s, $sformatf(" o_m_rready %b", m_rready)};
    if (m_bready !== 1'b0) s = {s, $sformatf(" o_m_bready %b", m_bready)};
    if (pready !== 1'b0) s = {s, $sformatf(" o_pready %b", pready)};
    return s;
  endfunction

  always @(posedge clk) begin
    reset_before <= rst_n !== 1'b1;
    if (rst_n !== 1'b1 && env_ready) begin
      string high;
      reset_cycles_checked++;
      if (!reset_before) reset_first_cycles_checked++;
      high = outputs_not_low();
      if (high != "")
        tb_error($sformatf("%s reset cycle, outputs not low:%s", reset_before ? "later" : "first", high));
    end
  end

  // APB without wait states
  always @(posedge clk) if (rst_n && psel && penable && !pready) tb_error("PREADY low in an APB access phase");

  // One cycle of every partner: home outputs first, then what the partners presented, then the next flits
  always @(posedge clk) begin
    now = cycle;
    if (env_ready && !rst_n) begin
      foreach (caches[c]) caches[c].reset();
      foreach (ios[p]) ios[p].reset();
      slave.reset();
      drive();
    end else if (env_ready) begin
      if (any_home_credit()) begin
        if (first_credit < 0) first_credit = cycle;
        if (cycle - reset_end < SF_SETS)
          tb_error($sformatf("link credit %0d cycles after reset, before the snoop filter sweep can end",
                             cycle - reset_end));
      end
      note_cache_flits();

      for (int c = 0; c < NUM_CPU; c++)
        caches[c].observe(cpu_rxrsp_valid[c], cpu_rxrsp[c], cpu_rxdat_valid[c], cpu_rxdat[c],
                          beat_t'(cpu_rxdat_data[c]), cpu_rxsnp_valid[c], cpu_rxsnp[c], cpu_txreq_lcrd[c],
                          cpu_txdat_lcrd[c], cpu_txrsp_lcrd[c]);
      for (int p = 0; p < NUM_IO; p++) begin
        rxrsp_t lanes[RSP_LANES];
        for (int k = 0; k < RSP_LANES; k++) lanes[k] = io_rxrsp[p][k];
        ios[p].observe(io_rxrsp_valid[p], lanes, io_rxdat_valid[p], io_rxdat[p], beat_t'(io_rxdat_data[p]),
                       io_txreq_lcrd[p], io_txdat_lcrd[p], io_txrsp_lcrd[p]);
      end
      slave.observe_requests(m_arvalid, int'(m_arid), m_araddr, int'(m_arlen), int'(m_arsize), int'(m_arburst),
                             m_arprot, m_aruser, m_awvalid, int'(m_awid), m_awaddr, int'(m_awlen), int'(m_awsize),
                             int'(m_awburst), m_awprot, m_awuser, m_wvalid, beat_t'(m_wdata), beat_be_t'(m_wstrb),
                             m_wlast);

      foreach (caches[c]) caches[c].commit();
      foreach (ios[p]) ios[p].commit();
      slave.observe_responses(m_rready, m_bready);

      model.settle(0);
      check_lines(caches, model, watched);

      foreach (caches[c]) caches[c].step();
      foreach (ios[p]) ios[p].step();
      slave.step();
      drive();
    end
  end

  task automatic drive();
    for (int c = 0; c < NUM_CPU; c++) begin
      cpu_txreq_valid[c] <= caches[c].o_req_v;
      cpu_txreq[c] <= caches[c].o_req;
      cpu_txdat_valid[c] <= caches[c].o_dat_v;
      cpu_txdat[c] <= caches[c].o_dat;
      cpu_txdat_data[c] <= DATA_W'(caches[c].o_dat_data);
      cpu_txdat_be[c] <= STRB_W'(caches[c].o_dat_be);
      cpu_txrsp_valid[c] <= caches[c].o_rsp_v;
      cpu_txrsp[c] <= caches[c].o_rsp;
      cpu_rxrsp_lcrd[c] <= caches[c].o_rsp_lcrd;
      cpu_rxdat_lcrd[c] <= caches[c].o_dat_lcrd;
      cpu_rxsnp_lcrd[c] <= caches[c].o_snp_lcrd;
    end
    for (int p = 0; p < NUM_IO; p++) begin
      io_txreq_valid[p] <= ios[p].o_req_v;
      io_txreq[p] <= ios[p].o_req;
      io_txdat_valid[p] <= ios[p].o_dat_v;
      io_txdat[p] <= ios[p].o_dat;
      io_txdat_data[p] <= DATA_W'(ios[p].o_dat_data);
      io_txdat_be[p] <= STRB_W'(ios[p].o_dat_be);
      io_txrsp_valid[p] <= ios[p].o_rsp_v;
      io_txrsp[p] <= ios[p].o_rsp;
      io_rxrsp_lcrd[p] <= ios[p].o_rsp_lcrd;
      io_rxdat_lcrd[p] <= ios[p].o_dat_lcrd;
    end
    m_arready <= slave.arready;
    m_awready <= slave.awready;
    m_wready <= slave.wready;
    m_rvalid <= slave.rvalid;
    m_rid <= MEM_ID_W'(slave.rid);
    m_rdata <= DATA_W'(slave.rdata);
    m_rresp <= slave.rresp;
    m_rlast <= slave.rlast;
    m_bvalid <= slave.bvalid;
    m_bid <= MEM_ID_W'(slave.bid);
    m_bresp <= slave.bresp;
  endtask

  `include "clb_hn_tasks.svh"
  `include "clb_hn_tests.svh"
  `include "clb_hn_tests_review.svh"
  `include "clb_hn_tests_cex.svh"
  `include "clb_hn_tests_mut.svh"
  `include "clb_hn_tests_rules.svh"
  `include "clb_hn_tests_drop.svh"

  // Watchdog
  always @(posedge clk) begin
    if (cycle == watchdog) begin
      $display("[%0d] ERROR watchdog: test %s still running after %0d cycles", cycle, test_name, watchdog);
      report_state();
      $display("TEST %s FAIL (%0d errors)", test_name, errors + 1);
      $fatal(1, "watchdog");
    end
  end

  // Test dispatcher
  initial begin
    bit found;
    rst_n = 1'b0;
    env_ready = 0;
    first_credit = -1;
    reset_end = 0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 60000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hn_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    build_env();
    $display("TEST %s starting (DATA_W %0d, NUM_IO %0d, NUM_CPU %0d, NUM_HT %0d, NUM_EVT %0d, SF %0d x %0d, seed %0d)",
             test_name, DATA_W, NUM_IO, NUM_CPU, NUM_HT, NUM_EVT, SF_SETS, SF_WAYS, seed);
    env_ready = 1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    reset_end = cycle;

    run_test(test_name, found);
    if (!found) run_review_test(test_name, found);
    if (!found) run_cex_test(test_name, found);
    if (!found) run_mut_test(test_name, found);
    if (!found) run_rules_test(test_name, found);
    if (!found) run_drop_test(test_name, found);
    if (!found) begin
      $display("TEST %s FAIL (unknown test)", test_name);
      $fatal(1, "unknown test %s", test_name);
    end
    $display("[%0d] %0d snoops, %0d snoop filter evictions, %0d memory reads, %0d memory writes", cycle,
             model.snoops, model.sf_evictions, slave.ar_count, slave.aw_count);
    if (errors == 0) begin
      $display("TEST %s PASS", test_name);
      $finish;
    end else begin
      $display("TEST %s FAIL (%0d errors)", test_name, errors);
      $fatal(1, "test failed");
    end
  end

endmodule

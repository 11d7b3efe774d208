// System MMU testbench harness

  // Clock, reset and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Signals of one AXI4 port: REQ_ for what the requester drives, RSP_ for what the responder drives
`define CLB_MMU_AXI_PORT(REQ, RSP, AXI_ADDR_W) \
  logic                  REQ``_awvalid; \
  logic                  RSP``_awready; \
  logic [ID_W-1:0]       REQ``_awid; \
  logic [AXI_ADDR_W-1:0] REQ``_awaddr; \
  logic [7:0]            REQ``_awlen; \
  logic [2:0]            REQ``_awsize; \
  logic [1:0]            REQ``_awburst; \
  logic [2:0]            REQ``_awprot; \
  logic [5:0]            REQ``_awuser; \
  logic                  REQ``_wvalid; \
  logic                  RSP``_wready; \
  logic [DATA_W-1:0]     REQ``_wdata; \
  logic [STRB_W-1:0]     REQ``_wstrb; \
  logic                  REQ``_wlast; \
  logic                  RSP``_bvalid; \
  logic                  REQ``_bready; \
  logic [ID_W-1:0]       RSP``_bid; \
  logic [1:0]            RSP``_bresp; \
  logic                  REQ``_arvalid; \
  logic                  RSP``_arready; \
  logic [ID_W-1:0]       REQ``_arid; \
  logic [AXI_ADDR_W-1:0] REQ``_araddr; \
  logic [7:0]            REQ``_arlen; \
  logic [2:0]            REQ``_arsize; \
  logic [1:0]            REQ``_arburst; \
  logic [2:0]            REQ``_arprot; \
  logic [5:0]            REQ``_aruser; \
  logic                  RSP``_rvalid; \
  logic                  REQ``_rready; \
  logic [ID_W-1:0]       RSP``_rid; \
  logic [DATA_W-1:0]     RSP``_rdata; \
  logic [1:0]            RSP``_rresp; \
  logic                  RSP``_rlast;

  // Upstream: m_ from the master, s_ from the MMU
  `CLB_MMU_AXI_PORT(m, s, 48)

  // Downstream
  `CLB_MMU_AXI_PORT(d, d, 40)

`undef CLB_MMU_AXI_PORT

  // Walk port
  logic              w_arvalid;
  logic              w_arready;
  logic [1:0]        w_arid;
  logic [39:0]       w_araddr;
  logic [7:0]        w_arlen;
  logic [2:0]        w_arsize;
  logic [1:0]        w_arburst;
  logic [2:0]        w_arprot;
  logic              w_rvalid;
  logic              w_rready;
  logic [1:0]        w_rid;
  logic [63:0]       w_rdata;
  logic [1:0]        w_rresp;
  logic              w_rlast;

  // APB
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [11:0]       paddr;
  logic [31:0]       pwdata;
  logic [3:0]        pstrb;
  logic [2:0]        pprot;
  logic              pready;
  logic [31:0]       prdata;
  logic              pslverr;
  logic              irq;

  clb_mmu_top #(
    .DATA_W   (DATA_W),
    .ID_W     (ID_W),
    .NUM_TLB  (NUM_TLB),
    .NUM_WC   (NUM_WC),
    .NUM_WALK (NUM_WALK),
    .NUM_AR   (NUM_AR),
    .NUM_AW   (NUM_AW),
    .NUM_IDT  (NUM_IDT),
    .NUM_CTX  (NUM_CTX)
  ) u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_awvalid      (m_awvalid),
    .o_awready      (s_awready),
    .i_awid         (m_awid),
    .i_awaddr       (m_awaddr),
    .i_awlen        (m_awlen),
    .i_awsize       (m_awsize),
    .i_awburst      (m_awburst),
    .i_awprot       (m_awprot),
    .i_awuser       (m_awuser),
    .i_wvalid       (m_wvalid),
    .o_wready       (s_wready),
    .i_wdata        (m_wdata),
    .i_wstrb        (m_wstrb),
    .i_wlast        (m_wlast),
    .o_bvalid       (s_bvalid),
    .i_bready       (m_bready),
    .o_bid          (s_bid),
    .o_bresp        (s_bresp),
    .i_arvalid      (m_arvalid),
    .o_arready      (s_arready),
    .i_arid         (m_arid),
    .i_araddr       (m_araddr),
    .i_arlen        (m_arlen),
    .i_arsize       (m_arsize),
    .i_arburst      (m_arburst),
    .i_arprot       (m_arprot),
    .i_aruser       (m_aruser),
    .o_rvalid       (s_rvalid),
    .i_rready       (m_rready),
    .o_rid          (s_rid),
    .o_rdata        (s_rdata),
    .o_rresp        (s_rresp),
    .o_rlast        (s_rlast),
    .o_m_awvalid    (d_awvalid),
    .i_m_awready    (d_awready),
    .o_m_awid       (d_awid),
    .o_m_awaddr     (d_awaddr),
    .o_m_awlen      (d_awlen),
    .o_m_awsize     (d_awsize),
    .o_m_awburst    (d_awburst),
    .o_m_awprot     (d_awprot),
    .o_m_awuser     (d_awuser),
    .o_m_wvalid     (d_wvalid),
    .i_m_wready     (d_wready),
    .o_m_wdata      (d_wdata),
    .o_m_wstrb      (d_wstrb),
    .o_m_wlast      (d_wlast),
    .i_m_bvalid     (d_bvalid),
    .o_m_bready     (d_bready),
    .i_m_bid        (d_bid),
    .i_m_bresp      (d_bresp),
    .o_m_arvalid    (d_arvalid),
    .i_m_arready    (d_arready),
    .o_m_arid       (d_arid),
    .o_m_araddr     (d_araddr),
    .o_m_arlen      (d_arlen),
    .o_m_arsize     (d_arsize),
    .o_m_arburst    (d_arburst),
    .o_m_arprot     (d_arprot),
    .o_m_aruser     (d_aruser),
    .i_m_rvalid     (d_rvalid),
    .o_m_rready     (d_rready),
    .i_m_rid        (d_rid),
    .i_m_rdata      (d_rdata),
    .i_m_rresp      (d_rresp),
    .i_m_rlast      (d_rlast),
    .o_walk_arvalid (w_arvalid),
    .i_walk_arready (w_arready),
    .o_walk_arid    (w_arid),
    .o_walk_araddr  (w_araddr),
    .o_walk_arlen   (w_arlen),
    .o_walk_arsize  (w_arsize),
    .o_walk_arburst (w_arburst),
    .o_walk_arprot  (w_arprot),
    .i_walk_rvalid  (w_rvalid),
    .o_walk_rready  (w_rready),
    .i_walk_rid     (w_rid),
    .i_walk_rdata   (w_rdata),
    .i_walk_rresp   (w_rresp),
    .i_walk_rlast   (w_rlast),
    .i_psel         (psel),
    .i_penable      (penable),
    .i_pwrite       (pwrite),
    .i_paddr        (paddr),
    .i_pwdata       (pwdata),
    .i_pstrb        (pstrb),
    .i_pprot        (pprot),
    .o_pready       (pready),
    .o_prdata       (prdata),
    .o_pslverr      (pslverr),
    .o_irq          (irq)
  );

  // Upstream master, with 48-bit addresses and no read handles
  clb_axi_master #(
    .DATA_W       (DATA_W),
    .ADDR_W       (48),
    .ID_W         (ID_W),
    .READ_HANDLES (0)
  ) u_axi (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_awvalid (m_awvalid),
    .i_awready (s_awready),
    .o_awid    (m_awid),
    .o_awaddr  (m_awaddr),
    .o_awlen   (m_awlen),
    .o_awsize  (m_awsize),
    .o_awburst (m_awburst),
    .o_awprot  (m_awprot),
    .o_awuser  (m_awuser),
    .o_wvalid  (m_wvalid),
    .i_wready  (s_wready),
    .o_wdata   (m_wdata),
    .o_wstrb   (m_wstrb),
    .o_wlast   (m_wlast),
    .i_bvalid  (s_bvalid),
    .o_bready  (m_bready),
    .o_arvalid (m_arvalid),
    .i_arready (s_arready),
    .o_arid    (m_arid),
    .o_araddr  (m_araddr),
    .o_arlen   (m_arlen),
    .o_arsize  (m_arsize),
    .o_arburst (m_arburst),
    .o_arprot  (m_arprot),
    .o_aruser  (m_aruser),
    .i_rvalid  (s_rvalid),
    .o_rready  (m_rready),
    .i_rid     (s_rid),
    .i_rlast   (s_rlast)
  );

  clb_mmu_walk_mem #(
    .NUM_WALK (NUM_WALK)
  ) u_walk (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_arvalid (w_arvalid),
    .o_arready (w_arready),
    .i_arid    (w_arid),
    .i_araddr  (w_araddr),
    .i_arlen   (w_arlen),
    .i_arsize  (w_arsize),
    .i_arburst (w_arburst),
    .i_arprot  (w_arprot),
    .o_rvalid  (w_rvalid),
    .i_rready  (w_rready),
    .o_rid     (w_rid),
    .o_rdata   (w_rdata),
    .o_rresp   (w_rresp),
    .o_rlast   (w_rlast)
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

  // Handshake rules on every channel that the MMU drives
  clb_mmu_hs_check #(.W(ID_W + 2), .NAME("upstream B")) u_chk_b (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (s_bvalid),
    .i_ready   (m_bready),
    .i_payload ({s_bid, s_bresp})
  );

  clb_mmu_hs_check #(.W(ID_W + DATA_W + 3), .NAME("upstream R")) u_chk_r (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (s_rvalid),
    .i_ready   (m_rready),
    .i_payload ({s_rid, s_rdata, s_rresp, s_rlast})
  );

  clb_mmu_hs_check #(.W(ID_W + 40 + 8 + 3 + 2 + 3 + 6), .NAME("downstream AW")) u_chk_aw (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (d_awvalid),
    .i_ready   (d_awready),
    .i_payload ({d_awid, d_awaddr, d_awlen, d_awsize, d_awburst, d_awprot, d_awuser})
  );

  clb_mmu_hs_check #(.W(DATA_W + STRB_W + 1), .NAME("downstream W")) u_chk_w (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (d_wvalid),
    .i_ready   (d_wready),
    .i_payload ({d_wdata, d_wstrb, d_wlast})
  );

  clb_mmu_hs_check #(.W(ID_W + 40 + 8 + 3 + 2 + 3 + 6), .NAME("downstream AR")) u_chk_ar (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (d_arvalid),
    .i_ready   (d_arready),
    .i_payload ({d_arid, d_araddr, d_arlen, d_arsize, d_arburst, d_arprot, d_aruser})
  );

  clb_mmu_hs_check #(.W(2 + 40 + 8 + 3 + 2 + 3), .NAME("walk AR")) u_chk_walk (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (w_arvalid),
    .i_ready   (w_arready),
    .i_payload ({w_arid, w_araddr, w_arlen, w_arsize, w_arburst, w_arprot})
  );

  // Models and error count
  clb_mmu_mem mem;
  clb_mmu_ref model;
  clb_mmu_pt  pt;
  int         error_count;
  string      test_name;
  int         seed;

  function automatic void tb_error(string msg);
    error_count++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic int total_errors();
    return error_count + downstream_errors() + u_walk.errors;
  endfunction

  // Written words of the shared memory, checked where the downstream model writes into it
  bit track_written;

  initial track_written = TRACK_WRITTEN;

  `include "clb_mmu_sb.svh"

  // APB without wait states
  always @(posedge clk) if (rst_n && psel && penable && !pready) tb_error("PREADY low in an APB access phase");

  // Outputs low during reset, from its second cycle on. The flag starts clear, because Verilator's
  // random initial state reaches the testbench too.
  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && rst_seen) begin
      if (s_awready || s_wready || s_arready || s_bvalid || s_rvalid || d_awvalid || d_wvalid || d_arvalid ||
          d_bready || d_rready || w_arvalid || w_rready)
        tb_error("a ready or valid output is high during reset");
    end
  end

  `include "clb_mmu_tasks.svh"
  `include "clb_mmu_tests.svh"

  // Watchdog
  always @(posedge clk) begin
    if (cycle == watchdog) begin
      $display("[%0d] ERROR watchdog: test %s still running after %0d cycles", cycle, test_name, watchdog);
      $display("  open bursts %0d, master busy %0b, %s idle %0b, walk idle %0b", open_count, u_axi.busy(),
               DOWNSTREAM_NAME, slave_idle(), u_walk.idle());
      $display("TEST %s FAIL (%0d errors)", test_name, total_errors() + 1);
      $fatal(1, "watchdog");
    end
  end

  // Test dispatcher. The simulator seeds each process's random numbers by its place in the module, so new
  // processes go below this one to keep the traffic of every seed.
  initial begin
    bit found;
    rst_n = 1'b0;
    error_count = 0;
    txn_seq = 0;
    responses = 0;
    local_errors = 0;
    peak_ids = 0;
    mem = new();
    model = new(mem, NUM_CTX);
    pt = new(mem, model);
    attach_memory();
    u_walk.mem = mem;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 200000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mmu_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("TEST %s starting (DATA_W %0d, NUM_TLB %0d, NUM_WC %0d, NUM_WALK %0d, NUM_AR %0d, NUM_AW %0d, NUM_IDT %0d)",
             test_name, DATA_W, NUM_TLB, NUM_WC, NUM_WALK, NUM_AR, NUM_AW, NUM_IDT);
    sb_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    run_top_test(test_name, found);
    if (!found) begin
      $display("TEST %s FAIL (unknown test)", test_name);
      $fatal(1, "unknown test %s", test_name);
    end else begin
      end_checks();
      $display("[%0d] %0d responses, %0d local errors, %0d walk reads%s", cycle, responses, local_errors,
               u_walk.reads, downstream_counts());
      if (total_errors() == 0) begin
        $display("TEST %s PASS", test_name);
        $finish;
      end else begin
        $display("TEST %s FAIL (%0d errors)", test_name, total_errors());
        $fatal(1, "test failed");
      end
    end
  end

// System MMU top-level testbench

module clb_mmu_tb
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
  localparam int STRB_W = DATA_W / 8,
  localparam int DATA_BYTES = DATA_W / 8
);

  localparam bit TRACK_WRITTEN = 1;
  localparam string DOWNSTREAM_NAME = "slave";

  `include "clb_mmu_harness.svh"

  // Downstream slave
  clb_mmu_axi_slave #(
    .DATA_W (DATA_W),
    .ID_W   (ID_W)
  ) u_slave (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_awvalid (d_awvalid),
    .o_awready (d_awready),
    .i_awid    (d_awid),
    .i_awaddr  (d_awaddr),
    .i_awlen   (d_awlen),
    .i_awsize  (d_awsize),
    .i_awburst (d_awburst),
    .i_wvalid  (d_wvalid),
    .o_wready  (d_wready),
    .i_wdata   (d_wdata),
    .i_wstrb   (d_wstrb),
    .i_wlast   (d_wlast),
    .o_bvalid  (d_bvalid),
    .i_bready  (d_bready),
    .o_bid     (d_bid),
    .o_bresp   (d_bresp),
    .i_arvalid (d_arvalid),
    .o_arready (d_arready),
    .i_arid    (d_arid),
    .i_araddr  (d_araddr),
    .i_arlen   (d_arlen),
    .i_arsize  (d_arsize),
    .i_arburst (d_arburst),
    .o_rvalid  (d_rvalid),
    .i_rready  (d_rready),
    .o_rid     (d_rid),
    .o_rdata   (d_rdata),
    .o_rresp   (d_rresp),
    .o_rlast   (d_rlast)
  );

  // The downstream slave's memory is the image under test
  function automatic void attach_memory();
    u_slave.mem = mem;
  endfunction

  function automatic bit [7:0] image_byte(u64_t addr);
    return mem.peek_byte(addr);
  endfunction

  function automatic bit slave_idle();
    return u_slave.idle();
  endfunction

  function automatic void slave_flush();
    u_slave.flush();
  endfunction

  function automatic int downstream_errors();
    return u_slave.errors;
  endfunction

  function automatic string downstream_counts();
    return $sformatf(", %0d downstream reads, %0d downstream writes, %0d IDs downstream at most", u_slave.reads,
                     u_slave.writes, peak_ids);
  endfunction

  `include "clb_mmu_tests_dir.svh"
  `include "clb_mmu_tests_perf.svh"
  `include "clb_mmu_tests_probe.svh"
  `include "clb_mmu_tests_cov.svh"
  `include "clb_mmu_tests_lines.svh"

  // Run each group of tests in a process of its own in Verilator. It inlines every task call, and
  // one process that held every test became a C++ function that took 15 minutes to compile. The
  // simulator calls the groups directly, because a new process would change the random traffic
  // of every seed.
`ifdef VERILATOR
`define CLB_MMU_GROUP(CALL) fork CALL; join
`else
`define CLB_MMU_GROUP(CALL) CALL;
`endif

  task automatic run_top_test(input string name, output bit found);
    `CLB_MMU_GROUP(run_test(name, found))
    if (!found) `CLB_MMU_GROUP(run_dir_test(name, found))
    if (!found) `CLB_MMU_GROUP(run_perf_test(name, found))
    if (!found) `CLB_MMU_GROUP(run_probe_test(name, found))
    if (!found) `CLB_MMU_GROUP(run_cov_test(name, found))
    if (!found) `CLB_MMU_GROUP(run_lines_test(name, found))
  endtask

`undef CLB_MMU_GROUP

endmodule

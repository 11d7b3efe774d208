// Region checker and register file

module clb_check
  import clb_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  parameter int NUM_REGIONS = 32,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // APB4
  input  logic                   i_psel,
  input  logic                   i_penable,
  input  logic                   i_pwrite,
  input  logic [APB_ADDR_W-1:0]  i_paddr,
  input  logic [APB_DATA_W-1:0]  i_pwdata,
  input  logic [3:0]             i_pstrb,
  input  logic [PROT_W-1:0]      i_pprot,
  output logic                   o_pready,
  output logic [APB_DATA_W-1:0]  o_prdata,
  output logic                   o_pslverr,

  output logic                   o_irq,

  // Allocation bus
  input  logic                   i_alloc_rd,
  input  logic                   i_alloc_wr,
  input  logic [RD_IDX_W-1:0]    i_alloc_rd_idx,
  input  logic [WR_IDX_W-1:0]    i_alloc_wr_idx,
  input  line_desc_t             i_alloc_desc,
  input  logic                   i_alloc_rd_pend,

  // Check of a read that leaves the pending state
  input  logic                   i_pend_chk_valid,
  input  logic [RD_IDX_W-1:0]    i_pend_chk_idx,
  input  logic [LINE_ADDR_W-1:0] i_pend_chk_line,
  input  logic [MASTER_W-1:0]    i_pend_chk_master,
  input  logic [TAG_W-1:0]       i_pend_chk_tag,
  input  logic                   i_pend_chk_nonsecure,

  // Check results, two cycles after allocation
  output logic                   o_chk_rd_valid,
  output logic                   o_chk_wr_valid,
  output logic [RD_IDX_W-1:0]    o_chk_rd_idx,
  output logic [WR_IDX_W-1:0]    o_chk_wr_idx,
  output logic                   o_chk_pass,
  output logic                   o_chk_snoop,

  // Active mode and commit control
  output logic                   o_strong,
  output logic                   o_stop_rd,
  output logic                   o_stop_wr,

  // Drain status from the trackers
  input  logic                   i_wr_wait_data,
  input  logic                   i_wr_unaccepted,
  input  logic                   i_wr_busy,
  input  logic                   i_rd_unaccepted,

  // Unexpected link response seen
  input  logic                   i_link_err
);

  localparam int LIMIT_W = LINE_ADDR_W + 1;

  logic                                    commit_start;
  logic                                    commit_busy;
  logic                                    commit_apply;
  logic                                    mode_change;
  logic                                    pipe_busy;

  logic [NUM_REGIONS-1:0]                  region_enable;
  logic [NUM_REGIONS-1:0]                  region_secure;
  logic [NUM_REGIONS-1:0]                  region_snooped;
  logic [NUM_REGIONS-1:0][      TAG_W-1:0] region_tag;
  logic [NUM_REGIONS-1:0][NUM_MASTERS-1:0] region_master_mask;
  logic [NUM_REGIONS-1:0][LINE_ADDR_W-1:0] region_base;
  logic [NUM_REGIONS-1:0][    LIMIT_W-1:0] region_limit;

  logic                                    fault_valid;
  logic [LINE_ADDR_W-1:0]                  fault_line;
  logic [   MASTER_W-1:0]                  fault_master;
  logic [      TAG_W-1:0]                  fault_tag;
  logic                                    fault_write;
  logic                                    fault_nonsecure;

  clb_check_regs #(
    .DATA_W     (DATA_W),
    .NUM_RD     (NUM_RD),
    .NUM_WR     (NUM_WR),
    .NUM_REGIONS(NUM_REGIONS)
  ) u_regs (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_psel              (i_psel),
    .i_penable           (i_penable),
    .i_pwrite            (i_pwrite),
    .i_paddr             (i_paddr),
    .i_pwdata            (i_pwdata),
    .i_pstrb             (i_pstrb),
    .i_pprot             (i_pprot),
    .o_pready            (o_pready),
    .o_prdata            (o_prdata),
    .o_pslverr           (o_pslverr),
    .o_irq               (o_irq),
    .o_commit_start      (commit_start),
    .i_commit_busy       (commit_busy),
    .i_commit_apply      (commit_apply),
    .o_mode_change       (mode_change),
    .o_strong            (o_strong),
    .o_region_enable     (region_enable),
    .o_region_secure     (region_secure),
    .o_region_snooped    (region_snooped),
    .o_region_tag        (region_tag),
    .o_region_master_mask(region_master_mask),
    .o_region_base       (region_base),
    .o_region_limit      (region_limit),
    .i_fault_valid       (fault_valid),
    .i_fault_line        (fault_line),
    .i_fault_master      (fault_master),
    .i_fault_tag         (fault_tag),
    .i_fault_write       (fault_write),
    .i_fault_nonsecure   (fault_nonsecure),
    .i_link_err          (i_link_err)
  );

  clb_check_commit u_commit (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (commit_start),
    .i_pipe_busy    (pipe_busy),
    .i_mode_change  (mode_change),
    .i_wr_wait_data (i_wr_wait_data),
    .i_wr_unaccepted(i_wr_unaccepted),
    .i_wr_busy      (i_wr_busy),
    .i_rd_unaccepted(i_rd_unaccepted),
    .o_busy         (commit_busy),
    .o_stop_rd      (o_stop_rd),
    .o_stop_wr      (o_stop_wr),
    .o_apply        (commit_apply)
  );

  clb_check_match #(
    .NUM_RD     (NUM_RD),
    .NUM_WR     (NUM_WR),
    .NUM_REGIONS(NUM_REGIONS)
  ) u_match (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_alloc_rd          (i_alloc_rd),
    .i_alloc_wr          (i_alloc_wr),
    .i_alloc_rd_idx      (i_alloc_rd_idx),
    .i_alloc_wr_idx      (i_alloc_wr_idx),
    .i_alloc_desc        (i_alloc_desc),
    .i_alloc_rd_pend     (i_alloc_rd_pend),
    .i_pend_chk_valid    (i_pend_chk_valid),
    .i_pend_chk_idx      (i_pend_chk_idx),
    .i_pend_chk_line     (i_pend_chk_line),
    .i_pend_chk_master   (i_pend_chk_master),
    .i_pend_chk_tag      (i_pend_chk_tag),
    .i_pend_chk_nonsecure(i_pend_chk_nonsecure),
    .i_region_enable     (region_enable),
    .i_region_secure     (region_secure),
    .i_region_snooped    (region_snooped),
    .i_region_tag        (region_tag),
    .i_region_master_mask(region_master_mask),
    .i_region_base       (region_base),
    .i_region_limit      (region_limit),
    .o_chk_rd_valid      (o_chk_rd_valid),
    .o_chk_wr_valid      (o_chk_wr_valid),
    .o_chk_rd_idx        (o_chk_rd_idx),
    .o_chk_wr_idx        (o_chk_wr_idx),
    .o_chk_pass          (o_chk_pass),
    .o_chk_snoop         (o_chk_snoop),
    .o_fault_valid       (fault_valid),
    .o_fault_line        (fault_line),
    .o_fault_master      (fault_master),
    .o_fault_tag         (fault_tag),
    .o_fault_write       (fault_write),
    .o_fault_nonsecure   (fault_nonsecure),
    .o_busy              (pipe_busy)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  no_wr_alloc_stopped_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stop_wr |-> !i_alloc_wr);
  no_rd_alloc_stopped_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stop_rd |-> !i_alloc_rd);
  no_pend_chk_stopped_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stop_rd |-> !i_pend_chk_valid);
  pready_reset_a : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_pready);
  pready_access_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && i_psel && i_penable) |-> o_pready);
  status_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_wr_wait_data, i_wr_unaccepted, i_wr_busy, i_rd_unaccepted, i_link_err}));
`endif
// verilog_format: on

endmodule

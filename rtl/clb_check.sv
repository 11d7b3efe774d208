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
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // APB4
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [3:0]            i_pstrb,
  input  logic [PROT_W-1:0]     i_pprot,
  output logic                  o_pready,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pslverr,

  output logic                  o_irq,

  // Allocation bus
  input  logic                  i_alloc_rd,
  input  logic                  i_alloc_wr,
  input  logic [RD_IDX_W-1:0]   i_alloc_rd_idx,
  input  logic [WR_IDX_W-1:0]   i_alloc_wr_idx,
  input  line_desc_t            i_alloc_desc,

  // Check results, two cycles after allocation
  output logic                  o_chk_rd_valid,
  output logic                  o_chk_wr_valid,
  output logic [RD_IDX_W-1:0]   o_chk_rd_idx,
  output logic [WR_IDX_W-1:0]   o_chk_wr_idx,
  output logic                  o_chk_pass,
  output logic                  o_chk_snoop,

  // Active mode and commit control
  output logic                  o_strong,
  output logic                  o_stop_rd,
  output logic                  o_stop_wr,

  // Drain status from the trackers
  input  logic                  i_wr_wait_data,
  input  logic                  i_wr_unaccepted,
  input  logic                  i_wr_busy,
  input  logic                  i_rd_unaccepted,

  // Unexpected link response seen
  input  logic                  i_link_err
);

endmodule

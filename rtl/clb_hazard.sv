// Same-line hazard CAM

module clb_hazard
  import clb_pkg::*;
#(
  parameter int NUM_WR = 64,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  input  logic                i_strong,

  // Allocation bus; lookups happen in the allocation cycle
  input  logic                i_alloc_rd,
  input  logic                i_alloc_wr,
  input  logic [WR_IDX_W-1:0] i_alloc_wr_idx,
  input  line_desc_t          i_alloc_desc,

  // Write tracker events
  input  logic [NUM_WR-1:0]   i_geq_vec,
  input  logic [NUM_WR-1:0]   i_done_vec,

  // Hold for the line allocated this cycle
  output logic                o_wr_hold_valid,
  output logic [WR_IDX_W-1:0] o_wr_hold_idx,
  output logic                o_rd_hold_valid,
  output logic [WR_IDX_W-1:0] o_rd_hold_idx
);

endmodule

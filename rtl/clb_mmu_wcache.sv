// System MMU walk cache

module clb_mmu_wcache
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WC = 32
) (
  input  logic       i_clk,
  input  logic       i_rst_n,

  // Lookup
  input  logic       i_lookup_valid,
  input  wc_lookup_t i_lookup,
  output logic       o_result_valid,
  output wc_result_t o_result,

  // Fill
  input  logic       i_fill_valid,
  input  wc_entry_t  i_fill,

  // Invalidation
  input  logic       i_inv_valid,
  input  inv_cmd_t   i_inv
);

endmodule

// System MMU write data path

module clb_mmu_wdat
  import clb_mmu_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_DEC = 16,
  localparam int STRB_W = DATA_W / 8
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Upstream W
  input  logic              i_wvalid,
  output logic              o_wready,
  input  logic [DATA_W-1:0] i_wdata,
  input  logic [STRB_W-1:0] i_wstrb,
  input  logic              i_wlast,

  // Downstream W
  output logic              o_m_wvalid,
  input  logic              i_m_wready,
  output logic [DATA_W-1:0] o_m_wdata,
  output logic [STRB_W-1:0] o_m_wstrb,
  output logic              o_m_wlast,

  // Forward or drop decisions, in AW order
  input  logic              i_dec_valid,
  input  logic              i_dec_drop,
  output logic              o_dec_ready,

  // Last beat of a dropped burst taken
  output logic              o_drop_done
);

endmodule

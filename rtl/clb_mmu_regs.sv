// System MMU registers

module clb_mmu_regs
  import clb_mmu_pkg::*;
#(
  parameter int NUM_CTX = 8,
  parameter int NUM_PORTS = 2
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // APB4
  input  logic                                i_psel,
  input  logic                                i_penable,
  input  logic                                i_pwrite,
  input  logic [APB_ADDR_W-1:0]               i_paddr,
  input  logic [APB_DATA_W-1:0]               i_pwdata,
  input  logic [3:0]                          i_pstrb,
  input  logic [PROT_W-1:0]                   i_pprot,
  output logic                                o_pready,
  output logic [APB_DATA_W-1:0]               o_prdata,
  output logic                                o_pslverr,

  // Configuration
  output logic                                o_enable,
  output logic                                o_ar_after_aw,
  output logic [NUM_STREAMS-1:0]              o_stream_valid,
  output logic [NUM_STREAMS-1:0][CTX_W-1:0]   o_stream_ctx,
  output ctx_cfg_t [NUM_CTX-1:0]              o_ctx_cfg,

  // Invalidation
  output logic                                o_inv_valid,
  output inv_cmd_t                            o_inv,

  // Generations for SYNC
  output logic                                o_gen,
  input  logic [1:0]                          i_gen_busy,

  // Fault reports, one port a channel
  input  logic [NUM_PORTS-1:0]                i_fault_valid,
  input  fault_rec_t [NUM_PORTS-1:0]          i_fault,

  output logic                                o_irq
);

endmodule

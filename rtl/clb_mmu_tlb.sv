// System MMU TLB

module clb_mmu_tlb
  import clb_mmu_pkg::*;
#(
  parameter int NUM_TLB = 64,
  parameter int NUM_PORTS = 2
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // Lookups
  input  logic [NUM_PORTS-1:0]                i_lookup_valid,
  input  logic [NUM_PORTS-1:0][CTX_W-1:0]     i_lookup_ctx,
  input  logic [NUM_PORTS-1:0][VPN_W-1:0]     i_lookup_vpn,
  input  logic [NUM_PORTS-1:0][PROT_W-1:0]    i_lookup_prot,
  input  logic [NUM_PORTS-1:0]                i_lookup_write,
  output logic [NUM_PORTS-1:0]                o_lookup_hit,
  output logic [NUM_PORTS-1:0]                o_lookup_perm_ok,
  output logic [NUM_PORTS-1:0]                o_lookup_first_use,
  output logic [NUM_PORTS-1:0][PPN_W-1:0]     o_lookup_ppn,

  // Prefetch probe
  input  logic                                i_probe_valid,
  input  logic [CTX_W-1:0]                    i_probe_ctx,
  input  logic [VPN_W-1:0]                    i_probe_vpn,
  output logic                                o_probe_hit,

  // Fill
  input  logic                                i_fill_valid,
  input  tlb_entry_t                          i_fill,

  // Invalidation
  input  logic                                i_inv_valid,
  input  inv_cmd_t                            i_inv
);

endmodule

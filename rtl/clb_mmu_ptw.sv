// System MMU page table walker

module clb_mmu_ptw
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WALK = 4,
  parameter int NUM_CTX = 8,
  parameter int NUM_PORTS = 2
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // Configuration
  input  ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input  logic                                i_gen,
  output logic [1:0]                          o_gen_busy,
  input  logic                                i_inv_valid,

  // Walk requests from the queues
  input  logic [NUM_PORTS-1:0]                i_walk_valid,
  input  walk_req_t [NUM_PORTS-1:0]           i_walk_req,
  output logic [NUM_PORTS-1:0]                o_walk_ready,
  output logic [NUM_PORTS-1:0][WALK_ID_W-1:0] o_walk_slot,

  // Walk results
  output logic                                o_done_valid,
  output logic [WALK_ID_W-1:0]                o_done_slot,
  output walk_result_t                        o_done,

  // TLB probe and fill
  output logic                                o_probe_valid,
  output logic [CTX_W-1:0]                    o_probe_ctx,
  output logic [VPN_W-1:0]                    o_probe_vpn,
  input  logic                                i_probe_hit,
  output logic                                o_tlb_fill_valid,
  output tlb_entry_t                          o_tlb_fill,

  // Walk cache
  output logic                                o_wc_lookup_valid,
  output wc_lookup_t                          o_wc_lookup,
  input  logic                                i_wc_result_valid,
  input  wc_result_t                          i_wc_result,
  output logic                                o_wc_fill_valid,
  output wc_entry_t                           o_wc_fill,

  // Walk port
  output logic                                o_walk_arvalid,
  input  logic                                i_walk_arready,
  output logic [WALK_ID_W-1:0]                o_walk_arid,
  output logic [PA_W-1:0]                     o_walk_araddr,
  output logic [PROT_W-1:0]                   o_walk_arprot,
  input  logic                                i_walk_rvalid,
  output logic                                o_walk_rready,
  input  logic [WALK_ID_W-1:0]                i_walk_rid,
  input  logic [WALK_DATA_W-1:0]              i_walk_rdata,
  input  logic [RESP_W-1:0]                   i_walk_rresp,
  input  logic                                i_walk_rlast
);

endmodule

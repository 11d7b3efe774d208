// System MMU translation queue

module clb_mmu_req
  import clb_mmu_pkg::*;
#(
  parameter int ID_W = 8,
  parameter int NUM_Q = 16,
  parameter int NUM_IDT = 16,
  parameter int NUM_CTX = 8,
  parameter bit IS_WRITE = 1'b0
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,

  // Upstream address channel
  input  logic                              i_avalid,
  output logic                              o_aready,
  input  logic [ID_W-1:0]                   i_aid,
  input  logic [VA_W-1:0]                   i_aaddr,
  input  logic [LEN_W-1:0]                  i_alen,
  input  logic [SIZE_W-1:0]                 i_asize,
  input  logic [BURST_W-1:0]                i_aburst,
  input  logic [PROT_W-1:0]                 i_aprot,
  input  logic [USER_W-1:0]                 i_auser,

  // Downstream address channel
  output logic                              o_m_avalid,
  input  logic                              i_m_aready,
  output logic [ID_W-1:0]                   o_m_aid,
  output logic [PA_W-1:0]                   o_m_aaddr,
  output logic [LEN_W-1:0]                  o_m_alen,
  output logic [SIZE_W-1:0]                 o_m_asize,
  output logic [BURST_W-1:0]                o_m_aburst,
  output logic [PROT_W-1:0]                 o_m_aprot,
  output logic [USER_W-1:0]                 o_m_auser,

  // Configuration
  input  logic                              i_enable,
  input  logic                              i_ar_after_aw,
  input  logic [NUM_STREAMS-1:0]            i_stream_valid,
  input  logic [NUM_STREAMS-1:0][CTX_W-1:0] i_stream_ctx,
  input  ctx_cfg_t [NUM_CTX-1:0]            i_ctx_cfg,
  input  logic                              i_gen,
  output logic [1:0]                        o_gen_busy,
  input  logic                              i_inv_valid,

  // AW progress, driven by the AW queue and read by the AR queue
  output logic [AW_CNT_W-1:0]               o_aw_acc_cnt,
  output logic [AW_CNT_W-1:0]               o_aw_out_cnt,
  input  logic [AW_CNT_W-1:0]               i_aw_acc_cnt,
  input  logic [AW_CNT_W-1:0]               i_aw_out_cnt,

  // TLB lookup
  output logic                              o_lookup_valid,
  output logic [CTX_W-1:0]                  o_lookup_ctx,
  output logic [VPN_W-1:0]                  o_lookup_vpn,
  output logic [PROT_W-1:0]                 o_lookup_prot,
  output logic                              o_lookup_write,
  input  logic                              i_lookup_hit,
  input  logic                              i_lookup_perm_ok,
  input  logic                              i_lookup_first_use,
  input  logic [PPN_W-1:0]                  i_lookup_ppn,

  // Walks
  output logic                              o_walk_valid,
  output walk_req_t                         o_walk_req,
  input  logic                              i_walk_ready,
  input  logic [WALK_ID_W-1:0]              i_walk_slot,
  input  logic                              i_walk_done_valid,
  input  logic [WALK_ID_W-1:0]              i_walk_done_slot,
  input  walk_result_t                      i_walk_done,

  // Fault report
  output logic                              o_fault_valid,
  output fault_rec_t                        o_fault,

  // Local error responses
  output logic                              o_err_valid,
  input  logic                              i_err_ready,
  output logic [ID_W-1:0]                   o_err_id,
  output logic [LEN_W-1:0]                  o_err_len,

  // Upstream response sent
  input  logic                              i_done_valid,
  input  logic [ID_W-1:0]                   i_done_id,

  // W forward or drop, AW queue only
  output logic                              o_wdec_valid,
  output logic                              o_wdec_drop,
  input  logic                              i_wdec_ready
);

endmodule

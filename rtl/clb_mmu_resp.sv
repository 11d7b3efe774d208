// System MMU response path

module clb_mmu_resp
  import clb_mmu_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int ID_W = 8,
  parameter int NUM_ERR = 16
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Downstream B
  input  logic              i_m_bvalid,
  output logic              o_m_bready,
  input  logic [ID_W-1:0]   i_m_bid,
  input  logic [RESP_W-1:0] i_m_bresp,

  // Downstream R
  input  logic              i_m_rvalid,
  output logic              o_m_rready,
  input  logic [ID_W-1:0]   i_m_rid,
  input  logic [DATA_W-1:0] i_m_rdata,
  input  logic [RESP_W-1:0] i_m_rresp,
  input  logic              i_m_rlast,

  // Upstream B
  output logic              o_bvalid,
  input  logic              i_bready,
  output logic [ID_W-1:0]   o_bid,
  output logic [RESP_W-1:0] o_bresp,

  // Upstream R
  output logic              o_rvalid,
  input  logic              i_rready,
  output logic [ID_W-1:0]   o_rid,
  output logic [DATA_W-1:0] o_rdata,
  output logic [RESP_W-1:0] o_rresp,
  output logic              o_rlast,

  // Faulting reads
  input  logic              i_rerr_valid,
  output logic              o_rerr_ready,
  input  logic [ID_W-1:0]   i_rerr_id,
  input  logic [LEN_W-1:0]  i_rerr_len,

  // Faulting writes
  input  logic              i_werr_valid,
  output logic              o_werr_ready,
  input  logic [ID_W-1:0]   i_werr_id,
  input  logic              i_drop_done,

  // Upstream responses sent
  output logic              o_ar_done_valid,
  output logic [ID_W-1:0]   o_ar_done_id,
  output logic              o_aw_done_valid,
  output logic [ID_W-1:0]   o_aw_done_id
);

endmodule

// Write request select

module clb_wr_req
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int NUM_WR = 64,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Oldest candidate of each kind
  input  logic                   i_new_any,
  input  logic [NUM_WR-1:0]      i_new_pick,
  input  logic                   i_resend_any,
  input  logic [NUM_WR-1:0]      i_resend_pick,
  input  logic                   i_credit_avail,

  // Entry fields
  input  logic [LINE_ADDR_W-1:0] i_line [NUM_WR],
  input  logic [TAG_W-1:0]       i_tag [NUM_WR],
  input  logic [MASTER_W-1:0]    i_master [NUM_WR],
  input  logic [NUM_WR-1:0]      i_non_secure,
  input  logic [NUM_WR-1:0]      i_snoop,
  input  logic [NUM_WR-1:0]      i_full,

  // Request to TXREQ
  output logic                   o_req_valid,
  input  logic                   i_req_ready,
  output txreq_t                 o_req,
  output logic                   o_req_resend,

  // Selected entry and the events of its handshake
  output logic [NUM_WR-1:0]      o_sel_vec,
  output logic [WR_IDX_W-1:0]    o_sel_idx,
  output logic                   o_first_take,
  output logic [NUM_WR-1:0]      o_take_vec,
  output logic [NUM_WR-1:0]      o_first_take_vec,
  output logic [NUM_WR-1:0]      o_resend_take_vec
);

  logic                   resend_go;
  logic                   keep_held;
  logic                   req_held_r;
  logic [WR_IDX_W-1:0]    req_held_idx_r;
  logic                   req_held_resend_r;
  logic [NUM_WR-1:0]      held_vec;
  logic [NUM_WR-1:0]      sel_vec;
  logic [WR_IDX_W-1:0]    sel_idx;
  logic                   sel_resend;
  logic                   sel_snoop;
  logic                   sel_full;
  logic                   req_take;

  // Resends go first and take the place of a held new request. A held resend stays, so that
  // the credit goes to the write that was oldest when the resend was first offered.
  assign resend_go  = i_credit_avail && i_resend_any;
  assign keep_held  = req_held_r && (req_held_resend_r || !resend_go);
  assign held_vec   = NUM_WR'(onehot_decode(1'b1, onehot_idx_t'(req_held_idx_r)));
  assign sel_resend = keep_held ? req_held_resend_r : resend_go;

  always_comb begin
    if (keep_held) begin
      sel_vec = held_vec;
    end else if (resend_go) begin
      sel_vec = i_resend_pick;
    end else begin
      sel_vec = i_new_pick;
    end
  end

  assign sel_idx     = WR_IDX_W'(onehot_encode(onehot_vec_t'(sel_vec)));
  assign o_req_valid = i_rst_n && (req_held_r || resend_go || i_new_any);

  // Build the request flit
  assign sel_snoop = |(sel_vec & i_snoop);
  assign sel_full  = |(sel_vec & i_full);

  always_comb begin
    o_req             = '0;
    o_req.txn_id      = {1'b1, TXN_IDX_W'(sel_idx)};
    o_req.non_secure  = |(sel_vec & i_non_secure);
    o_req.allow_retry = !sel_resend;
    if (!sel_snoop) begin
      o_req.op = OP_WRITE_NO_SNOOP;
    end else if (sel_full) begin
      o_req.op = OP_WRITE_UNIQUE_FULL;
    end else begin
      o_req.op = OP_WRITE_UNIQUE_PTL;
    end
    for (int i = 0; i < NUM_WR; i++) begin
      o_req.line   = o_req.line | (i_line[i] & {LINE_ADDR_W{sel_vec[i]}});
      o_req.tag    = o_req.tag | (i_tag[i] & {TAG_W{sel_vec[i]}});
      o_req.master = o_req.master | (i_master[i] & {MASTER_W{sel_vec[i]}});
    end
  end

  assign o_req_resend = sel_resend;

  // Request handshake
  assign req_take          = o_req_valid && i_req_ready;
  assign o_first_take      = req_take && !sel_resend;
  assign o_take_vec        = sel_vec & {NUM_WR{req_take}};
  assign o_first_take_vec  = o_take_vec & {NUM_WR{!sel_resend}};
  assign o_resend_take_vec = o_take_vec & {NUM_WR{sel_resend}};
  assign o_sel_vec         = sel_vec;
  assign o_sel_idx         = sel_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_held_r        <= 1'b0;
      req_held_idx_r    <= '0;
      req_held_resend_r <= 1'b0;
    end else begin
      req_held_r <= o_req_valid && !i_req_ready;
      if (o_req_valid) begin
        req_held_idx_r    <= sel_idx;
        req_held_resend_r <= sel_resend;
      end
    end
  end

`ifndef SYNTHESIS
  req_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> $onehot(sel_vec));
  req_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_req_valid && o_req_resend && !i_req_ready) |=> (o_req_valid && o_req_resend && $stable(
    o_req
  )));
  resend_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && o_req_resend) |-> i_credit_avail);
`endif

endmodule

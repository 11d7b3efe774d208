// Write acknowledge engine

module clb_wr_ack
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int NUM_WR = 64,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // Entries ready to finish
  input  logic [NUM_WR-1:0]   i_ack_req,
  input  logic [NUM_WR-1:0]   i_fail_req,

  // Entry fields
  input  logic [DBID_W-1:0]   i_dbid [NUM_WR],
  input  logic [BT_IDX_W-1:0] i_bt_idx [NUM_WR],
  input  logic [NUM_WR-1:0]   i_last,
  input  logic [NUM_WR-1:0]   i_err,

  // CompAck
  output logic                o_ack_valid,
  input  logic                i_ack_ready,
  output txrsp_t              o_ack,

  // Done event
  output logic                o_done_valid,
  output logic [WR_IDX_W-1:0] o_done_idx,
  output logic [NUM_WR-1:0]   o_done_vec,
  output logic [BT_IDX_W-1:0] o_done_bt_idx,
  output logic                o_done_err,
  output logic                o_done_last
);

  logic                ack_held;
  logic [NUM_WR-1:0]   ack_grant;
  logic [WR_IDX_W-1:0] ack_idx;
  logic                ack_take;
  logic                fail_valid;
  logic [NUM_WR-1:0]   fail_grant;
  logic [WR_IDX_W-1:0] fail_idx;
  logic                fail_held;

  // CompAcks go first, so a stream of failing lines never delays the chains that wait on the home.
  // A failing line finishes in a cycle with no CompAck offered. Write lines are split at most one
  // every two cycles, so CompAcks cannot keep it waiting for long.
  clb_wr_rr #(
    .NUM(NUM_WR)
  ) u_ack_rr (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (i_ack_req),
    .i_pick  ('0),
    .i_enable(1'b1),
    .o_valid (o_ack_valid),
    .i_ready (i_ack_ready),
    .o_grant (ack_grant),
    .o_idx   (ack_idx),
    .o_held  (ack_held)
  );

  clb_wr_rr #(
    .NUM(NUM_WR)
  ) u_fail_rr (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (i_fail_req),
    .i_pick  ('0),
    .i_enable(!o_ack_valid),
    .o_valid (fail_valid),
    .i_ready (1'b1),
    .o_grant (fail_grant),
    .o_idx   (fail_idx),
    .o_held  (fail_held)
  );

  // Select the CompAck payload
  always_comb begin
    o_ack.dbid = '0;
    for (int i = 0; i < NUM_WR; i++) begin
      o_ack.dbid = o_ack.dbid | (i_dbid[i] & {DBID_W{ack_grant[i]}});
    end
  end

  // Pick the done entry
  assign ack_take     = o_ack_valid && i_ack_ready;
  assign o_done_valid = ack_take || fail_valid;
  assign o_done_idx   = ack_take ? ack_idx : fail_idx;
  assign o_done_vec   = ack_take ? ack_grant : (fail_valid ? fail_grant : '0);

  // Report the done line
  always_comb begin
    o_done_bt_idx = '0;
    for (int i = 0; i < NUM_WR; i++) begin
      o_done_bt_idx = o_done_bt_idx | (i_bt_idx[i] & {BT_IDX_W{o_done_vec[i]}});
    end
  end

  assign o_done_err  = |(o_done_vec & i_err);
  assign o_done_last = |(o_done_vec & i_last);

`ifndef SYNTHESIS
  ack_fail_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ack_valid && fail_valid));
  fail_behind_ack_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((|i_fail_req) && !fail_valid) |-> o_ack_valid);
  ack_held_offered_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_held |-> o_ack_valid);
  fail_never_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fail_held);
  done_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_done_vec));
  ack_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ack_valid && !i_ack_ready) |=> (o_ack_valid && $stable(
    o_ack
  )));
`endif

endmodule

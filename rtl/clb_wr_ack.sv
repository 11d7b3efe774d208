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
  logic                fail_turn_r;

  // A failing line finishes only in a cycle with no CompAck offered. After a CompAck is taken
  // while a failing line waits, the next cycle is kept free of new offers, so CompAcks and failing
  // lines alternate and neither can hold the other back for longer than one turn.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_turn_r <= 1'b0;
    end else begin
      fail_turn_r <= ack_take && (|i_fail_req);
    end
  end

  clb_wr_rr #(
    .NUM(NUM_WR)
  ) u_ack_rr (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (i_ack_req),
    .i_pick  ('0),
    .i_enable(!fail_turn_r),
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
  // Count how long due failing lines have waited and how long the CompAck offer has been refused
  localparam int WAIT_W = 4;

  logic [WAIT_W-1:0] fail_wait_r;
  logic [WAIT_W-1:0] ack_refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_wait_r   <= '0;
      ack_refused_r <= '0;
    end else begin
      if ((|i_fail_req) && !fail_valid) begin
        fail_wait_r <= fail_wait_r + WAIT_W'(fail_wait_r != '1);
      end else begin
        fail_wait_r <= '0;
      end
      if (o_ack_valid && !i_ack_ready) begin
        ack_refused_r <= ack_refused_r + WAIT_W'(ack_refused_r != '1);
      end else begin
        ack_refused_r <= '0;
      end
    end
  end

  // Due failing lines wait behind one CompAck offer at most. With the link refusing a CompAck for
  // at most two cycles in a row, one of them is done within four cycles.
  fail_wait_one_offer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((|i_fail_req) && !fail_valid) |-> (fail_wait_r <= ack_refused_r));
  fail_turn_after_ack_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ack_take && (|i_fail_req)) |=> fail_valid);
  ack_fail_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ack_valid && fail_valid));
  fail_behind_ack_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((|i_fail_req) && !fail_valid) |-> o_ack_valid);
  fail_turn_used_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_turn_r |-> (fail_valid && !o_ack_valid));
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

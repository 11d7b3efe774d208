// Request pick with a held grant

module clb_wr_rr
  import clb_onehot_pkg::*;
#(
  parameter int NUM = 64,
  parameter bit GIVEN_PICK = 1'b0,
  localparam int IDX_W = $clog2(NUM)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

  input  logic [NUM-1:0]   i_req,
  input  logic [NUM-1:0]   i_pick,
  input  logic             i_enable,

  output logic             o_valid,
  input  logic             i_ready,
  output logic [NUM-1:0]   o_grant,
  output logic [IDX_W-1:0] o_idx,
  output logic             o_held
);

  logic             held_r;
  logic [IDX_W-1:0] held_idx_r;
  logic [NUM-1:0]   after_r;
  logic [NUM-1:0]   masked;
  logic [NUM-1:0]   masked_first;
  logic [NUM-1:0]   plain_first;
  logic [NUM-1:0]   pick;
  logic [NUM-1:0]   held_grant;
  logic [IDX_W-1:0] pick_idx;

  // Prefer requests above the last grant. With GIVEN_PICK the caller's one-hot pick among the
  // requests (the oldest, for data sends) is offered instead.
  assign masked       = i_req & after_r;
  assign masked_first = NUM'(onehot_lowest(onehot_vec_t'(masked)));
  assign plain_first  = NUM'(onehot_lowest(onehot_vec_t'(i_req)));
  assign pick         = GIVEN_PICK ? i_pick : (|masked) ? masked_first : plain_first;
  assign pick_idx     = IDX_W'(onehot_encode(onehot_vec_t'(pick)));

  // Keep offering the same entry until it is taken
  assign held_grant = NUM'(onehot_decode(1'b1, onehot_idx_t'(held_idx_r)));

  assign o_valid = i_rst_n && (held_r || (i_enable && (|i_req)));
  assign o_grant = held_r ? held_grant : pick;
  assign o_idx   = held_r ? held_idx_r : pick_idx;
  assign o_held  = held_r;

  // Hold state and the round-robin mask
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= 1'b0;
      held_idx_r <= '0;
      after_r    <= '0;
    end else begin
      held_r <= o_valid && !i_ready;
      if (o_valid) begin
        held_idx_r <= o_idx;
      end
      if (o_valid && i_ready) begin
        for (int i = 0; i < NUM; i++) begin
          after_r[i] <= (i > int'(o_idx));
        end
      end
    end
  end

`ifndef SYNTHESIS
  grant_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_grant));
  held_requests_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> i_req[held_idx_r]);
  grant_requests_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> |(o_grant & i_req));
`endif

endmodule

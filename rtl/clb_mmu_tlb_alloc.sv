// Fill target and round-robin victim

module clb_mmu_tlb_alloc #(
  parameter int NUM = 64
) (
  input  logic           i_clk,
  input  logic           i_rst_n,

  // Candidates for the fill in this cycle
  input  logic [NUM-1:0] i_match,
  input  logic [NUM-1:0] i_free,
  input  logic [NUM-1:0] i_busy,

  // The fill takes o_target in this cycle
  input  logic           i_take,
  output logic [NUM-1:0] o_target
);

  logic [NUM-1:0] victim_r;
  logic [NUM-1:0] victim;
  logic [NUM-1:0] match_first;
  logic [NUM-1:0] free_first;
  logic           use_victim;

  // Keep the lowest set bit of a vector
  function automatic logic [NUM-1:0] first_set(input logic [NUM-1:0] vec);
    logic [NUM-1:0] below;
    below = vec << 1;
    for (int shift = 1; shift < NUM; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vec & ~below;
  endfunction

  // Rotate a one-hot vector up by one
  function automatic logic [NUM-1:0] rotate_up(input logic [NUM-1:0] vec);
    return {vec[NUM-2:0], vec[NUM-1]};
  endfunction

  assign match_first = first_set(i_match);
  assign free_first  = first_set(i_free);

  // Step past the entry that a pending fill is about to write
  assign victim = (|(victim_r & i_busy)) ? rotate_up(victim_r) : victim_r;

  // Prefer the entry holding the same page, then an invalid entry, then the victim
  assign use_victim = !(|i_match) && !(|i_free);
  always_comb begin
    if (|i_match) begin
      o_target = match_first;
    end else if (|i_free) begin
      o_target = free_first;
    end else begin
      o_target = victim;
    end
  end

  // Advance the victim pointer only when it was used
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_r <= NUM'(1);
    end else if (i_take && use_victim) begin
      victim_r <= rotate_up(victim);
    end
  end

`ifndef SYNTHESIS
  victim_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(victim_r));
  target_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> $onehot(o_target));
  busy_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_busy));
  target_not_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !(|(o_target & i_busy)));
`endif

endmodule

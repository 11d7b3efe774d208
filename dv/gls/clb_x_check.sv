// Known control outputs after reset, and low ones in reset

module clb_x_check #(
  parameter int WIDTH = 1,
  parameter int SETTLE_CYCLES = 2,
  parameter logic [WIDTH-1:0] LOW_MASK = '0
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [WIDTH-1:0] i_control
);

  bit reset_seen;
  int settle_count;
  int checked_cycles;
  bit from_start;

  // Checking from time zero is a self-test: nothing is reset yet, so it must fail
  initial begin
    from_start = $test$plusargs("XCHECK_FROM_START");
    if (from_start) $display("x check: armed from time zero as a self-test");
  end

  // Count clock edges from the first one that sees reset asserted
  always @(posedge i_clk) begin
    if (i_rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && settle_count < SETTLE_CYCLES) settle_count <= settle_count + 1;
  end

  wire armed = from_start || (reset_seen && settle_count >= SETTLE_CYCLES);

  always @(posedge i_clk) begin
    if (armed) checked_cycles <= checked_cycles + 1;
  end

  final $display("x check: %0d cycles checked", checked_cycles);

  control_known_a :
  assert property (@(posedge i_clk) armed |-> !$isunknown(i_control))
  else $error("x check: control outputs unknown: %b", $sampled(i_control));

  // Check the outputs under LOW_MASK low in every reset cycle, the first included
  control_low_a :
  assert property (@(posedge i_clk) (i_rst_n === 1'b0) |-> ((i_control & LOW_MASK) === '0))
  else $error("x check: control outputs not low in reset: %b", $sampled(i_control & LOW_MASK));

endmodule

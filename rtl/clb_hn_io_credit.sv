// Receive link credits of one channel

module clb_hn_io_credit #(
  parameter int CREDITS = 8,
  parameter int MAX_FREE = 2,
  localparam int CNT_W = $clog2(CREDITS + 1),
  localparam int FREE_W = $clog2(MAX_FREE + 1)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  input  logic              i_sweep_done,

  // A flit arrived, and whether the sender held a credit for it
  input  logic              i_arrive,
  output logic              o_have,

  // Entries freed this cycle, including credited flits that were dropped
  input  logic [FREE_W-1:0] i_free,

  output logic              o_lcrd
);

  logic [CNT_W-1:0] owed_r;
  logic [CNT_W-1:0] owed_nxt;
  logic [CNT_W-1:0] given_r;
  logic [CNT_W-1:0] given_nxt;
  logic             give;
  logic             used;
  logic             lcrd_r;

  // Hand out one credit a cycle, and none before the sweep ends
  always_comb begin
    give      = i_sweep_done && ((owed_r != '0) || (i_free != '0));
    used      = i_arrive && (given_r != '0);
    owed_nxt  = owed_r + CNT_W'(i_free) - CNT_W'(give);
    given_nxt = given_r + CNT_W'(give) - CNT_W'(used);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r  <= CNT_W'(CREDITS);
      given_r <= '0;
      lcrd_r  <= 1'b0;
    end else begin
      owed_r  <= owed_nxt;
      given_r <= given_nxt;
      lcrd_r  <= give;
    end
  end

  assign o_have = (given_r != '0);
  assign o_lcrd = i_rst_n && lcrd_r;

`ifndef SYNTHESIS
  owed_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(owed_r) + 32'(given_r) + 32'(i_free)) <= (32'(CREDITS) + 32'(used)));
  no_give_in_sweep_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_sweep_done |-> !give);
  link_max_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(given_r) <= 32'(clb_link_pkg::LCRD_MAX));
`endif

endmodule

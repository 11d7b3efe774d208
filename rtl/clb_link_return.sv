// Receive credit return

module clb_link_return #(
  parameter int CREDITS = 4,
  parameter int MAX_FREE = 1,
  localparam int CNT_W = $clog2(CREDITS + 1),
  localparam int FREE_W = $clog2(MAX_FREE + 1)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  input  logic [FREE_W-1:0] i_free,
  output logic              o_lcrd
);

  logic [CNT_W-1:0] owed_r;
  logic [CNT_W-1:0] owed_nxt;
  logic             give;
  logic             lcrd_r;

  // Return one credit a cycle; the initial credits start out owed
  always_comb begin
    give     = (owed_r != '0) || (i_free != '0);
    owed_nxt = owed_r + CNT_W'(i_free) - CNT_W'(give);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= CNT_W'(CREDITS);
      lcrd_r <= 1'b0;
    end else begin
      owed_r <= owed_nxt;
      lcrd_r <= give;
    end
  end

  assign o_lcrd = i_rst_n && lcrd_r;

`ifndef SYNTHESIS
  owed_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(owed_r) + 32'(i_free)) <= 32'(CREDITS));
`endif

endmodule

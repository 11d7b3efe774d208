// Transmit link credit counter

module clb_link_lcrd
  import clb_link_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,

  input  logic i_lcrd,
  input  logic i_take,
  output logic o_avail
);

  logic [LCRD_W-1:0] count_r;
  logic [LCRD_W-1:0] count_nxt;

  // Add returned credits, remove flits taken
  always_comb begin
    count_nxt = count_r + LCRD_W'(i_lcrd) - LCRD_W'(i_take);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_avail = (count_r != '0);

`ifndef SYNTHESIS
  take_with_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail);
  below_max_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lcrd && !i_take && (count_r == LCRD_W'(LCRD_MAX))));
`endif

endmodule

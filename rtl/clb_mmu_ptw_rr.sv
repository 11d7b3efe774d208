// Walker round-robin pick

module clb_mmu_ptw_rr #(
  parameter int NUM = 4
) (
  input  logic           i_clk,
  input  logic           i_rst_n,

  input  logic [NUM-1:0] i_req,
  output logic           o_valid,
  output logic [NUM-1:0] o_grant
);

  logic [NUM-1:0] after_r;
  logic [NUM-1:0] masked;
  logic [NUM-1:0] masked_first;
  logic [NUM-1:0] plain_first;

  // Prefer requests above the last grant
  assign masked       = i_req & after_r;
  assign masked_first = masked & (~masked + 1'b1);
  assign plain_first  = i_req & (~i_req + 1'b1);
  assign o_grant      = (|masked) ? masked_first : plain_first;
  assign o_valid      = |i_req;

  // Move the mask past every grant, which the caller always takes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '0;
    end else if (o_valid) begin
      after_r <= ~((o_grant << 1) - 1'b1) & ~o_grant;
    end
  end

`ifndef SYNTHESIS
  grant_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  grant_requests_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  grant_when_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (|o_grant));
`endif

endmodule

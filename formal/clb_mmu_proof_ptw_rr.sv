// Walker round-robin proof harness

module clb_mmu_proof_ptw_rr #(
  parameter int NUM = 2
) (
  input logic           i_clk,
  input logic           i_rst_n,
  input logic [NUM-1:0] i_req
);

  logic           valid;
  logic [NUM-1:0] grant;

  clb_mmu_ptw_rr #(
    .NUM(NUM)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(i_req),
    .o_valid(valid),
    .o_grant(grant)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Remember the requests refused last cycle
  logic [NUM-1:0] lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= '0;
    end else begin
      lost_r <= i_req & ~grant;
    end
  end

  // A request refused once is granted next if it is still there, which holds for two requesters
  for (genvar n = 0; n < NUM; n++) begin : g_req
    always @(posedge i_clk) begin
      if (i_rst_n && lost_r[n] && i_req[n]) refused_once_a: assert (grant[n]);
    end
`ifdef CLB_MMU_PROOF_PTW_COVER
    always @(posedge i_clk) begin
      if (i_rst_n) cover (lost_r[n] && i_req[n] && grant[n]);
    end
`endif
  end

endmodule

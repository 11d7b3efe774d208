// W decision FIFO room proof harness

module clb_mmu_proof_req_wdec #(
  parameter int DATA_W = 128,
  parameter int NUM_DEC = 4,
  localparam int STRB_W = DATA_W / 8
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_wvalid,
  input logic [DATA_W-1:0] i_wdata,
  input logic [STRB_W-1:0] i_wstrb,
  input logic              i_wlast,
  input logic              i_m_wready,
  input logic              i_dec_valid,
  input logic              i_dec_drop
);

  logic              o_wready;
  logic              o_m_wvalid;
  logic [DATA_W-1:0] o_m_wdata;
  logic [STRB_W-1:0] o_m_wstrb;
  logic              o_m_wlast;
  logic              o_dec_ready;
  logic              o_drop_done;

  clb_mmu_wdat #(
    .DATA_W(DATA_W),
    .NUM_DEC(NUM_DEC)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_wvalid(i_wvalid),
    .o_wready(o_wready),
    .i_wdata(i_wdata),
    .i_wstrb(i_wstrb),
    .i_wlast(i_wlast),
    .o_m_wvalid(o_m_wvalid),
    .i_m_wready(i_m_wready),
    .o_m_wdata(o_m_wdata),
    .o_m_wstrb(o_m_wstrb),
    .o_m_wlast(o_m_wlast),
    .i_dec_valid(i_dec_valid),
    .i_dec_drop(i_dec_drop),
    .o_dec_ready(o_dec_ready),
    .o_drop_done(o_drop_done)
  );

  // Reset in the first cycle, and at any time after
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // The upstream master holds W valid until it is taken
  logic w_wait_r;
  logic room_kept_r;
  logic room_fell_r;

  always_ff @(posedge i_clk) begin
    w_wait_r    <= i_rst_n && i_wvalid && !o_wready;
    room_kept_r <= i_rst_n && o_dec_ready && !i_dec_valid;
    room_fell_r <= i_rst_n && o_dec_ready && i_dec_valid;
  end

  always_comb begin
    if (i_rst_n && w_wait_r) assume (i_wvalid);
  end

  // The FIFO loses room only to a push, which the translation queue assumes
  always_comb begin
    if (i_rst_n && started_r) begin
      if (room_kept_r) assert (o_dec_ready);
      assert (32'(u_dut.dec_count_r) <= NUM_DEC);
      cover (room_fell_r && !o_dec_ready);
    end
  end

endmodule

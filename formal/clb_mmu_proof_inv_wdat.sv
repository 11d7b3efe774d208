// MMU W decision room proof harness

module clb_mmu_proof_inv_wdat
  import clb_mmu_pkg::*;
#(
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
    .DATA_W (DATA_W),
    .NUM_DEC(NUM_DEC)
  ) u_dut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_wvalid   (i_wvalid),
    .o_wready   (o_wready),
    .i_wdata    (i_wdata),
    .i_wstrb    (i_wstrb),
    .i_wlast    (i_wlast),
    .o_m_wvalid (o_m_wvalid),
    .i_m_wready (i_m_wready),
    .o_m_wdata  (o_m_wdata),
    .o_m_wstrb  (o_m_wstrb),
    .o_m_wlast  (o_m_wlast),
    .i_dec_valid(i_dec_valid),
    .i_dec_drop (i_dec_drop),
    .o_dec_ready(o_dec_ready),
    .o_drop_done(o_drop_done)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Masters hold W valid until it is taken (AXI)
  always @(posedge i_clk) begin
    if (started_r && $past(i_rst_n) && $past(i_wvalid && !o_wready)) assume (i_wvalid);
  end

  // Keep the previous cycle's room and push
  logic room_r;
  logic full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
      full_r <= 1'b0;
    end else begin
      room_r <= o_dec_ready && !i_dec_valid;
      full_r <= !o_dec_ready;
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Room for decisions is lost only to a push
      if (room_r) assert (o_dec_ready);

      // Witness: the FIFO fills and then drains back to room
      cover (full_r && o_dec_ready);
    end
  end

endmodule

// Formal stand-in for the one-port RAM

`ifndef CLB_RAM_KEEP_W
`define CLB_RAM_KEEP_W 0
`endif

`ifndef CLB_RAM_LANE_W
`define CLB_RAM_LANE_W 128
`endif

module clb_ram_1p #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 512,
  parameter int KEEP_W = `CLB_RAM_KEEP_W,
  parameter int LANE_W = `CLB_RAM_LANE_W,
  localparam int ADDR_W = $clog2(DEPTH),
  localparam int LANES = (WIDTH + LANE_W - 1) / LANE_W,
  localparam int STORE_W = (KEEP_W > 0) ? LANES * KEEP_W : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // Read data is free, so every value the real RAM can return is covered. Where a check
  // follows tagged data, the low KEEP_W bits of each lane are stored and returned.
  (* anyseq *) logic [WIDTH-1:0] free_data;

  if (KEEP_W > 0) begin : g_keep
    logic [STORE_W-1:0] mem_r[DEPTH];
    logic [STORE_W-1:0] kept_r;
    logic               kept_valid_r;
    logic [STORE_W-1:0] store_data;

    // Gather the kept bits of each lane
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int b = 0; b < KEEP_W; b++) begin
          store_data[lane*KEEP_W+b] = (lane * LANE_W + b < WIDTH) ? i_wdata[lane*LANE_W+b] : 1'b0;
        end
      end
    end

    // Leave the read data free after a write, as the RAM leaves it undefined
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= store_data;
          kept_valid_r  <= 1'b0;
        end else begin
          kept_r       <= mem_r[i_addr];
          kept_valid_r <= 1'b1;
        end
      end
    end

    always_comb begin
      o_rdata = free_data;
      if (kept_valid_r) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int b = 0; b < KEEP_W; b++) begin
            if (lane * LANE_W + b < WIDTH) o_rdata[lane*LANE_W+b] = kept_r[lane*KEEP_W+b];
          end
        end
      end
    end
  end else begin : g_free
    assign o_rdata = free_data;
  end

endmodule

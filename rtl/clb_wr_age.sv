// Write tracker age matrix

module clb_wr_age #(
  parameter int NUM_WR = 64,
  parameter int NUM_PICK = 2,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Allocation makes the entry younger than every other
  input  logic                             i_alloc,
  input  logic [WR_IDX_W-1:0]              i_alloc_idx,

  // Oldest of each request vector
  input  logic [NUM_PICK-1:0][NUM_WR-1:0]  i_req,
  output logic [NUM_PICK-1:0][NUM_WR-1:0]  o_oldest
);

  localparam int TRI_W = NUM_WR * (NUM_WR - 1) / 2;

  // Flat position of pair (i, j), i < j, in the upper triangle
  function automatic int tri_pos(input int i, input int j);
    return i * NUM_WR - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // Bit tri_pos(i, j) is set when i is older than j
  logic [TRI_W-1:0]  older_r;
  logic [NUM_WR-1:0] older_than [NUM_WR];

  // Store the triangle
  for (genvar i = 0; i < NUM_WR; i++) begin : g_row
    for (genvar j = i + 1; j < NUM_WR; j++) begin : g_col
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          older_r[tri_pos(i, j)] <= 1'b0;
        end else if (i_alloc && ((i_alloc_idx == WR_IDX_W'(i)) || (i_alloc_idx == WR_IDX_W'(j)))) begin
          older_r[tri_pos(i, j)] <= (i_alloc_idx == WR_IDX_W'(j));
        end
      end
    end
  end

  // Expand to a full matrix: older_than[i][j] is set when j is older than i
  for (genvar i = 0; i < NUM_WR; i++) begin : g_full_row
    for (genvar j = 0; j < NUM_WR; j++) begin : g_full_col
      if (j < i) begin : g_below
        assign older_than[i][j] = older_r[tri_pos(j, i)];
      end else if (j > i) begin : g_above
        assign older_than[i][j] = !older_r[tri_pos(i, j)];
      end else begin : g_self
        assign older_than[i][j] = 1'b0;
      end
    end
  end

  // Keep a request whose older entries are not requesting
  always_comb begin
    for (int p = 0; p < NUM_PICK; p++) begin
      for (int i = 0; i < NUM_WR; i++) begin
        o_oldest[p][i] = i_req[p][i] && !(|(i_req[p] & older_than[i]));
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PICK; p++) begin : g_assert
    oldest_onehot_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_oldest[p]));
    oldest_found_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req[p]) |-> (|o_oldest[p]));
  end
`endif

endmodule

// Home tracker age matrix

module clb_hn_trk_age #(
  parameter int NUM_HT = 128,
  parameter int NUM_PICK = 3
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Two allocations a cycle; the first is older than the second
  input  logic [NUM_HT-1:0]                i_alloc_first,
  input  logic [NUM_HT-1:0]                i_alloc_second,

  // Oldest of each request vector
  input  logic [NUM_PICK-1:0][NUM_HT-1:0]  i_req,
  output logic [NUM_PICK-1:0][NUM_HT-1:0]  o_oldest
);

  localparam int TRI_W = (NUM_HT * (NUM_HT - 1)) / 2;

  // Flat position of pair (i, j), i < j, in the upper triangle
  function automatic int tri_pos(input int i, input int j);
    return i * NUM_HT - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // Bit tri_pos(i, j) is set when i is older than j
  logic [TRI_W-1:0]  older_r;
  logic [NUM_HT-1:0] older_than [NUM_HT];
  logic [NUM_HT-1:0] alloc;

  assign alloc = i_alloc_first | i_alloc_second;

  // Store the triangle; a new tracker is younger than every other
  for (genvar i = 0; i < NUM_HT; i++) begin : g_row
    for (genvar j = i + 1; j < NUM_HT; j++) begin : g_col
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          older_r[tri_pos(i, j)] <= 1'b0;
        end else if (alloc[i] && alloc[j]) begin
          older_r[tri_pos(i, j)] <= i_alloc_first[i];
        end else if (alloc[i] || alloc[j]) begin
          older_r[tri_pos(i, j)] <= alloc[j];
        end
      end
    end
  end

  // Expand to a full matrix: older_than[i][j] is set when j is older than i
  for (genvar i = 0; i < NUM_HT; i++) begin : g_full_row
    for (genvar j = 0; j < NUM_HT; j++) begin : g_full_col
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
      for (int i = 0; i < NUM_HT; i++) begin
        o_oldest[p][i] = i_req[p][i] && !(|(i_req[p] & older_than[i]));
      end
    end
  end

`ifndef SYNTHESIS
  alloc_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc_first & i_alloc_second) == '0);
  alloc_first_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_alloc_first));
  alloc_second_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_alloc_second));
  for (genvar p = 0; p < NUM_PICK; p++) begin : g_assert
    oldest_onehot_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_oldest[p]));
    oldest_found_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req[p]) |-> (|o_oldest[p]));
  end
`endif

endmodule

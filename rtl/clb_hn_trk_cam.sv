// Home tracker line CAM

module clb_hn_trk_cam
  import clb_pkg::*;
  import clb_onehot_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int NUM_HT = 128,
  parameter int SF_SETS = 2048,
  parameter int SF_WAYS = 8,
  localparam int SET_W = $clog2(SF_SETS),
  localparam int WAY_W = (SF_WAYS > 1) ? $clog2(SF_WAYS) : 1,
  localparam int UPPER_W = LINE_ADDR_W - SET_W
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,

  // Tracker table
  input  logic     [NUM_HT-1:0]                   i_live,
  input  logic     [NUM_HT-1:0]                   i_tail,
  input  logic     [NUM_HT-1:0]                   i_rec,
  input  logic     [NUM_HT-1:0][LINE_ADDR_W-1:0]  i_line,
  input  logic     [NUM_HT-1:0][WAY_W-1:0]        i_way,

  // Keys: the request's line, and the line bits above the set of every way of its set
  input  logic                                    i_key_valid,
  input  logic     [LINE_ADDR_W-1:0]              i_key_line,
  input  logic     [SF_WAYS-1:0][UPPER_W-1:0]     i_key_way_upper,

  // Youngest live tracker of each key, and the ways of the set that live trackers keep
  output hn_link_t                                o_pred,
  output hn_link_t [SF_WAYS-1:0]                  o_way_pred,
  output logic     [SF_WAYS-1:0]                  o_rec_ways
);

  logic [NUM_HT-1:0]               set_match;
  logic [NUM_HT-1:0]               line_match;
  logic [SF_WAYS-1:0][NUM_HT-1:0]  way_match;

  // Compare the set bits once, because every key is a line of the same set
  always_comb begin
    for (int i = 0; i < NUM_HT; i++) begin
      set_match[i] = i_key_valid && i_live[i] && (i_line[i][SET_W-1:0] == i_key_line[SET_W-1:0]);
    end
  end

  // Match the upper line bits of the tails
  always_comb begin
    for (int i = 0; i < NUM_HT; i++) begin
      line_match[i] = set_match[i] && i_tail[i] && (i_line[i][LINE_ADDR_W-1:SET_W] == i_key_line[LINE_ADDR_W-1:SET_W]);
      for (int w = 0; w < SF_WAYS; w++) begin
        way_match[w][i] = set_match[i] && i_tail[i] && (i_line[i][LINE_ADDR_W-1:SET_W] == i_key_way_upper[w]);
      end
    end
  end

  assign o_pred.valid = |line_match;
  assign o_pred.htid  = HT_IDX_W'(onehot_encode(onehot_vec_t'(line_match)));

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    assign o_way_pred[w].valid = |way_match[w];
    assign o_way_pred[w].htid  = HT_IDX_W'(onehot_encode(onehot_vec_t'(way_match[w])));
  end

  // Collect the ways that live trackers of the set keep
  always_comb begin
    o_rec_ways = '0;
    for (int i = 0; i < NUM_HT; i++) begin
      for (int w = 0; w < SF_WAYS; w++) begin
        if (set_match[i] && i_rec[i] && (i_way[i] == WAY_W'(w))) begin
          o_rec_ways[w] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  line_one_tail_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(line_match));
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way_check
    way_one_tail_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(way_match[w]));
  end
`endif

endmodule

// Inbound data beat check

module clb_hn_io_beat
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_HT = 128,
  localparam int BEATS = LINE_W / DATA_W,
  localparam int HT_W = (NUM_HT > 1) ? $clog2(NUM_HT) : 1
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // A credited flit on the data channel
  input  logic                  i_valid,
  input  logic [DBID_W-1:0]     i_id,
  input  logic [BEAT_NUM_W-1:0] i_beat,
  input  logic                  i_last,
  input  logic                  i_cancel,

  // Trackers waiting for this kind of data, and for any data of this port
  input  logic [NUM_HT-1:0]     i_open,
  input  logic [NUM_HT-1:0]     i_live,

  // The flit's tracker has stopped waiting, though i_open does not show it yet
  input  logic                  i_shut,

  // A tracker stops waiting this cycle, though i_live does not show it yet
  input  logic                  i_close,
  input  logic [HT_W-1:0]       i_close_htid,

  output logic                  o_accept,
  output logic [HT_IDX_W-1:0]   o_htid,
  output hn_err_kind_e          o_err_kind
);

  logic                  line_open_r;
  logic [BEAT_NUM_W-1:0] next_beat_r;
  logic [HT_W-1:0]       line_htid_r;
  logic [NUM_HT-1:0]     seen_r;
  logic [NUM_HT-1:0]     seen_nxt;

  logic [HT_W-1:0]       htid;
  logic                  final_beat;
  logic                  id_ok;
  logic                  line_done;
  logic                  line_live;
  logic                  in_order;
  logic                  last_ok;

  assign htid       = i_id[HT_W-1:0];
  assign final_beat = (i_beat == BEAT_NUM_W'(BEATS - 1));

  // Check the tracker still waits for its line
  assign line_done = seen_r[htid];
  assign id_ok     = (32'(i_id) < NUM_HT) && i_open[htid] && !line_done && !i_shut;

  // End the line under way once its tracker stops waiting for it, so that a beat 0 is taken in the
  // same cycle
  assign line_live = line_open_r && i_live[line_htid_r] && !(i_close && (i_close_htid == line_htid_r));

  // Check the beat continues the open line or starts a new one
  assign in_order = line_live ? ((i_beat == next_beat_r) && (htid == line_htid_r)) : (i_beat == '0);

  // A cancelled line may end early, a normal line ends on its final beat only
  assign last_ok = i_cancel ? (i_last || !final_beat) : (i_last == final_beat);

  always_comb begin
    o_accept   = 1'b0;
    o_err_kind = ERR_NONE;
    if (i_valid) begin
      if (!id_ok) begin
        o_err_kind = ERR_BAD_ID;
      end else if (!in_order || !last_ok) begin
        o_err_kind = ERR_DATA_BEYOND;
      end else begin
        o_accept = 1'b1;
      end
    end
  end

  assign o_htid = HT_IDX_W'(htid);

  // Track the line under way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_open_r <= 1'b0;
      next_beat_r <= '0;
    end else if (o_accept) begin
      line_open_r <= !i_last;
      next_beat_r <= i_last ? '0 : i_beat + 1'b1;
    end else if (!line_live) begin
      line_open_r <= 1'b0;
      next_beat_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_accept) begin
      line_htid_r <= htid;
    end
  end

  // Mark a line complete until its tracker stops waiting, so a repeated line is refused
  always_comb begin
    seen_nxt = seen_r & i_live;
    if (o_accept && i_last) begin
      seen_nxt[htid] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else begin
      seen_r <= seen_nxt;
    end
  end

`ifndef SYNTHESIS
  accept_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |-> i_valid && (o_err_kind == ERR_NONE));
  open_is_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_open & ~i_live) == '0);
  beat_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(next_beat_r) < BEATS);
  after_last_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && seen_r[htid]) |-> (o_err_kind == ERR_BAD_ID));
  beyond_waits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_err_kind == ERR_DATA_BEYOND) |-> (i_open[htid] && !seen_r[htid] && !i_shut && (!in_order || !last_ok)));
  shut_bad_id_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_shut) |-> (o_err_kind == ERR_BAD_ID));
  open_line_waits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_accept && !i_last) |=> line_open_r);

  // A refused flit leaves the line under way as it was, unless its tracker stops waiting for it
  refused_keeps_line_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_accept && line_live) |=> ($stable(line_open_r) && $stable(next_beat_r) && $stable(line_htid_r)));

  // A flit of the line's own tracker refused as closed comes with the end of the line
  shut_ends_line_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_shut && line_open_r && (htid == line_htid_r)) |-> !line_live);
`endif

endmodule

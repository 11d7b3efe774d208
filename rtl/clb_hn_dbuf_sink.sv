// Data buffer sink staging

module clb_hn_dbuf_sink
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_BANK = 8,
  localparam int STRB_W = DATA_W / 8,
  localparam int BEATS = LINE_W / DATA_W,
  localparam int BANK_W = $clog2(NUM_BANK)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Line read request
  input  logic                   i_rd_valid,
  output logic                   o_rd_ready,
  input  logic [HT_IDX_W-1:0]    i_rd_htid,

  // Bank read
  output logic                   o_req_valid,
  output logic [HT_IDX_W-1:0]    o_req_htid,
  input  logic                   i_grant,
  output logic [BANK_W-1:0]      o_arrive_bank,
  input  logic [LINE_W-1:0]      i_rdata,
  input  logic [LINE_STRB_W-1:0] i_rmask,

  // Beats out
  output logic                   o_out_valid,
  input  logic                   i_out_ready,
  output logic [DATA_W-1:0]      o_out_data,
  output logic [STRB_W-1:0]      o_out_be,
  output logic [BEAT_NUM_W-1:0]  o_out_beat,
  output logic                   o_out_last
);

  logic                   wait_valid_r;
  logic [HT_IDX_W-1:0]    wait_htid_r;
  logic                   arrive_r;
  logic [BANK_W-1:0]      arrive_bank_r;
  logic                   line_valid_r;
  logic [BEAT_NUM_W-1:0]  beat_r;
  logic [LINE_W-1:0]      line_data_r;
  logic [LINE_STRB_W-1:0] line_mask_r;

  logic                   rd_fire;
  logic                   line_free;
  logic                   out_fire;
  logic [BEAT_NUM_W-1:0]  out_beat;
  logic                   out_last;

  // Hold one request behind the line in flight
  assign o_rd_ready = i_rst_n && !wait_valid_r;
  assign rd_fire    = i_rd_valid && o_rd_ready;

  // Read the next line as the last beat of the current one leaves, so the new line's first beat
  // is offered straight from the bank the cycle after
  assign out_beat  = arrive_r ? '0 : beat_r;
  assign out_last  = out_beat == BEAT_NUM_W'(BEATS - 1);
  assign out_fire  = o_out_valid && i_out_ready;
  assign line_free = !arrive_r && (!line_valid_r || (out_last && i_out_ready));

  assign o_req_valid = line_free && (wait_valid_r || i_rd_valid);
  assign o_req_htid  = wait_valid_r ? wait_htid_r : i_rd_htid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= 1'b0;
    end else if (wait_valid_r) begin
      wait_valid_r <= !i_grant;
    end else begin
      wait_valid_r <= rd_fire && !i_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) begin
      wait_htid_r <= i_rd_htid;
    end
  end

  // Line arrival
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_r <= 1'b0;
    end else begin
      arrive_r <= i_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant) begin
      arrive_bank_r <= o_req_htid[BANK_W-1:0];
    end
  end

  assign o_arrive_bank = arrive_bank_r;

  // Beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
      beat_r       <= '0;
    end else if (arrive_r) begin
      line_valid_r <= 1'b1;
      beat_r       <= out_fire ? BEAT_NUM_W'(1) : '0;
    end else if (out_fire) begin
      line_valid_r <= !out_last;
      beat_r       <= out_last ? '0 : beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive_r) begin
      line_data_r <= i_rdata;
      line_mask_r <= i_rmask;
    end
  end

  // Output
  always_comb begin
    o_out_data = arrive_r ? i_rdata[DATA_W-1:0] : line_data_r[DATA_W-1:0];
    o_out_be   = arrive_r ? i_rmask[STRB_W-1:0] : line_mask_r[STRB_W-1:0];
    for (int b = 1; b < BEATS; b++) begin
      if (!arrive_r && (beat_r == BEAT_NUM_W'(b))) begin
        o_out_data = line_data_r[b*DATA_W+:DATA_W];
        o_out_be   = line_mask_r[b*STRB_W+:STRB_W];
      end
    end

    // Zero the bytes no source wrote, so that unwritten RAM contents never leave the buffer
    for (int i = 0; i < STRB_W; i++) begin
      if (!o_out_be[i]) begin
        o_out_data[i*8+:8] = '0;
      end
    end
  end

  assign o_out_valid = arrive_r || line_valid_r;
  assign o_out_beat  = out_beat;
  assign o_out_last  = out_last;

  // verilog_format: off
`ifndef SYNTHESIS
  rd_hold_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(i_rd_htid));
  grant_req_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> o_req_valid);
  out_hold_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_out_valid && !i_out_ready |=> o_out_valid && $stable(o_out_data) && $stable(o_out_be) && $stable(o_out_beat));
  arrive_free_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arrive_r |-> !line_valid_r);
  out_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_out_valid |-> !$isunknown(o_out_beat));
`endif
  // verilog_format: on

endmodule

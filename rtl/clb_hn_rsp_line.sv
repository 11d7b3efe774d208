// Data response line issue for one port

module clb_hn_rsp_line
  import clb_hn_pkg::*;
#(
  parameter int DEPTH = 2
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // Response with data from the trackers
  input  logic                i_drsp_valid,
  output logic                o_drsp_ready,
  input  hn_rsp_req_t         i_drsp,

  // Line read from the buffer
  output logic                o_rd_valid,
  input  logic                i_rd_ready,
  output logic [HT_IDX_W-1:0] o_rd_htid,
  input  logic                i_out_valid,
  output logic                o_out_ready,
  input  logic                i_out_last,

  // Beat to the port, with the header of its line
  output logic                o_send_valid,
  input  logic                i_send_ready,
  output hn_rsp_req_t         o_head,

  // Last beat handed to the port
  output logic                o_done_valid,
  output logic [HT_IDX_W-1:0] o_done_htid
);

  localparam int HDR_W = $bits(hn_rsp_req_t);
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic                hdr_push;
  logic                hdr_pop;
  logic                hdr_full;
  logic                hdr_empty;
  logic [CNT_W-1:0]    hdr_count;
  logic [HDR_W-1:0]    hdr_head;
  logic                beat_take;
  logic                done_valid_r;
  logic [HT_IDX_W-1:0] done_htid_r;

  // Ask for the line once its header has a slot
  assign o_rd_valid   = i_drsp_valid && !hdr_full;
  assign o_rd_htid    = i_drsp.htid;
  assign o_drsp_ready = !hdr_full && i_rd_ready;
  assign hdr_push     = i_drsp_valid && o_drsp_ready;

  // Keep the headers of the lines asked for, in order
  clb_fifo #(
    .WIDTH(HDR_W),
    .DEPTH(DEPTH)
  ) u_hdr_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (hdr_push),
    .i_data (i_drsp),
    .o_full (hdr_full),
    .i_pop  (hdr_pop),
    .o_data (hdr_head),
    .o_empty(hdr_empty),
    .o_count(hdr_count)
  );

  assign o_head = hn_rsp_req_t'(hdr_head);

  // Pass the buffer beats straight to the port
  assign o_send_valid = i_out_valid && !hdr_empty;
  assign o_out_ready  = i_send_ready && !hdr_empty;
  assign beat_take    = i_out_valid && o_out_ready;
  assign hdr_pop      = beat_take && i_out_last;

  // Report the line handed over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= hdr_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_pop) begin
      done_htid_r <= o_head.htid;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done_htid  = done_htid_r;

`ifndef SYNTHESIS
  drsp_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_drsp_valid && !o_drsp_ready) |=> (i_drsp_valid && $stable(
    i_drsp
  )));
  drsp_kind_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drsp_valid |-> (i_drsp.kind == RK_COMP_DATA));
  beat_has_line_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> !hdr_empty);
  send_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_send_valid && !i_send_ready) |=> (o_send_valid && $stable(
    o_head
  )));
  hdr_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(hdr_count) <= DEPTH);
`endif

endmodule

// System MMU write data path

module clb_mmu_wdat
  import clb_mmu_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_DEC = 16,
  localparam int STRB_W = DATA_W / 8
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Upstream W
  input  logic              i_wvalid,
  output logic              o_wready,
  input  logic [DATA_W-1:0] i_wdata,
  input  logic [STRB_W-1:0] i_wstrb,
  input  logic              i_wlast,

  // Downstream W
  output logic              o_m_wvalid,
  input  logic              i_m_wready,
  output logic [DATA_W-1:0] o_m_wdata,
  output logic [STRB_W-1:0] o_m_wstrb,
  output logic              o_m_wlast,

  // Forward or drop decisions, in AW order
  input  logic              i_dec_valid,
  input  logic              i_dec_drop,
  output logic              o_dec_ready,

  // Last beat of a dropped burst taken
  output logic              o_drop_done
);

  localparam int PTR_W = (NUM_DEC > 1) ? $clog2(NUM_DEC) : 1;
  localparam int CNT_W = $clog2(NUM_DEC + 1);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } beat_t;

  // Decision FIFO
  logic [NUM_DEC-1:0] dec_drop_r;
  logic [PTR_W-1:0]   dec_wr_ptr_r;
  logic [PTR_W-1:0]   dec_rd_ptr_r;
  logic [CNT_W-1:0]   dec_count_r;
  logic               dec_push;
  logic               dec_pop;
  logic               head_valid;
  logic               head_drop;

  // Upstream beats
  beat_t              in_beat;
  logic               w_take;
  logic               fwd_take;
  logic               drop_take;

  // Output register and dropped WLAST
  beat_t              out_beat;
  logic               slice_ready;
  logic               drop_done_r;

  // Advance a decision pointer with wrap
  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(NUM_DEC - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // Queue decisions in AW order
  assign o_dec_ready = i_rst_n && (dec_count_r != CNT_W'(NUM_DEC));
  assign dec_push    = i_dec_valid && o_dec_ready;
  assign dec_pop     = w_take && i_wlast;
  assign head_valid  = (dec_count_r != '0);

  // Read the head through a decoded pointer
  always_comb begin
    head_drop = 1'b0;
    for (int i = 0; i < NUM_DEC; i++) begin
      head_drop = head_drop | (dec_drop_r[i] && (dec_rd_ptr_r == PTR_W'(i)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_wr_ptr_r <= '0;
      dec_rd_ptr_r <= '0;
      dec_count_r  <= '0;
    end else begin
      if (dec_push) begin
        dec_wr_ptr_r <= ptr_inc(dec_wr_ptr_r);
      end
      if (dec_pop) begin
        dec_rd_ptr_r <= ptr_inc(dec_rd_ptr_r);
      end
      dec_count_r <= dec_count_r + CNT_W'(dec_push) - CNT_W'(dec_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_DEC; i++) begin
      if (dec_push && (dec_wr_ptr_r == PTR_W'(i))) begin
        dec_drop_r[i] <= i_dec_drop;
      end
    end
  end

  // Take a beat once its burst's decision is at the head
  assign o_wready  = i_rst_n && head_valid && (head_drop || slice_ready);
  assign w_take    = i_wvalid && o_wready;
  assign fwd_take  = w_take && !head_drop;
  assign drop_take = w_take && head_drop;

  assign in_beat.data = i_wdata;
  assign in_beat.strb = i_wstrb;
  assign in_beat.last = i_wlast;

  // Forward through a register slice, so that the upstream ready is registered
  clb_reg_slice #(
    .WIDTH($bits(beat_t))
  ) u_slice (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(fwd_take),
    .o_ready(slice_ready),
    .i_data(in_beat),
    .o_valid(o_m_wvalid),
    .i_ready(i_m_wready),
    .o_data(out_beat)
  );

  assign o_m_wdata = out_beat.data;
  assign o_m_wstrb = out_beat.strb;
  assign o_m_wlast = out_beat.last;

  // Report the last beat of a dropped burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_done_r <= 1'b0;
    end else begin
      drop_done_r <= drop_take && i_wlast;
    end
  end

  assign o_drop_done = i_rst_n && drop_done_r;

  // verilog_format: off
`ifndef SYNTHESIS
  dec_count_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(dec_count_r) <= NUM_DEC);
  dec_ptr_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(dec_rd_ptr_r) < NUM_DEC) && (32'(dec_wr_ptr_r) < NUM_DEC));
  take_needs_head_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_take |-> head_valid);
  fwd_needs_slice_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_take |-> slice_ready);
  m_w_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable({o_m_wdata, o_m_wstrb, o_m_wlast}));
  w_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid);
  drop_done_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drop_done |-> $past(drop_take && i_wlast));
`endif
  // verilog_format: on

endmodule

// Flop FIFO

module clb_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_full,

  input  logic             i_pop,
  output logic [WIDTH-1:0] o_data,
  output logic             o_empty,

  output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;

  // Advance a pointer with wrap
  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // Pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end
      if (i_pop) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // Read through a decoded pointer, so no index can pass the end of a non-power-of-two array
  always_comb begin
    o_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      o_data = o_data | (mem_r[i] & {WIDTH{rd_ptr_r == PTR_W'(i)}});
    end
  end

  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == CNT_W'(DEPTH));
  assign o_count = count_r;

`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && o_full && !i_pop));
  no_underflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && o_empty));
  ptr_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(rd_ptr_r) < DEPTH) && (32'(wr_ptr_r) < DEPTH));
`endif

endmodule

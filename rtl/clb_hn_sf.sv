// Snoop filter ways

module clb_hn_sf
  import clb_hn_pkg::*;
#(
  parameter int SF_SETS = 2048,
  parameter int SF_WAYS = 8,
  localparam int SET_W = $clog2(SF_SETS),
  localparam int WAY_W = (SF_WAYS > 1) ? $clog2(SF_WAYS) : 1
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  output logic                    o_sweep_done,

  // Lookup read, data the next cycle
  input  logic                    i_rd_valid,
  input  logic [SET_W-1:0]        i_rd_set,
  output sf_entry_t [SF_WAYS-1:0] o_rd_ways,

  // Entry write
  input  logic                    i_wr_valid,
  input  logic [SET_W-1:0]        i_wr_set,
  input  logic [WAY_W-1:0]        i_wr_way,
  input  sf_entry_t               i_wr_entry
);

  logic             sweep_done_r;
  logic [SET_W-1:0] sweep_set_r;
  logic             sweep_last;

  // Clear every set after reset
  assign sweep_last = sweep_set_r == SET_W'(SF_SETS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r <= 1'b0;
      sweep_set_r  <= '0;
    end else if (!sweep_done_r) begin
      sweep_done_r <= sweep_last;
      sweep_set_r  <= sweep_last ? '0 : sweep_set_r + 1'b1;
    end
  end

  assign o_sweep_done = sweep_done_r;

  // Ways
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
    logic             way_en;
    logic             way_we;
    logic [SET_W-1:0] way_addr;
    sf_entry_t        way_wdata;

    // Hold the RAM still during reset, then sweep, then serve the pipeline
    always_comb begin
      way_en    = 1'b0;
      way_we    = 1'b0;
      way_addr  = i_rd_set;
      way_wdata = i_wr_entry;
      if (!i_rst_n) begin
        way_en = 1'b0;
      end else if (!sweep_done_r) begin
        way_en    = 1'b1;
        way_we    = 1'b1;
        way_addr  = sweep_set_r;
        way_wdata = '0;
      end else if (i_wr_valid && (i_wr_way == WAY_W'(w))) begin
        way_en   = 1'b1;
        way_we   = 1'b1;
        way_addr = i_wr_set;
      end else if (i_rd_valid) begin
        way_en = 1'b1;
      end
    end

    clb_ram_1p #(
      .DEPTH(SF_SETS),
      .WIDTH(SF_ENTRY_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (way_en),
      .i_we   (way_we),
      .i_addr (way_addr),
      .i_wdata(way_wdata),
      .o_rdata(o_rd_ways[w])
    );
  end

  // verilog_format: off
`ifndef SYNTHESIS
  rd_wr_apart_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_rd_valid && i_wr_valid));
  rd_after_sweep_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> sweep_done_r);
  wr_after_sweep_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> sweep_done_r);
  wr_way_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> (32'(i_wr_way) < SF_WAYS));
  sweep_done_stays_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sweep_done_r |=> sweep_done_r);
  rd_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rd_valid && i_rst_n) |-> !$isunknown(o_rd_ways));
`endif
  // verilog_format: on

endmodule

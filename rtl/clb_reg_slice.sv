// Register slice with a skid entry

module clb_reg_slice #(
  parameter int WIDTH = 8
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

  // Input side
  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,

  // Output side
  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data
);

  logic             push;
  logic             advance;
  logic             out_valid_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] skid_data_r;

  // Take a beat while the skid entry is free. The ready is a register output, so a source may
  // build its own ready and valid from it without a loop through the output side.
  assign o_ready = i_rst_n && !skid_valid_r;
  assign push    = i_valid && o_ready;
  assign advance = !out_valid_r || i_ready;

  // Move the skid entry ahead of a new beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (advance) begin
        out_valid_r  <= skid_valid_r || push;
        skid_valid_r <= 1'b0;
      end else if (push) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && (skid_valid_r || push)) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (!advance && push) begin
      skid_data_r <= i_data;
    end
  end

  assign o_valid = i_rst_n && out_valid_r;
  assign o_data  = out_data_r;

  // verilog_format: off
`ifndef SYNTHESIS
  skid_behind_out_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r |-> out_valid_r);
  out_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_data));
  skid_catch_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && !advance |=> skid_valid_r && (skid_data_r == $past(i_data)));
  out_load_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && advance && !skid_valid_r |=> o_valid && (o_data == $past(i_data)));
  skid_drain_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r && advance |=> o_valid && (o_data == $past(skid_data_r)));
`endif
  // verilog_format: on

endmodule

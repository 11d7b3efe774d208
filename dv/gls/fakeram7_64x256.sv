// ASAP7 fakeram7_64x256 model

module fakeram7_64x256 (
  output logic [255:0] rd_out,
  input  logic [  5:0] addr_in,
  input  logic         we_in,
  input  logic [255:0] wd_in,
  input  logic         clk,
  input  logic         ce_in
);

  localparam int WORDS = 64;

  logic [255:0] mem_r[WORDS];

  // An unknown enable, write enable or address spoils the whole array, as a real macro could
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      for (int w = 0; w < WORDS; w++) begin
        mem_r[w] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
      rd_out         <= 'x;
    end else if (ce_in) begin
      rd_out <= mem_r[addr_in];
    end
  end

endmodule

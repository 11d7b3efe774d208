// APB4 master driver

module clb_apb_master (
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_psel,
  output logic        o_penable,
  output logic        o_pwrite,
  output logic [11:0] o_paddr,
  output logic [31:0] o_pwdata,
  output logic [3:0]  o_pstrb,
  output logic [2:0]  o_pprot,
  input  logic        i_pready,
  input  logic [31:0] i_prdata,
  input  logic        i_pslverr
);

  // Completion seen at the last edge
  logic        done;
  logic [31:0] done_rdata;
  logic        done_slverr;
  int          wait_limit;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
    wait_limit = 64;
  end

  always @(posedge i_clk) begin
    done <= o_psel && o_penable && i_pready;
    done_rdata <= i_prdata;
    done_slverr <= i_pslverr;
  end

  // One transfer; returns 1 in timeout when PREADY never came
  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, input bit [2:0] prot, output bit [31:0] rdata,
                          output bit slverr, output bit timeout);
    int waited;
    @(negedge i_clk);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? wdata : 32'h0;
    o_pstrb = write ? strb : 4'h0;
    o_pprot = prot;
    @(negedge i_clk);
    o_penable = 1'b1;
    waited = 0;
    timeout = 0;
    do begin
      @(negedge i_clk);
      waited++;
    end while (!done && waited < wait_limit);
    timeout = !done;
    rdata = done_rdata;
    slverr = done_slverr;
    o_psel = 1'b0;
    o_penable = 1'b0;
  endtask

  // Hold an access phase open for a number of cycles and count PREADY
  task automatic hold_access(input bit [11:0] addr, input int cycles, output int ready_seen);
    @(negedge i_clk);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = addr;
    o_pprot = 3'b000;
    @(negedge i_clk);
    o_penable = 1'b1;
    ready_seen = 0;
    repeat (cycles) begin
      @(negedge i_clk);
      if (done) ready_seen++;
    end
    o_psel = 1'b0;
    o_penable = 1'b0;
  endtask

endmodule

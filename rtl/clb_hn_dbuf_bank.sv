// Data buffer bank

module clb_hn_dbuf_bank
  import clb_pkg::*;
#(
  parameter int NUM_BUF = 7,
  parameter int WORDS = 16,
  localparam int WORD_W = $clog2(WORDS),
  localparam int NUM_REQ = 2 * NUM_BUF
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Source line writes
  input  logic [NUM_BUF-1:0]                   i_src_req,
  input  logic [NUM_BUF-1:0][WORD_W-1:0]       i_src_word,
  input  logic [NUM_BUF-1:0]                   i_src_read,
  input  logic [NUM_BUF-1:0]                   i_src_fill,
  input  logic [NUM_BUF-1:0]                   i_src_final,
  input  logic [NUM_BUF-1:0][LINE_W-1:0]       i_src_data,
  input  logic [NUM_BUF-1:0][LINE_STRB_W-1:0]  i_src_be,
  output logic [NUM_BUF-1:0]                   o_src_complete,

  // Sink line reads, data the next cycle
  input  logic [NUM_BUF-1:0]                   i_snk_req,
  input  logic [NUM_BUF-1:0][WORD_W-1:0]       i_snk_word,
  output logic [NUM_BUF-1:0]                   o_snk_grant,
  output logic [LINE_W-1:0]                    o_rdata,

  // Byte mask of the word last operated on
  output logic [WORD_W-1:0]                    o_mask_word,
  input  logic [LINE_STRB_W-1:0]               i_mask,

  // Byte mask update
  output logic                                 o_wr_valid,
  output logic [WORD_W-1:0]                    o_wr_word,
  output logic                                 o_wr_all,
  output logic [LINE_STRB_W-1:0]               o_wr_bytes
);

  logic [NUM_REQ-1:0]     req;
  logic [NUM_REQ-1:0]     prio_r;
  logic [NUM_REQ-1:0]     grant;
  logic [NUM_REQ-1:0]     req_high;
  logic [NUM_BUF-1:0]     src_grant;
  logic [NUM_BUF-1:0]     src_sel;
  logic                   src_write;
  logic                   src_rmw;
  logic                   lock_r;
  logic [NUM_BUF-1:0]     lock_src_r;
  logic [WORD_W-1:0]      word_r;
  logic [WORD_W-1:0]      grant_word;
  logic                   ram_en;
  logic                   ram_we;
  logic [WORD_W-1:0]      ram_addr;
  logic [LINE_W-1:0]      ram_wdata;
  logic [LINE_W-1:0]      ram_rdata;
  logic [LINE_W-1:0]      sel_data;
  logic [LINE_STRB_W-1:0] sel_be;
  logic                   sel_fill;
  logic                   sel_final;
  logic [LINE_STRB_W-1:0] new_bytes;

  // Round-robin over sources and sinks; the bank is held for the write half of a merge
  assign req      = lock_r ? '0 : {i_snk_req, i_src_req};
  assign req_high = req & prio_r;

  always_comb begin
    logic [NUM_REQ-1:0] pick;
    pick  = (req_high != '0) ? req_high : req;
    grant = pick & (~pick + 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= '1;
    end else if (req != '0) begin
      prio_r <= ~((grant << 1) - 1'b1);
    end
  end

  assign src_grant   = grant[NUM_BUF-1:0];
  assign o_snk_grant = grant[NUM_REQ-1:NUM_BUF];
  assign src_write   = (src_grant & ~i_src_read) != '0;
  assign src_rmw     = (src_grant & i_src_read) != '0;

  // Address of the granted request
  always_comb begin
    grant_word = '0;
    for (int r = 0; r < NUM_BUF; r++) begin
      grant_word |= src_grant[r] ? i_src_word[r] : '0;
      grant_word |= o_snk_grant[r] ? i_snk_word[r] : '0;
    end
  end

  // Merge lock and the word of the last operation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
    end else begin
      lock_r <= src_rmw;
    end
  end

  always_ff @(posedge i_clk) begin
    if (src_rmw) begin
      lock_src_r <= src_grant;
    end
    if (grant != '0) begin
      word_r <= grant_word;
    end
  end

  // Source of the write
  assign src_sel = lock_r ? lock_src_r : (src_grant & ~i_src_read);

  always_comb begin
    sel_data  = '0;
    sel_be    = '0;
    sel_fill  = 1'b0;
    sel_final = 1'b0;
    for (int s = 0; s < NUM_BUF; s++) begin
      sel_data |= src_sel[s] ? i_src_data[s] : '0;
      sel_be |= src_sel[s] ? i_src_be[s] : '0;
      sel_fill |= src_sel[s] && i_src_fill[s];
      sel_final |= src_sel[s] && i_src_final[s];
    end
  end

  // Keep the old bytes that the write does not own. A plain write is whole, because its other
  // bytes are either covered or hold nothing yet.
  assign new_bytes = !lock_r ? '1 : sel_fill ? (sel_be & ~i_mask) : sel_be;

  always_comb begin
    for (int b = 0; b < LINE_STRB_W; b++) begin
      ram_wdata[b*8+:8] = new_bytes[b] ? sel_data[b*8+:8] : ram_rdata[b*8+:8];
    end
  end

  // RAM port
  assign ram_en   = lock_r || (grant != '0);
  assign ram_we   = lock_r || src_write;
  assign ram_addr = lock_r ? word_r : grant_word;

  clb_ram_1p #(
    .DEPTH(WORDS),
    .WIDTH(LINE_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_en   (ram_en),
    .i_we   (ram_we),
    .i_addr (ram_addr),
    .i_wdata(ram_wdata),
    .o_rdata(ram_rdata)
  );

  assign o_rdata        = ram_rdata;
  assign o_mask_word    = word_r;
  assign o_src_complete = ram_we ? src_sel : '0;

  // Byte mask update
  assign o_wr_valid = ram_we;
  assign o_wr_word  = ram_addr;
  assign o_wr_all   = sel_fill && sel_final;
  assign o_wr_bytes = sel_be;

  // verilog_format: off
`ifndef SYNTHESIS
  grant_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(grant));
  grant_req_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant & ~req) == '0);
  grant_any_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (req != '0) |-> (grant != '0));
  lock_owner_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_r |-> $onehot(lock_src_r) && ((lock_src_r & i_src_req) == lock_src_r));
  for (genvar s = 0; s < NUM_BUF; s++) begin : g_lock_word
    lock_word_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_r && lock_src_r[s] |-> (i_src_word[s] == word_r) && $stable(i_src_data[s]));
  end
  lock_once_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_r |=> !lock_r);
`endif
  // verilog_format: on

endmodule

// Home node data buffer

module clb_hn_dbuf
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_HT = 128,
  parameter int NUM_BUF = 7,
  localparam int STRB_W = DATA_W / 8
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // Sources
  input  logic     [NUM_BUF-1:0]              i_in_valid,
  output logic     [NUM_BUF-1:0]              o_in_ready,
  input  hn_beat_t [NUM_BUF-1:0]              i_in,
  input  logic     [NUM_BUF-1:0][DATA_W-1:0]  i_in_data,
  input  logic     [NUM_BUF-1:0][STRB_W-1:0]  i_in_be,
  output logic     [NUM_BUF-1:0]              o_done_valid,
  output hn_beat_t [NUM_BUF-1:0]              o_done,

  // Byte mask clear at allocation
  input  logic [NUM_HT-1:0]                   i_clear,

  // Sinks
  input  logic [NUM_BUF-1:0]                  i_rd_valid,
  output logic [NUM_BUF-1:0]                  o_rd_ready,
  input  logic [NUM_BUF-1:0][HT_IDX_W-1:0]    i_rd_htid,
  output logic [NUM_BUF-1:0]                  o_out_valid,
  input  logic [NUM_BUF-1:0]                  i_out_ready,
  output logic [NUM_BUF-1:0][DATA_W-1:0]      o_out_data,
  output logic [NUM_BUF-1:0][STRB_W-1:0]      o_out_be,
  output logic [NUM_BUF-1:0][BEAT_NUM_W-1:0]  o_out_beat,
  output logic [NUM_BUF-1:0]                  o_out_last
);

  // Banks by tracker number. Every source and sink moves one line every BEATS cycles, so the
  // buffer must serve 2 * NUM_BUF / BEATS line operations a cycle: 7 in the large build (7 sources
  // and 7 sinks, two beats a line) and 2 in the small one. Each bank does one whole-line read or
  // write a cycle, and the bank count is the next power of two above that need (8 and 4), which
  // leaves room for merge reads and for uneven tracker numbers. A source and a sink that share a
  // bank both keep one beat a cycle, because the bank then alternates between them.
  localparam int BEATS = LINE_W / DATA_W;
  localparam int LINE_OPS = (2 * NUM_BUF + BEATS - 1) / BEATS;
  localparam int BANKS_WANTED = 1 << $clog2(LINE_OPS + 1);
  localparam int NUM_BANK = (BANKS_WANTED < NUM_HT / 2) ? BANKS_WANTED : NUM_HT / 2;
  localparam int BANK_W = $clog2(NUM_BANK);
  localparam int WORDS = NUM_HT / NUM_BANK;
  localparam int WORD_W = $clog2(WORDS);
  localparam int MEM_SRC = NUM_BUF - 1;
  localparam int IDX_W = $clog2(NUM_HT);

  // Source requests
  logic [NUM_BUF-1:0]                  src_req;
  logic [NUM_BUF-1:0][HT_IDX_W-1:0]    src_htid;
  logic [NUM_BUF-1:0]                  src_read;
  logic [NUM_BUF-1:0]                  src_fill;
  logic [NUM_BUF-1:0]                  src_final;
  logic [NUM_BUF-1:0][LINE_W-1:0]      src_data;
  logic [NUM_BUF-1:0][LINE_STRB_W-1:0] src_be;
  logic [NUM_BUF-1:0][WORD_W-1:0]      src_word;
  logic [NUM_BUF-1:0]                  src_complete;
  logic [NUM_BUF-1:0]                  src_mask_any;
  logic [NUM_BUF-1:0]                  src_mask_all;

  // Sink requests
  logic [NUM_BUF-1:0]                  snk_req;
  logic [NUM_BUF-1:0][HT_IDX_W-1:0]    snk_htid;
  logic [NUM_BUF-1:0][WORD_W-1:0]      snk_word;
  logic [NUM_BUF-1:0]                  snk_grant;
  logic [NUM_BUF-1:0][BANK_W-1:0]      snk_bank;

  // Banks
  logic [NUM_BANK-1:0][NUM_BUF-1:0]     bank_src_complete;
  logic [NUM_BANK-1:0][NUM_BUF-1:0]     bank_snk_grant;
  logic [NUM_BANK-1:0][LINE_W-1:0]      bank_rdata;
  logic [NUM_BANK-1:0][WORD_W-1:0]      bank_mask_word;
  logic [NUM_BANK-1:0][LINE_STRB_W-1:0] bank_mask;
  logic [NUM_BANK-1:0]                  bank_wr_valid;
  logic [NUM_BANK-1:0][WORD_W-1:0]      bank_wr_word;
  logic [NUM_BANK-1:0]                  bank_wr_all;
  logic [NUM_BANK-1:0][LINE_STRB_W-1:0] bank_wr_bytes;

  // Byte masks
  logic [NUM_HT-1:0][LINE_STRB_W-1:0]   mask_r;
  logic [NUM_HT-1:0]                    mask_any_r;
  logic [NUM_HT-1:0]                    mask_all_r;

  // Sources
  for (genvar s = 0; s < NUM_BUF; s++) begin : g_src
    clb_hn_dbuf_src #(
      .DATA_W    (DATA_W),
      .NUM_HT    (NUM_HT),
      .INTERLEAVE(s == MEM_SRC)
    ) u_src (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (i_in_valid[s]),
      .o_in_ready  (o_in_ready[s]),
      .i_in        (i_in[s]),
      .i_in_data   (i_in_data[s]),
      .i_in_be     (i_in_be[s]),
      .i_clear     (i_clear),
      .i_mask_any  (src_mask_any[s]),
      .i_mask_all  (src_mask_all[s]),
      .o_req_valid (src_req[s]),
      .o_req_htid  (src_htid[s]),
      .o_req_read  (src_read[s]),
      .o_req_fill  (src_fill[s]),
      .o_req_final (src_final[s]),
      .o_req_data  (src_data[s]),
      .o_req_be    (src_be[s]),
      .i_complete  (src_complete[s]),
      .o_done_valid(o_done_valid[s]),
      .o_done      (o_done[s])
    );

    assign src_word[s]     = src_htid[s][BANK_W+:WORD_W];
    assign src_mask_any[s] = mask_any_r[src_htid[s][IDX_W-1:0]];
    assign src_mask_all[s] = mask_all_r[src_htid[s][IDX_W-1:0]];
  end

  // Sinks
  for (genvar t = 0; t < NUM_BUF; t++) begin : g_snk
    clb_hn_dbuf_sink #(
      .DATA_W  (DATA_W),
      .NUM_BANK(NUM_BANK)
    ) u_snk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (i_rd_valid[t]),
      .o_rd_ready   (o_rd_ready[t]),
      .i_rd_htid    (i_rd_htid[t]),
      .o_req_valid  (snk_req[t]),
      .o_req_htid   (snk_htid[t]),
      .i_grant      (snk_grant[t]),
      .o_arrive_bank(snk_bank[t]),
      .i_rdata      (bank_rdata[snk_bank[t]]),
      .i_rmask      (bank_mask[snk_bank[t]]),
      .o_out_valid  (o_out_valid[t]),
      .i_out_ready  (i_out_ready[t]),
      .o_out_data   (o_out_data[t]),
      .o_out_be     (o_out_be[t]),
      .o_out_beat   (o_out_beat[t]),
      .o_out_last   (o_out_last[t])
    );

    assign snk_word[t] = snk_htid[t][BANK_W+:WORD_W];
  end

  // Banks
  for (genvar k = 0; k < NUM_BANK; k++) begin : g_bank
    logic [NUM_BUF-1:0] bank_src_req;
    logic [NUM_BUF-1:0] bank_snk_req;

    // Route each request to its tracker's bank
    for (genvar r = 0; r < NUM_BUF; r++) begin : g_route
      assign bank_src_req[r] = src_req[r] && (src_htid[r][BANK_W-1:0] == BANK_W'(k));
      assign bank_snk_req[r] = snk_req[r] && (snk_htid[r][BANK_W-1:0] == BANK_W'(k));
    end

    clb_hn_dbuf_bank #(
      .NUM_BUF(NUM_BUF),
      .WORDS  (WORDS)
    ) u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_src_req     (bank_src_req),
      .i_src_word    (src_word),
      .i_src_read    (src_read),
      .i_src_fill    (src_fill),
      .i_src_final   (src_final),
      .i_src_data    (src_data),
      .i_src_be      (src_be),
      .o_src_complete(bank_src_complete[k]),
      .i_snk_req     (bank_snk_req),
      .i_snk_word    (snk_word),
      .o_snk_grant   (bank_snk_grant[k]),
      .o_rdata       (bank_rdata[k]),
      .o_mask_word   (bank_mask_word[k]),
      .i_mask        (bank_mask[k]),
      .o_wr_valid    (bank_wr_valid[k]),
      .o_wr_word     (bank_wr_word[k]),
      .o_wr_all      (bank_wr_all[k]),
      .o_wr_bytes    (bank_wr_bytes[k])
    );

    assign bank_mask[k] = mask_r[{bank_mask_word[k], BANK_W'(k)}];
  end

  // Gather grants from the banks
  always_comb begin
    src_complete = '0;
    snk_grant    = '0;
    for (int k = 0; k < NUM_BANK; k++) begin
      src_complete |= bank_src_complete[k];
      snk_grant |= bank_snk_grant[k];
    end
  end

  // Update byte masks from the bank writes
  for (genvar l = 0; l < NUM_HT; l++) begin : g_mask
    localparam int BANK = l % NUM_BANK;
    localparam int WORD = l / NUM_BANK;

    logic                   mask_wr;
    logic [LINE_STRB_W-1:0] mask_nxt;

    assign mask_wr  = bank_wr_valid[BANK] && (bank_wr_word[BANK] == WORD_W'(WORD));
    assign mask_nxt = i_clear[l] ? '0 : !mask_wr ? mask_r[l] : bank_wr_all[BANK] ? '1 :
                      (mask_r[l] | bank_wr_bytes[BANK]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mask_r[l]     <= '0;
        mask_any_r[l] <= 1'b0;
        mask_all_r[l] <= 1'b0;
      end else begin
        mask_r[l]     <= mask_nxt;
        mask_any_r[l] <= mask_nxt != '0;
        mask_all_r[l] <= &mask_nxt;
      end
    end

    // verilog_format: off
`ifndef SYNTHESIS
    clear_idle_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear[l] |-> !mask_wr);
`endif
    // verilog_format: on
  end

  // verilog_format: off
`ifndef SYNTHESIS
  bank_count_a : assert property (@(posedge i_clk) NUM_BANK * WORDS == NUM_HT);
  for (genvar t = 0; t < NUM_BUF; t++) begin : g_rd_range
    rd_htid_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[t] |-> (32'(i_rd_htid[t]) < NUM_HT));
  end
  mask_all_any_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mask_all_r & ~mask_any_r) == '0);
  snk_grant_req_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (snk_grant & ~snk_req) == '0);
  src_complete_req_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (src_complete & ~src_req) == '0);
`endif
  // verilog_format: on

endmodule

// Read reorder buffer

module clb_rd_rob
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  localparam int RD_IDX_W = $clog2(NUM_RD)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // Read data flits that the trackers accepted
  output logic                  o_flit_ready,
  input  logic                  i_flit_valid,
  input  logic [RD_IDX_W-1:0]   i_flit_idx,
  input  logic [BEAT_NUM_W-1:0] i_flit_beat,
  input  logic                  i_flit_err,
  input  logic [DATA_W-1:0]     i_flit_data,
  output logic                  o_pkt_open,
  output logic [RD_IDX_W-1:0]   o_pkt_idx,
  output logic                  o_pkt_final,
  output logic [BEAT_NUM_W-1:0] o_pkt_beat,

  // Line written to its bank
  output logic                  o_line_written,
  output logic [RD_IDX_W-1:0]   o_line_written_idx,
  output logic                  o_line_written_err,

  // Lines picked for return
  output logic                  o_ret_space,
  input  logic                  i_ret_valid,
  input  logic [RD_IDX_W-1:0]   i_ret_idx,
  input  logic                  i_ret_fail,
  input  logic                  i_ret_err,

  // Lines to the R sequencer
  output logic                  o_rline_valid,
  input  logic                  i_rline_ready,
  output logic [RD_IDX_W-1:0]   o_rline_idx,
  output logic [LINE_W-1:0]     o_rline_data,
  output logic                  o_rline_err
);

  localparam int BEATS = LINE_W / DATA_W;
  localparam int BEAT_CNT_W = $clog2(BEATS);
  localparam int NUM_BANKS = 2;
  localparam int BANK_DEPTH = NUM_RD / NUM_BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int RET_DEPTH = 2;
  localparam int SLOT_W = $clog2(RET_DEPTH + 1);
  localparam int RET_W = RD_IDX_W + 1 + LINE_W;

  // Packet assembly
  logic [BEAT_CNT_W-1:0] asm_count_r;
  logic [RD_IDX_W-1:0]   asm_idx_r;
  logic                  asm_err_r;
  logic [DATA_W-1:0]     asm_data_r [BEATS];
  logic                  asm_final;
  logic [LINE_W-1:0]     asm_line;

  // Line waiting for its bank
  logic                  pend_valid_r;
  logic [RD_IDX_W-1:0]   pend_idx_r;
  logic                  pend_err_r;
  logic [LINE_W-1:0]     pend_data_r;
  logic                  pend_bank;
  logic                  pend_go;

  // Return read pipeline
  logic                  rd_valid_r;
  logic [RD_IDX_W-1:0]   rd_idx_r;
  logic                  rd_fail_r;
  logic                  rd_err_r;
  logic                  rd_bank;
  logic                  cap_valid_r;
  logic [RD_IDX_W-1:0]   cap_idx_r;
  logic                  cap_fail_r;
  logic                  cap_err_r;
  logic                  cap_bank_r;
  logic [SLOT_W-1:0]     slots_r;

  // Banks
  logic [NUM_BANKS-1:0]  bank_read;
  logic [NUM_BANKS-1:0]  bank_write;
  logic [LINE_W-1:0]     bank_rdata [NUM_BANKS];

  // Output queue
  logic                  ret_push;
  logic                  ret_pop;
  logic                  ret_empty;
  logic                  ret_full;
  logic [RET_W-1:0]      ret_push_data;
  logic [RET_W-1:0]      ret_head;
  logic [SLOT_W-1:0]     ret_count;

  // Merge the final flit into the assembled beats
  assign asm_final = (asm_count_r == BEAT_CNT_W'(BEATS - 1));

  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      if (i_flit_beat == BEAT_NUM_W'(b)) begin
        asm_line[b*DATA_W+:DATA_W] = i_flit_data;
      end else begin
        asm_line[b*DATA_W+:DATA_W] = asm_data_r[b];
      end
    end
  end

  // Give the bank to the return read and let the pending write wait
  assign rd_bank  = rd_idx_r[0];
  assign pend_bank = pend_idx_r[0];

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_read[b] = rd_valid_r && !rd_fail_r && (rd_bank == 1'(b));
    end
  end

  assign pend_go = pend_valid_r && !bank_read[pend_bank];

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_write[b] = pend_go && (pend_bank == 1'(b));
    end
  end

  // Hold back only a final flit that would find the pending line still waiting
  assign o_flit_ready = !(asm_final && pend_valid_r && !pend_go);

  assign o_pkt_open  = (asm_count_r != '0);
  assign o_pkt_idx   = asm_idx_r;
  assign o_pkt_final = asm_final;
  assign o_pkt_beat  = BEAT_NUM_W'(asm_count_r);

  // Assembly state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_count_r <= '0;
    end else if (i_flit_valid) begin
      if (asm_final) begin
        asm_count_r <= '0;
      end else begin
        asm_count_r <= asm_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_flit_valid && !asm_final) begin
      asm_data_r[i_flit_beat[BEAT_CNT_W-1:0]] <= i_flit_data;
      asm_idx_r                               <= i_flit_idx;
      asm_err_r                               <= i_flit_err || (o_pkt_open && asm_err_r);
    end
  end

  // Pending line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else begin
      pend_valid_r <= (pend_valid_r && !pend_go) || (i_flit_valid && asm_final);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_flit_valid && asm_final) begin
      pend_idx_r  <= asm_idx_r;
      pend_err_r  <= asm_err_r || i_flit_err;
      pend_data_r <= asm_line;
    end
  end

  assign o_line_written     = pend_go;
  assign o_line_written_idx = pend_idx_r;
  assign o_line_written_err = pend_err_r;

  // Bank instances
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [BANK_ADDR_W-1:0] addr;

    assign addr = bank_write[b] ? BANK_ADDR_W'(pend_idx_r >> 1) : BANK_ADDR_W'(rd_idx_r >> 1);

    clb_ram_1p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(LINE_W)
    ) u_bank (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (bank_read[b] || bank_write[b])),
      .i_we   (bank_write[b]),
      .i_addr (addr),
      .i_wdata(pend_data_r),
      .o_rdata(bank_rdata[b])
    );
  end

  // Read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      cap_valid_r <= 1'b0;
    end else begin
      rd_valid_r  <= i_ret_valid;
      cap_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ret_valid) begin
      rd_idx_r  <= i_ret_idx;
      rd_fail_r <= i_ret_fail;
      rd_err_r  <= i_ret_err;
    end
    if (rd_valid_r) begin
      cap_idx_r  <= rd_idx_r;
      cap_fail_r <= rd_fail_r;
      cap_err_r  <= rd_err_r;
      cap_bank_r <= rd_bank;
    end
  end

  // Capture stage; a failing line returns zero data
  assign ret_push      = cap_valid_r;
  assign ret_push_data = {cap_idx_r, cap_err_r, cap_fail_r ? LINE_W'(0) : bank_rdata[cap_bank_r]};

  clb_fifo #(
    .WIDTH(RET_W),
    .DEPTH(RET_DEPTH)
  ) u_ret_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (ret_push),
    .i_data (ret_push_data),
    .o_full (ret_full),
    .i_pop  (ret_pop),
    .o_data (ret_head),
    .o_empty(ret_empty),
    .o_count(ret_count)
  );

  // Count queue slots not yet promised to a line in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_r <= SLOT_W'(RET_DEPTH);
    end else begin
      slots_r <= slots_r - SLOT_W'(i_ret_valid) + SLOT_W'(ret_pop);
    end
  end

  assign o_ret_space = (slots_r != '0);

  assign ret_pop       = o_rline_valid && i_rline_ready;
  assign o_rline_valid = !ret_empty && i_rst_n;
  assign o_rline_idx   = ret_head[RET_W-1-:RD_IDX_W];
  assign o_rline_err   = ret_head[LINE_W];
  assign o_rline_data  = ret_head[LINE_W-1:0];

`ifndef SYNTHESIS
  flit_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flit_valid |-> o_flit_ready);
  flit_beat_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flit_valid |-> (32'(i_flit_beat) < BEATS));
  flit_packet_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_flit_valid && o_pkt_open) |-> (i_flit_idx == asm_idx_r));
  ret_space_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_valid |-> o_ret_space);
  ret_no_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_push |-> (!ret_full || ret_pop));
  slots_account_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(slots_r) + 32'(ret_count) + 32'(rd_valid_r) + 32'(cap_valid_r)) == RET_DEPTH);
  one_access_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_read & bank_write) == '0);
  rline_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rline_valid && !i_rline_ready) |=>
      (o_rline_valid && $stable(
    o_rline_idx
  ) && $stable(
    o_rline_err
  ) && $stable(
    o_rline_data
  )));
  read_data_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cap_valid_r && !cap_fail_r) |-> !$isunknown(
    bank_rdata[cap_bank_r]
  ));
`endif

endmodule

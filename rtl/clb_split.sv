// Burst to line splitter

module clb_split
  import clb_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,

  // Burst at the queue head
  input  logic                i_burst_valid,
  output logic                o_burst_ready,
  input  logic [ADDR_W-1:0]   i_burst_addr,
  input  logic [LEN_W-1:0]    i_burst_len,
  input  logic [SIZE_W-1:0]   i_burst_size,
  input  logic [BURST_W-1:0]  i_burst_type,
  input  logic [ID_W-1:0]     i_burst_id,
  input  logic [USER_W-1:0]   i_burst_user,
  input  logic [PROT_W-1:0]   i_burst_prot,
  input  logic [AW_SEQ_W-1:0] i_burst_aw_seq,
  input  logic [BT_IDX_W-1:0] i_burst_bt_idx,

  // Line register
  output logic                o_line_valid,
  output line_desc_t          o_line,
  input  logic                i_line_take
);

  // Beats left in a burst, 1 to 256
  localparam int REMAIN_W = LEN_W + 1;

  // Lines of a wrap window minus one, up to 16 beats of 64 bytes
  localparam int WRAP_MASK_W = 4;
  localparam int WRAP_BYTES_W = LINE_OFS_W + WRAP_MASK_W;

  // Room in a line in beats, 1 to 64
  localparam int ROOM_W = LINE_OFS_W + 1;

  // Line register
  logic                   line_valid_r;
  line_desc_t             line_r;

  // Remainder of the burst being split
  logic                   busy_r;
  line_desc_t             burst_r;
  logic [LINE_ADDR_W-1:0] cur_line_r;
  logic [LINE_OFS_W-1:0]  cur_offset_r;
  logic [REMAIN_W-1:0]    remain_r;
  logic [WRAP_MASK_W-1:0] wrap_mask_r;

  // Head burst decode
  line_desc_t             head_desc;
  logic [LINE_OFS_W-1:0]  head_size_mask;
  logic [WRAP_MASK_W-1:0] head_wrap_mask;

  // Source of the next line
  line_desc_t             src_desc;
  logic [LINE_ADDR_W-1:0] src_line;
  logic [LINE_OFS_W-1:0]  src_offset;
  logic [REMAIN_W-1:0]    src_remain;
  logic [WRAP_MASK_W-1:0] src_wrap_mask;

  // Next line
  logic [LINE_OFS_W-1:0]  size_mask;
  logic [LINE_OFS_W-1:0]  aligned_offset;
  logic [ROOM_W-1:0]      line_room;
  logic                   is_fixed;
  logic                   is_wrap;
  logic [REMAIN_W-1:0]    line_beats;
  logic                   line_last;
  logic [REMAIN_W-1:0]    next_remain;
  logic [LINE_ADDR_W-1:0] line_incr;
  logic [WRAP_MASK_W-1:0] wrap_low;
  logic [LINE_ADDR_W-1:0] next_line;
  logic [LINE_OFS_W-1:0]  next_offset;
  line_desc_t             line_nxt;

  // Handshakes
  logic                   advance;
  logic                   form;

  // Decode the head burst
  always_comb begin
    head_desc        = '0;
    head_desc.len    = i_burst_len;
    head_desc.size   = i_burst_size;
    head_desc.burst  = axi_burst_e'(i_burst_type);
    head_desc.id     = i_burst_id;
    head_desc.master = i_burst_user[TAG_W+:MASTER_W];
    head_desc.tag    = i_burst_user[0+:TAG_W];
    head_desc.prot   = i_burst_prot;
    head_desc.aw_seq = i_burst_aw_seq;
    head_desc.bt_idx = i_burst_bt_idx;
  end

  assign head_size_mask = LINE_OFS_W'((ROOM_W'(1) << i_burst_size) - ROOM_W'(1));

  // Take the window line mask from len << size, since a legal wrap length is a power of two
  assign head_wrap_mask = WRAP_MASK_W'((WRAP_BYTES_W'(i_burst_len[WRAP_MASK_W-1:0]) << i_burst_size)
                                       >> LINE_OFS_W);

  // Pick the burst remainder or the queue head
  always_comb begin
    if (busy_r) begin
      src_desc      = burst_r;
      src_line      = cur_line_r;
      src_offset    = cur_offset_r;
      src_remain    = remain_r;
      src_wrap_mask = wrap_mask_r;
    end else begin
      src_desc      = head_desc;
      src_line      = i_burst_addr[ADDR_W-1:LINE_OFS_W];
      src_offset    = i_burst_addr[LINE_OFS_W-1:0];
      src_remain    = REMAIN_W'(i_burst_len) + REMAIN_W'(1);
      src_wrap_mask = head_wrap_mask;
    end
  end

  // Count beats up to the line end
  assign is_fixed       = (src_desc.burst == BURST_FIXED);
  assign is_wrap        = (src_desc.burst == BURST_WRAP);
  assign size_mask      = LINE_OFS_W'((ROOM_W'(1) << src_desc.size) - ROOM_W'(1));
  assign aligned_offset = src_offset & ~size_mask;
  assign line_room      = (ROOM_W'(LINE_BYTES) - ROOM_W'(aligned_offset)) >> src_desc.size;

  // Keep a wrap window of one line or less in one line, because its beats never leave it
  always_comb begin
    if (is_fixed) begin
      line_beats = REMAIN_W'(1);
    end else if (is_wrap && (src_wrap_mask == '0)) begin
      line_beats = src_remain;
    end else if (src_remain < REMAIN_W'(line_room)) begin
      line_beats = src_remain;
    end else begin
      line_beats = REMAIN_W'(line_room);
    end
  end

  assign next_remain = src_remain - line_beats;
  assign line_last   = (next_remain == '0);

  // Step to the next line
  assign line_incr = src_line + LINE_ADDR_W'(1);
  assign wrap_low  = (src_line[WRAP_MASK_W-1:0] & ~src_wrap_mask)
                   | (line_incr[WRAP_MASK_W-1:0] & src_wrap_mask);

  always_comb begin
    if (is_fixed) begin
      next_line   = src_line;
      next_offset = src_offset;
    end else if (is_wrap) begin
      next_line   = {src_line[LINE_ADDR_W-1:WRAP_MASK_W], wrap_low};
      next_offset = '0;
    end else begin
      next_line   = line_incr;
      next_offset = '0;
    end
  end

  // Build the line descriptor
  always_comb begin
    line_nxt        = src_desc;
    line_nxt.line   = src_line;
    line_nxt.offset = src_offset;
    line_nxt.beats  = BEATS_W'(line_beats);
    line_nxt.last   = line_last;
  end

  // Form a line whenever the register is free or taken
  assign advance       = !line_valid_r || i_line_take;
  assign o_burst_ready = advance && !busy_r;
  assign form          = advance && (busy_r || i_burst_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
      busy_r       <= 1'b0;
    end else if (advance) begin
      line_valid_r <= form;
      busy_r       <= form && !line_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (form) begin
      line_r       <= line_nxt;
      burst_r      <= src_desc;
      cur_line_r   <= next_line;
      cur_offset_r <= next_offset;
      remain_r     <= next_remain;
      wrap_mask_r  <= src_wrap_mask;
    end
  end

  assign o_line_valid = line_valid_r;
  assign o_line       = line_r;

`ifndef SYNTHESIS
  // verilog_format: off
  // Queue head holds still until popped
  burst_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_valid && !o_burst_ready |=> i_burst_valid && $stable(i_burst_addr)
      && $stable(i_burst_len) && $stable(i_burst_size) && $stable(i_burst_type)
      && $stable(i_burst_aw_seq));

  // Line register holds still until taken
  line_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_line_valid && !i_line_take |=> o_line_valid && $stable(o_line));

  take_valid_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_take |-> o_line_valid);

  // A burst remainder always sits behind a line of its own
  busy_line_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> line_valid_r);

  beats_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_line_valid |-> (o_line.beats != '0) && (o_line.beats <= BEATS_W'(LINE_BYTES)));

  // Legal bursts only
  burst_type_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_valid |-> i_burst_type != 2'd3);

  wrap_len_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_valid && (i_burst_type == BURST_WRAP) |->
      (i_burst_len == 8'd1) || (i_burst_len == 8'd3) || (i_burst_len == 8'd7)
      || (i_burst_len == 8'd15));

  wrap_align_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_valid && (i_burst_type == BURST_WRAP) |->
      (i_burst_addr[LINE_OFS_W-1:0] & head_size_mask) == '0);

  size_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_valid |-> i_burst_size <= SIZE_W'(LINE_OFS_W));
  // verilog_format: on
`endif

endmodule

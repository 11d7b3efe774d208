// W line assembly and write buffer

module clb_axi_wdat
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_WR = 64,
  localparam int STRB_W = DATA_W / 8,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // W
  input  logic                   i_wvalid,
  output logic                   o_wready,
  input  logic [DATA_W-1:0]      i_wdata,
  input  logic [STRB_W-1:0]      i_wstrb,
  input  logic                   i_wlast,

  // Burst geometry, pushed at AW acceptance
  input  logic                   i_aw_push,
  output logic                   o_aw_space,
  input  logic [11:0]            i_aw_addr,
  input  logic [LEN_W-1:0]       i_aw_len,
  input  logic [SIZE_W-1:0]      i_aw_size,
  input  logic [BURST_W-1:0]     i_aw_burst,

  // Write buffer slots, in allocation order
  input  logic                   i_alloc_wr,
  input  logic [WR_IDX_W-1:0]    i_alloc_wr_idx,

  // Line data complete
  output logic                   o_wdata_valid,
  output logic [WR_IDX_W-1:0]    o_wdata_idx,
  output logic                   o_wdata_full,

  // Data send commands
  input  logic                   i_dsend_valid,
  output logic                   o_dsend_ready,
  input  logic [WR_IDX_W-1:0]    i_dsend_idx,
  input  logic [DBID_W-1:0]      i_dsend_dbid,

  // Lines to the link
  output logic                   o_wline_valid,
  input  logic                   i_wline_ready,
  output logic [WR_IDX_W-1:0]    o_wline_idx,
  output logic [DBID_W-1:0]      o_wline_dbid,
  output logic [LINE_W-1:0]      o_wline_data,
  output logic [LINE_STRB_W-1:0] o_wline_strb
);

  localparam int AW_ADDR_W = 12;
  localparam int LANE_LSB = $clog2(STRB_W);
  localparam int LANE_SEL_W = LINE_OFS_W - LANE_LSB;
  localparam int BEATS_PER_LINE = LINE_W / DATA_W;
  localparam int BURST_Q_DEPTH = 8;
  localparam int BURST_CNT_W = $clog2(BURST_Q_DEPTH + 1);
  localparam int SLOT_CNT_W = $clog2(NUM_WR + 1);
  localparam int BUF_W = LINE_STRB_W + LINE_W;
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [AW_ADDR_W-1:0] addr;
    logic [LEN_W-1:0]     len;
    logic [SIZE_W-1:0]    size;
    axi_burst_e           burst;
  } burst_t;

  typedef struct packed {
    logic [WR_IDX_W-1:0]    idx;
    logic [DBID_W-1:0]      dbid;
    logic [LINE_STRB_W-1:0] strb;
    logic [LINE_W-1:0]      data;
  } out_line_t;

  // Burst queue
  burst_t                 aw_entry;
  burst_t                 head;
  logic                   burst_empty;
  logic                   burst_full;
  logic                   burst_pop;
  logic [BURST_CNT_W-1:0] burst_count_unused;

  // Beat walk
  logic                   started_r;
  logic                   started_nxt;
  logic [AW_ADDR_W-1:0]   beat_addr_r;
  logic [LEN_W-1:0]       beat_cnt_r;
  logic [LEN_W-1:0]       beat_cnt_nxt;
  logic [AW_ADDR_W-1:0]   cur_addr;
  logic [AW_ADDR_W-1:0]   next_addr;
  logic                   burst_last;
  logic                   line_close;
  logic                   beat_fire;

  // Line assembly
  logic [LANE_LSB-1:0]    lane_start;
  logic [LANE_LSB-1:0]    lane_size_mask;
  logic [LANE_SEL_W-1:0]  lane_sel;
  logic [STRB_W-1:0]      beat_mask;
  logic [STRB_W-1:0]      beat_strb;
  logic                   line_open_r;
  logic                   line_open_nxt;
  logic [LINE_W-1:0]      asm_data_r;
  logic [LINE_STRB_W-1:0] asm_strb_r;
  logic [LINE_W-1:0]      merged_data;
  logic [LINE_STRB_W-1:0] merged_strb;

  // Closed line waiting for the buffer
  logic                   pend_valid_r;
  logic [LINE_W-1:0]      pend_data_r;
  logic [LINE_STRB_W-1:0] pend_strb_r;

  // Slots
  logic [WR_IDX_W-1:0]    slot_head;
  logic                   slot_empty;
  logic                   slot_full;
  logic [SLOT_CNT_W-1:0]  slot_count_unused;

  // Data send command
  logic                   cmd_valid_r;
  logic [WR_IDX_W-1:0]    cmd_idx_r;
  logic [DBID_W-1:0]      cmd_dbid_r;
  logic                   dsend_fire;

  // Buffer port
  logic                   write_want;
  logic                   read_want;
  logic                   write_grant;
  logic                   read_grant;
  logic                   read_first_r;
  logic                   read_pending_r;
  logic [WR_IDX_W-1:0]    read_idx_r;
  logic [DBID_W-1:0]      read_dbid_r;
  logic [BUF_W-1:0]       ram_rdata;

  // Output lines
  out_line_t              out_push_line;
  out_line_t              out_head;
  out_line_t              out_line;
  logic                   out_push;
  logic                   out_empty;
  logic                   out_full_unused;
  logic [OUT_CNT_W-1:0]   out_count;
  logic                   out_pop;

  // Data complete events
  logic                   pend_reported_r;
  logic                   report_at_close;
  logic                   report_late;
  logic                   wdata_valid_r;
  logic [WR_IDX_W-1:0]    wdata_idx_r;
  logic                   wdata_full_r;

  // Queue bursts as their AW is accepted
  assign aw_entry = '{addr: i_aw_addr, len: i_aw_len, size: i_aw_size, burst: axi_burst_e'(i_aw_burst)};

  clb_fifo #(
    .WIDTH($bits(burst_t)),
    .DEPTH(BURST_Q_DEPTH)
  ) u_burst_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_aw_push),
    .i_data (aw_entry),
    .o_full (burst_full),
    .i_pop  (burst_pop),
    .o_data (head),
    .o_empty(burst_empty),
    .o_count(burst_count_unused)
  );

  assign o_aw_space = i_rst_n && !burst_full;

  // Walk the beat addresses of the head burst
  assign cur_addr     = started_r ? beat_addr_r : head.addr;
  assign next_addr = next_beat_addr(cur_addr, head.size, head.len[WRAP_LEN_W-1:0], head.burst);

  // Close the line when the next beat leaves it
  assign burst_last = (beat_cnt_r == head.len);
  assign line_close = burst_last
                   || (head.burst == BURST_FIXED)
                   || (next_addr[AW_ADDR_W-1:LINE_OFS_W] != cur_addr[AW_ADDR_W-1:LINE_OFS_W]);

  // Accept a beat unless it closes a line while the previous one still waits
  assign o_wready  = i_rst_n && !burst_empty && (!line_close || !pend_valid_r || write_grant);
  assign beat_fire = i_wvalid && o_wready;
  assign burst_pop = beat_fire && burst_last;

  // Load every cycle out of reset. A W beat is never taken in reset, so as an enable it would make the
  // two branches exclusive, and the equivalence reference would hold an x for neither.
  assign started_nxt  = beat_fire ? !burst_last : started_r;
  assign beat_cnt_nxt = !beat_fire ? beat_cnt_r : burst_last ? '0 : beat_cnt_r + LEN_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b0;
      beat_cnt_r <= '0;
    end else begin
      started_r  <= started_nxt;
      beat_cnt_r <= beat_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_fire) begin
      beat_addr_r <= next_addr;
    end
  end

  // Mask strobes to the bytes of the beat's size container
  assign lane_start     = cur_addr[LANE_LSB-1:0];
  assign lane_size_mask = LANE_LSB'((8'd1 << head.size) - 8'd1);
  assign lane_sel       = cur_addr[LINE_OFS_W-1:LANE_LSB];

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      beat_mask[b] = (LANE_LSB'(b) >= lane_start) && (((LANE_LSB'(b) ^ lane_start) & ~lane_size_mask) == '0);
    end
  end

  assign beat_strb = i_wstrb & beat_mask;

  // Merge the beat into its lane. Bytes that no strobe wrote are zero, so
  // disabled byte lanes never carry data of an earlier line downstream.
  always_comb begin
    for (int lane = 0; lane < BEATS_PER_LINE; lane++) begin
      for (int b = 0; b < STRB_W; b++) begin
        if ((lane_sel == LANE_SEL_W'(lane)) && beat_strb[b]) begin
          merged_data[(lane*STRB_W+b)*8+:8] = i_wdata[b*8+:8];
          merged_strb[lane*STRB_W+b]        = 1'b1;
        end else if (line_open_r) begin
          merged_data[(lane*STRB_W+b)*8+:8] = asm_data_r[(lane*STRB_W+b)*8+:8];
          merged_strb[lane*STRB_W+b]        = asm_strb_r[lane*STRB_W+b];
        end else begin
          merged_data[(lane*STRB_W+b)*8+:8] = '0;
          merged_strb[lane*STRB_W+b]        = 1'b0;
        end
      end
    end
  end

  assign line_open_nxt = beat_fire ? !line_close : line_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_open_r <= 1'b0;
    end else begin
      line_open_r <= line_open_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_fire) begin
      asm_data_r <= merged_data;
      asm_strb_r <= merged_strb;
    end
  end

  // Hold the closed line until its slot and the buffer port are free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (beat_fire && line_close) begin
      pend_valid_r <= 1'b1;
    end else if (write_grant) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_fire && line_close) begin
      pend_data_r <= merged_data;
      pend_strb_r <= merged_strb;
    end
  end

  // Queue slots in allocation order
  clb_fifo #(
    .WIDTH(WR_IDX_W),
    .DEPTH(NUM_WR)
  ) u_slot_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_alloc_wr),
    .i_data (i_alloc_wr_idx),
    .o_full (slot_full),
    .i_pop  (write_grant),
    .o_data (slot_head),
    .o_empty(slot_empty),
    .o_count(slot_count_unused)
  );

  // Register data send commands
  assign o_dsend_ready = i_rst_n && (!cmd_valid_r || read_grant);
  assign dsend_fire    = i_dsend_valid && o_dsend_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else if (dsend_fire) begin
      cmd_valid_r <= 1'b1;
    end else if (read_grant) begin
      cmd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dsend_fire) begin
      cmd_idx_r  <= i_dsend_idx;
      cmd_dbid_r <= i_dsend_dbid;
    end
  end

  // Alternate the buffer port when writes and reads both want it. A read is
  // issued only when the output queue has room for it and every read in flight.
  assign write_want  = pend_valid_r && !slot_empty;
  assign read_want   = cmd_valid_r
                    && ((out_count + OUT_CNT_W'(read_pending_r)) < OUT_CNT_W'(OUT_DEPTH));
  assign write_grant = write_want && (!read_want || !read_first_r);
  assign read_grant  = read_want && (!write_want || read_first_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_first_r <= 1'b0;
    end else if (write_grant || read_grant) begin
      read_first_r <= write_grant;
    end
  end

  clb_ram_1p #(
    .DEPTH(NUM_WR),
    .WIDTH(BUF_W)
  ) u_buf (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (write_grant || read_grant)),
    .i_we   (write_grant),
    .i_addr (write_grant ? slot_head : cmd_idx_r),
    .i_wdata({pend_strb_r, pend_data_r}),
    .o_rdata(ram_rdata)
  );

  // Report each line as it closes, ahead of its buffer write. The slot is read
  // only after a WriteGrant, many cycles later, and the write waits at most one
  // cycle for the port, so the line is always in the buffer by then.
  assign report_at_close = beat_fire && line_close && !pend_valid_r && !slot_empty;
  assign report_late     = pend_valid_r && !pend_reported_r && !slot_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_reported_r <= 1'b0;
    end else if (beat_fire && line_close) begin
      pend_reported_r <= report_at_close;
    end else if (report_late) begin
      pend_reported_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdata_valid_r <= 1'b0;
    end else begin
      wdata_valid_r <= report_at_close || report_late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_at_close || report_late) begin
      wdata_idx_r  <= slot_head;
      wdata_full_r <= report_at_close ? &merged_strb : &pend_strb_r;
    end
  end

  assign o_wdata_valid = wdata_valid_r;
  assign o_wdata_idx   = wdata_idx_r;
  assign o_wdata_full  = wdata_full_r;

  // Capture read data the cycle after the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= read_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_grant) begin
      read_idx_r  <= cmd_idx_r;
      read_dbid_r <= cmd_dbid_r;
    end
  end

  assign out_push_line = '{idx: read_idx_r, dbid: read_dbid_r,
                           strb: ram_rdata[BUF_W-1:LINE_W], data: ram_rdata[LINE_W-1:0]};

  // A line read into an empty queue goes to the link at once and is queued only if not taken
  assign out_push = read_pending_r && !(out_empty && i_wline_ready);

  clb_fifo #(
    .WIDTH($bits(out_line_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (out_push),
    .i_data (out_push_line),
    .o_full (out_full_unused),
    .i_pop  (out_pop),
    .o_data (out_head),
    .o_empty(out_empty),
    .o_count(out_count)
  );

  // Present lines to the link
  assign out_line      = out_empty ? out_push_line : out_head;
  assign o_wline_valid = i_rst_n && (!out_empty || read_pending_r);
  assign o_wline_idx   = out_line.idx;
  assign o_wline_dbid  = out_line.dbid;
  assign o_wline_data  = out_line.data;
  assign o_wline_strb  = out_line.strb;
  assign out_pop       = i_rst_n && !out_empty && i_wline_ready;

`ifndef SYNTHESIS
  // Slots written and not yet read. A failing line is written and never
  // read, so a slot may be written again while its bit is still set.
  logic [NUM_WR-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (write_grant) begin
        written_r[slot_head] <= 1'b1;
      end
      if (read_grant) begin
        written_r[cmd_idx_r] <= 1'b0;
      end
    end
  end

  w_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !o_wready |=> i_wvalid && $stable(
    {i_wdata, i_wstrb, i_wlast}
  ));
  w_last_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_fire |-> (i_wlast == burst_last));
  dsend_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dsend_valid && !o_dsend_ready |=> i_dsend_valid && $stable(
    {i_dsend_idx, i_dsend_dbid}
  ));
  wline_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wline_valid && !i_wline_ready |=> o_wline_valid && $stable(
    {o_wline_idx, o_wline_dbid, o_wline_strb, o_wline_data}
  ));
  aw_space_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_push |-> o_aw_space);
  aw_size_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_push |-> (32'(i_aw_size) <= LANE_LSB));
  aw_wrap_len_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_aw_push && (i_aw_burst == BURST_WRAP)
    |-> (i_aw_len == 8'd1) || (i_aw_len == 8'd3) || (i_aw_len == 8'd7) || (i_aw_len == 8'd15));
  slot_space_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_wr |-> !slot_full);
  port_one_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_grant && read_grant));
  out_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_count + OUT_CNT_W'(read_pending_r)) <= OUT_CNT_W'(OUT_DEPTH));
  read_after_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_grant |-> written_r[cmd_idx_r]);
  read_not_pending_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_grant && write_want |-> (cmd_idx_r != slot_head));
  written_reported_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_grant |-> pend_reported_r || report_late);
`endif

endmodule

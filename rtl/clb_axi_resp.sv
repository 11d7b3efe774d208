// R sequencer and B table

module clb_axi_resp
  import clb_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  localparam int RD_IDX_W = $clog2(NUM_RD)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // Read lines as they are allocated
  input  logic                i_alloc_rd,
  input  logic [RD_IDX_W-1:0] i_alloc_rd_idx,
  input  line_desc_t          i_alloc_desc,

  // B table entry reserved at AW acceptance
  output logic                o_bt_free_valid,
  output logic [BT_IDX_W-1:0] o_bt_free_idx,
  input  logic                i_bt_alloc,
  input  logic [ID_W-1:0]     i_bt_alloc_id,

  // Write lines done, in chain order
  input  logic                i_wdone_valid,
  input  logic [BT_IDX_W-1:0] i_wdone_bt_idx,
  input  logic                i_wdone_err,
  input  logic                i_wdone_last,

  // B
  output logic                o_bvalid,
  input  logic                i_bready,
  output logic [ID_W-1:0]     o_bid,
  output logic [RESP_W-1:0]   o_bresp,

  // Read lines in ID order
  input  logic                i_rline_valid,
  output logic                o_rline_ready,
  input  logic [RD_IDX_W-1:0] i_rline_idx,
  input  logic [LINE_W-1:0]   i_rline_data,
  input  logic                i_rline_err,

  // R
  output logic                o_rvalid,
  input  logic                i_rready,
  output logic [ID_W-1:0]     o_rid,
  output logic [DATA_W-1:0]   o_rdata,
  output logic [RESP_W-1:0]   o_rresp,
  output logic                o_rlast,

  // Read tracker freed after its last beat
  output logic                o_rfree_valid,
  output logic [RD_IDX_W-1:0] o_rfree_idx
);

  localparam int STRB_W = DATA_W / 8;
  localparam int LANE_LSB = $clog2(STRB_W);
  localparam int LANE_SEL_W = LINE_OFS_W - LANE_LSB;
  localparam int BEATS_PER_LINE = LINE_W / DATA_W;
  localparam int BEAT_CNT_W = LINE_OFS_W;
  localparam int LINE_Q_DEPTH = 2;
  localparam int LINE_CNT_W = $clog2(LINE_Q_DEPTH + 1);
  localparam int BT_SEL_W = $clog2(NUM_WR);
  localparam int READY_CNT_W = $clog2(NUM_WR + 1);

  // Side information of one read line
  typedef struct packed {
    logic [LINE_OFS_W-1:0] offset;
    logic [BEAT_CNT_W-1:0] final_beat;
    logic [WRAP_LEN_W-1:0] wrap_len;
    logic [SIZE_W-1:0]     size;
    axi_burst_e            burst;
    logic [ID_W-1:0]       id;
    logic                  last;
  } rd_info_t;

  typedef struct packed {
    rd_info_t            info;
    logic [RD_IDX_W-1:0] idx;
    logic                err;
    logic [LINE_W-1:0]   data;
  } rline_t;

  // Read side information
  rd_info_t              alloc_info;
  rd_info_t              info_r [NUM_RD];
  rd_info_t              line_info;

  // Line queue
  rline_t                line_push;
  rline_t                head;
  logic                  line_empty;
  logic                  line_full;
  logic                  line_pop;
  logic [LINE_CNT_W-1:0] line_count_unused;

  // Beat walk
  logic                  started_r;
  logic [LINE_OFS_W-1:0] beat_addr_r;
  logic [BEAT_CNT_W-1:0] beat_cnt_r;
  logic [LINE_OFS_W-1:0] cur_addr;
  logic [LINE_OFS_W-1:0] next_addr;
  logic [LANE_SEL_W-1:0] lane_sel;
  logic [DATA_W-1:0]     lane_data;
  logic                  final_beat;
  logic                  beat_load;
  logic                  beat_go;

  // R output
  logic                  rvalid_r;
  logic [ID_W-1:0]       rid_r;
  logic [DATA_W-1:0]     rdata_r;
  logic [RESP_W-1:0]     rresp_r;
  logic                  rlast_r;
  logic                  rend_r;
  logic [RD_IDX_W-1:0]   ridx_r;
  logic                  r_fire;
  logic                  rfree_valid_r;
  logic [RD_IDX_W-1:0]   rfree_idx_r;

  // B table
  logic [NUM_WR-1:0]     busy_r;
  logic [NUM_WR-1:0]     busy_nxt;
  logic [NUM_WR-1:0]     err_r;
  logic [ID_W-1:0]       id_r [NUM_WR];
  logic                  offer_valid_r;
  logic [BT_SEL_W-1:0]   offer_idx_r;
  logic                  offer_valid_nxt;
  logic [BT_SEL_W-1:0]   offer_idx_nxt;
  logic [BT_SEL_W-1:0]   done_idx;
  logic                  ready_push;
  logic [BT_SEL_W-1:0]   ready_head;
  logic                  ready_empty;
  logic                  ready_full;
  logic [READY_CNT_W-1:0] ready_count_unused;

  // B output
  logic                  bvalid_r;
  logic [ID_W-1:0]       bid_r;
  logic                  berr_r;
  logic [BT_SEL_W-1:0]   bidx_r;
  logic                  b_load;
  logic                  b_go;
  logic                  b_fire;

  // Fields that the sequencer never needs
  logic                  desc_unused;
  logic                  wdone_idx_unused;

  assign wdone_idx_unused = ^i_wdone_bt_idx;

  assign desc_unused = ^{
    i_alloc_desc.line,
    i_alloc_desc.len[LEN_W-1:WRAP_LEN_W],
    i_alloc_desc.master,
    i_alloc_desc.tag,
    i_alloc_desc.prot,
    i_alloc_desc.aw_seq,
    i_alloc_desc.bt_idx
  };

  // Keep side information of each read line
  assign alloc_info = '{
    offset: i_alloc_desc.offset,
    final_beat: BEAT_CNT_W'(i_alloc_desc.beats - BEATS_W'(1)),
    wrap_len: i_alloc_desc.len[WRAP_LEN_W-1:0],
    size: i_alloc_desc.size,
    burst: i_alloc_desc.burst,
    id: i_alloc_desc.id,
    last: i_alloc_desc.last
  };

  always_ff @(posedge i_clk) begin
    if (i_alloc_rd) begin
      info_r[i_alloc_rd_idx] <= alloc_info;
    end
  end

  // Select the side information of the arriving line
  always_comb begin
    line_info = '0;
    for (int i = 0; i < NUM_RD; i++) begin
      if (i_rline_idx == RD_IDX_W'(i)) begin
        line_info = info_r[i];
      end
    end
  end

  // Hold the next line while the current one is sent
  assign line_push = '{
    info: line_info,
    idx: i_rline_idx,
    err: i_rline_err,
    data: i_rline_data
  };

  assign o_rline_ready = i_rst_n && !line_full;

  clb_fifo #(
    .WIDTH($bits(rline_t)),
    .DEPTH(LINE_Q_DEPTH)
  ) u_line_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_rline_valid && o_rline_ready),
    .i_data (line_push),
    .o_full (line_full),
    .i_pop  (line_pop),
    .o_data (head),
    .o_empty(line_empty),
    .o_count(line_count_unused)
  );

  // Walk the beat addresses of the head line
  assign cur_addr     = started_r ? beat_addr_r : head.info.offset;
  assign next_addr = LINE_OFS_W'(next_beat_addr(PAGE_OFS_W'(cur_addr), head.info.size, head.info.wrap_len,
                                                head.info.burst));

  assign final_beat = (beat_cnt_r == head.info.final_beat);
  assign lane_sel   = cur_addr[LINE_OFS_W-1:LANE_LSB];

  always_comb begin
    lane_data = '0;
    for (int lane = 0; lane < BEATS_PER_LINE; lane++) begin
      if (lane_sel == LANE_SEL_W'(lane)) begin
        lane_data = head.data[lane*DATA_W+:DATA_W];
      end
    end
  end

  // Load the next beat when the output register is empty or taken
  assign r_fire    = o_rvalid && i_rready;
  assign beat_load = !rvalid_r || i_rready;
  assign beat_go   = beat_load && !line_empty;
  assign line_pop  = beat_go && final_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b0;
      beat_cnt_r <= '0;
    end else if (beat_go) begin
      if (final_beat) begin
        started_r  <= 1'b0;
        beat_cnt_r <= '0;
      end else begin
        started_r  <= 1'b1;
        beat_cnt_r <= beat_cnt_r + BEAT_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go) begin
      beat_addr_r <= next_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
    end else if (beat_load) begin
      rvalid_r <= !line_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go) begin
      rid_r   <= head.info.id;
      rdata_r <= head.err ? '0 : lane_data;
      rresp_r <= head.err ? RESP_SLVERR : RESP_OKAY;
      rlast_r <= final_beat && head.info.last;
      rend_r  <= final_beat;
      ridx_r  <= head.idx;
    end
  end

  assign o_rvalid = i_rst_n && rvalid_r;
  assign o_rid    = rid_r;
  assign o_rdata  = rdata_r;
  assign o_rresp  = rresp_r;
  assign o_rlast  = rlast_r;

  // Free the tracker once its final beat is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rfree_valid_r <= 1'b0;
    end else begin
      rfree_valid_r <= r_fire && rend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire && rend_r) begin
      rfree_idx_r <= ridx_r;
    end
  end

  assign o_rfree_valid = rfree_valid_r;
  assign o_rfree_idx   = rfree_idx_r;

  // Update B table occupancy
  always_comb begin
    busy_nxt = busy_r;
    if (i_bt_alloc) begin
      busy_nxt[offer_idx_r] = 1'b1;
    end
    if (b_fire) begin
      busy_nxt[bidx_r] = 1'b0;
    end
  end

  // Offer the lowest free entry from the next cycle's occupancy
  always_comb begin
    offer_valid_nxt = 1'b0;
    offer_idx_nxt   = '0;
    for (int i = NUM_WR - 1; i >= 0; i--) begin
      if (!busy_nxt[i]) begin
        offer_valid_nxt = 1'b1;
        offer_idx_nxt   = BT_SEL_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= '0;
      offer_valid_r <= 1'b1;
      offer_idx_r   <= '0;
    end else begin
      busy_r        <= busy_nxt;
      offer_valid_r <= offer_valid_nxt;
      offer_idx_r   <= offer_idx_nxt;
    end
  end

  assign o_bt_free_valid = i_rst_n && offer_valid_r;
  assign o_bt_free_idx   = BT_IDX_W'(offer_idx_r);

  // Collect errors of each burst
  assign done_idx = i_wdone_bt_idx[BT_SEL_W-1:0];

  always_ff @(posedge i_clk) begin
    if (i_bt_alloc) begin
      id_r[offer_idx_r] <= i_bt_alloc_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      if (i_bt_alloc) begin
        err_r[offer_idx_r] <= 1'b0;
      end
      if (i_wdone_valid && i_wdone_err) begin
        err_r[done_idx] <= 1'b1;
      end
    end
  end

  // Queue entries in done order, so responses of one ID keep AW order
  assign ready_push = i_wdone_valid && i_wdone_last;

  clb_fifo #(
    .WIDTH(BT_SEL_W),
    .DEPTH(NUM_WR)
  ) u_ready_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (ready_push),
    .i_data (done_idx),
    .o_full (ready_full),
    .i_pop  (b_go),
    .o_data (ready_head),
    .o_empty(ready_empty),
    .o_count(ready_count_unused)
  );

  // Register the response at the head of the queue
  assign b_fire = o_bvalid && i_bready;
  assign b_load = !bvalid_r || i_bready;
  assign b_go   = b_load && !ready_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else if (b_load) begin
      bvalid_r <= !ready_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_go) begin
      bid_r  <= id_r[ready_head];
      berr_r <= err_r[ready_head];
      bidx_r <= ready_head;
    end
  end

  assign o_bvalid = i_rst_n && bvalid_r;
  assign o_bid    = bid_r;
  assign o_bresp  = berr_r ? RESP_SLVERR : RESP_OKAY;

`ifndef SYNTHESIS
  // Entries whose last line is done
  logic [NUM_WR-1:0] ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      if (ready_push) begin
        ready_r[done_idx] <= 1'b1;
      end
      if (b_fire) begin
        ready_r[bidx_r] <= 1'b0;
      end
    end
  end

  if (NUM_WR < (1 << BT_IDX_W)) begin : g_bt_range
    done_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wdone_valid |-> (32'(i_wdone_bt_idx) < NUM_WR));
  end

  rd_idx_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc_rd -> (32'(i_alloc_rd_idx) < NUM_RD)) && (i_rline_valid -> (32'(i_rline_idx) < NUM_RD)));
  r_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid && !i_rready |=> o_rvalid && $stable(
    {o_rid, o_rdata, o_rresp, o_rlast}
  ));
  b_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bvalid && !i_bready |=> o_bvalid && $stable(
    {o_bid, o_bresp}
  ));
  rline_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rline_valid && !o_rline_ready |=> i_rline_valid && $stable(
    {i_rline_idx, i_rline_err, i_rline_data}
  ));
  bt_alloc_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bt_alloc |-> o_bt_free_valid);
  bt_offer_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bt_free_valid |-> !busy_r[offer_idx_r]);
  done_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wdone_valid |-> busy_r[done_idx] && !ready_r[done_idx]);
  ready_space_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_push |-> !ready_full);
  b_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bvalid |-> busy_r[bidx_r] && ready_r[bidx_r]);
  final_beat_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_go |-> (beat_cnt_r <= head.info.final_beat));
`endif

endmodule

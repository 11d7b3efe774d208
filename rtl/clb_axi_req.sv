// AR and AW request side

module clb_axi_req
  import clb_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // AW
  input  logic                i_awvalid,
  output logic                o_awready,
  input  logic [ID_W-1:0]     i_awid,
  input  logic [ADDR_W-1:0]   i_awaddr,
  input  logic [LEN_W-1:0]    i_awlen,
  input  logic [SIZE_W-1:0]   i_awsize,
  input  logic [BURST_W-1:0]  i_awburst,
  input  logic [PROT_W-1:0]   i_awprot,
  input  logic [USER_W-1:0]   i_awuser,

  // AR
  input  logic                i_arvalid,
  output logic                o_arready,
  input  logic [ID_W-1:0]     i_arid,
  input  logic [ADDR_W-1:0]   i_araddr,
  input  logic [LEN_W-1:0]    i_arlen,
  input  logic [SIZE_W-1:0]   i_arsize,
  input  logic [BURST_W-1:0]  i_arburst,
  input  logic [PROT_W-1:0]   i_arprot,
  input  logic [USER_W-1:0]   i_aruser,

  // Mode and commit control
  input  logic                i_strong,
  input  logic                i_stop_rd,
  input  logic                i_stop_wr,

  // Free tracker offers
  input  logic                i_rd_free_valid,
  input  logic [RD_IDX_W-1:0] i_rd_free_idx,
  input  logic                i_wr_free_valid,
  input  logic [WR_IDX_W-1:0] i_wr_free_idx,

  // Allocation bus
  output logic                o_alloc_rd,
  output logic                o_alloc_wr,
  output logic [RD_IDX_W-1:0] o_alloc_rd_idx,
  output logic [WR_IDX_W-1:0] o_alloc_wr_idx,
  output line_desc_t          o_alloc_desc,
  output logic                o_alloc_rd_pend,
  output logic [AW_SEQ_W-1:0] o_alloc_exit_seq,

  // Pending reads: AWs fully split, a check that takes the bus, any read still pending
  output logic [AW_SEQ_W-1:0] o_split_seq,
  input  logic                i_pend_chk,
  input  logic                i_rd_pend,

  // B table entry
  input  logic                i_bt_free_valid,
  input  logic [BT_IDX_W-1:0] i_bt_free_idx,
  output logic                o_bt_alloc,
  output logic [ID_W-1:0]     o_bt_alloc_id,

  // W burst queue
  input  logic                i_aw_space,
  output logic                o_aw_push,
  output logic [11:0]         o_aw_addr,
  output logic [LEN_W-1:0]    o_aw_len,
  output logic [SIZE_W-1:0]   o_aw_size,
  output logic [BURST_W-1:0]  o_aw_burst
);

  localparam int AR_QUEUE_DEPTH = 4;
  localparam int AW_QUEUE_DEPTH = 2;

  // AWs with lines still to allocate, one slot per sequence number modulo PENDING_AW
  localparam int PENDING_AW = 4;
  localparam int PENDING_IDX_W = $clog2(PENDING_AW);

  // Widest gap between the AW counter and a waiting read stamp before AW stalls
  localparam logic [AW_SEQ_W-1:0] STAMP_GAP = AW_SEQ_W'((1 << (AW_SEQ_W - 1)) - 2);

  localparam int MAX_SIZE = $clog2(DATA_W / 8);
  localparam int SIZE_MASK_W = LINE_OFS_W + 1;
  localparam int WRAP_MASK_W = 4;
  localparam int WRAP_BYTES_W = LINE_OFS_W + WRAP_MASK_W;

  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]    len;
    logic [SIZE_W-1:0]   size;
    logic [BURST_W-1:0]  burst;
    logic [ID_W-1:0]     id;
    logic [USER_W-1:0]   user;
    logic [PROT_W-1:0]   prot;
    logic [AW_SEQ_W-1:0] aw_seq;
    logic [BT_IDX_W-1:0] bt_idx;
  } burst_entry_t;

  localparam int ENTRY_W = $bits(burst_entry_t);

  // Acceptance
  logic                   accept_en_r;
  logic [AW_SEQ_W-1:0]    aw_count_r;
  logic [AW_SEQ_W-1:0]    aw_count_nxt;
  logic                   aw_fire;
  logic                   ar_fire;
  logic [AW_SEQ_W-1:0]    ar_stamp;
  logic                   stamp_stall;
  logic [AW_SEQ_W-1:0]    oldest_stamp;
  logic                   read_waiting;
  logic [AW_SEQ_W-1:0]    split_count_r;

  // Queues
  burst_entry_t           aw_push_entry;
  burst_entry_t           ar_push_entry;
  burst_entry_t           aw_head;
  burst_entry_t           ar_head;
  logic                   aw_queue_full;
  logic                   aw_queue_empty;
  logic                   ar_queue_full;
  logic                   ar_queue_empty;
  logic                   aw_pop;
  logic                   ar_pop;
  logic                   wr_split_ready;
  logic                   rd_split_ready;

  // Line range of each AW not yet fully allocated
  logic [PENDING_AW-1:0]    pend_valid_r;
  logic [AW_SEQ_W-1:0]      pend_seq_r   [PENDING_AW];
  logic [LINE_ADDR_W-1:0]   pend_first_r [PENDING_AW];
  logic [LINE_ADDR_W-1:0]   pend_last_r  [PENDING_AW];
  logic [PENDING_AW-1:0]    pend_wraps_r;
  logic [PENDING_IDX_W-1:0] pend_set_idx;
  logic [PENDING_IDX_W-1:0] pend_clear_idx;
  logic                     pend_clear;

  // AW range at acceptance
  logic [SIZE_MASK_W-1:0]  aw_size_mask;
  logic [ADDR_W-1:0]       aw_start;
  logic [LINE_ADDR_W-1:0]  aw_end_line;
  logic [WRAP_MASK_W-1:0]  aw_wrap_lines;
  logic [LINE_ADDR_W-1:0]  aw_wrap_mask;
  logic [LINE_ADDR_W-1:0]  aw_line;
  logic [LINE_ADDR_W-1:0]  aw_first_line;
  logic [LINE_ADDR_W-1:0]  aw_last_line;

  // Split lines
  logic                   rd_line_valid;
  line_desc_t             rd_line;
  logic                   wr_line_valid;
  line_desc_t             wr_line;

  // Strong-mode pending read
  logic [PENDING_AW-1:0]    pend_hit;
  logic                     rd_pend;
  logic [PENDING_IDX_W-1:0] pend_last_pos;
  logic [AW_SEQ_W-1:0]      exit_seq;

  // Allocation choice
  logic                   rd_cand;
  logic                   wr_cand;
  logic                   sel_rd;
  logic                   grant_rd;
  logic                   grant_wr;
  logic                   prefer_rd_r;

  // Open the ready outputs one cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_en_r <= 1'b0;
    end else begin
      accept_en_r <= 1'b1;
    end
  end

  // Find the oldest stamp of a read not yet allocated or still pending
  assign read_waiting = rd_line_valid || !ar_queue_empty || i_rd_pend;

  // A pending read's stamp is never older than the oldest AW not fully split, and reads behind it
  // carry later stamps, so that AW's number bounds every waiting stamp from below.
  always_comb begin
    if (i_rd_pend) begin
      oldest_stamp = split_count_r;
    end else if (rd_line_valid) begin
      oldest_stamp = rd_line.aw_seq;
    end else begin
      oldest_stamp = ar_head.aw_seq;
    end
  end

  // Stall AW before a waiting read stamp could look younger than a later AW
  assign stamp_stall = read_waiting && ((aw_count_r - oldest_stamp) >= STAMP_GAP);

  // Accept AW and AR
  assign o_awready = i_rst_n && accept_en_r && !aw_queue_full && i_bt_free_valid && i_aw_space
                   && !pend_valid_r[aw_count_r[PENDING_IDX_W-1:0]] && !stamp_stall;
  assign o_arready = i_rst_n && accept_en_r && !ar_queue_full;
  assign aw_fire   = i_awvalid && o_awready;
  assign ar_fire   = i_arvalid && o_arready;

  assign aw_count_nxt = aw_count_r + AW_SEQ_W'(aw_fire);

  // Count an AW of the same cycle as older than the AR
  assign ar_stamp = aw_count_nxt;

  // Load every cycle out of reset. The AW handshake is low in reset, so as an enable it would make the
  // two branches exclusive, and the equivalence reference would hold an x for neither.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
    end else begin
      aw_count_r <= aw_count_nxt;
    end
  end

  // Reserve B entry and W burst slot
  assign o_bt_alloc    = aw_fire;
  assign o_bt_alloc_id = i_awid;
  assign o_aw_push     = aw_fire;
  assign o_aw_addr     = i_awaddr[11:0];
  assign o_aw_len      = i_awlen;
  assign o_aw_size     = i_awsize;
  assign o_aw_burst    = i_awburst;

  // Fill queue entries
  always_comb begin
    aw_push_entry        = '0;
    aw_push_entry.addr   = i_awaddr;
    aw_push_entry.len    = i_awlen;
    aw_push_entry.size   = i_awsize;
    aw_push_entry.burst  = i_awburst;
    aw_push_entry.id     = i_awid;
    aw_push_entry.user   = i_awuser;
    aw_push_entry.prot   = i_awprot;
    aw_push_entry.aw_seq = aw_count_r;
    aw_push_entry.bt_idx = i_bt_free_idx;
  end

  always_comb begin
    ar_push_entry        = '0;
    ar_push_entry.addr   = i_araddr;
    ar_push_entry.len    = i_arlen;
    ar_push_entry.size   = i_arsize;
    ar_push_entry.burst  = i_arburst;
    ar_push_entry.id     = i_arid;
    ar_push_entry.user   = i_aruser;
    ar_push_entry.prot   = i_arprot;
    ar_push_entry.aw_seq = ar_stamp;
  end

  clb_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(AW_QUEUE_DEPTH)
  ) u_aw_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (aw_fire),
    .i_data (aw_push_entry),
    .o_full (aw_queue_full),
    .i_pop  (aw_pop),
    .o_data (aw_head),
    .o_empty(aw_queue_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    // Occupancy is not needed, because ready follows o_full
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  clb_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(AR_QUEUE_DEPTH)
  ) u_ar_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (ar_fire),
    .i_data (ar_push_entry),
    .o_full (ar_queue_full),
    .i_pop  (ar_pop),
    .o_data (ar_head),
    .o_empty(ar_queue_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    // Occupancy is not needed, because ready follows o_full
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign aw_pop = wr_split_ready && !aw_queue_empty;
  assign ar_pop = rd_split_ready && !ar_queue_empty;

  // Split reads
  clb_split u_rd_split (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_burst_valid (!ar_queue_empty),
    .o_burst_ready (rd_split_ready),
    .i_burst_addr  (ar_head.addr),
    .i_burst_len   (ar_head.len),
    .i_burst_size  (ar_head.size),
    .i_burst_type  (ar_head.burst),
    .i_burst_id    (ar_head.id),
    .i_burst_user  (ar_head.user),
    .i_burst_prot  (ar_head.prot),
    .i_burst_aw_seq(ar_head.aw_seq),
    .i_burst_bt_idx(ar_head.bt_idx),
    .o_line_valid  (rd_line_valid),
    .o_line        (rd_line),
    .i_line_take   (grant_rd)
  );

  // Split writes
  clb_split u_wr_split (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_burst_valid (!aw_queue_empty),
    .o_burst_ready (wr_split_ready),
    .i_burst_addr  (aw_head.addr),
    .i_burst_len   (aw_head.len),
    .i_burst_size  (aw_head.size),
    .i_burst_type  (aw_head.burst),
    .i_burst_id    (aw_head.id),
    .i_burst_user  (aw_head.user),
    .i_burst_prot  (aw_head.prot),
    .i_burst_aw_seq(aw_head.aw_seq),
    .i_burst_bt_idx(aw_head.bt_idx),
    .o_line_valid  (wr_line_valid),
    .o_line        (wr_line),
    .i_line_take   (grant_wr)
  );

  // Compute the AW line range
  assign aw_size_mask  = (SIZE_MASK_W'(1) << i_awsize) - SIZE_MASK_W'(1);
  assign aw_start      = i_awaddr & ~ADDR_W'(aw_size_mask);
  assign aw_end_line   = LINE_ADDR_W'((aw_start + (ADDR_W'(i_awlen) << i_awsize)) >> LINE_OFS_W);
  assign aw_wrap_lines = WRAP_MASK_W'((WRAP_BYTES_W'(i_awlen[WRAP_MASK_W-1:0]) << i_awsize)
                                      >> LINE_OFS_W);
  assign aw_wrap_mask  = LINE_ADDR_W'(aw_wrap_lines);
  assign aw_line       = i_awaddr[ADDR_W-1:LINE_OFS_W];

  always_comb begin
    unique case (i_awburst)
      BURST_FIXED: begin
        aw_first_line = aw_line;
        aw_last_line  = aw_line;
      end
      BURST_WRAP: begin
        aw_first_line = aw_line & ~aw_wrap_mask;
        aw_last_line  = aw_line | aw_wrap_mask;
      end
      default: begin
        aw_first_line = aw_line;
        aw_last_line  = aw_end_line;
      end
    endcase
  end

  // Track AWs until their last line is allocated
  assign pend_set_idx   = aw_count_r[PENDING_IDX_W-1:0];
  assign pend_clear     = grant_wr && wr_line.last;
  assign pend_clear_idx = wr_line.aw_seq[PENDING_IDX_W-1:0];

  // Count fully split AWs, which are split in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_count_r <= '0;
    end else if (pend_clear) begin
      split_count_r <= split_count_r + AW_SEQ_W'(1);
    end
  end

  assign o_split_seq = split_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      for (int i = 0; i < PENDING_AW; i++) begin
        if (aw_fire && (pend_set_idx == PENDING_IDX_W'(i))) begin
          pend_valid_r[i] <= 1'b1;
        end else if (pend_clear && (pend_clear_idx == PENDING_IDX_W'(i))) begin
          pend_valid_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PENDING_AW; i++) begin
      if (aw_fire && (pend_set_idx == PENDING_IDX_W'(i))) begin
        pend_seq_r[i]   <= aw_count_r;
        pend_first_r[i] <= aw_first_line;
        pend_last_r[i]  <= aw_last_line;
        pend_wraps_r[i] <= (aw_last_line < aw_first_line);
      end
    end
  end

  // Mark a strong-mode read that falls in an older AW still being split
  always_comb begin
    for (int i = 0; i < PENDING_AW; i++) begin
      logic above_first;
      logic below_last;
      above_first = (rd_line.line >= pend_first_r[i]);
      below_last  = (rd_line.line <= pend_last_r[i]);
      pend_hit[i] = pend_valid_r[i] && seq_older(pend_seq_r[i], rd_line.aw_seq)
                  && (pend_wraps_r[i] ? (above_first || below_last) : (above_first && below_last));
    end
  end

  assign rd_pend = i_strong && (|pend_hit);

  // Find the youngest overlapping AW by its place after the oldest one still being split
  always_comb begin
    pend_last_pos = '0;
    for (int i = 0; i < PENDING_AW; i++) begin
      logic [PENDING_IDX_W-1:0] pos;
      pos = PENDING_IDX_W'(i) - split_count_r[PENDING_IDX_W-1:0];
      if (pend_hit[i] && (pos >= pend_last_pos)) begin
        pend_last_pos = pos;
      end
    end
  end

  // Release the read once that AW is split, not every older one. An older AW that misses the
  // line may have W data that waits for this very read.
  assign exit_seq = split_count_r + AW_SEQ_W'(pend_last_pos) + AW_SEQ_W'(1);

  // Alternate reads and writes on the allocation bus, and leave it to a pending read's check
  assign rd_cand = rd_line_valid && i_rd_free_valid && !i_stop_rd && !i_pend_chk;
  assign wr_cand = wr_line_valid && i_wr_free_valid && !i_stop_wr && !i_pend_chk;

  assign sel_rd   = rd_cand && (!wr_cand || prefer_rd_r);
  assign grant_rd = sel_rd;
  assign grant_wr = wr_cand && !sel_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_rd_r <= 1'b0;
    end else if (grant_rd || grant_wr) begin
      prefer_rd_r <= grant_wr;
    end
  end

  assign o_alloc_rd     = grant_rd;
  assign o_alloc_wr     = grant_wr;
  assign o_alloc_rd_idx = i_rd_free_idx;
  assign o_alloc_wr_idx = i_wr_free_idx;
  assign o_alloc_desc   = sel_rd ? rd_line : wr_line;
  assign o_alloc_rd_pend = rd_pend;
  assign o_alloc_exit_seq = exit_seq;

`ifndef SYNTHESIS
  logic [PENDING_AW-1:0] pend_older;

  // Slots older than the exit number of the read in the splitter
  always_comb begin
    for (int i = 0; i < PENDING_AW; i++) begin
      pend_older[i] = seq_older(pend_seq_r[i], exit_seq);
    end
  end

  // verilog_format: off
  // Ready low through reset
  reset_ready_a : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_awready && !o_arready);

  // AXI masters hold a request until it is accepted
  aw_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable(i_awaddr) && $stable(i_awlen)
      && $stable(i_awsize) && $stable(i_awburst) && $stable(i_awid));

  ar_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(i_araddr) && $stable(i_arlen)
      && $stable(i_arsize) && $stable(i_arburst) && $stable(i_arid));

  aw_size_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire |-> i_awsize <= SIZE_W'(MAX_SIZE));

  ar_size_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_fire |-> i_arsize <= SIZE_W'(MAX_SIZE));

  // One line a cycle, only on a free offer and outside a stop
  alloc_one_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_alloc_rd && o_alloc_wr));

  alloc_rd_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_rd |-> i_rd_free_valid && !i_stop_rd && !i_pend_chk);

  alloc_wr_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_wr |-> i_wr_free_valid && !i_stop_wr && !i_pend_chk);

  // Pending only in strong mode, and only beside an older AW still being split
  alloc_pend_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_rd && o_alloc_rd_pend |-> i_strong && seq_older(split_count_r, exit_seq)
      && !seq_older(rd_line.aw_seq, exit_seq));

  // The exit waits for every overlapping AW
  pend_exit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_rd && o_alloc_rd_pend |-> (pend_hit & ~pend_older) == '0);

  // The split count follows the oldest AW with lines left
  split_count_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_line_valid |-> wr_line.aw_seq == split_count_r);

  split_slots_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aw_count_r - split_count_r) <= AW_SEQ_W'(PENDING_AW));

  alloc_bt_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bt_alloc |-> i_bt_free_valid);

  // Pending AW slots are set free and cleared full
  pend_set_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire |-> !pend_valid_r[pend_set_idx]);

  pend_clear_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_clear |-> pend_valid_r[pend_clear_idx] && (pend_seq_r[pend_clear_idx] == wr_line.aw_seq));

  // Every AW in the write queue or splitter owns a pending slot
  pend_write_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_line_valid |-> pend_valid_r[wr_line.aw_seq[PENDING_IDX_W-1:0]]);

  // A waiting read never falls half the sequence space behind
  stamp_gap_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_waiting |-> (aw_count_r - oldest_stamp) <= STAMP_GAP);
  // verilog_format: on
`endif

endmodule

// MMU response path proof harness

module clb_mmu_proof_resp
  import clb_mmu_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int ID_W = 1,
  parameter int NUM_ERR = 4,
  localparam int NUM_ID = 1 << ID_W,
  localparam int TAG_BITS = 2,
  localparam int DEPTH = 8,
  localparam int CNT_W = 4,
  localparam logic [3:0] M_B_BOUND = 4'd2,
  localparam logic [3:0] M_R_BOUND = 4'd2,
  localparam logic [3:0] LB_BOUND = 4'd3,
  localparam logic [3:0] LR_BOUND = 4'd3
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_m_bvalid,
  input logic [ID_W-1:0]   i_m_bid,
  input logic [RESP_W-1:0] i_m_bresp,
  input logic              i_m_rvalid,
  input logic [ID_W-1:0]   i_m_rid,
  input logic [DATA_W-1:0] i_m_rdata,
  input logic [RESP_W-1:0] i_m_rresp,
  input logic              i_m_rlast,
  input logic              i_bready,
  input logic              i_rready,
  input logic              i_rerr_valid,
  input logic [ID_W-1:0]   i_rerr_id,
  input logic [LEN_W-1:0]  i_rerr_len,
  input logic              i_werr_valid,
  input logic [ID_W-1:0]   i_werr_id,
  input logic              i_drop_done
);

  logic              o_m_bready;
  logic              o_m_rready;
  logic              o_bvalid;
  logic [ID_W-1:0]   o_bid;
  logic [RESP_W-1:0] o_bresp;
  logic              o_rvalid;
  logic [ID_W-1:0]   o_rid;
  logic [DATA_W-1:0] o_rdata;
  logic [RESP_W-1:0] o_rresp;
  logic              o_rlast;
  logic              o_rerr_ready;
  logic              o_werr_ready;
  logic              o_ar_done_valid;
  logic [ID_W-1:0]   o_ar_done_id;
  logic              o_aw_done_valid;
  logic [ID_W-1:0]   o_aw_done_id;

  clb_mmu_resp #(
    .DATA_W(DATA_W),
    .ID_W(ID_W),
    .NUM_ERR(NUM_ERR)
  ) u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_m_bvalid     (i_m_bvalid),
    .o_m_bready     (o_m_bready),
    .i_m_bid        (i_m_bid),
    .i_m_bresp      (i_m_bresp),
    .i_m_rvalid     (i_m_rvalid),
    .o_m_rready     (o_m_rready),
    .i_m_rid        (i_m_rid),
    .i_m_rdata      (i_m_rdata),
    .i_m_rresp      (i_m_rresp),
    .i_m_rlast      (i_m_rlast),
    .o_bvalid       (o_bvalid),
    .i_bready       (i_bready),
    .o_bid          (o_bid),
    .o_bresp        (o_bresp),
    .o_rvalid       (o_rvalid),
    .i_rready       (i_rready),
    .o_rid          (o_rid),
    .o_rdata        (o_rdata),
    .o_rresp        (o_rresp),
    .o_rlast        (o_rlast),
    .i_rerr_valid   (i_rerr_valid),
    .o_rerr_ready   (o_rerr_ready),
    .i_rerr_id      (i_rerr_id),
    .i_rerr_len     (i_rerr_len),
    .i_werr_valid   (i_werr_valid),
    .o_werr_ready   (o_werr_ready),
    .i_werr_id      (i_werr_id),
    .i_drop_done    (i_drop_done),
    .o_ar_done_valid(o_ar_done_valid),
    .o_ar_done_id   (o_ar_done_id),
    .o_aw_done_valid(o_aw_done_valid),
    .o_aw_done_id   (o_aw_done_id)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Handshakes
  logic dn_b_take;
  logic dn_r_take;
  logic up_b_take;
  logic up_r_take;
  logic werr_take;
  logic rerr_take;

  assign dn_b_take = i_m_bvalid && o_m_bready;
  assign dn_r_take = i_m_rvalid && o_m_rready;
  assign up_b_take = o_bvalid && i_bready;
  assign up_r_take = o_rvalid && i_rready;
  assign werr_take = i_werr_valid && o_werr_ready;
  assign rerr_take = i_rerr_valid && o_rerr_ready;

  // Downstream B and R in the unit, local bursts handed over and not yet answered, per ID
  logic [NUM_ID-1:0][CNT_W-1:0] dn_b_pend_r;
  logic [NUM_ID-1:0][CNT_W-1:0] loc_b_pend_r;
  logic [NUM_ID-1:0][CNT_W-1:0] dn_r_pend_r;
  logic [NUM_ID-1:0]            dn_r_open_r;
  logic [NUM_ID-1:0][CNT_W-1:0] loc_r_pend_r;
  logic                         up_b_local;
  logic                         up_r_local;

  assign up_b_local = (loc_b_pend_r[o_bid] != '0);
  assign up_r_local = (loc_r_pend_r[o_rid] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dn_b_pend_r  <= '0;
      loc_b_pend_r <= '0;
      dn_r_pend_r  <= '0;
      dn_r_open_r  <= '0;
      loc_r_pend_r <= '0;
    end else begin
      for (int x = 0; x < NUM_ID; x++) begin
        dn_b_pend_r[x] <= dn_b_pend_r[x] + CNT_W'(dn_b_take && (i_m_bid == ID_W'(x)))
                        - CNT_W'(up_b_take && !up_b_local && (o_bid == ID_W'(x)));
        loc_b_pend_r[x] <= loc_b_pend_r[x] + CNT_W'(werr_take && (i_werr_id == ID_W'(x)))
                         - CNT_W'(up_b_take && up_b_local && (o_bid == ID_W'(x)));
        dn_r_pend_r[x] <= dn_r_pend_r[x] + CNT_W'(dn_r_take && (i_m_rid == ID_W'(x)))
                        - CNT_W'(up_r_take && !up_r_local && (o_rid == ID_W'(x)));
        if (dn_r_take && (i_m_rid == ID_W'(x))) begin
          dn_r_open_r[x] <= !i_m_rlast;
        end
        loc_r_pend_r[x] <= loc_r_pend_r[x] + CNT_W'(rerr_take && (i_rerr_id == ID_W'(x)))
                         - CNT_W'(up_r_take && up_r_local && o_rlast && (o_rid == ID_W'(x)));
      end
    end
  end

  // Neighbour behaviour. The queues hand over a faulting burst only for an ID with nothing
  // outstanding, and issue nothing of an ID whose local response is pending, so downstream and
  // local bursts of one ID never meet in the unit. A dropped burst's WLAST follows the hand-over
  // of its write error, because the drop decision and the error leave the queue in one cycle.
  // The downstream port keeps the AXI rule that a response is held until taken.
  logic              m_b_wait_r;
  logic              m_r_wait_r;
  logic [ID_W-1:0]   m_bid_r;
  logic [RESP_W-1:0] m_bresp_r;
  logic [ID_W-1:0]   m_rid_r;
  logic [DATA_W-1:0] m_rdata_r;
  logic [RESP_W-1:0] m_rresp_r;
  logic              m_rlast_r;
  logic [CNT_W-1:0]  drop_ahead_r;
  logic [CNT_W-1:0]  lb_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_b_wait_r <= 1'b0;
      m_r_wait_r <= 1'b0;
    end else begin
      m_b_wait_r <= i_m_bvalid && !o_m_bready;
      m_r_wait_r <= i_m_rvalid && !o_m_rready;
    end
    m_bid_r   <= i_m_bid;
    m_bresp_r <= i_m_bresp;
    m_rid_r   <= i_m_rid;
    m_rdata_r <= i_m_rdata;
    m_rresp_r <= i_m_rresp;
    m_rlast_r <= i_m_rlast;
  end

  always_comb begin
    if (!i_rst_n) assume (!i_m_bvalid && !i_m_rvalid && !i_rerr_valid && !i_werr_valid && !i_drop_done);
    if (m_b_wait_r) assume (i_m_bvalid && (i_m_bid == m_bid_r) && (i_m_bresp == m_bresp_r));
    if (m_r_wait_r) begin
      assume (i_m_rvalid && (i_m_rid == m_rid_r) && (i_m_rdata == m_rdata_r) && (i_m_rresp == m_rresp_r)
              && (i_m_rlast == m_rlast_r));
    end
    if (i_m_bvalid) assume ((loc_b_pend_r[i_m_bid] == '0) && !(i_werr_valid && (i_werr_id == i_m_bid)));
    if (i_m_rvalid) assume ((loc_r_pend_r[i_m_rid] == '0) && !(i_rerr_valid && (i_rerr_id == i_m_rid)));
    if (i_werr_valid) assume (dn_b_pend_r[i_werr_id] == '0);
    if (i_rerr_valid) assume ((dn_r_pend_r[i_rerr_id] == '0) && !dn_r_open_r[i_rerr_id]);
    if (i_drop_done) assume (drop_ahead_r < lb_count_r);
  end

  // Local B shadow: IDs in hand-over order, and WLASTs dropped but not yet answered
  logic [DEPTH-1:0][ID_W-1:0] lb_id_r;
  logic [CNT_W-1:0]           lb_after_pop;
  logic                       lb_pop;

  assign lb_pop       = up_b_take && up_b_local;
  assign lb_after_pop = lb_count_r - CNT_W'(lb_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_count_r   <= '0;
      drop_ahead_r <= '0;
    end else begin
      lb_count_r   <= lb_count_r + CNT_W'(werr_take) - CNT_W'(lb_pop);
      drop_ahead_r <= drop_ahead_r + CNT_W'(i_drop_done) - CNT_W'(lb_pop);
      if (lb_pop) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          lb_id_r[k] <= lb_id_r[k+1];
        end
      end
      if (werr_take) begin
        lb_id_r[lb_after_pop] <= i_werr_id;
      end
    end
  end

  // Downstream B shadow in arrival order
  logic [DEPTH-1:0][ID_W-1:0]   db_id_r;
  logic [DEPTH-1:0][RESP_W-1:0] db_resp_r;
  logic [CNT_W-1:0]             db_count_r;
  logic [CNT_W-1:0]             db_after_pop;
  logic                         db_pop;

  assign db_pop       = up_b_take && !up_b_local;
  assign db_after_pop = db_count_r - CNT_W'(db_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_count_r <= '0;
    end else begin
      db_count_r <= db_count_r + CNT_W'(dn_b_take) - CNT_W'(db_pop);
      if (db_pop) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          db_id_r[k]   <= db_id_r[k+1];
          db_resp_r[k] <= db_resp_r[k+1];
        end
      end
      if (dn_b_take) begin
        db_id_r[db_after_pop]   <= i_m_bid;
        db_resp_r[db_after_pop] <= i_m_bresp;
      end
    end
  end

  // Local R shadow: bursts in hand-over order, and beats sent of the oldest
  logic [DEPTH-1:0][ID_W-1:0]  lr_id_r;
  logic [DEPTH-1:0][LEN_W-1:0] lr_len_r;
  logic [CNT_W-1:0]            lr_count_r;
  logic [CNT_W-1:0]            lr_after_pop;
  logic [LEN_W-1:0]            lr_beat_r;
  logic                        lr_beat_go;
  logic                        lr_pop;

  assign lr_beat_go   = up_r_take && up_r_local;
  assign lr_pop       = lr_beat_go && o_rlast;
  assign lr_after_pop = lr_count_r - CNT_W'(lr_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lr_count_r <= '0;
      lr_beat_r  <= '0;
    end else begin
      lr_count_r <= lr_count_r + CNT_W'(rerr_take) - CNT_W'(lr_pop);
      if (lr_beat_go) begin
        lr_beat_r <= o_rlast ? '0 : lr_beat_r + 1'b1;
      end
      if (lr_pop) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          lr_id_r[k]  <= lr_id_r[k+1];
          lr_len_r[k] <= lr_len_r[k+1];
        end
      end
      if (rerr_take) begin
        lr_id_r[lr_after_pop]  <= i_rerr_id;
        lr_len_r[lr_after_pop] <= i_rerr_len;
      end
    end
  end

  // Downstream R shadow in arrival order. Only the low TAG_BITS data bits are kept and checked.
  // The unit moves every data bit through the same select and registers, so they stand for the
  // rest.
  logic [DEPTH-1:0][ID_W-1:0]   dr_id_r;
  logic [DEPTH-1:0][TAG_BITS-1:0]  dr_tag_r;
  logic [DEPTH-1:0][RESP_W-1:0] dr_resp_r;
  logic [DEPTH-1:0]             dr_last_r;
  logic [CNT_W-1:0]             dr_count_r;
  logic [CNT_W-1:0]             dr_after_pop;
  logic                         dr_pop;

  assign dr_pop       = up_r_take && !up_r_local;
  assign dr_after_pop = dr_count_r - CNT_W'(dr_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dr_count_r <= '0;
    end else begin
      dr_count_r <= dr_count_r + CNT_W'(dn_r_take) - CNT_W'(dr_pop);
      if (dr_pop) begin
        for (int k = 0; k < DEPTH - 1; k++) begin
          dr_id_r[k]   <= dr_id_r[k+1];
          dr_tag_r[k]  <= dr_tag_r[k+1];
          dr_resp_r[k] <= dr_resp_r[k+1];
          dr_last_r[k] <= dr_last_r[k+1];
        end
      end
      if (dn_r_take) begin
        dr_id_r[dr_after_pop]   <= i_m_rid;
        dr_tag_r[dr_after_pop]  <= i_m_rdata[TAG_BITS-1:0];
        dr_resp_r[dr_after_pop] <= i_m_rresp;
        dr_last_r[dr_after_pop] <= i_m_rlast;
      end
    end
  end

  // Walk the slice entries in order against the shadows, then the queues behind them
  logic [1:0]                   b_ent_valid;
  logic [1:0][ID_W-1:0]         b_ent_id;
  logic [1:0][RESP_W-1:0]       b_ent_resp;
  logic [CNT_W-1:0]             b_loc_in_slice;
  logic [CNT_W-1:0]             b_dn_in_slice;
  logic                         b_slice_ok;
  logic                         b_queue_ok;
  logic [NUM_ID-1:0][CNT_W-1:0] lb_per_id;
  logic [NUM_ID-1:0][CNT_W-1:0] db_per_id;

  assign b_ent_valid = {u_dut.u_b_slice.skid_valid_r, u_dut.u_b_slice.out_valid_r};
  assign b_ent_id    = {u_dut.u_b_slice.skid_data_r[RESP_W+:ID_W], u_dut.u_b_slice.out_data_r[RESP_W+:ID_W]};
  assign b_ent_resp  = {u_dut.u_b_slice.skid_data_r[RESP_W-1:0], u_dut.u_b_slice.out_data_r[RESP_W-1:0]};

  always_comb begin
    b_loc_in_slice = '0;
    b_dn_in_slice  = '0;
    b_slice_ok     = 1'b1;
    for (int e = 0; e < 2; e++) begin
      if (b_ent_valid[e]) begin
        if (loc_b_pend_r[b_ent_id[e]] != '0) begin
          b_slice_ok     = b_slice_ok && (b_ent_id[e] == lb_id_r[b_loc_in_slice]) && (b_ent_resp[e] == RESP_SLVERR);
          b_loc_in_slice = b_loc_in_slice + 1'b1;
        end else begin
          b_slice_ok    = b_slice_ok && (b_ent_id[e] == db_id_r[b_dn_in_slice]) && (b_ent_resp[e] == db_resp_r[b_dn_in_slice]);
          b_dn_in_slice = b_dn_in_slice + 1'b1;
        end
      end
    end
    b_queue_ok = 1'b1;
    for (int k = 0; k < NUM_ERR; k++) begin
      if (k < 32'(u_dut.wq_count_r)) begin
        b_queue_ok = b_queue_ok
                  && (lb_id_r[32'(b_loc_in_slice) + k] == u_dut.wq_id_r[(32'(u_dut.wq_rd_ptr_r) + k) % NUM_ERR]);
      end
    end
    lb_per_id = '0;
    db_per_id = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (k < 32'(lb_count_r)) lb_per_id[lb_id_r[k]] = lb_per_id[lb_id_r[k]] + 1'b1;
      if (k < 32'(db_count_r)) db_per_id[db_id_r[k]] = db_per_id[db_id_r[k]] + 1'b1;
    end
  end

  logic [1:0]                   r_ent_valid;
  logic [1:0][ID_W-1:0]         r_ent_id;
  logic [1:0][TAG_BITS-1:0]        r_ent_tag;
  logic [1:0][RESP_W-1:0]       r_ent_resp;
  logic [1:0]                   r_ent_last;
  logic [CNT_W-1:0]             r_loc_burst;
  logic [LEN_W-1:0]             r_loc_beat;
  logic [CNT_W-1:0]             r_dn_in_slice;
  logic                         r_slice_ok;
  logic                         r_queue_ok;
  logic [NUM_ID-1:0][CNT_W-1:0] lr_per_id;
  logic [NUM_ID-1:0][CNT_W-1:0] dr_per_id;

  assign r_ent_valid = {u_dut.u_r_slice.skid_valid_r, u_dut.u_r_slice.out_valid_r};
  assign r_ent_id    = {u_dut.u_r_slice.skid_data_r[DATA_W+RESP_W+1+:ID_W],
                        u_dut.u_r_slice.out_data_r[DATA_W+RESP_W+1+:ID_W]};
  assign r_ent_tag   = {u_dut.u_r_slice.skid_data_r[RESP_W+1+:TAG_BITS], u_dut.u_r_slice.out_data_r[RESP_W+1+:TAG_BITS]};
  assign r_ent_resp  = {u_dut.u_r_slice.skid_data_r[1+:RESP_W], u_dut.u_r_slice.out_data_r[1+:RESP_W]};
  assign r_ent_last  = {u_dut.u_r_slice.skid_data_r[0], u_dut.u_r_slice.out_data_r[0]};

  always_comb begin
    r_loc_burst   = '0;
    r_loc_beat    = lr_beat_r;
    r_dn_in_slice = '0;
    r_slice_ok    = 1'b1;
    for (int e = 0; e < 2; e++) begin
      if (r_ent_valid[e]) begin
        if (loc_r_pend_r[r_ent_id[e]] != '0) begin
          r_slice_ok = r_slice_ok && (r_loc_burst < lr_count_r) && (r_ent_id[e] == lr_id_r[r_loc_burst])
                    && (r_ent_tag[e] == '0) && (r_ent_resp[e] == RESP_SLVERR)
                    && (r_ent_last[e] == (r_loc_beat == lr_len_r[r_loc_burst]))
                    && (r_loc_beat <= lr_len_r[r_loc_burst]);
          if (r_ent_last[e]) begin
            r_loc_burst = r_loc_burst + 1'b1;
            r_loc_beat  = '0;
          end else begin
            r_loc_beat = r_loc_beat + 1'b1;
          end
        end else begin
          r_slice_ok = r_slice_ok && (r_ent_id[e] == dr_id_r[r_dn_in_slice]) && (r_ent_tag[e] == dr_tag_r[r_dn_in_slice])
                    && (r_ent_resp[e] == dr_resp_r[r_dn_in_slice]) && (r_ent_last[e] == dr_last_r[r_dn_in_slice]);
          r_dn_in_slice = r_dn_in_slice + 1'b1;
        end
      end
    end
    r_queue_ok = (u_dut.rq_count_r != '0) ? (u_dut.rq_beat_r == r_loc_beat) : ((r_loc_beat == '0) && (u_dut.rq_beat_r == '0));
    for (int k = 0; k < NUM_ERR; k++) begin
      if (k < 32'(u_dut.rq_count_r)) begin
        r_queue_ok = r_queue_ok
                  && (lr_id_r[32'(r_loc_burst) + k] == u_dut.rq_id_r[(32'(u_dut.rq_rd_ptr_r) + k) % NUM_ERR])
                  && (lr_len_r[32'(r_loc_burst) + k] == u_dut.rq_len_r[(32'(u_dut.rq_rd_ptr_r) + k) % NUM_ERR]);
      end
    end
    lr_per_id = '0;
    dr_per_id = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (k < 32'(lr_count_r)) lr_per_id[lr_id_r[k]] = lr_per_id[lr_id_r[k]] + 1'b1;
      if (k < 32'(dr_count_r)) dr_per_id[dr_id_r[k]] = dr_per_id[dr_id_r[k]] + 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_MMU_PROOF_RESP_B
      // Every upstream B answers a burst of its ID: a local one with SLVERR in hand-over order
      // once its WLAST was dropped, or the oldest downstream B unchanged
      if (o_bvalid) begin
        assert ((loc_b_pend_r[o_bid] != '0) || (dn_b_pend_r[o_bid] != '0));
        if (up_b_local) begin
          assert (lb_count_r != '0);
          assert (o_bid == lb_id_r[0]);
          assert (o_bresp == RESP_SLVERR);
          assert (drop_ahead_r != '0);
        end else begin
          assert (db_count_r != '0);
          assert ((o_bid == db_id_r[0]) && (o_bresp == db_resp_r[0]));
        end
      end
      assert (o_aw_done_valid == up_b_take);
      if (o_aw_done_valid) assert (o_aw_done_id == o_bid);

      // Tie the shadow to the queue and the slice
      assert (db_count_r <= CNT_W'(2));
      assert (32'(lb_count_r) <= NUM_ERR + 2);
      assert (32'(drop_ahead_r) <= 32'(lb_count_r));
      for (int x = 0; x < NUM_ID; x++) begin
        assert (!((loc_b_pend_r[x] != '0) && (dn_b_pend_r[x] != '0)));
        assert ((lb_per_id[x] == loc_b_pend_r[x]) && (db_per_id[x] == dn_b_pend_r[x]));
      end
      assert (b_slice_ok && b_queue_ok);
      assert (lb_count_r == b_loc_in_slice + CNT_W'(u_dut.wq_count_r));
      assert (db_count_r == b_dn_in_slice);
      assert (drop_ahead_r == b_loc_in_slice + CNT_W'(u_dut.drop_count_r));
      assert (32'(u_dut.drop_count_r) <= 32'(u_dut.wq_count_r));
      assert (32'(u_dut.wq_count_r) <= NUM_ERR);
      assert (32'(u_dut.wq_wr_ptr_r) == ((32'(u_dut.wq_rd_ptr_r) + 32'(u_dut.wq_count_r)) % NUM_ERR));
      if (u_dut.u_b_slice.skid_valid_r) assert (u_dut.u_b_slice.out_valid_r);
`endif
`ifdef CLB_MMU_PROOF_RESP_R
      // Every upstream R beat belongs to a burst of its ID: a local one with SLVERR, zero data and
      // RLAST on beat len alone, in hand-over order, or the oldest downstream beat unchanged
      if (o_rvalid) begin
        assert ((loc_r_pend_r[o_rid] != '0) || (dn_r_pend_r[o_rid] != '0));
        if (up_r_local) begin
          assert (lr_count_r != '0);
          assert (o_rid == lr_id_r[0]);
          assert (o_rresp == RESP_SLVERR);
          assert (o_rdata[TAG_BITS-1:0] == '0);
          assert (o_rlast == (lr_beat_r == lr_len_r[0]));
        end else begin
          assert (dr_count_r != '0);
          assert ((o_rid == dr_id_r[0]) && (o_rdata[TAG_BITS-1:0] == dr_tag_r[0]) && (o_rresp == dr_resp_r[0])
                  && (o_rlast == dr_last_r[0]));
        end
      end
      assert (o_ar_done_valid == (up_r_take && o_rlast));
      if (o_ar_done_valid) assert (o_ar_done_id == o_rid);

      // Tie the shadow to the queue and the slice
      assert (dr_count_r <= CNT_W'(2));
      assert (32'(lr_count_r) <= NUM_ERR + 2);
      if (lr_count_r != '0) assert (lr_beat_r <= lr_len_r[0]);
      for (int x = 0; x < NUM_ID; x++) begin
        assert (!((loc_r_pend_r[x] != '0) && (dn_r_pend_r[x] != '0)));
        assert ((lr_per_id[x] == loc_r_pend_r[x]) && (dr_per_id[x] == dn_r_pend_r[x]));
      end
      assert (r_slice_ok);
      assert (r_queue_ok);
      assert (lr_count_r == r_loc_burst + CNT_W'(u_dut.rq_count_r));
      assert (dr_count_r == r_dn_in_slice);
      assert (32'(u_dut.rq_count_r) <= NUM_ERR);
      assert (32'(u_dut.rq_wr_ptr_r) == ((32'(u_dut.rq_rd_ptr_r) + 32'(u_dut.rq_count_r)) % NUM_ERR));
      if (u_dut.u_r_slice.skid_valid_r) assert (u_dut.u_r_slice.out_valid_r);
`endif
    end
  end

  // Progress while the upstream is ready. Each count runs over cycles in a row in which the
  // upstream ready is high and the response waits, and restarts otherwise.
  logic [3:0] m_b_stall_r;
  logic [3:0] m_r_stall_r;
  logic [3:0] lb_stall_r;
  logic [3:0] lr_stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_b_stall_r <= '0;
      m_r_stall_r <= '0;
      lb_stall_r  <= '0;
      lr_stall_r  <= '0;
    end else begin
      m_b_stall_r <= (i_bready && i_m_bvalid && !o_m_bready) ? m_b_stall_r + 1'b1 : '0;
      m_r_stall_r <= (i_rready && i_m_rvalid && !o_m_rready) ? m_r_stall_r + 1'b1 : '0;
      lb_stall_r  <= (i_bready && (lb_count_r != '0) && (drop_ahead_r != '0) && !lb_pop) ? lb_stall_r + 1'b1 : '0;
      lr_stall_r  <= (i_rready && (lr_count_r != '0) && !lr_beat_go) ? lr_stall_r + 1'b1 : '0;
    end
  end

`ifdef CLB_MMU_PROOF_RESP_LIVE
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (m_b_stall_r <= M_B_BOUND);
      assert (m_r_stall_r <= M_R_BOUND);
      assert (lb_stall_r <= LB_BOUND);
      assert (lr_stall_r <= LR_BOUND);
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (m_b_stall_r == M_B_BOUND);
      cover (m_r_stall_r == M_R_BOUND);
      cover (lb_stall_r == LB_BOUND);
      cover (lr_stall_r == LR_BOUND);
    end
  end
`endif

  // Witnesses
  logic b_local_beside_r;
  logic r_local_beside_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_local_beside_r <= 1'b0;
      r_local_beside_r <= 1'b0;
    end else begin
      if (lb_pop && (dn_b_pend_r[!o_bid] != '0)) b_local_beside_r <= 1'b1;
      if (lr_pop && (lr_len_r[0] != '0) && (dn_r_pend_r[!o_rid] != '0)) r_local_beside_r <= 1'b1;
    end
  end

`ifndef CLB_MMU_PROOF_RESP_LIVE
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_MMU_PROOF_RESP_B
      cover (b_local_beside_r && u_dut.u_b_slice.skid_valid_r);
      cover (lb_pop && (dn_b_pend_r[!o_bid] != '0) && (lb_count_r >= CNT_W'(2)));
`endif
`ifdef CLB_MMU_PROOF_RESP_R
      cover (r_local_beside_r && u_dut.u_r_slice.skid_valid_r);
      cover (lr_pop && (lr_len_r[0] != '0) && (dn_r_pend_r[!o_rid] != '0));
`endif
`ifdef CLB_MMU_PROOF_UNITS
      cover (u_dut.u_r_slice.skid_valid_r && u_dut.u_b_slice.skid_valid_r && (u_dut.drop_count_r != '0));
`endif
    end
  end
`endif

endmodule

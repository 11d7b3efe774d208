// Snoop issue and response count

module clb_hn_snp
  import clb_link_pkg::*;
  import clb_onehot_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int NUM_CPU = 4,
  parameter int NUM_HT = 128,
  localparam int SNP_CNT_W = $clog2(NUM_CPU + 1)
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Snoop requests of the trackers
  input  logic                             i_req_valid,
  output logic                             o_req_ready,
  input  hn_snp_req_t                      i_req,

  // Snoop flits, one cache port each
  output logic       [NUM_CPU-1:0]         o_snp_valid,
  input  logic       [NUM_CPU-1:0]         i_snp_ready,
  output csnp_t      [NUM_CPU-1:0]         o_snp,

  // Snoop responses and the buffer's completions of snoop data
  input  logic       [NUM_CPU-1:0]         i_rsp_valid,
  input  hn_snprsp_t [NUM_CPU-1:0]         i_rsp,
  input  logic       [NUM_CPU-1:0]         i_dat_valid,
  input  hn_beat_t   [NUM_CPU-1:0]         i_dat,

  // Per tracker results
  output logic       [NUM_HT-1:0]          o_done,
  output logic       [NUM_HT-1:0]          o_data,
  output logic       [NUM_HT-1:0]          o_dirty,
  output logic       [NUM_CPU-1:0][NUM_HT-1:0] o_snpdat_open,
  output logic       [NUM_CPU-1:0][NUM_HT-1:0] o_snprsp_open,

  output hn_err_t                          o_err,
  output logic       [SNP_CNT_W-1:0]       o_sent_count
);

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  // Send queues
  logic                                 accept;
  logic  [NUM_CPU-1:0]                  queue_push;
  logic  [NUM_CPU-1:0]                  queue_full;
  logic  [NUM_CPU-1:0]                  queue_empty;
  logic  [NUM_CPU-1:0][QUEUE_CNT_W-1:0] queue_count_unused;
  logic  [NUM_CPU-1:0]                  sent;
  csnp_t                                flit;

  // Per tracker and port: snoop outstanding, data announced but not in, data in before the response
  logic  [NUM_HT-1:0][NUM_CPU-1:0]      pend_r;
  logic  [NUM_HT-1:0][NUM_CPU-1:0]      want_r;
  logic  [NUM_HT-1:0][NUM_CPU-1:0]      got_r;
  logic  [NUM_HT-1:0][NUM_CPU-1:0]      pend_nxt;
  logic  [NUM_HT-1:0][NUM_CPU-1:0]      want_nxt;
  logic  [NUM_HT-1:0][NUM_CPU-1:0]      got_nxt;
  logic  [NUM_HT-1:0]                   active_r;
  logic  [NUM_HT-1:0]                   active_nxt;
  logic  [NUM_HT-1:0]                   data_r;
  logic  [NUM_HT-1:0]                   data_nxt;
  logic  [NUM_HT-1:0]                   dirty_r;
  logic  [NUM_HT-1:0]                   dirty_nxt;
  logic  [NUM_HT-1:0]                   finish;

  // Events matched to trackers
  logic  [NUM_HT-1:0][NUM_CPU-1:0]      rsp_hit;
  logic  [NUM_HT-1:0][NUM_CPU-1:0]      dat_hit;
  logic  [NUM_CPU-1:0]                  rsp_matched;
  logic  [NUM_CPU-1:0]                  rsp_bad;

  // Results and error
  logic  [NUM_HT-1:0]                   done_r;
  logic  [NUM_HT-1:0]                   done_data_r;
  logic  [NUM_HT-1:0]                   done_dirty_r;
  hn_err_t                              err_r;
  hn_err_t                              err_nxt;
  logic  [SNP_CNT_W-1:0]                sent_count_r;
  logic  [SNP_CNT_W-1:0]                sent_count_nxt;

  // Take a request when every target queue has room
  assign o_req_ready = i_rst_n && ((queue_full & i_req.targets[NUM_CPU-1:0]) == '0);
  assign accept      = i_req_valid && o_req_ready;

  always_comb begin
    flit.op     = i_req.op;
    flit.txn_id = DBID_W'(i_req.htid);
    flit.line   = i_req.line;
  end

  // Queue one flit per target port
  for (genvar c = 0; c < NUM_CPU; c++) begin : g_queue
    assign queue_push[c] = accept && i_req.targets[c];
    assign sent[c]       = o_snp_valid[c] && i_snp_ready[c];

    clb_fifo #(
      .WIDTH($bits(csnp_t)),
      .DEPTH(QUEUE_DEPTH)
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push[c]),
      .i_data (flit),
      .o_full (queue_full[c]),
      .i_pop  (sent[c]),
      .o_data (o_snp[c]),
      .o_empty(queue_empty[c]),
      .o_count(queue_count_unused[c])
    );

    assign o_snp_valid[c] = !queue_empty[c];
  end

  // Match responses and snoop data to the trackers that wait for them
  always_comb begin
    for (int t = 0; t < NUM_HT; t++) begin
      for (int c = 0; c < NUM_CPU; c++) begin
        rsp_hit[t][c] = i_rsp_valid[c] && (i_rsp[c].htid == HT_IDX_W'(t)) && pend_r[t][c];
        dat_hit[t][c] = i_dat_valid[c] && i_dat[c].snoop && (i_dat[c].htid == HT_IDX_W'(t)) &&
          (pend_r[t][c] || want_r[t][c]);
      end
    end
    for (int c = 0; c < NUM_CPU; c++) begin
      rsp_matched[c] = 1'b0;
      for (int t = 0; t < NUM_HT; t++) begin
        rsp_matched[c] = rsp_matched[c] || rsp_hit[t][c];
      end
      rsp_bad[c] = i_rsp_valid[c] && !rsp_matched[c];
    end
  end

  // Count each tracker's answers. Data that arrives with its response, or before it, satisfies the
  // response at once.
  always_comb begin
    for (int t = 0; t < NUM_HT; t++) begin
      logic start;
      start = accept && (i_req.htid == HT_IDX_W'(t));
      for (int c = 0; c < NUM_CPU; c++) begin
        if (start) begin
          pend_nxt[t][c] = i_req.targets[c];
          want_nxt[t][c] = 1'b0;
          got_nxt[t][c]  = 1'b0;
        end else begin
          pend_nxt[t][c] = pend_r[t][c] && !rsp_hit[t][c];
          got_nxt[t][c]  = (got_r[t][c] || (dat_hit[t][c] && pend_r[t][c])) && !rsp_hit[t][c];
          want_nxt[t][c] = (want_r[t][c] && !dat_hit[t][c]) ||
            (rsp_hit[t][c] && i_rsp[c].data && !got_r[t][c] && !dat_hit[t][c]);
        end
      end
      if (start) begin
        data_nxt[t]  = 1'b0;
        dirty_nxt[t] = 1'b0;
      end else begin
        data_nxt[t]  = data_r[t] || (|dat_hit[t]);
        dirty_nxt[t] = dirty_r[t];
        for (int c = 0; c < NUM_CPU; c++) begin
          dirty_nxt[t] = dirty_nxt[t] || (dat_hit[t][c] && i_dat[c].dirty);
        end
      end
      finish[t]     = active_r[t] && !start && (pend_nxt[t] == '0) && (want_nxt[t] == '0);
      active_nxt[t] = start || (active_r[t] && !finish[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r       <= '0;
      want_r       <= '0;
      got_r        <= '0;
      active_r     <= '0;
      data_r       <= '0;
      dirty_r      <= '0;
      done_r       <= '0;
      done_data_r  <= '0;
      done_dirty_r <= '0;
    end else begin
      pend_r       <= pend_nxt;
      want_r       <= want_nxt;
      got_r        <= got_nxt;
      active_r     <= active_nxt;
      data_r       <= data_nxt;
      dirty_r      <= dirty_nxt;
      done_r       <= finish;
      done_data_r  <= finish & data_nxt;
      done_dirty_r <= finish & dirty_nxt;
    end
  end

  assign o_done  = done_r;
  assign o_data  = done_data_r;
  assign o_dirty = done_dirty_r;

  // Expect snoop data while the snoop is out or its data is announced, and a response while it is out
  always_comb begin
    for (int c = 0; c < NUM_CPU; c++) begin
      for (int t = 0; t < NUM_HT; t++) begin
        o_snpdat_open[c][t] = pend_r[t][c] || want_r[t][c];
        o_snprsp_open[c][t] = pend_r[t][c];
      end
    end
  end

  // Report the lowest port with a response nobody waits for
  always_comb begin
    err_nxt      = '0;
    err_nxt.kind = ERR_NONE;
    for (int c = NUM_CPU - 1; c >= 0; c--) begin
      if (rsp_bad[c]) begin
        err_nxt.kind = ERR_NO_WAITER;
        err_nxt.port = cpu_port(c);
        err_nxt.chan = CH_TXRSP;
        err_nxt.id   = TXN_ID_W'(i_rsp[c].htid);
      end
    end
  end

  // Count the flits sent
  always_comb begin
    sent_count_nxt = '0;
    for (int c = 0; c < NUM_CPU; c++) begin
      sent_count_nxt = sent_count_nxt + SNP_CNT_W'(sent[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r        <= '0;
      sent_count_r <= '0;
    end else begin
      err_r        <= err_nxt;
      sent_count_r <= sent_count_nxt;
    end
  end

  assign o_err        = err_r;
  assign o_sent_count = sent_count_r;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CPU; c++) begin : g_snp_stable
    snp_stable_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_snp_valid[c] && !i_snp_ready[c]) |=> (o_snp_valid[c]
      && $stable(
      o_snp[c]
    )));
  end
  start_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !onehot_bit(onehot_vec_t'(active_r), i_req.htid));
  req_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> (32'(i_req.htid) < NUM_HT));
  targets_exist_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> ((i_req.targets & ~MAX_CPU'((1 << NUM_CPU) - 1)) == '0));
  push_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queue_push & queue_full) == '0);
  for (genvar t = 0; t < NUM_HT; t++) begin : g_state
    pend_active_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ((pend_r[t] | want_r[t]) != '0) |-> active_r[t]);
    got_pend_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (got_r[t] & ~pend_r[t]) == '0);
    want_got_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (want_r[t] & got_r[t]) == '0);
  end

  // A response without data closes its snoop's data at the next edge, which the cache port covers
  // until then
  for (genvar c = 0; c < NUM_CPU; c++) begin : g_close
    no_data_closes_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (rsp_matched[c] && !i_rsp[c].data) |=>
      !onehot_bit(onehot_vec_t'(o_snpdat_open[c]), $past(i_rsp[c].htid)));
  end
`endif

endmodule

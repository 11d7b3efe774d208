// R sequencer proof harness

module clb_proof_rd_resp
  import clb_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int COUNT_W = 9
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_alloc_rd,
  input logic [RD_IDX_W-1:0] i_alloc_rd_idx,
  input line_desc_t          i_alloc_desc,
  input logic                i_bready,
  input logic                i_rline_valid,
  input logic [RD_IDX_W-1:0] i_rline_idx,
  input logic [LINE_W-1:0]   i_rline_data,
  input logic                i_rline_err,
  input logic                i_rready,
  input logic                i_pick
);

  logic                o_bt_free_valid;
  logic [BT_IDX_W-1:0] o_bt_free_idx;
  logic                o_bvalid;
  logic [ID_W-1:0]     o_bid;
  logic [RESP_W-1:0]   o_bresp;
  logic                o_rline_ready;
  logic                o_rvalid;
  logic [ID_W-1:0]     o_rid;
  logic [DATA_W-1:0]   o_rdata;
  logic [RESP_W-1:0]   o_rresp;
  logic                o_rlast;
  logic                o_rfree_valid;
  logic [RD_IDX_W-1:0] o_rfree_idx;

  // Writes are left out
  clb_axi_resp #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_alloc_rd     (i_alloc_rd),
    .i_alloc_rd_idx (i_alloc_rd_idx),
    .i_alloc_desc   (i_alloc_desc),
    .o_bt_free_valid(o_bt_free_valid),
    .o_bt_free_idx  (o_bt_free_idx),
    .i_bt_alloc     (1'b0),
    .i_bt_alloc_id  ('0),
    .i_wdone_valid  (1'b0),
    .i_wdone_bt_idx ('0),
    .i_wdone_err    (1'b0),
    .i_wdone_last   (1'b0),
    .o_bvalid       (o_bvalid),
    .i_bready       (i_bready),
    .o_bid          (o_bid),
    .o_bresp        (o_bresp),
    .i_rline_valid  (i_rline_valid),
    .o_rline_ready  (o_rline_ready),
    .i_rline_idx    (i_rline_idx),
    .i_rline_data   (i_rline_data),
    .i_rline_err    (i_rline_err),
    .o_rvalid       (o_rvalid),
    .i_rready       (i_rready),
    .o_rid          (o_rid),
    .o_rdata        (o_rdata),
    .o_rresp        (o_rresp),
    .o_rlast        (o_rlast),
    .o_rfree_valid  (o_rfree_valid),
    .o_rfree_idx    (o_rfree_idx)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Port events
  logic rline_fire;
  logic r_fire;

  assign rline_fire = i_rline_valid && o_rline_ready;
  assign r_fire     = o_rvalid && i_rready;

  // Lines from allocation to free, with the fields the sequencer returns
  logic [NUM_RD-1:0]                 live_r;
  logic [NUM_RD-1:0]                 taken_r;
  logic [NUM_RD-1:0][BEATS_W-1:0]    beats_r;
  logic [NUM_RD-1:0][ID_W-1:0]       id_r;
  logic [NUM_RD-1:0]                 last_r;
  logic [NUM_RD-1:0][LINE_OFS_W-1:0] offset_r;
  logic [NUM_RD-1:0][SIZE_W-1:0]     size_r;
  logic [NUM_RD-1:0][BURST_W-1:0]    burst_r;
  logic [NUM_RD-1:0][LEN_W-1:0]      len_r;
  logic                              wait_r;
  logic [RD_IDX_W-1:0]               wait_idx_r;
  logic                              wait_err_r;
  logic [LINE_W-1:0]                 wait_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      taken_r <= '0;
      wait_r  <= 1'b0;
    end else begin
      if (rline_fire) taken_r[i_rline_idx] <= 1'b1;
      if (o_rfree_valid) begin
        live_r[o_rfree_idx]  <= 1'b0;
        taken_r[o_rfree_idx] <= 1'b0;
      end
      if (i_alloc_rd) live_r[i_alloc_rd_idx] <= 1'b1;
      wait_r <= i_rline_valid && !o_rline_ready;
    end
    wait_idx_r <= i_rline_idx;
    wait_err_r <= i_rline_err;
    wait_data_r <= i_rline_data;
    if (i_alloc_rd) begin
      beats_r[i_alloc_rd_idx] <= i_alloc_desc.beats;
      offset_r[i_alloc_rd_idx] <= i_alloc_desc.offset;
      size_r[i_alloc_rd_idx]   <= i_alloc_desc.size;
      burst_r[i_alloc_rd_idx]  <= i_alloc_desc.burst;
      len_r[i_alloc_rd_idx]    <= i_alloc_desc.len;
      id_r[i_alloc_rd_idx]    <= i_alloc_desc.id;
      last_r[i_alloc_rd_idx]  <= i_alloc_desc.last;
    end
  end

  // Beats accepted on lines and not yet sent on R
  logic [COUNT_W-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + (rline_fire ? COUNT_W'(beats_r[i_rline_idx]) : '0) - COUNT_W'(r_fire);
    end
  end

  // One line picked at its arrival, and the beats still ahead of it
  logic                  watch_used_r;
  logic                  watch_r;
  logic [RD_IDX_W-1:0]   watch_idx_r;
  logic [BEATS_W-1:0]    watch_beats_r;
  logic [ID_W-1:0]       watch_id_r;
  logic                  watch_last_r;
  logic                  watch_err_r;
  logic [COUNT_W-1:0]    ahead_r;
  logic [BEATS_W-1:0]    sent_r;
  logic                  watch_beat;
  logic                  watch_final;

  assign watch_beat  = watch_r && r_fire && (ahead_r == '0);
  assign watch_final = (sent_r == watch_beats_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_used_r <= 1'b0;
      watch_r      <= 1'b0;
    end else begin
      if (rline_fire && i_pick && !watch_used_r) begin
        watch_used_r  <= 1'b1;
        watch_r       <= 1'b1;
        watch_idx_r   <= i_rline_idx;
        watch_beats_r <= beats_r[i_rline_idx];
        watch_id_r    <= id_r[i_rline_idx];
        watch_last_r  <= last_r[i_rline_idx];
        watch_err_r   <= i_rline_err;
        ahead_r       <= owed_r - COUNT_W'(r_fire);
        sent_r        <= '0;
      end else if (watch_r && r_fire) begin
        if (ahead_r != '0) ahead_r <= ahead_r - 1'b1;
        else sent_r <= sent_r + 1'b1;
      end
      if (watch_beat && watch_final) watch_r <= 1'b0;
    end
  end

  // Lines in the sequencer queue, in the layout of its entries
  typedef struct packed {
    logic [LINE_OFS_W-1:0] offset;
    logic [LINE_OFS_W-1:0] final_beat;
    logic [WRAP_LEN_W-1:0] wrap_len;
    logic [SIZE_W-1:0]     size;
    logic [BURST_W-1:0]    burst;
    logic [ID_W-1:0]       id;
    logic                  last;
    logic [RD_IDX_W-1:0]   idx;
    logic                  err;
    logic [LINE_W-1:0]     data;
  } entry_t;

  entry_t             entry [2];
  logic [1:0]         entry_valid;
  logic [COUNT_W-1:0] entry_left [2];
  logic [COUNT_W-1:0] queued_beats;
  logic [1:0]         entry_watched;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      entry[k]         = u_dut.u_line_q.mem_r[u_dut.u_line_q.rd_ptr_r ^ 1'(k)];
      entry_valid[k]   = (32'(u_dut.u_line_q.count_r) > k);
      entry_left[k]    = COUNT_W'(entry[k].final_beat) + 1'b1 - ((k == 0) ? COUNT_W'(u_dut.beat_cnt_r) : '0);
      entry_watched[k] = entry_valid[k] && watch_r && (entry[k].idx == watch_idx_r);
    end
    queued_beats = (entry_valid[0] ? entry_left[0] : '0) + (entry_valid[1] ? entry_left[1] : '0);
  end

  // Cycles since the watched line arrived, against a limit of two cycles a beat
  localparam int AGE_W = COUNT_W + 2;

  logic             rready_low_r;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] limit_r;
  logic [AGE_W+1:0] potential;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_low_r <= 1'b0;
    end else begin
      rready_low_r <= !i_rready;
    end
    if (rline_fire && i_pick && !watch_used_r) begin
      age_r   <= '0;
      limit_r <= 2 * (AGE_W'(owed_r - COUNT_W'(r_fire)) + AGE_W'(beats_r[i_rline_idx])) + 1'b1;
    end else if (watch_r) begin
      age_r <= age_r + 1'b1;
    end
  end

  assign potential = (AGE_W + 2)'(age_r) + 2 * ((AGE_W + 2)'(ahead_r) + (AGE_W + 2)'(watch_beats_r) - (AGE_W + 2)'(sent_r))
                   + (AGE_W + 2)'(!u_dut.rvalid_r) - (AGE_W + 2)'(u_dut.rvalid_r && rready_low_r);

`ifdef CLB_PROOF_RD_LANE
  // Address of the next beat inside a line, by the AXI burst rules
  function automatic logic [LINE_OFS_W-1:0] beat_next(input logic [LINE_OFS_W-1:0] addr, input logic [SIZE_W-1:0] size,
                                                       input logic [BURST_W-1:0] burst, input logic [LEN_W-1:0] len);
    logic [LINE_OFS_W:0] step;
    logic [LINE_OFS_W:0] aligned;
    logic [LINE_OFS_W:0] window;
    step    = (LINE_OFS_W + 1)'(1) << size;
    aligned = {1'b0, addr} & ~(step - 1'b1);
    window  = (LINE_OFS_W + 1)'((32'(len) + 1) << size);
    if (burst == BURST_FIXED) return addr;
    if ((burst == BURST_WRAP) && (32'(len) + 1 < (LINE_BYTES >> size)))
      return LINE_OFS_W'((aligned & ~(window - 1'b1)) | ((aligned + step) & (window - 1'b1)));
    return LINE_OFS_W'(aligned + step);
  endfunction

  // Data of the watched line and the address of its next beat on R
  logic [LINE_W-1:0]     watch_data_r;
  logic [LINE_OFS_W-1:0] watch_addr_r;
  logic [SIZE_W-1:0]     watch_size_r;
  logic [BURST_W-1:0]    watch_burst_r;
  logic [LEN_W-1:0]      watch_len_r;
  logic [DATA_W-1:0]     watch_lane;

  assign watch_lane = watch_data_r[watch_addr_r[LINE_OFS_W-1:$clog2(DATA_W/8)]*DATA_W+:DATA_W];

  always_ff @(posedge i_clk) begin
    if (rline_fire && i_pick && !watch_used_r) begin
      watch_data_r  <= i_rline_data;
      watch_addr_r  <= offset_r[i_rline_idx];
      watch_size_r  <= size_r[i_rline_idx];
      watch_burst_r <= burst_r[i_rline_idx];
      watch_len_r   <= len_r[i_rline_idx];
    end else if (watch_beat) begin
      watch_addr_r <= beat_next(watch_addr_r, watch_size_r, watch_burst_r, watch_len_r);
    end
  end
`endif

  // Neighbour behaviour
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // The trackers allocate a free tracker, with 1 to 64 beats in its line
      if (i_alloc_rd) begin
        assume (!live_r[i_alloc_rd_idx]);
        assume ((i_alloc_desc.beats != '0) && (i_alloc_desc.beats <= BEATS_W'(LINE_BYTES)));
      end

`ifdef CLB_PROOF_RD_LIVE
      // RREADY is never low for two cycles in a row
      if (rready_low_r) assume (i_rready);
`endif

      // Each allocated line is offered once and held until taken
      if (i_rline_valid) assume (live_r[i_rline_idx] && !taken_r[i_rline_idx]);
      if (wait_r) assume (i_rline_valid && (i_rline_idx == wait_idx_r) && (i_rline_err == wait_err_r));
`ifdef CLB_PROOF_RD_LANE
      if (wait_r) assume (i_rline_data == wait_data_r);

      // Lines of legal bursts at the port width
      if (i_alloc_rd) begin
        assume (i_alloc_desc.size <= SIZE_W'($clog2(DATA_W / 8)));
        assume (i_alloc_desc.burst != 2'd3);
        if (i_alloc_desc.burst == BURST_WRAP) begin
          assume ((i_alloc_desc.len == 8'd1) || (i_alloc_desc.len == 8'd3) || (i_alloc_desc.len == 8'd7)
                  || (i_alloc_desc.len == 8'd15));
          assume ((i_alloc_desc.offset & ((LINE_OFS_W'(1) << i_alloc_desc.size) - 1'b1)) == '0);
        end
      end
`endif
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_RD_RESP
      // A tracker is freed once, after its line was taken
      if (o_rfree_valid) assert (live_r[o_rfree_idx] && taken_r[o_rfree_idx]);

      // A line's beats leave in one run, with RLAST on the final beat of a last line only
      if (watch_beat) begin
        assert (o_rid == watch_id_r);
        assert (o_rlast == (watch_final && watch_last_r));
        assert (o_rresp == (watch_err_r ? RESP_SLVERR : RESP_OKAY));
      end
      if (watch_r) assert (live_r[watch_idx_r] && taken_r[watch_idx_r]);

      // Invariants that make the checks inductive
      assert (!u_dut.bvalid_r && (u_dut.busy_r == '0) && (u_dut.ready_r == '0) && u_dut.u_ready_q.o_empty);
      assert (u_dut.u_line_q.count_r <= 2'd2);
      assert (u_dut.u_line_q.wr_ptr_r == (u_dut.u_line_q.rd_ptr_r ^ u_dut.u_line_q.count_r[0]));
      assert (owed_r == queued_beats + COUNT_W'(u_dut.rvalid_r));
      if (u_dut.started_r) assert (entry_valid[0] && u_dut.rvalid_r);
      else assert (u_dut.beat_cnt_r == '0);
      for (int t = 0; t < NUM_RD; t++) begin
        if (live_r[t]) begin
          assert (BEATS_W'(u_dut.info_r[t].final_beat) + 1'b1 == beats_r[t]);
          assert (u_dut.info_r[t].id == id_r[t]);
          assert (u_dut.info_r[t].last == last_r[t]);
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (entry_valid[k]) begin
          assert (live_r[entry[k].idx] && taken_r[entry[k].idx]);
          assert (BEATS_W'(entry[k].final_beat) + 1'b1 == beats_r[entry[k].idx]);
          assert (entry[k].id == id_r[entry[k].idx]);
          assert (entry[k].last == last_r[entry[k].idx]);
          assert (!(o_rfree_valid && (o_rfree_idx == entry[k].idx)));
        end
      end
      if (entry_valid[0]) assert (u_dut.beat_cnt_r <= entry[0].final_beat);
      if (entry_valid[1]) assert (entry[0].idx != entry[1].idx);
      if (u_dut.rvalid_r) begin
        assert (live_r[u_dut.ridx_r] && taken_r[u_dut.ridx_r]);
        assert (!(o_rfree_valid && (o_rfree_idx == u_dut.ridx_r)));
        if (u_dut.rend_r) begin
          for (int k = 0; k < 2; k++) begin
            if (entry_valid[k]) assert (entry[k].idx != u_dut.ridx_r);
          end
        end else begin
          assert (u_dut.started_r && (entry[0].idx == u_dut.ridx_r));
        end
      end
      if (watch_r) begin
        assert ((entry_watched != '0) || (u_dut.rvalid_r && u_dut.rend_r && (u_dut.ridx_r == watch_idx_r)));
        assert (watch_beats_r == beats_r[watch_idx_r]);
        assert (watch_id_r == id_r[watch_idx_r]);
        assert (watch_last_r == last_r[watch_idx_r]);
        if (entry_watched[1]) begin
          assert (ahead_r == entry_left[0] + COUNT_W'(u_dut.rvalid_r));
          assert (sent_r == '0);
          assert (entry[1].err == watch_err_r);
        end else if (entry_watched[0]) begin
          assert (entry[0].err == watch_err_r);
          if (u_dut.started_r) begin
            assert (ahead_r == '0);
            assert (COUNT_W'(sent_r) + COUNT_W'(u_dut.rvalid_r) == COUNT_W'(u_dut.beat_cnt_r));
            assert (u_dut.ridx_r == watch_idx_r);
          end else begin
            assert (ahead_r == COUNT_W'(u_dut.rvalid_r));
            assert (sent_r == '0);
          end
        end else begin
          assert (ahead_r == '0);
          assert (sent_r == watch_beats_r - 1'b1);
        end
        if (u_dut.rvalid_r && (u_dut.ridx_r == watch_idx_r)) begin
          assert (u_dut.rid_r == watch_id_r);
          assert (u_dut.rresp_r == (watch_err_r ? RESP_SLVERR : RESP_OKAY));
          assert (u_dut.rlast_r == (u_dut.rend_r && watch_last_r));
          assert (u_dut.rend_r == ((entry_watched == '0)));
        end
      end
`ifdef CLB_PROOF_RD_LANE
      // Each beat carries the lane of its line that its address selects, or zero on an error
      if (watch_beat) assert (o_rdata == (watch_err_r ? '0 : watch_lane));
      if (watch_r) begin
        for (int k = 0; k < 2; k++) begin
          if (entry_watched[k]) assert (entry[k].data == watch_data_r);
        end
        assert (watch_size_r == size_r[watch_idx_r]);
        assert (watch_burst_r == burst_r[watch_idx_r]);
        assert (watch_len_r == len_r[watch_idx_r]);
        if (u_dut.rvalid_r && (u_dut.ridx_r == watch_idx_r) && (ahead_r == '0)) begin
          assert (u_dut.rdata_r == (watch_err_r ? '0 : watch_lane));
          if (!u_dut.rend_r) assert (u_dut.beat_addr_r == beat_next(watch_addr_r, watch_size_r, watch_burst_r, watch_len_r));
        end else if (entry_watched[0] && u_dut.started_r) begin
          assert (u_dut.beat_addr_r == watch_addr_r);
        end else if (entry_watched != '0) begin
          assert (watch_addr_r == offset_r[watch_idx_r]);
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (entry_valid[k]) begin
          assert (entry[k].offset == offset_r[entry[k].idx]);
          assert (entry[k].size == size_r[entry[k].idx]);
          assert (entry[k].burst == burst_r[entry[k].idx]);
          assert (entry[k].wrap_len == len_r[entry[k].idx][WRAP_LEN_W-1:0]);
        end
      end
      for (int t = 0; t < NUM_RD; t++) begin
        if (live_r[t]) begin
          assert (u_dut.info_r[t].offset == offset_r[t]);
          assert (u_dut.info_r[t].size == size_r[t]);
          assert (u_dut.info_r[t].burst == burst_r[t]);
          assert (u_dut.info_r[t].wrap_len == len_r[t][WRAP_LEN_W-1:0]);
          assert ((size_r[t] <= SIZE_W'($clog2(DATA_W / 8))) && (burst_r[t] != 2'd3));
          if (burst_r[t] == BURST_WRAP) begin
            assert ((len_r[t] == 8'd1) || (len_r[t] == 8'd3) || (len_r[t] == 8'd7) || (len_r[t] == 8'd15));
            assert ((offset_r[t] & ((LINE_OFS_W'(1) << size_r[t]) - 1'b1)) == '0);
          end
        end
      end
      cover (watch_beat && watch_final && !watch_err_r && (watch_burst_r == BURST_WRAP) && (watch_beats_r > 2));
`endif

`ifdef CLB_PROOF_RD_LIVE
      // A line that arrives is sent within two cycles for each beat up to its last, plus one
      if (watch_r) begin
        assert (age_r <= limit_r);
        assert (potential <= (AGE_W + 2)'(limit_r));
        assert (sent_r < watch_beats_r);
        assert (32'(owed_r) <= 3 * LINE_BYTES);
        assert (32'(limit_r) <= 2 * 4 * LINE_BYTES + 1);
      end
      cover (watch_beat && watch_final && (age_r == limit_r - 1'b1));
`endif
      cover (watch_beat && watch_final && watch_last_r && (watch_beats_r > BEATS_W'(1)) && watch_used_r);
`endif
    end
  end

endmodule

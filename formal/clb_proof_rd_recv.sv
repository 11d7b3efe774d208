// Read receive path proof harness

module clb_proof_rd_recv
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int COUNT_W = 3
) (
  input logic                               i_clk,
  input logic                               i_rst_n,
  input logic [NUM_RD-1:0]                  i_waiting_data,
  input logic [NUM_RD-1:0]                  i_retry_open,
  input logic                               i_rxdat_seen_valid,
  input logic [RD_IDX_W-1:0]                i_rxdat_seen_idx,
  input logic [RSP_LANES-1:0]               i_retry_valid,
  input logic [RSP_LANES-1:0][RD_IDX_W-1:0] i_retry_idx,
  input logic                               i_resend_take,
  input logic                               i_rxdat_valid,
  input rxdat_t                             i_rxdat,
  input logic [DATA_W-1:0]                  i_rxdat_data,
  input logic                               i_ret_valid,
  input logic [RD_IDX_W-1:0]                i_ret_idx,
  input logic                               i_ret_fail,
  input logic                               i_ret_err,
  input logic                               i_rline_ready,
  input logic                               i_pick
);

  logic [RSP_LANES-1:0] o_retry_ok;
  logic [NUM_RD-1:0]   o_retry_vec;
  logic                o_resend_valid;
  logic [RD_IDX_W-1:0] o_resend_idx;
  logic                o_rxdat_ready;
  logic [NUM_RD-1:0]   o_rx_done_vec;
  logic [NUM_RD-1:0]   o_written_vec;
  logic                o_written_err;
  logic                o_ret_space;
  logic                o_rline_valid;
  logic [RD_IDX_W-1:0] o_rline_idx;
  logic [LINE_W-1:0]   o_rline_data;
  logic                o_rline_err;
  logic                o_unexpected;

  clb_rd_receive #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD)
  ) u_dut (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_waiting_data     (i_waiting_data),
    .i_retry_open       (i_retry_open),
    .i_rxdat_seen_valid (i_rxdat_seen_valid),
    .i_rxdat_seen_idx   (i_rxdat_seen_idx),
    .i_retry_valid      (i_retry_valid),
    .i_retry_idx        (i_retry_idx),
    .o_retry_ok         (o_retry_ok),
    .o_retry_vec        (o_retry_vec),
    .o_resend_valid     (o_resend_valid),
    .o_resend_idx       (o_resend_idx),
    .i_resend_take      (i_resend_take),
    .i_rxdat_valid      (i_rxdat_valid),
    .o_rxdat_ready      (o_rxdat_ready),
    .i_rxdat            (i_rxdat),
    .i_rxdat_data       (i_rxdat_data),
    .o_rx_done_vec      (o_rx_done_vec),
    .o_written_vec      (o_written_vec),
    .o_written_err      (o_written_err),
    .o_ret_space        (o_ret_space),
    .i_ret_valid        (i_ret_valid),
    .i_ret_idx          (i_ret_idx),
    .i_ret_fail         (i_ret_fail),
    .i_ret_err          (i_ret_err),
    .o_rline_valid      (o_rline_valid),
    .i_rline_ready      (i_rline_ready),
    .o_rline_idx        (o_rline_idx),
    .o_rline_data       (o_rline_data),
    .o_rline_err        (o_rline_err),
    .o_unexpected       (o_unexpected)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Retried lines and lines whose data has arrived, as the trackers record them
  logic [NUM_RD-1:0] retried_r;
  logic [NUM_RD-1:0] arrived_r;
  logic [NUM_RD-1:0] resend_take_vec;

  assign resend_take_vec = i_resend_take ? (NUM_RD'(1) << o_resend_idx) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retried_r <= '0;
      arrived_r <= '0;
    end else begin
      retried_r <= (retried_r | o_retry_vec) & ~resend_take_vec;
      arrived_r <= (arrived_r | o_rx_done_vec) & ~o_written_vec;
    end
  end

  // Packet in progress, from its first accepted flit to its last
  logic                open_r;
  logic [RD_IDX_W-1:0] open_idx_r;
  logic [RD_IDX_W-1:0] flit_idx;
  logic                flit_fire;

  assign flit_idx  = i_rxdat.txn_id[RD_IDX_W-1:0];
  assign flit_fire = i_rxdat_valid && o_rxdat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (o_rx_done_vec != '0) begin
      open_r <= 1'b0;
    end else if (flit_fire && !open_r && (i_rxdat.txn_id[TXN_ID_W-1:RD_IDX_W] == '0) && (i_rxdat.beat == '0)
                 && i_waiting_data[flit_idx]) begin
      open_r     <= 1'b1;
      open_idx_r <= flit_idx;
    end
  end

  // Lines picked for return and not yet offered, and one of them watched
  logic                rline_fire;
  logic [COUNT_W-1:0]  flight_r;
  logic                watch_used_r;
  logic                watch_r;
  logic [RD_IDX_W-1:0] watch_idx_r;
  logic                watch_err_r;
  logic [COUNT_W-1:0]  ahead_r;
  logic                wait_r;
  logic [RD_IDX_W-1:0] wait_idx_r;
  logic                wait_err_r;

  assign rline_fire = o_rline_valid && i_rline_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r     <= '0;
      watch_used_r <= 1'b0;
      watch_r      <= 1'b0;
      wait_r       <= 1'b0;
    end else begin
      flight_r <= flight_r + COUNT_W'(i_ret_valid) - COUNT_W'(rline_fire);
      if (i_ret_valid && i_pick && !watch_used_r) begin
        watch_used_r <= 1'b1;
        watch_r      <= 1'b1;
        watch_idx_r  <= i_ret_idx;
        watch_err_r  <= i_ret_err;
        ahead_r      <= flight_r - COUNT_W'(rline_fire);
      end else if (watch_r && rline_fire) begin
        if (ahead_r == '0) watch_r <= 1'b0;
        else ahead_r <= ahead_r - 1'b1;
      end
      wait_r <= o_rline_valid && !i_rline_ready;
    end
    wait_idx_r <= o_rline_idx;
    wait_err_r <= o_rline_err;
  end

  // Retry queue banks and the return queue, entry by entry
  localparam int RET_W = RD_IDX_W + 1 + LINE_W;

  logic [1:0][1:0]                 retry_valid;
  logic [1:0][1:0][RD_IDX_W-1:0]   retry_entry;
  logic [1:0]                      ret_valid;
  logic [1:0][RD_IDX_W-1:0]        ret_entry_idx;
  logic [1:0]                      ret_entry_err;
  logic [RET_W-1:0]                ret_word;
  logic [NUM_RD-1:0]               queued_retries;
  logic [1:0]                      count_0;
  logic [1:0]                      count_1;

  assign count_0 = u_dut.g_retry_queue[0].u_retry_fifo.count_r;
  assign count_1 = u_dut.g_retry_queue[1].u_retry_fifo.count_r;

  always_comb begin
    retry_entry[0][0] = u_dut.g_retry_queue[0].u_retry_fifo.mem_r[u_dut.g_retry_queue[0].u_retry_fifo.rd_ptr_r];
    retry_entry[0][1] = u_dut.g_retry_queue[0].u_retry_fifo.mem_r[!u_dut.g_retry_queue[0].u_retry_fifo.rd_ptr_r];
    retry_entry[1][0] = u_dut.g_retry_queue[1].u_retry_fifo.mem_r[u_dut.g_retry_queue[1].u_retry_fifo.rd_ptr_r];
    retry_entry[1][1] = u_dut.g_retry_queue[1].u_retry_fifo.mem_r[!u_dut.g_retry_queue[1].u_retry_fifo.rd_ptr_r];
    retry_valid[0] = {count_0 > 2'd1, count_0 > 2'd0};
    retry_valid[1] = {count_1 > 2'd1, count_1 > 2'd0};
    queued_retries = '0;
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < 2; k++) begin
        if (retry_valid[b][k]) queued_retries[retry_entry[b][k]] = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      ret_word         = u_dut.u_rob.u_ret_fifo.mem_r[u_dut.u_rob.u_ret_fifo.rd_ptr_r ^ 1'(k)];
      ret_valid[k]     = (32'(u_dut.u_rob.u_ret_fifo.count_r) > k);
      ret_entry_idx[k] = ret_word[RET_W-1-:RD_IDX_W];
      ret_entry_err[k] = ret_word[LINE_W];
    end
  end

  // Neighbour behaviour
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // A line waits for data only while it is neither retried nor arrived
      assume ((i_waiting_data & (retried_r | arrived_r)) == '0);

      // A line keeps waiting while its packet arrives
      if (open_r) assume (i_waiting_data[open_idx_r]);

      // A line open for a retry is one waiting for data, and a flit names a read tracker
      assume ((i_retry_open & ~i_waiting_data) == '0);
      if (i_rxdat_seen_valid) assume (32'(i_rxdat_seen_idx) < NUM_RD);

      // The home marks the final flit of each packet
      if (i_rxdat_valid) assume (i_rxdat.last == (i_rxdat.beat == BEAT_NUM_W'(LINE_W / DATA_W - 1)));

      // A resend is taken only when offered, and a return only into space
      if (i_resend_take) assume (o_resend_valid);
      if (i_ret_valid) assume (o_ret_space);
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_RD_RECV
      // Retries and data only for lines waiting for data, never both at once
      assert ((o_retry_vec & ~i_waiting_data) == '0);
      assert ((o_retry_vec & ~i_retry_open) == '0);
      assert ((o_rx_done_vec & ~i_waiting_data) == '0);
      assert ((o_retry_vec & o_rx_done_vec) == '0);

      // A line is written once after its data arrived, and only retried lines are offered for resend
      assert ((o_written_vec & (o_written_vec - 1'b1)) == '0);
      assert ((o_written_vec & ~arrived_r) == '0);
      if (o_resend_valid) assert (retried_r[o_resend_idx]);

      // Each lane reports its retry taken exactly when it marks its line
      assert ((o_retry_ok & ~i_retry_valid) == '0);
      for (int l = 0; l < RSP_LANES; l++) begin
        if (o_retry_ok[l]) assert (o_retry_vec[i_retry_idx[l]]);
      end
      assert ($countones(o_retry_ok) == $countones(o_retry_vec));

      // No retry is taken beside a flit that names its line
      for (int l = 0; l < RSP_LANES; l++) begin
        if (o_retry_ok[l] && i_rxdat_seen_valid) assert (i_rxdat_seen_idx != i_retry_idx[l]);
      end

      // Lines are offered in return order and held until taken
      if (watch_r && rline_fire && (ahead_r == '0)) begin
        assert (o_rline_idx == watch_idx_r);
        assert (o_rline_err == watch_err_r);
      end
      if (o_rline_valid) assert (flight_r != '0);

      // Invariants that make the checks inductive
      assert ((count_0 <= 2'd2) && (count_1 <= 2'd2));
      assert (u_dut.g_retry_queue[0].u_retry_fifo.wr_ptr_r == (u_dut.g_retry_queue[0].u_retry_fifo.rd_ptr_r ^ count_0[0]));
      assert (u_dut.g_retry_queue[1].u_retry_fifo.wr_ptr_r == (u_dut.g_retry_queue[1].u_retry_fifo.rd_ptr_r ^ count_1[0]));
      assert ((u_dut.retry_wsel_r ^ u_dut.retry_rsel_r) == (count_0[0] ^ count_1[0]));
      assert ((u_dut.retry_rsel_r ? count_1 : count_0) == (u_dut.retry_rsel_r ? count_0 : count_1)
              + 2'(u_dut.retry_wsel_r ^ u_dut.retry_rsel_r));
      assert (queued_retries == retried_r);
      assert (32'(count_0) + 32'(count_1) == $countones(retried_r));
      assert (arrived_r == (u_dut.u_rob.pend_valid_r ? (NUM_RD'(1) << u_dut.u_rob.pend_idx_r) : '0));
      assert (u_dut.u_rob.u_ret_fifo.count_r <= 2'd2);
      assert (u_dut.u_rob.u_ret_fifo.wr_ptr_r == (u_dut.u_rob.u_ret_fifo.rd_ptr_r ^ u_dut.u_rob.u_ret_fifo.count_r[0]));
      assert (32'(flight_r) == 32'(u_dut.u_rob.u_ret_fifo.count_r) + 32'(u_dut.u_rob.rd_valid_r)
              + 32'(u_dut.u_rob.cap_valid_r));
      if (watch_r) begin
        assert (ahead_r < flight_r);
        if (32'(ahead_r) < 32'(u_dut.u_rob.u_ret_fifo.count_r)) begin
          assert (ret_entry_idx[ahead_r[0]] == watch_idx_r);
          assert (ret_entry_err[ahead_r[0]] == watch_err_r);
        end else if ((32'(ahead_r) == 32'(u_dut.u_rob.u_ret_fifo.count_r)) && u_dut.u_rob.cap_valid_r) begin
          assert (u_dut.u_rob.cap_idx_r == watch_idx_r);
          assert (u_dut.u_rob.cap_err_r == watch_err_r);
        end else begin
          assert (u_dut.u_rob.rd_valid_r);
          assert (u_dut.u_rob.rd_idx_r == watch_idx_r);
          assert (u_dut.u_rob.rd_err_r == watch_err_r);
        end
      end
      assert (open_r == u_dut.pkt_open);
      if (open_r) assert (u_dut.pkt_idx == open_idx_r);
      if (wait_r) assert (o_rline_valid && (o_rline_idx == wait_idx_r) && (o_rline_err == wait_err_r));
      cover (watch_r && rline_fire && (ahead_r == '0) && watch_used_r && (flight_r == COUNT_W'(2)));
      cover (o_written_vec != '0 && o_resend_valid);
      cover (o_retry_ok == '1);
      cover (i_retry_valid[0] && i_retry_open[i_retry_idx[0]] && i_rxdat_seen_valid
             && (i_rxdat_seen_idx == i_retry_idx[0]) && !(open_r && (open_idx_r == i_retry_idx[0])));
`endif
    end
  end

endmodule

// Write buffer proof harness

module clb_proof_wr_wdat
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_WR = 4,
  localparam int STRB_W = DATA_W / 8,
  localparam int WR_IDX_W = $clog2(NUM_WR),
  localparam int QUEUE = 4
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_wvalid,
  input logic [DATA_W-1:0]   i_wdata,
  input logic [STRB_W-1:0]   i_wstrb,
  input logic                i_wlast,
  input logic                i_aw_push,
  input logic [11:0]         i_aw_addr,
  input logic [LEN_W-1:0]    i_aw_len,
  input logic [SIZE_W-1:0]   i_aw_size,
  input logic [BURST_W-1:0]  i_aw_burst,
  input logic                i_alloc_wr,
  input logic [WR_IDX_W-1:0] i_alloc_wr_idx,
  input logic                i_dsend_valid,
  input logic [WR_IDX_W-1:0] i_dsend_idx,
  input logic [DBID_W-1:0]   i_dsend_dbid,
  input logic                i_wline_ready
);

  logic                   o_wready;
  logic                   o_aw_space;
  logic                   o_wdata_valid;
  logic [WR_IDX_W-1:0]    o_wdata_idx;
  logic                   o_wdata_full;
  logic                   o_dsend_ready;
  logic                   o_wline_valid;
  logic [WR_IDX_W-1:0]    o_wline_idx;
  logic [DBID_W-1:0]      o_wline_dbid;
  logic [LINE_W-1:0]      o_wline_data;
  logic [LINE_STRB_W-1:0] o_wline_strb;

  clb_axi_wdat #(
    .DATA_W(DATA_W),
    .NUM_WR(NUM_WR)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_wvalid      (i_wvalid),
    .o_wready      (o_wready),
    .i_wdata       (i_wdata),
    .i_wstrb       (i_wstrb),
    .i_wlast       (i_wlast),
    .i_aw_push     (i_aw_push),
    .o_aw_space    (o_aw_space),
    .i_aw_addr     (i_aw_addr),
    .i_aw_len      (i_aw_len),
    .i_aw_size     (i_aw_size),
    .i_aw_burst    (i_aw_burst),
    .i_alloc_wr    (i_alloc_wr),
    .i_alloc_wr_idx(i_alloc_wr_idx),
    .o_wdata_valid (o_wdata_valid),
    .o_wdata_idx   (o_wdata_idx),
    .o_wdata_full  (o_wdata_full),
    .i_dsend_valid (i_dsend_valid),
    .o_dsend_ready (o_dsend_ready),
    .i_dsend_idx   (i_dsend_idx),
    .i_dsend_dbid  (i_dsend_dbid),
    .o_wline_valid (o_wline_valid),
    .i_wline_ready (i_wline_ready),
    .o_wline_idx   (o_wline_idx),
    .o_wline_dbid  (o_wline_dbid),
    .o_wline_data  (o_wline_data),
    .o_wline_strb  (o_wline_strb)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Neighbour behaviour: the write tracker holds a data send until it is taken, and the
  // splitter pushes an AW only when there is space. W and allocations are otherwise free.
  logic                dsend_wait_r;
  logic [WR_IDX_W-1:0] dsend_idx_r;
  logic [DBID_W-1:0]   dsend_dbid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dsend_wait_r <= 1'b0;
    end else begin
      dsend_wait_r <= i_dsend_valid && !o_dsend_ready;
    end
    dsend_idx_r  <= i_dsend_idx;
    dsend_dbid_r <= i_dsend_dbid;
  end

  always_comb begin
    if (!i_rst_n) assume (!i_dsend_valid && !i_alloc_wr && !i_aw_push && !i_wvalid);
    if (dsend_wait_r) assume (i_dsend_valid && (i_dsend_idx == dsend_idx_r) && (i_dsend_dbid == dsend_dbid_r));
    if (i_aw_push) assume (o_aw_space);
  end

  // Shadow queue of data send commands: taken, of which the first read_r have been read
  logic [QUEUE-1:0][WR_IDX_W-1:0] q_idx_r;
  logic [QUEUE-1:0][DBID_W-1:0]   q_dbid_r;
  logic [2:0]                     count_r;
  logic [2:0]                     read_r;
  logic                           dsend_fire;
  logic                           wline_take;
  logic                           ram_read;
  logic [2:0]                     count_after_pop;

  // Slot at place k of the allocation queue
  function automatic logic [WR_IDX_W-1:0] slot_at(input int k);
    return u_dut.u_slot_q.mem_r[(32'(u_dut.u_slot_q.rd_ptr_r) + k) % NUM_WR];
  endfunction

  logic                wline_wait_r;
  logic [WR_IDX_W-1:0] wline_idx_last_r;
  logic [DBID_W-1:0]   wline_dbid_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wline_wait_r <= 1'b0;
    end else begin
      wline_wait_r <= o_wline_valid && !i_wline_ready;
    end
    wline_idx_last_r  <= o_wline_idx;
    wline_dbid_last_r <= o_wline_dbid;
  end

  assign dsend_fire = i_dsend_valid && o_dsend_ready;
  assign wline_take = o_wline_valid && i_wline_ready;
  assign ram_read   = u_dut.u_buf.i_en && !u_dut.u_buf.i_we;
  assign count_after_pop = count_r - 3'(wline_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      read_r  <= '0;
    end else begin
      count_r <= count_r + 3'(dsend_fire) - 3'(wline_take);
      read_r  <= read_r + 3'(ram_read) - 3'(wline_take);
      if (wline_take) begin
        for (int k = 0; k < QUEUE - 1; k++) begin
          q_idx_r[k]  <= q_idx_r[k+1];
          q_dbid_r[k] <= q_dbid_r[k+1];
        end
      end
      if (dsend_fire) begin
        q_idx_r[count_after_pop]  <= i_dsend_idx;
        q_dbid_r[count_after_pop] <= i_dsend_dbid;
      end
    end
  end

  // Slots allocated whose line has not been reported complete
  logic [NUM_WR-1:0] unreported_r;
  logic [NUM_WR-1:0] alloc_vec;
  logic [NUM_WR-1:0] report_vec;
  logic              head_reported;

  always_comb begin
    alloc_vec  = '0;
    report_vec = '0;
    alloc_vec[i_alloc_wr_idx] = i_alloc_wr;
    report_vec[o_wdata_idx]   = o_wdata_valid;
  end

  assign head_reported = u_dut.pend_valid_r && u_dut.pend_reported_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unreported_r <= '0;
    end else begin
      unreported_r <= (unreported_r & ~report_vec) | alloc_vec;
    end
  end

  // A tracker is allocated again only once its line was reported, and a slot is pushed only
  // while the queue has room, because no more slots exist than trackers
  always_comb begin
    if (i_alloc_wr) assume (!unreported_r[i_alloc_wr_idx] && !(o_wdata_valid && (o_wdata_idx == i_alloc_wr_idx)));
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_WR_WDONE
      // Each allocated line is reported complete exactly once
      if (o_wdata_valid) assert (unreported_r[o_wdata_idx]);
      for (int k = 0; k < NUM_WR; k++) begin
        if ((k < 32'(u_dut.u_slot_q.count_r)) && ((k != 0) || !head_reported)) begin
          assert (unreported_r[slot_at(k)]);
          if (o_wdata_valid) assert (o_wdata_idx != slot_at(k));
          for (int j = 0; j < NUM_WR; j++) begin
            if ((j > k) && (j < 32'(u_dut.u_slot_q.count_r))) assert (slot_at(j) != slot_at(k));
          end
        end
      end
      assert (32'($countones(unreported_r)) == 32'(u_dut.u_slot_q.count_r) - 32'(head_reported && (u_dut.u_slot_q.count_r != '0))
                                                + 32'(o_wdata_valid));
      assert (32'(u_dut.u_slot_q.count_r) <= NUM_WR);
      if (head_reported) assert (u_dut.u_slot_q.count_r != '0);
      assert (32'(u_dut.u_slot_q.rd_ptr_r) < NUM_WR);
      assert (32'(u_dut.u_slot_q.wr_ptr_r) == ((32'(u_dut.u_slot_q.rd_ptr_r) + 32'(u_dut.u_slot_q.count_r)) % NUM_WR));
      if (head_reported && (u_dut.u_slot_q.count_r != '0)) assert (!(o_wdata_valid && (o_wdata_idx != slot_at(0))));
`endif
`ifdef CLB_PROOF_WR_WDAT
      // The buffer is read only at the slot of a data send not yet read, in order, and each
      // line goes to the link once, with the tracker and DBID of its data send
      if (ram_read) begin
        assert (read_r < count_r);
        assert (u_dut.u_buf.i_addr == q_idx_r[read_r]);
      end
      if (wline_wait_r) begin
        assert (o_wline_valid && (o_wline_idx == wline_idx_last_r) && (o_wline_dbid == wline_dbid_last_r));
      end
      if (o_wline_valid) begin
        assert (read_r != '0);
        assert (o_wline_idx == q_idx_r[0]);
        assert (o_wline_dbid == q_dbid_r[0]);
      end

      // The command register, the read in flight and the output queue hold the shadow queue
      assert (32'(count_r) <= 3);
      assert (32'(u_dut.out_count) <= 2);
      assert (32'(read_r) == 32'(u_dut.out_count) + 32'(u_dut.read_pending_r));
      assert (32'(count_r) == 32'(read_r) + 32'(u_dut.cmd_valid_r));
      if (u_dut.cmd_valid_r) begin
        assert (u_dut.cmd_idx_r == q_idx_r[read_r]);
        assert (u_dut.cmd_dbid_r == q_dbid_r[read_r]);
      end
      if (u_dut.read_pending_r) begin
        assert (u_dut.read_idx_r == q_idx_r[u_dut.out_count]);
        assert (u_dut.read_dbid_r == q_dbid_r[u_dut.out_count]);
      end
      assert (32'(u_dut.u_out_q.rd_ptr_r) < 2);
      assert (32'(u_dut.u_out_q.wr_ptr_r) == ((32'(u_dut.u_out_q.rd_ptr_r) + 32'(u_dut.out_count)) % 2));
      for (int k = 0; k < 2; k++) begin
        if (k < 32'(u_dut.out_count)) begin
          assert (u_dut.u_out_q.mem_r[(32'(u_dut.u_out_q.rd_ptr_r) + k) % 2][DBID_W+LINE_STRB_W+LINE_W-1:LINE_STRB_W+LINE_W]
                  == q_dbid_r[k]);
          assert (u_dut.u_out_q.mem_r[(32'(u_dut.u_out_q.rd_ptr_r) + k) % 2]
                  [WR_IDX_W+DBID_W+LINE_STRB_W+LINE_W-1:DBID_W+LINE_STRB_W+LINE_W] == q_idx_r[k]);
        end
      end
`endif
    end
  end

  // Witnesses
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (wline_take && (count_r == 3'd3));
      cover (ram_read && (read_r == 3'd1) && !i_wline_ready);
      cover (o_wdata_valid && (u_dut.u_slot_q.count_r >= 3'd2) && (unreported_r != report_vec));
    end
  end

endmodule

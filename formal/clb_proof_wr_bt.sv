// B table proof harness

module clb_proof_wr_bt
  import clb_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  parameter int NUM_IDS = 2,
  parameter int BREADY_BOUND = 4,
  parameter int B_BOUND = 18,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int BT_SEL_W = $clog2(NUM_WR),
  localparam int WAIT_W = 6
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_bt_alloc,
  input logic [ID_W-1:0]     i_bt_alloc_id,
  input logic                i_wdone_valid,
  input logic [BT_IDX_W-1:0] i_wdone_bt_idx,
  input logic                i_wdone_err,
  input logic                i_wdone_last,
  input logic                i_bready
);

  // Entry states seen at the ports
  localparam logic [1:0] E_FREE = 2'd0;
  localparam logic [1:0] E_OPEN = 2'd1;
  localparam logic [1:0] E_READY = 2'd2;

  logic                o_bt_free_valid;
  logic [BT_IDX_W-1:0] o_bt_free_idx;
  logic                o_bvalid;
  logic [ID_W-1:0]     o_bid;
  logic [RESP_W-1:0]   o_bresp;
  logic                o_rvalid;
  logic [ID_W-1:0]     o_rid;
  logic [DATA_W-1:0]   o_rdata;
  logic [RESP_W-1:0]   o_rresp;
  logic                o_rlast;
  logic                o_rline_ready;
  logic                o_rfree_valid;
  logic [RD_IDX_W-1:0] o_rfree_idx;

  clb_axi_resp #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_alloc_rd     (1'b0),
    .i_alloc_rd_idx ('0),
    .i_alloc_desc   ('0),
    .o_bt_free_valid(o_bt_free_valid),
    .o_bt_free_idx  (o_bt_free_idx),
    .i_bt_alloc     (i_bt_alloc),
    .i_bt_alloc_id  (i_bt_alloc_id),
    .i_wdone_valid  (i_wdone_valid),
    .i_wdone_bt_idx (i_wdone_bt_idx),
    .i_wdone_err    (i_wdone_err),
    .i_wdone_last   (i_wdone_last),
    .o_bvalid       (o_bvalid),
    .i_bready       (i_bready),
    .o_bid          (o_bid),
    .o_bresp        (o_bresp),
    .i_rline_valid  (1'b0),
    .o_rline_ready  (o_rline_ready),
    .i_rline_idx    ('0),
    .i_rline_data   ('0),
    .i_rline_err    (1'b0),
    .o_rvalid       (o_rvalid),
    .i_rready       (1'b1),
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

  // Shadow of each entry: its state, ID, error and the entries that became ready before it
  logic [NUM_WR-1:0][1:0]        state_r;
  logic [NUM_WR-1:0][ID_W-1:0]   id_r;
  logic [NUM_WR-1:0]             err_r;
  logic [NUM_WR-1:0][NUM_WR-1:0] before_r;
  logic [NUM_WR-1:0][WAIT_W-1:0] wait_r;
  logic [NUM_WR-1:0]             ready_vec;
  logic [NUM_WR-1:0]             head_vec;
  logic [BT_SEL_W-1:0]           alloc_idx;
  logic [BT_SEL_W-1:0]           done_idx;
  logic                          b_fire;
  logic [BT_SEL_W-1:0]           stall_r;

  // Entry at place k of the ready queue
  function automatic logic [BT_SEL_W-1:0] queued(input int k);
    return u_dut.u_ready_q.mem_r[(32'(u_dut.u_ready_q.rd_ptr_r) + k) % NUM_WR];
  endfunction

  assign alloc_idx = o_bt_free_idx[BT_SEL_W-1:0];
  assign done_idx  = i_wdone_bt_idx[BT_SEL_W-1:0];
  assign b_fire    = o_bvalid && i_bready;

  always_comb begin
    for (int e = 0; e < NUM_WR; e++) begin
      ready_vec[e] = (state_r[e] == E_READY);
    end
    for (int e = 0; e < NUM_WR; e++) begin
      head_vec[e] = ready_vec[e] && ((before_r[e] & ready_vec) == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= '0;
      before_r <= '0;
      wait_r   <= '0;
      stall_r  <= '0;
    end else begin
      stall_r <= (o_bvalid && !i_bready) ? stall_r + 1'b1 : '0;
      for (int e = 0; e < NUM_WR; e++) begin
        wait_r[e] <= (ready_vec[e] && !(b_fire && head_vec[e])) ? wait_r[e] + 1'b1 : '0;
        if (b_fire && head_vec[e]) state_r[e] <= E_FREE;
        for (int f = 0; f < NUM_WR; f++) begin
          if (b_fire && head_vec[f]) before_r[e][f] <= 1'b0;
        end
        if (i_bt_alloc && (alloc_idx == BT_SEL_W'(e))) begin
          state_r[e] <= E_OPEN;
          id_r[e]    <= i_bt_alloc_id;
          err_r[e]   <= 1'b0;
        end
        if (i_wdone_valid && (done_idx == BT_SEL_W'(e))) begin
          if (i_wdone_err) err_r[e] <= 1'b1;
          if (i_wdone_last) begin
            state_r[e]  <= E_READY;
            before_r[e] <= ready_vec & ~(head_vec & {NUM_WR{b_fire}});
          end
        end
      end
    end
  end

  // Neighbour behaviour: an AW takes the offered entry, and lines are done only for an open entry
  always_comb begin
    if (!i_rst_n) assume (!i_bt_alloc && !i_wdone_valid);
    if (i_bt_alloc) begin
      assume (o_bt_free_valid);
      assume (32'(i_bt_alloc_id) < NUM_IDS);
    end
    if (i_wdone_valid) begin
      assume (32'(i_wdone_bt_idx) < NUM_WR);
      assume (state_r[done_idx] == E_OPEN);
      assume (!(i_bt_alloc && (alloc_idx == done_idx)));
    end
`ifdef CLB_PROOF_WR_BTIME
    // The AXI master takes a B response within BREADY_BOUND cycles
    if (32'(stall_r) >= BREADY_BOUND - 1) assume (i_bready);
`endif
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_WR_BRESP
      // One B response per burst, only after its last line, with the burst's error, in done order
      if (o_bt_free_valid) assert (state_r[alloc_idx] == E_FREE);
      if (o_bvalid) begin
        assert (head_vec != '0);
        for (int e = 0; e < NUM_WR; e++) begin
          if (head_vec[e]) begin
            assert (o_bid == id_r[e]);
            assert (o_bresp == (err_r[e] ? RESP_SLVERR : RESP_OKAY));
          end
        end
      end
`endif
`ifdef CLB_PROOF_WR_BTIME
      // Every burst whose last line is done gets its B response within B_BOUND cycles
      for (int e = 0; e < NUM_WR; e++) begin
        assert (32'(wait_r[e]) < B_BOUND);
        if (ready_vec[e]) begin
          assert (32'(wait_r[e]) <= (NUM_WR - 1 - 32'($countones(before_r[e]))) * BREADY_BOUND + 32'(stall_r) + 2);
        end
      end
      assert (32'(stall_r) < BREADY_BOUND);
      if (!u_dut.bvalid_r) assert (stall_r == '0);
`endif
`ifdef CLB_PROOF_WR_INV
      // The entry bits and the ready queue agree with the shadow
      for (int e = 0; e < NUM_WR; e++) begin
        assert (u_dut.busy_r[e] == (state_r[e] != E_FREE));
        if (state_r[e] != E_FREE) begin
          assert (u_dut.id_r[e] == id_r[e]);
          assert (u_dut.err_r[e] == err_r[e]);
        end
        if (!ready_vec[e]) assert (wait_r[e] == '0);
        if (!ready_vec[e]) assert (before_r[e] == '0);
        assert ((before_r[e] & ~ready_vec) == '0);
        for (int f = 0; f < NUM_WR; f++) begin
          for (int g = 0; g < NUM_WR; g++) begin
            if (before_r[e][f] && before_r[f][g]) assert (before_r[e][g]);
          end
        end
        assert (!before_r[e][e]);
        for (int f = 0; f < NUM_WR; f++) begin
          if (ready_vec[e] && ready_vec[f] && (e != f)) assert (before_r[e][f] != before_r[f][e]);
        end
      end
      // The ready queue holds the ready entries in done order, behind the one in the B register
      assert (32'(u_dut.u_ready_q.count_r) + 32'(u_dut.bvalid_r) == 32'($countones(ready_vec)));
      if (u_dut.bvalid_r) begin
        assert (head_vec == (NUM_WR'(1) << u_dut.bidx_r));
        assert (u_dut.bid_r == id_r[u_dut.bidx_r]);
        assert (u_dut.berr_r == err_r[u_dut.bidx_r]);
      end
      for (int k = 0; k < NUM_WR; k++) begin
        if (k < 32'(u_dut.u_ready_q.count_r)) begin
          assert (ready_vec[queued(k)]);
          assert (32'($countones(before_r[queued(k)])) == k + 32'(u_dut.bvalid_r));
        end
      end
      assert (32'(u_dut.u_ready_q.rd_ptr_r) < NUM_WR);
      assert (32'(u_dut.u_ready_q.wr_ptr_r) == ((32'(u_dut.u_ready_q.rd_ptr_r) + 32'(u_dut.u_ready_q.count_r)) % NUM_WR));
`endif
    end
  end

  // Witnesses
  logic [NUM_WR-1:0] long_wait;

  always_comb begin
    for (int e = 0; e < NUM_WR; e++) begin
      long_wait[e] = (32'(wait_r[e]) >= 2 * BREADY_BOUND);
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (b_fire && (o_bresp == RESP_SLVERR) && ((ready_vec & ~head_vec) != '0));
      cover (b_fire && (wait_r != '0) && (o_bid != '0));
`ifdef CLB_PROOF_WR_BTIME
      cover (b_fire && ((head_vec & long_wait) != '0));
`endif
    end
  end

endmodule

// Read order list proof harness

module clb_proof_rd_order
  import clb_pkg::*;
#(
  parameter int NUM_RD = 4,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int SEQ_W = RD_IDX_W + 1
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_alloc_valid,
  input logic [RD_IDX_W-1:0] i_alloc_idx,
  input logic [ID_W-1:0]     i_alloc_id,
  input logic [NUM_RD-1:0]   i_busy,
  input logic [NUM_RD-1:0]   i_free_vec,
  input logic [NUM_RD-1:0]   i_complete,
  input logic [NUM_RD-1:0]   i_pass,
  input logic [NUM_RD-1:0]   i_err,
  input logic                i_ret_space,
  input logic [ID_W-1:0]     i_watch_id
);

  logic                o_ret_valid;
  logic [RD_IDX_W-1:0] o_ret_idx;
  logic [NUM_RD-1:0]   o_ret_vec;
  logic                o_ret_fail;
  logic                o_ret_err;

  clb_rd_order #(
    .NUM_RD(NUM_RD)
  ) u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alloc_valid(i_alloc_valid),
    .i_alloc_idx  (i_alloc_idx),
    .i_alloc_id   (i_alloc_id),
    .i_busy       (i_busy),
    .i_free_vec   (i_free_vec),
    .i_complete   (i_complete),
    .i_pass       (i_pass),
    .i_err        (i_err),
    .i_ret_space  (i_ret_space),
    .o_ret_valid  (o_ret_valid),
    .o_ret_idx    (o_ret_idx),
    .o_ret_vec    (o_ret_vec),
    .o_ret_fail   (o_ret_fail),
    .o_ret_err    (o_ret_err)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Lines as the tracker sees them
  logic [NUM_RD-1:0] live_r;
  logic [NUM_RD-1:0] out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      out_r  <= '0;
    end else begin
      live_r <= (live_r | ((NUM_RD)'(i_alloc_valid) << i_alloc_idx)) & ~i_free_vec;
      out_r  <= (out_r | o_ret_vec) & ~i_free_vec;
    end
  end

  // Watched ID, held for the whole run, and the allocation order of its lines
  logic [ID_W-1:0] watch_id_r;

  always_ff @(posedge i_clk) watch_id_r <= i_watch_id;

  always_comb begin
    if (started_r) assume (i_watch_id == watch_id_r);
  end

  logic [NUM_RD-1:0]            watched_r;
  logic [NUM_RD-1:0][SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0]             alloc_cnt_r;
  logic [SEQ_W-1:0]             ret_cnt_r;
  logic                         alloc_watched;
  logic                         ret_watched;

  assign alloc_watched = i_alloc_valid && (i_alloc_id == i_watch_id);
  assign ret_watched   = o_ret_valid && watched_r[o_ret_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watched_r   <= '0;
      alloc_cnt_r <= '0;
      ret_cnt_r   <= '0;
    end else begin
      watched_r <= watched_r & ~i_free_vec;
      if (i_alloc_valid) watched_r[i_alloc_idx] <= alloc_watched;
      if (alloc_watched) alloc_cnt_r <= alloc_cnt_r + 1'b1;
      if (ret_watched) ret_cnt_r <= ret_cnt_r + 1'b1;
    end
    if (alloc_watched) seq_r[i_alloc_idx] <= alloc_cnt_r;
  end

  // Witness: a younger line of the ID completes before an elder
  logic overtaken_r;
  logic elder_waits;

  always_comb begin
    elder_waits = 1'b0;
    for (int t = 0; t < NUM_RD; t++) begin
      for (int u = 0; u < NUM_RD; u++) begin
        if (watched_r[t] && watched_r[u] && !out_r[t] && i_complete[t] && !i_complete[u] && !out_r[u]
            && ((seq_r[u] - ret_cnt_r) < (seq_r[t] - ret_cnt_r)))
          elder_waits = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) overtaken_r <= 1'b0;
    else if (elder_waits) overtaken_r <= 1'b1;
  end

  // List state of the watched ID
  logic [NUM_RD-1:0] queued;
  logic [SEQ_W-1:0]  queued_count;
  logic [SEQ_W-1:0]  list_len;

  assign queued   = watched_r & ~out_r;
  assign list_len = alloc_cnt_r - ret_cnt_r;

  always_comb begin
    queued_count = '0;
    for (int t = 0; t < NUM_RD; t++) queued_count = queued_count + SEQ_W'(queued[t]);
  end

  // Tracker behaviour, proved in rd_tag on clb_rd_trk
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Busy follows allocation and free, and allocation takes an idle tracker
      assume (i_busy == live_r);
      if (i_alloc_valid) assume (!live_r[i_alloc_idx]);

      // One tracker freed at a time, only after it was picked for return
      assume ((i_free_vec & (i_free_vec - 1'b1)) == '0);
      assume ((i_free_vec & ~out_r) == '0);
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // A complete line is picked once, only with space, and each ID's lines in allocation order
      if (o_ret_valid) begin
        assert (i_ret_space);
        assert (live_r[o_ret_idx] && !out_r[o_ret_idx]);
        assert (i_complete[o_ret_idx]);
        assert (o_ret_vec == ((NUM_RD)'(1) << o_ret_idx));
        assert (o_ret_fail == !i_pass[o_ret_idx]);
        assert (o_ret_err == i_err[o_ret_idx]);
      end else begin
        assert (o_ret_vec == '0);
      end
      if (ret_watched) assert (seq_r[o_ret_idx] == ret_cnt_r);

      // Invariants that make the order check inductive
      assert (out_r == u_dut.picked_r);
      assert ((watched_r & ~live_r) == '0);
      assert ((out_r & ~live_r) == '0);
      assert (queued_count == list_len);
      assert (32'(list_len) <= NUM_RD);
      for (int t = 0; t < NUM_RD; t++) begin
        if (live_r[t]) assert (watched_r[t] == (u_dut.id_r[t] == i_watch_id));
        if (queued[t]) begin
          assert ((seq_r[t] - ret_cnt_r) < list_len);
          assert (u_dut.head_r[t] == (seq_r[t] == ret_cnt_r));
          assert (u_dut.tail_r[t] == (seq_r[t] == alloc_cnt_r - 1'b1));
          if (!u_dut.tail_r[t]) begin
            assert (queued[u_dut.next_r[t]]);
            assert (seq_r[u_dut.next_r[t]] == seq_r[t] + 1'b1);
          end
        end
        if (live_r[t] && !out_r[t] && !u_dut.tail_r[t]) begin
          assert (live_r[u_dut.next_r[t]] && !out_r[u_dut.next_r[t]] && !u_dut.head_r[u_dut.next_r[t]]);
          assert (u_dut.id_r[u_dut.next_r[t]] == u_dut.id_r[t]);
        end
        for (int u = 0; u < NUM_RD; u++) begin
          if ((t != u) && live_r[t] && !out_r[t] && !u_dut.tail_r[t] && live_r[u] && !out_r[u] && !u_dut.tail_r[u])
            assert (u_dut.next_r[t] != u_dut.next_r[u]);
          if ((t != u) && queued[t] && queued[u]) assert (seq_r[t] != seq_r[u]);
          if ((t != u) && u_dut.tail_r[t] && u_dut.tail_r[u]) assert (u_dut.id_r[t] != u_dut.id_r[u]);
        end
      end
      cover (ret_watched && overtaken_r && (ret_cnt_r == SEQ_W'(1)));
    end
  end

endmodule

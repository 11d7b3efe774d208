// Splitter proof harness

module clb_proof_wr_split
  import clb_pkg::*;
#(
  localparam int REMAIN_W = LEN_W + 1
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic                i_burst_valid,
  input logic [ADDR_W-1:0]   i_burst_addr,
  input logic [LEN_W-1:0]    i_burst_len,
  input logic [SIZE_W-1:0]   i_burst_size,
  input logic [BURST_W-1:0]  i_burst_type,
  input logic [ID_W-1:0]     i_burst_id,
  input logic [USER_W-1:0]   i_burst_user,
  input logic [PROT_W-1:0]   i_burst_prot,
  input logic [AW_SEQ_W-1:0] i_burst_aw_seq,
  input logic [BT_IDX_W-1:0] i_burst_bt_idx,
  input logic                i_line_take
);

  logic       o_burst_ready;
  logic       o_line_valid;
  line_desc_t o_line;

  clb_split u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_burst_valid (i_burst_valid),
    .o_burst_ready (o_burst_ready),
    .i_burst_addr  (i_burst_addr),
    .i_burst_len   (i_burst_len),
    .i_burst_size  (i_burst_size),
    .i_burst_type  (i_burst_type),
    .i_burst_id    (i_burst_id),
    .i_burst_user  (i_burst_user),
    .i_burst_prot  (i_burst_prot),
    .i_burst_aw_seq(i_burst_aw_seq),
    .i_burst_bt_idx(i_burst_bt_idx),
    .o_line_valid  (o_line_valid),
    .o_line        (o_line),
    .i_line_take   (i_line_take)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Neighbour behaviour: the AW queue offers legal bursts and holds its head until popped, and
  // the allocation bus takes only an offered line
  logic                                            head_wait_r;
  logic [ADDR_W+LEN_W+SIZE_W+BURST_W+ID_W+BT_IDX_W-1:0] head_r;
  logic [LINE_OFS_W-1:0]                           head_size_mask;

  assign head_size_mask = LINE_OFS_W'((7'd1 << i_burst_size) - 7'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r <= 1'b0;
    end else begin
      head_wait_r <= i_burst_valid && !o_burst_ready;
    end
    head_r <= {i_burst_addr, i_burst_len, i_burst_size, i_burst_type, i_burst_id, i_burst_bt_idx};
  end

  always_comb begin
    if (!i_rst_n) assume (!i_burst_valid);
    if (head_wait_r) begin
      assume (i_burst_valid);
      assume ({i_burst_addr, i_burst_len, i_burst_size, i_burst_type, i_burst_id, i_burst_bt_idx} == head_r);
    end
    if (i_burst_valid) begin
      assume (i_burst_type != 2'd3);
      assume (32'(i_burst_size) <= LINE_OFS_W);
      if (i_burst_type == BURST_WRAP) begin
        assume ((i_burst_len == 8'd1) || (i_burst_len == 8'd3) || (i_burst_len == 8'd7) || (i_burst_len == 8'd15));
        assume ((i_burst_addr[LINE_OFS_W-1:0] & head_size_mask) == '0);
      end
    end
    if (i_line_take) assume (o_line_valid);
  end

  // Shadow queue of the bursts popped whose lines are not all taken
  logic [1:0]                   count_r;
  logic [1:0][BT_IDX_W-1:0]     bt_r;
  logic [1:0][REMAIN_W-1:0]     remain_r;
  logic                         pop;
  logic                         take_last;
  logic [REMAIN_W-1:0]          take_beats;
  logic [1:0]                   count_mid;

  assign pop        = i_burst_valid && o_burst_ready;
  assign take_beats = REMAIN_W'(o_line.beats);
  assign take_last  = i_line_take && o_line.last;
  assign count_mid  = count_r - 2'(take_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_mid + 2'(pop);
      if (take_last) begin
        bt_r[0]     <= bt_r[1];
        remain_r[0] <= remain_r[1];
      end else if (i_line_take) begin
        remain_r[0] <= remain_r[0] - take_beats;
      end
      if (pop) begin
        bt_r[count_mid[0]]     <= i_burst_bt_idx;
        remain_r[count_mid[0]] <= REMAIN_W'(i_burst_len) + REMAIN_W'(1);
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_WR_SPLIT
      // Each line names its burst's B table entry, the lines of a burst cover its beats, and
      // only the final line of each burst is marked last
      if (i_line_take) begin
        assert (count_r != '0);
        assert (o_line.bt_idx == bt_r[0]);
        assert ((take_beats != '0) && (take_beats <= remain_r[0]));
        assert (o_line.last == (take_beats == remain_r[0]));
      end
      if (pop) assert (count_mid < 2'd2);
      assert (count_r <= 2'd2);

      // The line register and the burst remainder hold the head of the shadow queue
      if (o_line_valid) begin
        assert (count_r != '0);
        assert (o_line.bt_idx == bt_r[0]);
        assert ((o_line.beats != '0) && (REMAIN_W'(o_line.beats) <= remain_r[0]));
        assert (o_line.last == (REMAIN_W'(o_line.beats) == remain_r[0]));
        assert (u_dut.busy_r == !o_line.last);
        assert (count_r == 2'(1 + (o_line.last ? 0 : 0)));
      end else begin
        assert (count_r == '0);
        assert (!u_dut.busy_r);
      end
      if (u_dut.busy_r) begin
        assert (u_dut.remain_r == remain_r[0] - REMAIN_W'(o_line.beats));
        assert (u_dut.burst_r.bt_idx == bt_r[0]);
        assert (32'(u_dut.burst_r.size) <= LINE_OFS_W);
        assert (u_dut.burst_r.burst != 2'd3);
        if (u_dut.burst_r.burst != BURST_FIXED) assert (u_dut.cur_offset_r == '0);
        if (u_dut.burst_r.burst == BURST_WRAP) assert ((u_dut.wrap_mask_r != '0) && (u_dut.remain_r < REMAIN_W'(16)));
        assert (u_dut.remain_r <= REMAIN_W'(256));
      end
`endif
    end
  end

  // Witnesses
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (i_line_take && o_line.last && (o_line.burst == BURST_WRAP) && (REMAIN_W'(o_line.beats) < 2));
      cover (pop && i_line_take && o_line.last && (count_r == 2'd1));
    end
  end

endmodule

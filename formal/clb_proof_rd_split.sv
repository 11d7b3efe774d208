// Burst splitter proof harness

module clb_proof_rd_split
  import clb_pkg::*;
#(
  parameter int DATA_W = 128,
  localparam int FULL_SIZE = $clog2(DATA_W / 8),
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

  // Burst whose lines are being taken: its fields and the beats not yet taken
  logic                burst_fire;
  logic                line_fire;
  logic                open_r;
  logic [ID_W-1:0]     open_id_r;
  logic [USER_W-1:0]   open_user_r;
  logic [PROT_W-1:0]   open_prot_r;
  logic [REMAIN_W-1:0] open_left_r;
  logic                held_r;
  logic [ADDR_W-1:0]   held_addr_r;
  logic [LEN_W-1:0]    held_len_r;
  logic [SIZE_W-1:0]   held_size_r;
  logic [BURST_W-1:0]  held_type_r;
  logic [ID_W-1:0]     held_id_r;
  logic [USER_W-1:0]   held_user_r;
  logic [PROT_W-1:0]   held_prot_r;
  logic [AW_SEQ_W-1:0] held_seq_r;

  assign burst_fire = i_burst_valid && o_burst_ready;
  assign line_fire  = o_line_valid && i_line_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      held_r <= 1'b0;
    end else begin
      if (line_fire && o_line.last) open_r <= 1'b0;
      if (line_fire) open_left_r <= open_left_r - REMAIN_W'(o_line.beats);
      if (burst_fire) begin
        open_r      <= 1'b1;
        open_id_r   <= i_burst_id;
        open_user_r <= i_burst_user;
        open_prot_r <= i_burst_prot;
        open_left_r <= REMAIN_W'(i_burst_len) + 1'b1;
      end
      held_r <= i_burst_valid && !o_burst_ready;
    end
    held_addr_r <= i_burst_addr;
    held_len_r  <= i_burst_len;
    held_size_r <= i_burst_size;
    held_type_r <= i_burst_type;
    held_id_r   <= i_burst_id;
    held_user_r <= i_burst_user;
    held_prot_r <= i_burst_prot;
    held_seq_r  <= i_burst_aw_seq;
  end

  // Legal bursts from the address queue, held until taken
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_burst_valid) begin
        assume (i_burst_size <= SIZE_W'(FULL_SIZE));
        assume (i_burst_type != 2'd3);
        if (i_burst_type == BURST_WRAP) begin
          assume ((i_burst_len == 8'd1) || (i_burst_len == 8'd3) || (i_burst_len == 8'd7) || (i_burst_len == 8'd15));
          assume ((i_burst_addr & ((ADDR_W'(1) << i_burst_size) - 1'b1)) == '0);
        end
      end
      if (held_r) begin
        assume (i_burst_valid && (i_burst_addr == held_addr_r) && (i_burst_len == held_len_r)
                && (i_burst_size == held_size_r) && (i_burst_type == held_type_r) && (i_burst_id == held_id_r)
                && (i_burst_user == held_user_r) && (i_burst_prot == held_prot_r) && (i_burst_aw_seq == held_seq_r));
      end
      if (i_line_take) assume (o_line_valid);
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_RD_SPLIT
      // Lines follow their burst, carry its fields and beats, and only its final line is marked last
      if (line_fire) begin
        assert (open_r);
        assert (o_line.id == open_id_r);
        assert ({o_line.master, o_line.tag} == open_user_r);
        assert (o_line.prot == open_prot_r);
        assert ((o_line.beats != '0) && (REMAIN_W'(o_line.beats) <= open_left_r));
        assert (o_line.last == (REMAIN_W'(o_line.beats) == open_left_r));
      end
      if (burst_fire) assert (!open_r || (line_fire && o_line.last));

      // Invariants that make the checks inductive
      assert (open_r == o_line_valid);
      if (o_line_valid) begin
        assert (o_line.id == open_id_r);
        assert ({o_line.master, o_line.tag} == open_user_r);
        assert (o_line.prot == open_prot_r);
        assert ((o_line.beats != '0) && (REMAIN_W'(o_line.beats) <= open_left_r));
        assert (o_line.last == (REMAIN_W'(o_line.beats) == open_left_r));
        assert (o_line.last == !u_dut.busy_r);
      end
      if (u_dut.busy_r) begin
        assert (u_dut.remain_r == open_left_r - REMAIN_W'(o_line.beats));
        assert (u_dut.remain_r != '0);
        assert (u_dut.burst_r.id == open_id_r);
        assert ({u_dut.burst_r.master, u_dut.burst_r.tag} == open_user_r);
        assert (u_dut.burst_r.prot == open_prot_r);
        assert (u_dut.burst_r.size <= SIZE_W'(FULL_SIZE));
        assert (u_dut.burst_r.burst != 2'd3);
        if (u_dut.burst_r.burst == BURST_WRAP) assert ((u_dut.wrap_mask_r != '0) && (u_dut.remain_r < REMAIN_W'(16)));
      end
      cover (line_fire && o_line.last && (o_line.tag != '0) && $past(line_fire && !o_line.last));
`endif
    end
  end

endmodule

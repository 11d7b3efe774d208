// Pending reads and their deferred check

module clb_rd_pend
  import clb_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Read allocation and free
  input  logic                   i_alloc_rd,
  input  logic [RD_IDX_W-1:0]    i_alloc_rd_idx,
  input  logic                   i_alloc_pend,
  input  logic [AW_SEQ_W-1:0]    i_alloc_exit_seq,
  input  logic [NUM_RD-1:0]      i_free_vec,

  // Write allocation, compared against every pending read
  input  logic                   i_alloc_wr,
  input  logic [WR_IDX_W-1:0]    i_alloc_wr_idx,
  input  logic [LINE_ADDR_W-1:0] i_alloc_line,
  input  logic [AW_SEQ_W-1:0]    i_alloc_aw_seq,

  // Tracker fields
  input  logic [NUM_RD-1:0]      i_busy,
  input  logic [NUM_RD-1:0]      i_checked,
  input  logic [LINE_ADDR_W-1:0] i_line [NUM_RD],
  input  logic [MASTER_W-1:0]    i_master [NUM_RD],
  input  logic [TAG_W-1:0]       i_tag [NUM_RD],
  input  logic [NUM_RD-1:0]      i_non_secure,

  // Hold moved to a newer write
  output logic [NUM_RD-1:0]      o_move_vec,
  output logic                   o_move_valid,
  output logic [WR_IDX_W-1:0]    o_move_idx,

  // Check of a read that leaves the pending state
  input  logic [AW_SEQ_W-1:0]    i_split_seq,
  input  logic                   i_stop_rd,
  output logic                   o_chk_valid,
  output logic [RD_IDX_W-1:0]    o_chk_idx,
  output logic [LINE_ADDR_W-1:0] o_chk_line,
  output logic [MASTER_W-1:0]    o_chk_master,
  output logic [TAG_W-1:0]       o_chk_tag,
  output logic                   o_chk_nonsecure,

  // Reads whose check is still to come
  output logic [NUM_RD-1:0]      o_unchecked,
  output logic                   o_pend_any
);

  typedef logic [NUM_RD-1:0] rd_vec_t;

  rd_vec_t                pend_r;
  rd_vec_t                chk_due_r;
  logic [AW_SEQ_W-1:0]    exit_seq_r [NUM_RD];

  rd_vec_t                alloc_vec;
  rd_vec_t                move_vec;
  rd_vec_t                exit_vec;
  rd_vec_t                due_take_vec;

  // Write allocation of the last cycle
  logic                   move_valid_r;
  logic [WR_IDX_W-1:0]    move_idx_r;
  logic [LINE_ADDR_W-1:0] move_line_r;

  // Check offer
  logic                   due_load;
  rd_vec_t                due_pick;
  logic [LINE_ADDR_W-1:0] due_line;
  logic [MASTER_W-1:0]    due_master;
  logic [TAG_W-1:0]       due_tag;
  logic                   due_nonsecure;
  logic                   pend_chk_valid_r;
  logic [RD_IDX_W-1:0]    pend_chk_idx_r;
  logic [LINE_ADDR_W-1:0] pend_chk_line_r;
  logic [MASTER_W-1:0]    pend_chk_master_r;
  logic [TAG_W-1:0]       pend_chk_tag_r;
  logic                   pend_chk_nonsecure_r;
  logic                   pend_chk_fire;

  assign alloc_vec = rd_vec_t'(onehot_decode(i_alloc_rd, onehot_idx_t'(i_alloc_rd_idx)));

  // Register each write allocation before the compare against every read tracker. A read that
  // turns pending in the next cycle finds that write in its own CAM lookup instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_valid_r <= 1'b0;
    end else begin
      move_valid_r <= i_alloc_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_wr) begin
      move_idx_r  <= i_alloc_wr_idx;
      move_line_r <= i_alloc_line;
    end
  end

  // Writes come from the oldest AW still being split, so a read that is still pending is younger
  // than the write compared here. The last match is therefore the youngest older write.
  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      move_vec[i] = move_valid_r && pend_r[i] && (i_line[i] == move_line_r);
    end
  end

  assign o_move_vec   = move_vec;
  assign o_move_valid = move_valid_r;
  assign o_move_idx   = move_idx_r;

  // Leave the pending state once every older AW that covers the line is fully split
  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      exit_vec[i] = pend_r[i] && !seq_older(i_split_seq, exit_seq_r[i]);
    end
  end

  assign o_pend_any = (pend_r != '0);

  // Offer one check at a time, held while reads are stopped
  assign pend_chk_fire = pend_chk_valid_r && !i_stop_rd;
  assign due_load      = !pend_chk_valid_r || pend_chk_fire;
  assign due_pick      = rd_vec_t'(onehot_lowest(onehot_vec_t'(chk_due_r)));
  assign due_take_vec  = due_load ? due_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_chk_valid_r <= 1'b0;
    end else if (due_load) begin
      pend_chk_valid_r <= (chk_due_r != '0);
    end
  end

  // Mux the picked tracker's fields by the one-hot pick
  always_comb begin
    due_line      = '0;
    due_master    = '0;
    due_tag       = '0;
    due_nonsecure = 1'b0;
    for (int i = 0; i < NUM_RD; i++) begin
      if (due_pick[i]) begin
        due_line      = due_line | i_line[i];
        due_master    = due_master | i_master[i];
        due_tag       = due_tag | i_tag[i];
        due_nonsecure = due_nonsecure | i_non_secure[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (due_load) begin
      pend_chk_idx_r       <= RD_IDX_W'(onehot_encode(onehot_vec_t'(due_pick)));
      pend_chk_line_r      <= due_line;
      pend_chk_master_r    <= due_master;
      pend_chk_tag_r       <= due_tag;
      pend_chk_nonsecure_r <= due_nonsecure;
    end
  end

  assign o_chk_valid     = pend_chk_fire && i_rst_n;
  assign o_chk_idx       = pend_chk_idx_r;
  assign o_chk_line      = pend_chk_line_r;
  assign o_chk_master    = pend_chk_master_r;
  assign o_chk_tag       = pend_chk_tag_r;
  assign o_chk_nonsecure = pend_chk_nonsecure_r;

  assign o_unchecked = pend_r | chk_due_r |
                       rd_vec_t'(onehot_decode(pend_chk_valid_r, onehot_idx_t'(pend_chk_idx_r)));

  // Pending state and its deferred check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r    <= '0;
      chk_due_r <= '0;
    end else begin
      for (int i = 0; i < NUM_RD; i++) begin
        if (i_free_vec[i]) begin
          pend_r[i]    <= 1'b0;
          chk_due_r[i] <= 1'b0;
        end else if (alloc_vec[i]) begin
          pend_r[i]    <= i_alloc_pend;
          chk_due_r[i] <= 1'b0;
        end else begin
          if (exit_vec[i]) begin
            pend_r[i]    <= 1'b0;
            chk_due_r[i] <= 1'b1;
          end
          if (due_take_vec[i]) begin
            chk_due_r[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_RD; i++) begin
      if (alloc_vec[i]) begin
        exit_seq_r[i] <= i_alloc_exit_seq;
      end
    end
  end

`ifndef SYNTHESIS
  logic [AW_SEQ_W-1:0] move_seq_r;
  rd_vec_t             move_not_older;

  always_ff @(posedge i_clk) begin
    if (i_alloc_wr) begin
      move_seq_r <= i_alloc_aw_seq;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      move_not_older[i] = move_vec[i] && !seq_older(move_seq_r, exit_seq_r[i]);
    end
  end

  pend_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((pend_r | chk_due_r) & ~i_busy) == '0);
  pend_due_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_r & chk_due_r) == '0);
  pend_chk_offer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_chk_valid_r |-> i_busy[pend_chk_idx_r] && !pend_r[pend_chk_idx_r] && !chk_due_r[pend_chk_idx_r] && !i_checked[pend_chk_idx_r]);
  pend_chk_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pend_chk_valid_r && !pend_chk_fire) |=> (pend_chk_valid_r && $stable(
    pend_chk_idx_r
  )));
  pend_chk_stop_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_rd |-> !o_chk_valid);
  move_older_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move_not_older == '0);
`endif

endmodule

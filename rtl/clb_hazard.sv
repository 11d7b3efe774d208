// Same-line hazard CAM

module clb_hazard
  import clb_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int NUM_WR = 64,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  input  logic                i_strong,

  // Allocation bus; lookups happen in the allocation cycle
  input  logic                i_alloc_rd,
  input  logic                i_alloc_wr,
  input  logic [WR_IDX_W-1:0] i_alloc_wr_idx,
  input  line_desc_t          i_alloc_desc,

  // Write tracker events
  input  logic [NUM_WR-1:0]   i_geq_vec,
  input  logic [NUM_WR-1:0]   i_done_vec,

  // Hold for the line allocated this cycle
  output logic                o_wr_hold_valid,
  output logic [WR_IDX_W-1:0] o_wr_hold_idx,
  output logic                o_rd_hold_valid,
  output logic [WR_IDX_W-1:0] o_rd_hold_idx
);

  // Entry state
  logic [NUM_WR-1:0]      valid_r;
  logic [NUM_WR-1:0]      geq_r;
  logic [NUM_WR-1:0]      youngest_r;
  logic [NUM_WR-1:0]      succ_seen_r;
  logic [LINE_ADDR_W-1:0] line_r [NUM_WR];
  logic [AW_SEQ_W-1:0]    seq_r [NUM_WR];
  logic [AW_SEQ_W-1:0]    succ_seq_r [NUM_WR];

  logic [NUM_WR-1:0]      line_hit;
  logic [NUM_WR-1:0]      older_than_stamp;
  logic [NUM_WR-1:0]      succ_older_than_stamp;
  logic [NUM_WR-1:0]      wr_hold_vec;
  logic [NUM_WR-1:0]      rd_hold_vec;
  logic [NUM_WR-1:0]      prev_youngest;
  logic [NUM_WR-1:0]      insert_vec;

  // Only the line address and the stamp take part in a lookup
  line_desc_t unused_desc;
  assign unused_desc = i_alloc_desc;

  // Compare the allocated line against every entry
  always_comb begin
    for (int i = 0; i < NUM_WR; i++) begin
      line_hit[i]              = valid_r[i] && (line_r[i] == i_alloc_desc.line);
      older_than_stamp[i]      = seq_older(seq_r[i], i_alloc_desc.aw_seq);
      succ_older_than_stamp[i] = seq_older(succ_seq_r[i], i_alloc_desc.aw_seq);
    end
  end

  // Same-line entries turn grant-equivalent in age order, so only the youngest can still be
  // pending. If the youngest has already left, every remaining same-line entry is
  // grant-equivalent and the new write needs no hold.
  assign wr_hold_vec = line_hit & youngest_r & ~geq_r & ~i_geq_vec & ~i_done_vec;

  // Pick the youngest entry older than the read stamp from the successor bookkeeping
  assign rd_hold_vec = line_hit & older_than_stamp & ~i_done_vec &
                       (youngest_r | (succ_seen_r & ~succ_older_than_stamp));

  assign o_wr_hold_valid = i_alloc_wr && (|wr_hold_vec);
  assign o_wr_hold_idx   = WR_IDX_W'(onehot_encode(onehot_vec_t'(wr_hold_vec)));
  assign o_rd_hold_valid = i_alloc_rd && i_strong && (|rd_hold_vec);
  assign o_rd_hold_idx   = WR_IDX_W'(onehot_encode(onehot_vec_t'(rd_hold_vec)));

  // Insert the new write as the youngest of its line
  assign prev_youngest = line_hit & youngest_r;
  assign insert_vec    = NUM_WR'(onehot_decode(i_alloc_wr, onehot_idx_t'(i_alloc_wr_idx)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      geq_r       <= '0;
      youngest_r  <= '0;
      succ_seen_r <= '0;
    end else begin
      for (int i = 0; i < NUM_WR; i++) begin
        if (insert_vec[i]) begin
          valid_r[i]     <= 1'b1;
          geq_r[i]       <= 1'b0;
          youngest_r[i]  <= 1'b1;
          succ_seen_r[i] <= 1'b0;
        end else if (i_done_vec[i]) begin
          valid_r[i]     <= 1'b0;
          geq_r[i]       <= 1'b0;
          youngest_r[i]  <= 1'b0;
          succ_seen_r[i] <= 1'b0;
        end else begin
          if (i_geq_vec[i]) begin
            geq_r[i] <= 1'b1;
          end
          if (i_alloc_wr && prev_youngest[i]) begin
            youngest_r[i]  <= 1'b0;
            succ_seen_r[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_WR; i++) begin
      if (insert_vec[i]) begin
        line_r[i] <= i_alloc_desc.line;
        seq_r[i]  <= i_alloc_desc.aw_seq;
      end
      if (i_alloc_wr && prev_youngest[i]) begin
        succ_seq_r[i] <= i_alloc_desc.aw_seq;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_WR-1:0] same_line_youngest;

  always_comb begin
    same_line_youngest = '0;
    for (int i = 0; i < NUM_WR; i++) begin
      same_line_youngest[i] = valid_r[i] && youngest_r[i] && (line_r[i] == i_alloc_desc.line);
    end
  end

  alloc_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_rd && i_alloc_wr));
  insert_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_wr |-> !valid_r[i_alloc_wr_idx]);
  geq_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_geq_vec & ~valid_r) == '0);
  done_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_done_vec & ~valid_r) == '0);
  done_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_done_vec));
  done_after_geq_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_done_vec & ~geq_r & ~i_geq_vec) == '0);
  youngest_unique_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(same_line_youngest));
  wr_hold_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_wr |-> $onehot0(wr_hold_vec));
  rd_hold_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc_rd && i_strong) |-> $onehot0(rd_hold_vec));
  youngest_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((youngest_r | geq_r | succ_seen_r) & ~valid_r) == '0);
`endif

endmodule

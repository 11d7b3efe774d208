// Cache fill and valid bits

module clb_mmu_fill #(
  parameter int NUM = 64,
  parameter int ENTRY_W = 64
) (
  input  logic               i_clk,
  input  logic               i_rst_n,

  // Fill in this cycle
  input  logic               i_fill_valid,
  input  logic [ENTRY_W-1:0] i_fill,
  input  logic               i_fill_kill,
  input  logic               i_fill_on_pend,
  input  logic [NUM-1:0]     i_fill_match,
  input  logic [NUM-1:0]     i_alloc_target,

  // Pending fill, written at the end of this cycle
  output logic               o_pend_valid,
  output logic [ENTRY_W-1:0] o_pend_entry,
  input  logic               i_pend_kill,
  output logic [NUM-1:0]     o_write,

  // Valid bits
  input  logic [NUM-1:0]     i_inv_kill,
  output logic [NUM-1:0]     o_valid
);

  logic               fill_pend_r;
  logic [ENTRY_W-1:0] fill_r;
  logic [NUM-1:0]     fill_target_r;
  logic [NUM-1:0]     fill_match_r;
  logic [NUM-1:0]     fill_target;
  logic [NUM-1:0]     fill_drop;
  logic [NUM-1:0]     fill_busy;
  logic               fill_take;
  logic [NUM-1:0]     valid_r;
  logic [NUM-1:0]     valid_nxt;

  // Write the pending fill, and keep a fill of its key on its entry
  assign fill_busy   = fill_pend_r ? fill_target_r : '0;
  assign fill_take   = i_fill_valid && !i_fill_kill;
  assign fill_target = i_fill_on_pend ? fill_target_r : i_alloc_target;

  // Register the target and duplicates of every fill, so that only the pending bit waits on the command compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_pend_r   <= 1'b0;
      fill_target_r <= '0;
      fill_match_r  <= '0;
    end else begin
      fill_pend_r   <= fill_take;
      fill_target_r <= fill_target;
      fill_match_r  <= i_fill_match;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fill_valid) begin
      fill_r <= i_fill;
    end
  end

  // Valid bits: invalidation, duplicates of the fill, then the fill itself
  assign fill_drop = fill_pend_r ? (fill_match_r & ~fill_target_r) : '0;

  always_comb begin
    valid_nxt = valid_r & ~i_inv_kill & ~fill_drop;
    valid_nxt = (valid_nxt & ~fill_busy) | (fill_busy & {NUM{!i_pend_kill}});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  assign o_pend_valid = fill_pend_r;
  assign o_pend_entry = fill_r;
  assign o_write      = fill_busy;
  assign o_valid      = valid_r;

`ifndef SYNTHESIS
  logic [NUM-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      written_r <= (fill_pend_r && !i_pend_kill) ? fill_target_r : '0;
    end
  end

  fill_target_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_pend_r |-> $onehot(fill_target_r));
  fill_drop_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(fill_drop & fill_busy)));
  fill_written_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (written_r & ~valid_r) == '0);
`endif

endmodule

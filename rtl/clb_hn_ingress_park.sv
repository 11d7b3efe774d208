// Parked request list

module clb_hn_ingress_park
  import clb_hn_pkg::*;
#(
  parameter int NUM_SLOT = 120,
  parameter int STAMP_W = 12
) (
  input  logic               i_clk,
  input  logic               i_rst_n,

  // Insert, kept sorted by acceptance stamp
  input  logic               i_park_valid,
  input  hn_acc_t            i_park,
  input  logic [STAMP_W-1:0] i_park_stamp,
  input  logic               i_park_wake,

  // Wake every parked request
  input  logic               i_wake_all,

  // Oldest request, offered once woken
  output logic               o_head_valid,
  output hn_acc_t            o_head,
  input  logic               i_pop,
  output logic               o_oldest_valid,
  output logic [STAMP_W-1:0] o_oldest_stamp
);

  typedef struct packed {
    logic               valid;
    logic               woken;
    logic [STAMP_W-1:0] stamp;
    hn_acc_t            acc;
  } slot_t;

  slot_t [NUM_SLOT-1:0] slot_r;
  slot_t [NUM_SLOT-1:0] slot_nxt;
  slot_t                incoming;

  // Slot state and the insert position, with and without a pop
  logic  [NUM_SLOT-1:0] valid;
  logic  [NUM_SLOT-1:0] woken;
  logic  [NUM_SLOT-1:0] older;
  logic  [NUM_SLOT-1:0] older_after_pop;
  logic  [NUM_SLOT-1:0] woken_after_pop;
  logic  [NUM_SLOT-1:0] insert_at;
  logic  [NUM_SLOT-1:0] insert_at_after_pop;
  logic                 behind_woken;

  // Stamp a is older than stamp b; stamps stay within half their range of each other
  function automatic logic stamp_older(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] diff;
    diff = a - b;
    return diff[STAMP_W-1];
  endfunction

  // Compare the incoming stamp with every slot
  always_comb begin
    for (int i = 0; i < NUM_SLOT; i++) begin
      valid[i] = slot_r[i].valid;
      woken[i] = slot_r[i].valid && slot_r[i].woken;
      older[i] = slot_r[i].valid && stamp_older(slot_r[i].stamp, i_park_stamp);
    end
    for (int i = 0; i < NUM_SLOT; i++) begin
      older_after_pop[i] = (i + 1 < NUM_SLOT) ? older[(i+1)%NUM_SLOT] : 1'b0;
      woken_after_pop[i] = (i + 1 < NUM_SLOT) ? woken[(i+1)%NUM_SLOT] : 1'b0;
    end
  end

  // Find the first slot that is not older, which the incoming request takes
  always_comb begin
    for (int i = 0; i < NUM_SLOT; i++) begin
      if (i == 0) begin
        insert_at[i]           = !older[i];
        insert_at_after_pop[i] = !older_after_pop[i];
      end else begin
        insert_at[i]           = !older[i] && older[(i+NUM_SLOT-1)%NUM_SLOT];
        insert_at_after_pop[i] = !older_after_pop[i] && older_after_pop[(i+NUM_SLOT-1)%NUM_SLOT];
      end
    end
  end

  // Wake an incoming request that lands ahead of a woken one, so the woken requests stay a prefix
  // of the list and the head is always the one to offer.
  assign behind_woken = i_pop ? |(insert_at_after_pop & woken_after_pop) : |(insert_at & woken);

  always_comb begin
    incoming.valid = 1'b1;
    incoming.woken = i_park_wake || i_wake_all || behind_woken;
    incoming.stamp = i_park_stamp;
    incoming.acc   = i_park;
  end

  // Shift the list for a pop and an insert
  always_comb begin
    for (int i = 0; i < NUM_SLOT; i++) begin
      slot_t keep;
      slot_t next;
      slot_t prev;
      keep = slot_r[i];
      next = (i + 1 < NUM_SLOT) ? slot_r[(i+1)%NUM_SLOT] : slot_t'(0);
      prev = (i > 0) ? slot_r[(i+NUM_SLOT-1)%NUM_SLOT] : slot_t'(0);
      if (!i_pop) begin
        if (i_park_valid && insert_at[i]) begin
          slot_nxt[i] = incoming;
        end else if (i_park_valid && !older[i]) begin
          slot_nxt[i] = prev;
        end else begin
          slot_nxt[i] = keep;
        end
      end else begin
        if (i_park_valid && insert_at_after_pop[i]) begin
          slot_nxt[i] = incoming;
        end else if (i_park_valid && !older_after_pop[i]) begin
          slot_nxt[i] = keep;
        end else begin
          slot_nxt[i] = next;
        end
      end
      if (i_wake_all) begin
        slot_nxt[i].woken = slot_nxt[i].valid;
      end
    end
  end

  // Reset only the flags of each slot
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_SLOT; i++) begin
      slot_r[i].stamp <= slot_nxt[i].stamp;
      slot_r[i].acc   <= slot_nxt[i].acc;
      if (!i_rst_n) begin
        slot_r[i].valid <= 1'b0;
        slot_r[i].woken <= 1'b0;
      end else begin
        slot_r[i].valid <= slot_nxt[i].valid;
        slot_r[i].woken <= slot_nxt[i].woken;
      end
    end
  end

  assign o_head_valid   = woken[0];
  assign o_head         = slot_r[0].acc;
  assign o_oldest_valid = valid[0];
  assign o_oldest_stamp = slot_r[0].stamp;

`ifndef SYNTHESIS
  pop_woken_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
  no_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_park_valid && !i_pop) |-> !valid[NUM_SLOT-1]);
  valid_prefix_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((valid + 1'b1) & valid) == '0);
  woken_prefix_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((woken + 1'b1) & woken) == '0);
  older_prefix_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park_valid |-> ((older + 1'b1) & older) == '0);
  for (genvar i = 0; i + 1 < NUM_SLOT; i++) begin : g_sorted
    sorted_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid[i+1] |-> stamp_older(
      slot_r[i].stamp, slot_r[i+1].stamp
    ));
    unique_htid_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_park_valid && valid[i]) |-> (slot_r[i].acc.htid != i_park.htid));
  end
`endif

endmodule

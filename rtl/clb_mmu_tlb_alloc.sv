// Fill target and tree pseudo-LRU victim

module clb_mmu_tlb_alloc #(
  parameter int NUM = 64
) (
  input  logic           i_clk,
  input  logic           i_rst_n,

  // Candidates for the fill in this cycle
  input  logic [NUM-1:0] i_match,
  input  logic [NUM-1:0] i_free,

  // Entries hit by lookups and the entry written by the previous fill in this cycle
  input  logic [NUM-1:0] i_touch,
  input  logic [NUM-1:0] i_write,

  // Entry for the fill in this cycle
  output logic [NUM-1:0] o_target
);

  // Tree nodes in heap order: node 1 is the root, node n has children 2n and 2n+1, and leaf e sits at NUM+e.
  // A node bit of 1 sends the victim search to the right child.
  localparam int LEVELS = $clog2(NUM);

  logic [NUM-1:1] node_r;
  logic [NUM-1:1] node_nxt;
  logic [NUM-1:1] search;
  logic [NUM-1:0] victim;
  logic [NUM-1:0] match_first;
  logic [NUM-1:0] free_first;

  // Keep the lowest set bit of a vector
  function automatic logic [NUM-1:0] first_set(input logic [NUM-1:0] vec);
    logic [NUM-1:0] below;
    below = vec << 1;
    for (int shift = 1; shift < NUM; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vec & ~below;
  endfunction

  assign match_first = first_set(i_match);
  assign free_first  = first_set(i_free);

  // Update each node from the entries below it. A lookup hit outranks a write, so that a page in use keeps
  // its place while fills stream through the table.
  for (genvar node = 1; node < NUM; node++) begin : g_node
    localparam int DEPTH = $clog2(node + 1) - 1;
    localparam int SPAN = NUM >> (DEPTH + 1);
    localparam int FIRST = (node << (LEVELS - DEPTH)) - NUM;

    logic left_write;
    logic right_write;
    logic left_touch;
    logic right_touch;

    assign left_write  = |i_write[FIRST+:SPAN];
    assign right_write = |i_write[FIRST+SPAN+:SPAN];
    assign left_touch  = |i_touch[FIRST+:SPAN];
    assign right_touch = |i_touch[FIRST+SPAN+:SPAN];

    // Search away from the entry being written, which is not yet ranked
    assign search[node] = (left_write || right_write) ? left_write : node_r[node];

    always_comb begin
      if (left_touch || right_touch) begin
        node_nxt[node] = left_touch;
      end else if (left_write || right_write) begin
        node_nxt[node] = left_write;
      end else begin
        node_nxt[node] = node_r[node];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_r <= '0;
    end else begin
      node_r <= node_nxt;
    end
  end

  // Follow the search bits from the root to one leaf
  always_comb begin
    for (int e = 0; e < NUM; e++) begin
      victim[e] = 1'b1;
      for (int heap = NUM + e; heap > 1; heap = heap / 2) begin
        if (search[heap/2] != heap[0]) begin
          victim[e] = 1'b0;
        end
      end
    end
  end

  // Prefer the entry holding the same page, then an invalid entry, then the victim
  always_comb begin
    if (|i_match) begin
      o_target = match_first;
    end else if (|i_free) begin
      o_target = free_first;
    end else begin
      o_target = victim;
    end
  end

  // Check the size that the tree is built for
  if (NUM < 2 || (NUM & (NUM - 1)) != 0) begin : g_size_check
    $error("pseudo-LRU tree needs a power-of-two entry count");
  end

`ifndef SYNTHESIS
  victim_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(victim));
  target_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(o_target));
  write_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_write));
  target_not_written_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(o_target & i_write)));
`endif

endmodule

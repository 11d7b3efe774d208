// Home node ingress

module clb_hn_ingress
  import clb_onehot_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int NUM_IO = 2,
  parameter int NUM_CPU = 4,
  parameter int NUM_HT = 128,
  parameter int NUM_EVT = 8,
  localparam int NUM_PORT = NUM_IO + NUM_CPU
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_sweep_done,

  // Port queue heads
  input  logic    [NUM_PORT-1:0]     i_req_valid,
  input  hn_req_t [NUM_PORT-1:0]     i_req,
  output logic    [NUM_PORT-1:0]     o_req_pop,

  // Requests with their trackers, to the pipeline
  output logic                       o_acc_valid,
  input  logic                       i_acc_ready,
  output hn_acc_t                    o_acc,

  // Decisions and parked requests from the pipeline
  input  logic                       i_dec_valid,
  input  logic    [HT_IDX_W-1:0]     i_dec_htid,
  input  logic                       i_park_valid,
  input  hn_acc_t                    i_park,

  // Eviction tracker offer
  output logic                       o_evt_valid,
  output logic    [HT_IDX_W-1:0]     o_evt_htid,
  input  logic                       i_evt_take,

  // Tracker ends
  input  logic    [NUM_HT-1:0]       i_end,

  output logic                       o_park_event
);

  // Requests can hold at most every tracker but the reserve, so that many can park
  localparam int NUM_SLOT = NUM_HT - NUM_EVT;
  localparam int PORT_IDX = (NUM_PORT > 1) ? $clog2(NUM_PORT) : 1;

  // Free count, one bit wider than needed and signed, because an eviction can take a tracker whose
  // end is not counted yet
  localparam int CNT_W = $clog2(NUM_HT + 1) + 1;
  localparam int TREE_LEVELS = $clog2(NUM_HT);
  localparam int TREE_W = 1 << TREE_LEVELS;

  // New requests are held back once this many were taken after a request that parked and has not
  // gone through. Its own take counts in the age, hence the strict compare. This keeps every stamp
  // comparison inside half the stamp range.
  localparam int STAMP_W = 12;
  localparam logic [STAMP_W-1:0] STAMP_LIMIT = STAMP_W'(1) << (STAMP_W - 2);

  // Woken requests between their pop and their decision: output register, skid, compare and decision
  localparam int RELOOK_DEPTH = 4;
  localparam int NUM_WAIT = RELOOK_DEPTH + 2;

  // Keep one more tracker than the reserve before taking a request, because an eviction may take
  // one in the same cycle and its take comes too late to gate the request.
  localparam logic signed [CNT_W-1:0] TAKE_MIN = CNT_W'(NUM_EVT + 2);

  // Free trackers
  logic         [NUM_HT-1:0]              free_r;
  logic         [NUM_HT-1:0]              free_nxt;
  logic         [NUM_HT-1:0]              free_reversed;
  logic         [NUM_HT-1:0]              acc_pick;
  logic         [NUM_HT-1:0]              evt_pick;
  logic         [NUM_HT-1:0]              evt_pick_reversed;
  logic         [HT_IDX_W-1:0]            acc_htid;
  logic signed  [CNT_W-1:0]               count_r;
  logic signed  [CNT_W-1:0]               count_nxt;
  logic                                   allow_r;
  logic         [NUM_HT-1:0]              end_r;
  logic         [CNT_W-1:0]               end_count_r;
  logic         [CNT_W-1:0]               end_tree     [TREE_LEVELS+1][TREE_W];
  logic                                   any_end_r;
  logic                                   any_end_2_r;

  // Port pick
  logic         [NUM_PORT-1:0]            port_ready;
  logic         [NUM_PORT-1:0]            port_above;
  logic         [NUM_PORT-1:0]            port_first;
  logic         [NUM_PORT-1:0]            port_grant;
  logic         [PORT_IDX-1:0]            port_idx;
  logic         [NUM_PORT-1:0]            after_r;
  hn_req_t                                port_req;

  // Acceptance stamps
  logic         [STAMP_W-1:0]             stamp_r;
  logic         [NUM_HT-1:0][STAMP_W-1:0] stamp_of_r;

  // Woken requests in their new lookup
  logic         [RELOOK_DEPTH-1:0]               relook_valid_r;
  logic         [RELOOK_DEPTH-1:0][HT_IDX_W-1:0] relook_htid_r;
  logic         [RELOOK_DEPTH-1:0][STAMP_W-1:0]  relook_stamp_r;
  logic         [RELOOK_DEPTH-1:0]               relook_valid_nxt;
  logic         [RELOOK_DEPTH-1:0][HT_IDX_W-1:0] relook_htid_nxt;
  logic         [RELOOK_DEPTH-1:0][STAMP_W-1:0]  relook_stamp_nxt;
  logic         [RELOOK_DEPTH-1:0]               relook_shifted;
  logic                                          relook_done;
  logic                                          relook_through;

  // Parked requests not yet through, and the pause
  logic         [NUM_WAIT-1:0]              wait_valid;
  logic         [NUM_WAIT-1:0][STAMP_W-1:0] wait_stamp;
  logic         [NUM_WAIT-1:0]              wait_past;
  logic         [NUM_WAIT-1:0]              wait_edge;
  logic                                     hold_new_nxt;
  logic                                     hold_new_r;

  // Parked list
  logic                                   park_valid_r;
  hn_acc_t                                park_r;
  logic         [STAMP_W-1:0]             park_stamp;
  logic         [STAMP_W-1:0]             park_stamp_r;
  logic                                   head_valid;
  hn_acc_t                                head;
  logic                                   oldest_valid;
  logic         [STAMP_W-1:0]             oldest_stamp;

  // Output register and skid
  logic                                   load_ok;
  logic                                   take_parked;
  logic                                   take_new;
  hn_acc_t                                load_acc;
  logic                                   out_free;
  logic                                   out_valid_r;
  hn_acc_t                                out_r;
  logic                                   skid_valid_r;
  hn_acc_t                                skid_r;

  // Pick the lowest free tracker for a request and the highest for an eviction
  always_comb begin
    for (int i = 0; i < NUM_HT; i++) begin
      free_reversed[i] = free_r[NUM_HT-1-i];
    end
    acc_pick          = NUM_HT'(onehot_lowest(onehot_vec_t'(free_r)));
    evt_pick_reversed = NUM_HT'(onehot_lowest(onehot_vec_t'(free_reversed)));
    for (int i = 0; i < NUM_HT; i++) begin
      evt_pick[i] = evt_pick_reversed[NUM_HT-1-i];
    end
  end

  assign acc_htid    = HT_IDX_W'(onehot_encode(onehot_vec_t'(acc_pick)));
  assign o_evt_valid = i_sweep_done && (|free_r);
  assign o_evt_htid  = HT_IDX_W'(onehot_encode(onehot_vec_t'(evt_pick)));

  // Count ends in an adder tree, one cycle after they are registered
  always_comb begin
    for (int l = 0; l <= TREE_LEVELS; l++) begin
      for (int i = 0; i < TREE_W; i++) begin
        end_tree[l][i] = '0;
      end
    end
    for (int i = 0; i < NUM_HT; i++) begin
      end_tree[0][i] = CNT_W'(end_r[i]);
    end
    for (int l = 1; l <= TREE_LEVELS; l++) begin
      for (int i = 0; i < (TREE_W >> l); i++) begin
        end_tree[l][i] = end_tree[l-1][2*i] + end_tree[l-1][2*i+1];
      end
    end
  end

  // Update the free vector and count
  always_comb begin
    free_nxt = free_r | i_end;
    if (take_new) begin
      free_nxt = free_nxt & ~acc_pick;
    end
    if (i_evt_take) begin
      free_nxt = free_nxt & ~evt_pick;
    end
    count_nxt = count_r + $signed(end_count_r) - CNT_W'(take_new) - CNT_W'(i_evt_take);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r      <= '1;
      count_r     <= CNT_W'(NUM_HT);
      allow_r     <= 1'b0;
      end_r       <= '0;
      end_count_r <= '0;
      any_end_r   <= 1'b0;
      any_end_2_r <= 1'b0;
    end else begin
      free_r      <= free_nxt;
      count_r     <= count_nxt;
      allow_r     <= (count_nxt >= TAKE_MIN);
      end_r       <= i_end;
      end_count_r <= end_tree[TREE_LEVELS][0];
      any_end_r   <= |i_end;
      any_end_2_r <= any_end_r;
    end
  end

  // Offer the port heads round robin, woken parked requests first
  assign load_ok     = !skid_valid_r;
  assign take_parked = load_ok && head_valid;
  assign port_ready  = i_req_valid & {NUM_PORT{load_ok && !head_valid && i_sweep_done && allow_r && !hold_new_r}};

  always_comb begin
    port_above = port_ready & after_r;
    port_first = '0;
    for (int p = NUM_PORT - 1; p >= 0; p--) begin
      if (port_above[p] || (!(|port_above) && port_ready[p])) begin
        port_first = '0;
        port_first[p] = 1'b1;
      end
    end
  end

  assign port_grant = port_first;
  assign take_new   = |port_grant;
  assign o_req_pop  = port_grant;

  always_comb begin
    port_idx = '0;
    port_req = '0;
    for (int p = 0; p < NUM_PORT; p++) begin
      if (port_grant[p]) begin
        port_idx = PORT_IDX'(p);
        port_req = i_req[p];
      end
    end
  end

  always_comb begin
    if (take_parked) begin
      load_acc = head;
    end else begin
      load_acc.req  = port_req;
      load_acc.htid = acc_htid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '0;
    end else if (take_new) begin
      for (int p = 0; p < NUM_PORT; p++) begin
        after_r[p] <= (p > int'(port_idx));
      end
    end
  end

  // Stamp each new request with its acceptance order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r <= '0;
    end else if (take_new) begin
      stamp_r <= stamp_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_HT; t++) begin
      if (take_new && acc_pick[t]) begin
        stamp_of_r[t] <= stamp_r;
      end
    end
  end

  // Register parked requests with their stamps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= 1'b0;
    end else begin
      park_valid_r <= i_park_valid;
    end
  end

  always_comb begin
    park_stamp = '0;
    for (int t = 0; t < NUM_HT; t++) begin
      if (i_park.htid == HT_IDX_W'(t)) begin
        park_stamp = stamp_of_r[t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_park_valid) begin
      park_r       <= i_park;
      park_stamp_r <= park_stamp;
    end
  end

  // Wake a parked request on any end from its decision cycle on. The window reaches two cycles back
  // from its insert, because the park is registered here and may be registered in the pipeline too.
  clb_hn_ingress_park #(
    .NUM_SLOT(NUM_SLOT),
    .STAMP_W (STAMP_W)
  ) u_park (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_park_valid   (park_valid_r),
    .i_park         (park_r),
    .i_park_stamp   (park_stamp_r),
    .i_park_wake    (any_end_2_r),
    .i_wake_all     (any_end_r),
    .o_head_valid   (head_valid),
    .o_head         (head),
    .i_pop          (take_parked),
    .o_oldest_valid (oldest_valid),
    .o_oldest_stamp (oldest_stamp)
  );

  assign o_park_event = park_valid_r;

  // Track woken requests from their pop to their decision, in lookup order
  assign relook_done    = relook_valid_r[0] && i_dec_valid && (i_dec_htid == relook_htid_r[0]);
  assign relook_through = relook_done && !i_park_valid;

  always_comb begin
    // Shift out the one decided now
    for (int i = 0; i < RELOOK_DEPTH; i++) begin
      if (relook_done) begin
        relook_valid_nxt[i] = (i + 1 < RELOOK_DEPTH) ? relook_valid_r[(i+1)%RELOOK_DEPTH] : 1'b0;
        relook_htid_nxt[i]  = relook_htid_r[(i+1)%RELOOK_DEPTH];
        relook_stamp_nxt[i] = relook_stamp_r[(i+1)%RELOOK_DEPTH];
      end else begin
        relook_valid_nxt[i] = relook_valid_r[i];
        relook_htid_nxt[i]  = relook_htid_r[i];
        relook_stamp_nxt[i] = relook_stamp_r[i];
      end
    end
    relook_shifted = relook_valid_nxt;

    // Append the popped head behind the last one
    for (int i = 0; i < RELOOK_DEPTH; i++) begin
      if (take_parked && !relook_shifted[i] && ((i == 0) || relook_shifted[(i+RELOOK_DEPTH-1)%RELOOK_DEPTH])) begin
        relook_valid_nxt[i] = 1'b1;
        relook_htid_nxt[i]  = head.htid;
        relook_stamp_nxt[i] = oldest_stamp;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      relook_valid_r <= '0;
    end else begin
      relook_valid_r <= relook_valid_nxt;
    end
    relook_htid_r  <= relook_htid_nxt;
    relook_stamp_r <= relook_stamp_nxt;
  end

  // Collect the parked requests not yet through
  always_comb begin
    wait_valid[0] = oldest_valid;
    wait_stamp[0] = oldest_stamp;
    wait_valid[1] = park_valid_r;
    wait_stamp[1] = park_stamp_r;
    for (int i = 0; i < RELOOK_DEPTH; i++) begin
      wait_valid[i+2] = relook_valid_r[i] && !(i == 0 && relook_through);
      wait_stamp[i+2] = relook_stamp_r[i];
    end
    for (int k = 0; k < NUM_WAIT; k++) begin
      logic [STAMP_W-1:0] age;
      age          = stamp_r - wait_stamp[k];
      wait_past[k] = wait_valid[k] && (age > STAMP_LIMIT);
      wait_edge[k] = wait_valid[k] && (age == STAMP_LIMIT);
    end
  end

  // Hold new requests once a parked request reaches the limit. The hold is registered from this
  // cycle's requests with this cycle's take counted, to keep the stamp arithmetic off the grant path.
  // It is still exact, because a request waiting next cycle is either one of these, younger than the
  // list's oldest, or parking for the first time and only a few acceptances old.
  assign hold_new_nxt = (|wait_past) || (take_new && (|wait_edge));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_new_r <= 1'b0;
    end else begin
      hold_new_r <= hold_new_nxt;
    end
  end

  // Hand requests to the pipeline through an output register and a skid entry
  assign out_free = !out_valid_r || i_acc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_r  <= skid_valid_r || take_parked || take_new;
        skid_valid_r <= 1'b0;
      end else if (take_parked || take_new) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) begin
      out_r <= skid_valid_r ? skid_r : load_acc;
    end else if (take_parked || take_new) begin
      skid_r <= load_acc;
    end
  end

  assign o_acc_valid = out_valid_r;
  assign o_acc       = out_r;

`ifndef SYNTHESIS
  // Count of free trackers, for the checks below
  logic [CNT_W-1:0] free_ones;
  logic [CNT_W-1:0] pending_ones;
  always_comb begin
    free_ones    = CNT_W'($countones(free_r));
    pending_ones = CNT_W'($countones(end_r)) + end_count_r;
  end

  acc_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_acc_valid && !i_acc_ready) |=> (o_acc_valid && $stable(
    o_acc
  )));
  pop_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_pop & ~i_req_valid) == '0);
  pop_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_pop));
  one_source_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_parked && take_new));
  no_sweep_no_take_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_sweep_done |-> !take_new && !o_evt_valid);
  evt_take_offered_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_take |-> o_evt_valid);
  end_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_end & free_r) == '0);
  take_distinct_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_new |-> (acc_pick != evt_pick) && (|acc_pick));
  count_matches_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r + $signed(pending_ones)) == $signed(free_ones));
  reserve_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_new |-> (free_ones >= CNT_W'(NUM_EVT + 2)));
  park_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park_valid |-> !onehot_bit(
    onehot_vec_t'(free_r), i_park.htid
  ));

  // Track the parked requests that have not gone through, by tracker
  logic [NUM_HT-1:0] parked_r;
  logic              parked_late;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
    end else begin
      for (int t = 0; t < NUM_HT; t++) begin
        if (i_park_valid && (i_park.htid == HT_IDX_W'(t))) begin
          parked_r[t] <= 1'b1;
        end else if (i_dec_valid && (i_dec_htid == HT_IDX_W'(t))) begin
          parked_r[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    parked_late = 1'b0;
    for (int t = 0; t < NUM_HT; t++) begin
      if (parked_r[t] && ((stamp_r - stamp_of_r[t]) > STAMP_LIMIT)) begin
        parked_late = 1'b1;
      end
    end
  end

  pause_rule_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_new |-> !parked_late);
  pause_exact_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_new_r == parked_late);
  relook_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_parked |-> !relook_valid_r[RELOOK_DEPTH-1] || relook_done);
  for (genvar i = 0; i < RELOOK_DEPTH; i++) begin : g_relook
    relook_parked_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) relook_valid_r[i] |-> onehot_bit(
      onehot_vec_t'(parked_r), relook_htid_r[i]
    ));
    if (i > 0) begin : g_later
      relook_order_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (relook_valid_r[i] && i_dec_valid) |-> (i_dec_htid != relook_htid_r[i]));
    end
  end
`endif

endmodule

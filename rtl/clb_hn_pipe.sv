// Coherence pipeline

module clb_hn_pipe
  import clb_pkg::*;
  import clb_onehot_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int NUM_CPU = 4,
  parameter int NUM_HT = 128,
  parameter int SF_SETS = 2048,
  parameter int SF_WAYS = 8,
  localparam int SET_W = $clog2(SF_SETS),
  localparam int WAY_W = (SF_WAYS > 1) ? $clog2(SF_WAYS) : 1,
  localparam int UPPER_W = LINE_ADDR_W - SET_W
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Requests from ingress
  input  logic                                   i_acc_valid,
  output logic                                   o_acc_ready,
  input  hn_acc_t                                i_acc,

  // Request at the decision stage, and whether it parks
  output logic                                   o_dec_valid,
  output logic          [HT_IDX_W-1:0]           o_dec_htid,
  output logic                                   o_park_valid,
  output hn_acc_t                                o_park,

  // Tracker for an eviction
  input  logic                                   i_evt_valid,
  input  logic          [HT_IDX_W-1:0]           i_evt_htid,
  output logic                                   o_evt_take,

  // Snoop filter
  output logic                                   o_sf_rd_valid,
  output logic          [SET_W-1:0]              o_sf_rd_set,
  input  sf_entry_t     [SF_WAYS-1:0]            i_sf_rd_ways,
  output logic                                   o_sf_wr_valid,
  output logic          [SET_W-1:0]              o_sf_wr_set,
  output logic          [WAY_W-1:0]              o_sf_wr_way,
  output sf_entry_t                              o_sf_wr_entry,

  // Line CAM of the trackers
  output logic                                   o_cam_valid,
  output logic          [LINE_ADDR_W-1:0]        o_cam_line,
  output logic          [SF_WAYS-1:0][UPPER_W-1:0] o_cam_way_upper,
  input  hn_link_t                               i_cam_pred,
  input  hn_link_t      [SF_WAYS-1:0]            i_cam_way_pred,
  input  logic          [SF_WAYS-1:0]            i_cam_rec_ways,

  // Trackers that end this cycle
  input  logic          [NUM_HT-1:0]             i_end,

  // Tracker allocations
  output logic                                   o_alloc_valid,
  output hn_trk_alloc_t                          o_alloc,
  output logic                                   o_evict_valid,
  output hn_trk_alloc_t                          o_evict,

  output logic                                   o_sf_evict_event
);

  // Read stage
  logic                           acc_lookup;
  logic [SET_W-1:0]               acc_set;
  logic                           take;

  // Tag compare stage
  logic                           tc_valid_r;
  logic                           tc_lookup_r;
  hn_acc_t                        tc_acc_r;
  logic [SET_W-1:0]               tc_set;
  sf_entry_t [SF_WAYS-1:0]        tc_ways;
  logic [SF_WAYS-1:0]             tc_hit;
  logic [SF_WAYS-1:0][LINE_ADDR_W-1:0] tc_way_line;

  // Decision stage
  logic                           dec_valid_r;
  logic                           dec_lookup_r;
  hn_acc_t                        dec_acc_r;
  logic [SET_W-1:0]               dec_set;
  logic [SF_WAYS-1:0]             dec_hit_r;
  sf_entry_t [SF_WAYS-1:0]        dec_ways_r;
  hn_link_t                       dec_pred_r;
  hn_link_t [SF_WAYS-1:0]         dec_way_pred_r;
  logic [SF_WAYS-1:0]             dec_rec_r;
  logic                           hit;
  sf_entry_t                      hit_entry;
  logic [WAY_W-1:0]               hit_way;
  hn_plan_t                       plan;
  sf_entry_t                      plan_entry;
  logic                           plan_write;
  logic                           plan_alloc;
  hn_link_t                       pred;
  logic                           miss_alloc;
  logic                           park;
  logic                           evt_take;

  // Victim choice
  logic [WAY_W-1:0]               repl_r;
  logic [SF_WAYS-1:0]             way_invalid;
  logic [SF_WAYS-1:0]             way_usable;
  logic [SF_WAYS-1:0]             way_from_repl;
  logic [SF_WAYS-1:0]             usable_from_repl;
  logic [SF_WAYS-1:0]             usable_pick;
  logic [SF_WAYS-1:0]             victim_vec;
  logic [WAY_W-1:0]               victim;
  sf_entry_t                      victim_entry;
  hn_link_t                       victim_pred;
  logic [MAX_CPU-1:0]             victim_holders;

  // Write stage
  logic                           wr_valid_r;
  logic [SET_W-1:0]               wr_set_r;
  logic                           wr_write_r;
  logic [WAY_W-1:0]               wr_way_r;
  sf_entry_t                      wr_entry_r;
  logic                           wr_evict_r;

  // Hold a request while an older one of its set is past the read and short of the end of the write
  // stage, so its lookup and its chain link see every earlier transaction of its lines. A lookup
  // also waits while the write stage holds the snoop filter port.
  assign acc_lookup = !hop_skips_lookup(i_acc.req.op);
  assign acc_set    = i_acc.req.line[SET_W-1:0];
  assign tc_set     = tc_acc_r.req.line[SET_W-1:0];
  assign dec_set    = dec_acc_r.req.line[SET_W-1:0];

  assign o_acc_ready = !((tc_valid_r && (tc_set == acc_set)) || (dec_valid_r && (dec_set == acc_set)) ||
                         (wr_valid_r && (wr_set_r == acc_set)) || (acc_lookup && wr_write_r));
  assign take        = i_acc_valid && o_acc_ready;

  assign o_sf_rd_valid = take && acc_lookup;
  assign o_sf_rd_set   = acc_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tc_valid_r <= 1'b0;
    end else begin
      tc_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      tc_acc_r    <= i_acc;
      tc_lookup_r <= acc_lookup;
    end
  end

  // Compare tags; a request that skipped the read sees an empty set
  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      tc_ways[w]     = tc_lookup_r ? i_sf_rd_ways[w] : '0;
      tc_hit[w]      = tc_ways[w].valid && (tc_ways[w].tag == tc_acc_r.req.line[LINE_ADDR_W-1:1]);
      tc_way_line[w] = {tc_ways[w].tag, tc_acc_r.req.line[0]};
    end
  end

  // Search the trackers for the request's line and every way's line
  always_comb begin
    o_cam_valid = tc_valid_r;
    o_cam_line  = tc_acc_r.req.line;
    for (int w = 0; w < SF_WAYS; w++) begin
      o_cam_way_upper[w] = tc_way_line[w][LINE_ADDR_W-1:SET_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= tc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tc_valid_r) begin
      dec_acc_r      <= tc_acc_r;
      dec_lookup_r   <= tc_lookup_r;
      dec_hit_r      <= tc_hit;
      dec_ways_r     <= tc_ways;
      dec_pred_r     <= i_cam_pred;
      dec_way_pred_r <= i_cam_way_pred;
      dec_rec_r      <= i_cam_rec_ways;
    end
  end

  // Select the hit entry
  always_comb begin
    hit_entry = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      hit_entry = hit_entry | (dec_ways_r[w] & {SF_ENTRY_W{dec_hit_r[w]}});
    end
  end

  assign hit     = |dec_hit_r;
  assign hit_way = WAY_W'(onehot_encode(onehot_vec_t'(dec_hit_r)));

  clb_hn_pipe_plan #(
    .NUM_CPU(NUM_CPU)
  ) u_plan (
    .i_req  (dec_acc_r.req),
    .i_hit  (hit),
    .i_entry(hit_entry),
    .o_plan (plan),
    .o_entry(plan_entry),
    .o_write(plan_write),
    .o_alloc(plan_alloc)
  );

  // Forward a predecessor that ends now: the new tracker is then the head
  always_comb begin
    pred = dec_pred_r;
    if (onehot_bit(onehot_vec_t'(i_end), onehot_idx_t'(dec_pred_r.htid))) begin
      pred.valid = 1'b0;
    end
  end

  // Choose a victim: an invalid way first, else a way that no live tracker keeps, from the
  // replacement pointer on
  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      way_invalid[w]   = !dec_ways_r[w].valid;
      way_usable[w]    = dec_ways_r[w].valid && !dec_rec_r[w];
      way_from_repl[w] = WAY_W'(w) >= repl_r;
    end
    usable_from_repl = way_usable & way_from_repl;
    if (usable_from_repl != '0) begin
      usable_pick = SF_WAYS'(onehot_lowest(onehot_vec_t'(usable_from_repl)));
    end else begin
      usable_pick = SF_WAYS'(onehot_lowest(onehot_vec_t'(way_usable)));
    end
    if (way_invalid != '0) begin
      victim_vec = SF_WAYS'(onehot_lowest(onehot_vec_t'(way_invalid)));
    end else begin
      victim_vec = usable_pick;
    end
    victim = WAY_W'(onehot_encode(onehot_vec_t'(victim_vec)));
  end

  always_comb begin
    victim_entry = '0;
    victim_pred  = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      victim_entry = victim_entry | (dec_ways_r[w] & {SF_ENTRY_W{victim_vec[w]}});
      victim_pred  = victim_pred | (dec_way_pred_r[w] & {$bits(hn_link_t){victim_vec[w]}});
    end
    if (onehot_bit(onehot_vec_t'(i_end), onehot_idx_t'(victim_pred.htid))) begin
      victim_pred.valid = 1'b0;
    end
    victim_holders = victim_entry.present;
  end

  // Park an allocating miss that finds no usable way or no tracker for its eviction
  assign miss_alloc = dec_valid_r && plan_alloc && !hit;
  assign park       = miss_alloc && (way_invalid == '0) && ((way_usable == '0) || !i_evt_valid);
  assign evt_take   = miss_alloc && (way_invalid == '0) && (way_usable != '0) && i_evt_valid;

  assign o_dec_valid  = dec_valid_r;
  assign o_dec_htid   = dec_acc_r.htid;
  assign o_park_valid = park;
  assign o_park       = dec_acc_r;
  assign o_evt_take   = evt_take;

  // Link the request into its line's chain
  always_comb begin
    o_alloc_valid = dec_valid_r && !park;
    o_alloc.req   = dec_acc_r.req;
    o_alloc.htid  = dec_acc_r.htid;
    o_alloc.plan  = plan;
    o_alloc.pred  = pred;
    o_alloc.rec   = plan_alloc;
    o_alloc.way   = MAX_WAY_W'(hit ? hit_way : victim);
  end

  // Link the eviction into the victim's chain
  always_comb begin
    o_evict_valid                = evt_take;
    o_evict                      = '0;
    o_evict.req.op               = HOP_SF_EVICT;
    o_evict.req.port             = cpu_port(0);
    o_evict.req.line             = {victim_entry.tag, dec_acc_r.req.line[0]};
    o_evict.htid                 = i_evt_htid;
    o_evict.plan.snp_op          = SNP_UNIQUE;
    o_evict.plan.snp_targets     = victim_holders;
    o_evict.plan.mrd             = MRD_NONE;
    o_evict.plan.mwr             = MWR_DIRTY;
    o_evict.plan.rsp             = PRSP_NONE;
    o_evict.plan.state           = CS_I;
    o_evict.pred                 = victim_pred;
    o_evict.way                  = MAX_WAY_W'(victim);
  end

  // Move the replacement pointer past each victim
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repl_r <= '0;
    end else if (evt_take) begin
      repl_r <= (victim == WAY_W'(SF_WAYS - 1)) ? '0 : victim + 1'b1;
    end
  end

  // Write the entry the transaction leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_write_r <= 1'b0;
      wr_evict_r <= 1'b0;
    end else begin
      wr_valid_r <= dec_valid_r;
      wr_write_r <= dec_valid_r && !park && plan_write;
      wr_evict_r <= evt_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_valid_r) begin
      wr_set_r   <= dec_set;
      wr_way_r   <= hit ? hit_way : victim;
      wr_entry_r <= plan_entry;
    end
  end

  assign o_sf_wr_valid    = wr_write_r;
  assign o_sf_wr_set      = wr_set_r;
  assign o_sf_wr_way      = wr_way_r;
  assign o_sf_wr_entry    = wr_entry_r;
  assign o_sf_evict_event = wr_evict_r;

`ifndef SYNTHESIS
  logic [MAX_CPU-1:0] requester;

  always_comb begin
    requester = '0;
    for (int c = 0; c < NUM_CPU; c++) begin
      requester[c] = dec_acc_r.req.port.cpu && (dec_acc_r.req.port.idx == PORT_IDX_W'(c));
    end
  end

  acc_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_acc_valid && !o_acc_ready) |=> i_acc_valid);
  sf_port_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sf_rd_valid && o_sf_wr_valid));
  set_hazard_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> !(tc_valid_r && (tc_set == acc_set)) && !(dec_valid_r && (dec_set == acc_set)) &&
    !(wr_valid_r && (wr_set_r == acc_set)));
  hit_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_valid_r |-> $onehot0(dec_hit_r));
  nosnoop_no_hit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dec_valid_r && !dec_lookup_r) |-> !hit && !plan_write);
  park_cache_read_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park |-> dec_lookup_r && plan_alloc);
  evt_offered_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_take |-> i_evt_valid);
  victim_not_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_take |-> ((victim_vec & dec_rec_r) == '0));
  victim_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_take |-> victim_entry.valid && (victim_holders != '0));
  victim_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_alloc && !park |-> $onehot(victim_vec));
  no_self_snoop_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> ((o_alloc.plan.snp_targets & requester) == '0));
  evict_other_line_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_alloc_valid && o_evict_valid) |-> (o_alloc.req.line != o_evict.req.line));
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_way_check
    way_in_set_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tc_valid_r && tc_ways[w].valid) |-> (tc_way_line[w][SET_W-1:0] == tc_set));
  end
`endif

endmodule

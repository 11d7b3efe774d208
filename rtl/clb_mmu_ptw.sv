// System MMU page table walker

module clb_mmu_ptw
  import clb_mmu_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int NUM_WALK = 4,
  parameter int NUM_CTX = 8,
  parameter int NUM_PORTS = 2
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // Configuration
  input  ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input  logic                                i_gen,
  output logic [1:0]                          o_gen_busy,
  input  logic                                i_inv_valid,

  // Walk requests from the queues
  input  logic [NUM_PORTS-1:0]                i_walk_valid,
  input  walk_req_t [NUM_PORTS-1:0]           i_walk_req,
  output logic [NUM_PORTS-1:0]                o_walk_ready,
  output logic [NUM_PORTS-1:0][WALK_ID_W-1:0] o_walk_slot,

  // Walk results
  output logic                                o_done_valid,
  output logic [WALK_ID_W-1:0]                o_done_slot,
  output walk_result_t                        o_done,

  // TLB probe and fill
  output logic                                o_probe_valid,
  output logic [CTX_W-1:0]                    o_probe_ctx,
  output logic [VPN_W-1:0]                    o_probe_vpn,
  input  logic                                i_probe_hit,
  output logic                                o_tlb_fill_valid,
  output tlb_entry_t                          o_tlb_fill,

  // Walk cache
  output logic                                o_wc_lookup_valid,
  output wc_lookup_t                          o_wc_lookup,
  input  logic                                i_wc_result_valid,
  input  wc_result_t                          i_wc_result,
  output logic                                o_wc_fill_valid,
  output wc_entry_t                           o_wc_fill,

  // Walk port
  output logic                                o_walk_arvalid,
  input  logic                                i_walk_arready,
  output logic [WALK_ID_W-1:0]                o_walk_arid,
  output logic [PA_W-1:0]                     o_walk_araddr,
  output logic [PROT_W-1:0]                   o_walk_arprot,
  input  logic                                i_walk_rvalid,
  output logic                                o_walk_rready,
  input  logic [WALK_ID_W-1:0]                i_walk_rid,
  input  logic [WALK_DATA_W-1:0]              i_walk_rdata,
  input  logic [RESP_W-1:0]                   i_walk_rresp,
  input  logic                                i_walk_rlast
);

  localparam int SLOT_W = WALK_ID_W;
  localparam int NUM_GEN = 2;

  // Register of one context, zero past NUM_CTX
  function automatic ctx_cfg_t cfg_of(input ctx_cfg_t [NUM_CTX-1:0] cfg, input logic [CTX_W-1:0] ctx);
    ctx_cfg_t pick;
    pick = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      pick = pick | (cfg[c] & {$bits(ctx_cfg_t) {ctx == CTX_W'(c)}});
    end
    return pick;
  endfunction

  // Slot status
  logic [NUM_WALK-1:0]                   slot_busy;
  logic [NUM_WALK-1:0]                   slot_joinable;
  logic [NUM_WALK-1:0]                   slot_live;
  logic [NUM_WALK-1:0][CTX_W-1:0]        slot_ctx;
  logic [NUM_WALK-1:0][VPN_W-1:0]        slot_vpn;
  logic [NUM_WALK-1:0]                   slot_gen;
  logic [NUM_WALK-1:0]                   slot_demand;
  logic [NUM_WALK-1:0]                   slot_stale;

  // Slot start and join
  logic [NUM_WALK-1:0]                   slot_start;
  logic [NUM_WALK-1:0]                   slot_start_pf;
  logic [NUM_WALK-1:0]                   slot_src_pf;
  logic [NUM_WALK-1:0]                   slot_join;

  // Slot requests and grants
  logic [NUM_WALK-1:0]                   slot_lookup_req;
  wc_lookup_t [NUM_WALK-1:0]             slot_lookup;
  logic [NUM_WALK-1:0]                   slot_lookup_done;
  logic [NUM_WALK-1:0]                   slot_read_req;
  logic [NUM_WALK-1:0][PA_W-1:0]         slot_read_addr;
  logic [NUM_WALK-1:0]                   slot_read_ns;
  logic [NUM_WALK-1:0]                   slot_read_valid;
  logic [NUM_WALK-1:0]                   slot_fill_req;
  wc_entry_t [NUM_WALK-1:0]              slot_fill;
  logic [NUM_WALK-1:0]                   slot_done_req;
  walk_result_t [NUM_WALK-1:0]           slot_result;

  // Request acceptance
  logic [NUM_PORTS-1:0][NUM_WALK-1:0]    join_match;
  logic [NUM_PORTS-1:0]                  demand_ok;
  logic [NUM_PORTS-1:0]                  hint_ok;
  logic [NUM_PORTS-1:0]                  port_req;
  logic [NUM_PORTS-1:0]                  port_grant;
  logic                                  port_valid;
  logic [NUM_WALK-1:0]                   free_vec;
  logic [NUM_WALK-1:0]                   free_first;
  logic [SLOT_W-1:0]                     free_idx;
  walk_req_t                             acc_req;
  ctx_cfg_t [NUM_PORTS-1:0]              port_cfg;
  ctx_cfg_t                              acc_cfg;
  logic                                  acc_demand;
  logic [NUM_WALK-1:0]                   acc_join_vec;
  logic                                  demand_start;

  // Prefetch
  logic [CTX_W-1:0]                      pf_check_ctx;
  logic                                  pf_start;
  logic [NUM_WALK-1:0]                   pf_pick;
  logic [CTX_W-1:0]                      pf_ctx;
  logic [VPN_W-1:0]                      pf_vpn;
  ctx_cfg_t                              pf_cfg;

  // Walk cache lookup port
  logic                                  lookup_valid;
  logic [NUM_WALK-1:0]                   lookup_grant;
  logic                                  lookup_valid_r;
  wc_lookup_t                            lookup_r;
  logic [SLOT_W-1:0]                     lookup_slot_r;
  logic [WC_LOOKUP_LAT-1:0]              wc_pipe_valid_r;
  logic [WC_LOOKUP_LAT-1:0][SLOT_W-1:0]  wc_pipe_slot_r;

  // Walk port
  logic [NUM_WALK-1:0]                   read_grant;
  logic [WALK_DATA_W-1:0]                r_data;
  logic                                  r_err;

  // Walk cache fill port
  logic                                  fill_valid;
  logic [NUM_WALK-1:0]                   fill_grant;
  logic                                  fill_valid_r;
  wc_entry_t                             fill_r;

  // Results
  logic                                  done_valid;
  logic [NUM_WALK-1:0]                   done_grant;
  walk_result_t                          done_result;
  logic                                  done_demand;
  logic                                  done_stale;
  logic [CTX_W-1:0]                      done_ctx;
  logic [VPN_W-1:0]                      done_vpn;
  logic                                  done_valid_r;
  logic [SLOT_W-1:0]                     done_slot_r;
  walk_result_t                          done_r;
  logic                                  tlb_fill_valid_r;
  tlb_entry_t                            tlb_fill_r;

  logic                                  unused_walk;

  // Match each request against the walks that it may join
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_WALK; s++) begin
        join_match[p][s] = slot_joinable[s] && (slot_ctx[s] == i_walk_req[p].ctx) && (slot_vpn[s] == i_walk_req[p].vpn);
      end
    end
  end

  // Find the lowest free slot for a demand walk
  assign free_vec   = ~slot_busy;
  assign free_first = free_vec & (~free_vec + 1'b1);
  assign free_idx   = SLOT_W'(onehot_encode(onehot_vec_t'(free_first)));

  // Serve demand requests ahead of hints
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      demand_ok[p] = i_walk_valid[p] && !i_walk_req[p].hint && ((|join_match[p]) || (|free_vec));
      hint_ok[p]   = i_walk_valid[p] && i_walk_req[p].hint;
    end
    port_req = (|demand_ok) ? demand_ok : hint_ok;
  end

  clb_mmu_ptw_rr #(
    .NUM(NUM_PORTS)
  ) u_port_rr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(port_req),
    .o_valid(port_valid),
    .o_grant(port_grant)
  );

  // Answer every port in the request cycle; a hint is always taken and may be dropped
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_walk_ready[p] = i_rst_n && (i_walk_req[p].hint || port_grant[p]);
      o_walk_slot[p]  = (|join_match[p]) ? SLOT_W'(onehot_encode(onehot_vec_t'(join_match[p]))) : free_idx;
    end
  end

  // Select the accepted request
  always_comb begin
    acc_req      = '0;
    acc_cfg      = '0;
    acc_join_vec = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p]  = cfg_of(i_ctx_cfg, i_walk_req[p].ctx);
      acc_req      = acc_req | (i_walk_req[p] & {$bits(walk_req_t){port_grant[p]}});
      acc_cfg      = acc_cfg | (port_cfg[p] & {$bits(ctx_cfg_t){port_grant[p]}});
      acc_join_vec = acc_join_vec | (join_match[p] & {NUM_WALK{port_grant[p]}});
    end
  end

  assign acc_demand   = |(port_grant & demand_ok);
  assign demand_start = acc_demand && !(|acc_join_vec);
  assign slot_join    = acc_demand ? acc_join_vec : '0;

  // Prefetch the next page of the accepted requests
  clb_mmu_ptw_prefetch #(
    .NUM_WALK(NUM_WALK),
    .NUM_PORTS(NUM_PORTS)
  ) u_prefetch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_accept(port_valid),
    .i_accept_pf_en(acc_cfg.pf_en),
    .i_accept_ctx(acc_req.ctx),
    .i_accept_vpn(acc_req.vpn),
    .o_check_ctx(pf_check_ctx),
    .i_check_cfg(cfg_of(i_ctx_cfg, pf_check_ctx)),
    .i_slot_free(free_vec),
    .i_slot_live(slot_live),
    .i_slot_ctx(slot_ctx),
    .i_slot_vpn(slot_vpn),
    .i_port_req(i_walk_req),
    .i_port_grant(port_grant),
    .i_demand_start(demand_start),
    .o_probe_valid(o_probe_valid),
    .o_probe_ctx(o_probe_ctx),
    .o_probe_vpn(o_probe_vpn),
    .i_probe_hit(i_probe_hit),
    .o_start(pf_start),
    .o_pick(pf_pick),
    .o_ctx(pf_ctx),
    .o_vpn(pf_vpn)
  );

  assign pf_cfg        = cfg_of(i_ctx_cfg, pf_ctx);
  assign slot_start_pf = pf_start ? pf_pick : '0;
  assign slot_start    = (demand_start ? free_first : '0) | slot_start_pf;

  // Steer the start data by slot occupancy alone: the lowest free slot takes a demand walk and the
  // highest, when it is another, a prefetch walk
  assign slot_src_pf = pf_pick & ~free_first;

  // Walk slots
  for (genvar s = 0; s < NUM_WALK; s++) begin : g_slot
    clb_mmu_ptw_slot #(
      .NUM_WALK(NUM_WALK)
    ) u_slot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(slot_start[s]),
      .i_start_ctx(slot_src_pf[s] ? pf_ctx : acc_req.ctx),
      .i_start_vpn(slot_src_pf[s] ? pf_vpn : acc_req.vpn),
      .i_start_demand(!slot_src_pf[s]),
      .i_start_cfg(slot_src_pf[s] ? pf_cfg : acc_cfg),
      .i_start_gen(i_gen),
      .i_join(slot_join[s]),
      .i_inv_valid(i_inv_valid),
      .o_busy(slot_busy[s]),
      .o_joinable(slot_joinable[s]),
      .o_live(slot_live[s]),
      .o_ctx(slot_ctx[s]),
      .o_vpn(slot_vpn[s]),
      .o_gen(slot_gen[s]),
      .o_demand(slot_demand[s]),
      .o_stale(slot_stale[s]),
      .o_lookup_req(slot_lookup_req[s]),
      .o_lookup(slot_lookup[s]),
      .i_lookup_grant(lookup_grant[s]),
      .i_lookup_done(slot_lookup_done[s]),
      .i_lookup_result(i_wc_result),
      .o_read_req(slot_read_req[s]),
      .o_read_addr(slot_read_addr[s]),
      .o_read_ns(slot_read_ns[s]),
      .i_read_grant(read_grant[s]),
      .i_read_valid(slot_read_valid[s]),
      .i_read_data(r_data),
      .i_read_err(r_err),
      .o_fill_req(slot_fill_req[s]),
      .o_fill(slot_fill[s]),
      .i_fill_grant(fill_grant[s]),
      .o_done_req(slot_done_req[s]),
      .o_result(slot_result[s]),
      .i_done_grant(done_grant[s])
    );
  end

  // Share the walk cache lookup port
  clb_mmu_ptw_rr #(
    .NUM(NUM_WALK)
  ) u_lookup_rr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(slot_lookup_req),
    .o_valid(lookup_valid),
    .o_grant(lookup_grant)
  );

  // Track which slot each lookup in the walk cache pipeline belongs to
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r  <= 1'b0;
      wc_pipe_valid_r <= '0;
    end else begin
      lookup_valid_r  <= lookup_valid;
      wc_pipe_valid_r <= {wc_pipe_valid_r[WC_LOOKUP_LAT-2:0], lookup_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_r <= '0;
    for (int s = 0; s < NUM_WALK; s++) begin
      if (lookup_grant[s]) begin
        lookup_r <= slot_lookup[s];
      end
    end
    lookup_slot_r  <= SLOT_W'(onehot_encode(onehot_vec_t'(lookup_grant)));
    wc_pipe_slot_r <= {wc_pipe_slot_r[WC_LOOKUP_LAT-2:0], lookup_slot_r};
  end

  assign o_wc_lookup_valid = lookup_valid_r;
  assign o_wc_lookup       = lookup_r;

  always_comb begin
    for (int s = 0; s < NUM_WALK; s++) begin
      slot_lookup_done[s] = wc_pipe_valid_r[WC_LOOKUP_LAT-1] && (wc_pipe_slot_r[WC_LOOKUP_LAT-1] == SLOT_W'(s));
    end
  end

  // Share the walk port
  clb_mmu_ptw_port #(
    .NUM_WALK(NUM_WALK)
  ) u_port (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_read_req(slot_read_req),
    .i_read_addr(slot_read_addr),
    .i_read_ns(slot_read_ns),
    .o_read_grant(read_grant),
    .o_read_valid(slot_read_valid),
    .o_read_data(r_data),
    .o_read_err(r_err),
    .o_walk_arvalid(o_walk_arvalid),
    .i_walk_arready(i_walk_arready),
    .o_walk_arid(o_walk_arid),
    .o_walk_araddr(o_walk_araddr),
    .o_walk_arprot(o_walk_arprot),
    .i_walk_rvalid(i_walk_rvalid),
    .o_walk_rready(o_walk_rready),
    .i_walk_rid(i_walk_rid),
    .i_walk_rdata(i_walk_rdata),
    .i_walk_rresp(i_walk_rresp),
    .i_walk_rlast(i_walk_rlast)
  );

  // Share the walk cache fill port
  clb_mmu_ptw_rr #(
    .NUM(NUM_WALK)
  ) u_fill_rr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(slot_fill_req),
    .o_valid(fill_valid),
    .o_grant(fill_grant)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
    end else begin
      fill_valid_r <= fill_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_valid) begin
      fill_r <= '0;
      for (int s = 0; s < NUM_WALK; s++) begin
        if (fill_grant[s]) begin
          fill_r <= slot_fill[s];
        end
      end
    end
  end

  // Drop a fill in the cycle of an invalidation, which makes its walk stale
  assign o_wc_fill_valid = fill_valid_r && !i_inv_valid;
  assign o_wc_fill       = fill_r;

  // Broadcast one finished walk a cycle
  clb_mmu_ptw_rr #(
    .NUM(NUM_WALK)
  ) u_done_rr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(slot_done_req),
    .o_valid(done_valid),
    .o_grant(done_grant)
  );

  always_comb begin
    done_result = '0;
    done_ctx    = '0;
    done_vpn    = '0;
    for (int s = 0; s < NUM_WALK; s++) begin
      done_result = done_result | (slot_result[s] & {$bits(walk_result_t){done_grant[s]}});
      done_ctx    = done_ctx | (slot_ctx[s] & {CTX_W{done_grant[s]}});
      done_vpn    = done_vpn | (slot_vpn[s] & {VPN_W{done_grant[s]}});
    end
    done_demand = |(done_grant & slot_demand);
    done_stale  = |(done_grant & slot_stale);
  end

  // A prefetch walk that nobody joined fills the TLB but is not broadcast
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r     <= 1'b0;
      tlb_fill_valid_r <= 1'b0;
    end else begin
      done_valid_r     <= done_valid && done_demand;
      tlb_fill_valid_r <= done_valid && !done_stale && (done_result.fault == FAULT_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_valid) begin
      done_slot_r <= SLOT_W'(onehot_encode(onehot_vec_t'(done_grant)));
      done_r      <= done_result;
      tlb_fill_r  <= '{
        ctx: done_ctx,
        vpn: done_vpn,
        ppn: done_result.ppn,
        size: done_result.size,
        s1_size: done_result.s1_size,
        perm: done_result.perm,
        used: done_demand
      };
    end
  end

  assign o_done_valid     = done_valid_r;
  assign o_done_slot      = done_slot_r;
  assign o_done           = done_r;
  assign o_tlb_fill_valid = tlb_fill_valid_r && !i_inv_valid;
  assign o_tlb_fill       = tlb_fill_r;

  // Walks in flight per generation
  always_comb begin
    for (int g = 0; g < NUM_GEN; g++) begin
      o_gen_busy[g] = |(slot_busy & (g[0] ? slot_gen : ~slot_gen));
    end
  end

  assign unused_walk = i_wc_result_valid;

`ifndef SYNTHESIS
  // The slot number fits ARID, and the prefetch pipeline expects a one-cycle probe
  if (NUM_WALK > MAX_WALK || NUM_WALK < 2) begin : g_num_walk_check
    $error("NUM_WALK must be 2 to MAX_WALK");
  end
  if (TLB_PROBE_LAT != 1 || WC_LOOKUP_LAT < 2) begin : g_latency_check
    $error("walker pipelines assume TLB_PROBE_LAT 1 and WC_LOOKUP_LAT 2 or more");
  end

  // A walk ends within this many cycles of its last descriptor read on the walk port; a walk that
  // reads again asks for its next read well within the looser progress bound
  localparam int WALK_END_BOUND = 2 * NUM_WALK + 6;
  localparam int WALK_STEP_BOUND = 4 * NUM_WALK + 8;

  logic                     dup_join;
  logic [NUM_WALK-1:0]      walk_armed_r;
  logic [NUM_WALK-1:0][7:0] walk_count_r;
  logic                     finish_r;
  logic [SLOT_W-1:0]        finish_slot_r;
  int                       pf_only;

  // Count the cycles from each slot's descriptor beat until it asks for another read or ends
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_WALK; s++) begin
      if (!i_rst_n || slot_read_req[s] || !slot_busy[s]) begin
        walk_armed_r[s] <= 1'b0;
        walk_count_r[s] <= '0;
      end else if (i_walk_rvalid && o_walk_rready && (i_walk_rid == SLOT_W'(s))) begin
        walk_armed_r[s] <= 1'b1;
        walk_count_r[s] <= 8'd1;
      end else if (walk_armed_r[s]) begin
        walk_count_r[s] <= walk_count_r[s] + 1'b1;
      end
    end
  end

  // Mark the cycle in which each walk, broadcast or not, leaves through the result register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_r <= 1'b0;
    end else begin
      finish_r <= done_valid;
    end
    finish_slot_r <= SLOT_W'(onehot_encode(onehot_vec_t'(done_grant)));
  end

  // Count the slots that only prefetch
  always_comb begin
    pf_only = 0;
    for (int s = 0; s < NUM_WALK; s++) begin
      pf_only += int'(slot_busy[s] && !slot_demand[s]);
    end
  end

  // Look for two joinable slots on one page
  always_comb begin
    dup_join = 1'b0;
    for (int s = 0; s < NUM_WALK; s++) begin
      for (int t = s + 1; t < NUM_WALK; t++) begin
        dup_join = dup_join || (slot_joinable[s] && slot_joinable[t] && (slot_ctx[s] == slot_ctx[t]) &&
                                (slot_vpn[s] == slot_vpn[t]));
      end
    end
  end

  for (genvar s = 0; s < NUM_WALK; s++) begin : g_walk_end
    walk_end_bound_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (walk_armed_r[s] && finish_r && (finish_slot_r == SLOT_W'(s))) |-> (walk_count_r[s] <= 8'(WALK_END_BOUND)));
    walk_step_bound_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_armed_r[s] |-> (walk_count_r[s] <= 8'(WALK_STEP_BOUND)));
  end

  one_accept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_grant));
  join_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(acc_join_vec));
  start_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_start & slot_busy) == '0);
  start_one_source_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(demand_start && |(free_first & slot_start_pf)));
  start_source_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_start_pf & ~slot_src_pf) == '0);
  no_dup_walk_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dup_join);
  wc_result_timing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wc_result_valid == wc_pipe_valid_r[WC_LOOKUP_LAT-1]);
  done_slot_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> (32'(o_done_slot) < NUM_WALK));
  prefetch_leaves_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_only < NUM_WALK);
  fill_no_fault_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tlb_fill_valid |-> (o_done.fault == FAULT_NONE));
`endif

endmodule

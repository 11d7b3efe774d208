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
  localparam int SZ_CALC_W = 7;
  localparam int COUNT_W = $clog2(NUM_WALK + 1);
  localparam int PF_DEPTH = NUM_WALK;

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
  logic [COUNT_W-1:0]                    free_count;
  walk_req_t                             acc_req;
  ctx_cfg_t [NUM_PORTS-1:0]              port_cfg;
  ctx_cfg_t                              acc_cfg;
  logic                                  acc_demand;
  logic [NUM_WALK-1:0]                   acc_join_vec;
  logic                                  demand_start;

  // Prefetch pipeline: range check, TLB probe, start
  logic                                  pf1_valid_r;
  logic [CTX_W-1:0]                      pf1_ctx_r;
  logic [VPN_W-1:0]                      pf1_vpn_r;
  ctx_cfg_t                              pf1_cfg;
  logic [SZ_CALC_W-1:0]                  pf1_page_bits;
  logic [VPN_W-1:0]                      pf1_low;
  logic                                  pf1_in_range;
  logic                                  pf2_valid_r;
  logic [CTX_W-1:0]                      pf2_ctx_r;
  logic [VPN_W-1:0]                      pf2_vpn_r;
  logic                                  pf2_dup;
  logic                                  pf_push;
  logic                                  pf_pop;
  logic [PF_DEPTH-1:0]                   pf_valid_r;
  logic [PF_DEPTH-1:0][CTX_W-1:0]        pf_ctx_r;
  logic [PF_DEPTH-1:0][VPN_W-1:0]        pf_vpn_r;
  logic [PF_DEPTH-1:0]                   pf_valid_nxt;
  logic [PF_DEPTH-1:0][CTX_W-1:0]        pf_ctx_nxt;
  logic [PF_DEPTH-1:0][VPN_W-1:0]        pf_vpn_nxt;
  logic [PF_DEPTH-1:0]                   pf_insert;
  logic                                  pf3_valid_r;
  logic [CTX_W-1:0]                      pf3_ctx_r;
  logic [VPN_W-1:0]                      pf3_vpn_r;
  ctx_cfg_t                              pf3_cfg;
  logic                                  pf3_walking;
  logic [NUM_PORTS-1:0]                  pf3_port_match;
  logic                                  pf3_same_demand;
  logic                                  pf_start;
  logic [NUM_WALK-1:0]                   pf_pick;

  // Walk cache lookup port
  logic                                  lookup_valid;
  logic [NUM_WALK-1:0]                   lookup_grant;
  logic                                  lookup_valid_r;
  wc_lookup_t                            lookup_r;
  logic [SLOT_W-1:0]                     lookup_slot_r;
  logic [WC_LOOKUP_LAT-1:0]              wc_pipe_valid_r;
  logic [WC_LOOKUP_LAT-1:0][SLOT_W-1:0]  wc_pipe_slot_r;

  // Walk port
  logic                                  ar_free;
  logic                                  read_valid;
  logic [NUM_WALK-1:0]                   read_grant;
  logic                                  ar_valid_r;
  logic [SLOT_W-1:0]                     ar_id_r;
  logic [PA_W-1:0]                       ar_addr_r;
  logic                                  ar_ns_r;
  logic                                  rready_r;
  logic                                  r_valid_r;
  logic [SLOT_W-1:0]                     r_id_r;
  logic [WALK_DATA_W-1:0]                r_data_r;
  logic                                  r_err_r;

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

  always_comb begin
    free_count = '0;
    for (int s = 0; s < NUM_WALK; s++) begin
      free_count = free_count + COUNT_W'(free_vec[s]);
    end
  end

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

  // Take the next page of every accepted request of a prefetching context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf1_valid_r <= 1'b0;
      pf2_valid_r <= 1'b0;
      pf3_valid_r <= 1'b0;
    end else begin
      pf1_valid_r <= port_valid && acc_cfg.pf_en;
      pf2_valid_r <= pf1_valid_r && pf1_in_range;
      pf3_valid_r <= pf_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    pf1_ctx_r <= acc_req.ctx;
    pf1_vpn_r <= acc_req.vpn;
    pf2_ctx_r <= pf1_ctx_r;
    pf2_vpn_r <= pf1_vpn_r + 1'b1;
    pf3_ctx_r <= pf_ctx_r[0];
    pf3_vpn_r <= pf_vpn_r[0];
  end

  // Keep the next page inside the context's input range
  always_comb begin
    pf1_cfg = cfg_of(i_ctx_cfg, pf1_ctx_r);
    if (pf1_cfg.s1_en) begin
      pf1_page_bits = SZ_CALC_W'(VA_W + 16 - PAGE_OFS_W) - SZ_CALC_W'(clamp_size_field(pf1_cfg.t0sz, T0SZ_MIN, T0SZ_MAX));
    end else if (pf1_cfg.s2_en) begin
      pf1_page_bits = SZ_CALC_W'(VA_W + 16 - PAGE_OFS_W) - SZ_CALC_W'(clamp_size_field(pf1_cfg.vt0sz, VT0SZ_MIN, VT0SZ_MAX));
    end else begin
      pf1_page_bits = SZ_CALC_W'(PPN_W);
    end
    pf1_low      = ~({VPN_W{1'b1}} << pf1_page_bits);
    pf1_in_range = ((pf1_vpn_r & ~pf1_low) == '0) && ((pf1_vpn_r & pf1_low) != pf1_low);
  end

  // Skip a page that already waits for a probe
  always_comb begin
    pf2_dup = pf3_valid_r && (pf3_ctx_r == pf2_ctx_r) && (pf3_vpn_r == pf2_vpn_r);
    for (int i = 0; i < PF_DEPTH; i++) begin
      pf2_dup = pf2_dup || (pf_valid_r[i] && (pf_ctx_r[i] == pf2_ctx_r) && (pf_vpn_r[i] == pf2_vpn_r));
    end
  end

  assign pf_push = pf2_valid_r && !pf2_dup;

  // Hold prefetch pages until two slots are free, counting the one that the page in the start stage
  // may take, since they come in bursts when every slot is busy with the demand walks of the same
  // page crossings; the oldest page is dropped on overflow
  assign pf_pop = pf_valid_r[0] && (free_count >= COUNT_W'(2) + COUNT_W'(pf3_valid_r));

  always_comb begin
    pf_valid_nxt = pf_valid_r;
    pf_ctx_nxt   = pf_ctx_r;
    pf_vpn_nxt   = pf_vpn_r;
    if (pf_pop || (pf_push && pf_valid_r[PF_DEPTH-1])) begin
      pf_valid_nxt = pf_valid_r >> 1;
      pf_ctx_nxt   = pf_ctx_r >> CTX_W;
      pf_vpn_nxt   = pf_vpn_r >> VPN_W;
    end
    pf_insert = pf_push ? (~pf_valid_nxt & (pf_valid_nxt + 1'b1)) : '0;
    for (int i = 0; i < PF_DEPTH; i++) begin
      if (pf_insert[i]) begin
        pf_valid_nxt[i] = 1'b1;
        pf_ctx_nxt[i]   = pf2_ctx_r;
        pf_vpn_nxt[i]   = pf2_vpn_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_valid_r <= '0;
    end else begin
      pf_valid_r <= pf_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pf_ctx_r <= pf_ctx_nxt;
    pf_vpn_r <= pf_vpn_nxt;
  end

  // Probe the TLB for the oldest page
  assign o_probe_valid = pf_pop;
  assign o_probe_ctx   = pf_ctx_r[0];
  assign o_probe_vpn   = pf_vpn_r[0];

  // Compare each port with the prefetch page ahead of the grant, to keep it off the start path
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pf3_port_match[p] = (i_walk_req[p].ctx == pf3_ctx_r) && (i_walk_req[p].vpn == pf3_vpn_r);
    end
  end

  // Start a prefetch walk only with another slot left free for demand walks
  always_comb begin
    pf3_walking = 1'b0;
    pf_pick     = '0;
    for (int s = 0; s < NUM_WALK; s++) begin
      pf3_walking = pf3_walking || (slot_live[s] && (slot_ctx[s] == pf3_ctx_r) && (slot_vpn[s] == pf3_vpn_r));
      if (free_vec[s]) begin
        pf_pick = NUM_WALK'(1) << s;
      end
    end
    pf3_same_demand = demand_start && (|(port_grant & pf3_port_match));
    pf_start        = pf3_valid_r && !i_probe_hit && !pf3_walking && !pf3_same_demand &&
                      (free_count >= COUNT_W'(2 + 32'(demand_start)));
  end

  assign pf3_cfg       = cfg_of(i_ctx_cfg, pf3_ctx_r);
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
      .i_start_ctx(slot_src_pf[s] ? pf3_ctx_r : acc_req.ctx),
      .i_start_vpn(slot_src_pf[s] ? pf3_vpn_r : acc_req.vpn),
      .i_start_demand(!slot_src_pf[s]),
      .i_start_cfg(slot_src_pf[s] ? pf3_cfg : acc_cfg),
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
      .i_read_data(r_data_r),
      .i_read_err(r_err_r),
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

  // Share the walk port AR, registered
  assign ar_free = !ar_valid_r || i_walk_arready;

  clb_mmu_ptw_rr #(
    .NUM(NUM_WALK)
  ) u_read_rr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(slot_read_req & {NUM_WALK{ar_free}}),
    .o_valid(read_valid),
    .o_grant(read_grant)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (read_valid) begin
      ar_valid_r <= 1'b1;
    end else if (i_walk_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid) begin
      ar_id_r   <= SLOT_W'(onehot_encode(onehot_vec_t'(read_grant)));
      ar_addr_r <= '0;
      ar_ns_r   <= 1'b0;
      for (int s = 0; s < NUM_WALK; s++) begin
        if (read_grant[s]) begin
          ar_addr_r <= slot_read_addr[s];
          ar_ns_r   <= slot_read_ns[s];
        end
      end
    end
  end

  assign o_walk_arvalid = ar_valid_r;
  assign o_walk_arid    = ar_id_r;
  assign o_walk_araddr  = ar_addr_r;
  assign o_walk_arprot  = {1'b0, ar_ns_r, 1'b1};

  // Register every R beat; each slot has at most one read outstanding, so R is never stalled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rready_r  <= 1'b1;
      r_valid_r <= i_walk_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_walk_rvalid && rready_r) begin
      r_id_r   <= i_walk_rid;
      r_data_r <= i_walk_rdata;
      r_err_r  <= i_walk_rresp[1];
    end
  end

  assign o_walk_rready = rready_r;

  always_comb begin
    for (int s = 0; s < NUM_WALK; s++) begin
      slot_read_valid[s] = r_valid_r && (r_id_r == SLOT_W'(s));
    end
  end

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

  assign unused_walk = ^{i_wc_result_valid, i_walk_rlast, i_walk_rresp[0], pf1_cfg};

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
  ar_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_walk_arvalid && !i_walk_arready) |=> (o_walk_arvalid && $stable(
    {o_walk_arid, o_walk_araddr, o_walk_arprot}
  )));
  ar_slot_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_arvalid |-> (32'(o_walk_arid) < NUM_WALK));
  r_single_beat_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_rvalid |-> i_walk_rlast);
  r_slot_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_rvalid |-> (32'(i_walk_rid) < NUM_WALK));
  done_slot_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> (32'(o_done_slot) < NUM_WALK));
  prefetch_queue_packed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((pf_valid_r + 1'b1) & pf_valid_r) == '0);
  prefetch_leaves_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_only < NUM_WALK);
  fill_no_fault_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tlb_fill_valid |-> (o_done.fault == FAULT_NONE));
`endif

endmodule

// Walker prefetch of the next page

module clb_mmu_ptw_prefetch
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WALK = 4,
  parameter int NUM_PORTS = 2
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,

  // Accepted requests
  input  logic                           i_accept,
  input  logic                           i_accept_pf_en,
  input  logic [CTX_W-1:0]               i_accept_ctx,
  input  logic [VPN_W-1:0]               i_accept_vpn,

  // Context of the page in the range check
  output logic [CTX_W-1:0]               o_check_ctx,
  input  ctx_cfg_t                       i_check_cfg,

  // Slots and demand starts
  input  logic [NUM_WALK-1:0]            i_slot_free,
  input  logic [NUM_WALK-1:0]            i_slot_live,
  input  logic [NUM_WALK-1:0][CTX_W-1:0] i_slot_ctx,
  input  logic [NUM_WALK-1:0][VPN_W-1:0] i_slot_vpn,
  input  walk_req_t [NUM_PORTS-1:0]      i_port_req,
  input  logic [NUM_PORTS-1:0]           i_port_grant,
  input  logic                           i_demand_start,

  // TLB probe
  output logic                           o_probe_valid,
  output logic [CTX_W-1:0]               o_probe_ctx,
  output logic [VPN_W-1:0]               o_probe_vpn,
  input  logic                           i_probe_hit,

  // Prefetch walk start
  output logic                           o_start,
  output logic [NUM_WALK-1:0]            o_pick,
  output logic [CTX_W-1:0]               o_ctx,
  output logic [VPN_W-1:0]               o_vpn
);

  localparam int SZ_CALC_W = 7;
  localparam int COUNT_W = $clog2(NUM_WALK + 1);
  localparam int PF_DEPTH = NUM_WALK;

  logic [COUNT_W-1:0]             free_count;

  // Range check, TLB probe, start
  logic                           pf1_valid_r;
  logic [CTX_W-1:0]               pf1_ctx_r;
  logic [VPN_W-1:0]               pf1_vpn_r;
  logic [SZ_CALC_W-1:0]           pf1_page_bits;
  logic [VPN_W-1:0]               pf1_low;
  logic                           pf1_in_range;
  logic                           pf2_valid_r;
  logic [CTX_W-1:0]               pf2_ctx_r;
  logic [VPN_W-1:0]               pf2_vpn_r;
  logic                           pf2_dup;
  logic                           pf_push;
  logic                           pf_pop;
  logic [PF_DEPTH-1:0]            pf_valid_r;
  logic [PF_DEPTH-1:0][CTX_W-1:0] pf_ctx_r;
  logic [PF_DEPTH-1:0][VPN_W-1:0] pf_vpn_r;
  logic [PF_DEPTH-1:0]            pf_valid_nxt;
  logic [PF_DEPTH-1:0][CTX_W-1:0] pf_ctx_nxt;
  logic [PF_DEPTH-1:0][VPN_W-1:0] pf_vpn_nxt;
  logic [PF_DEPTH-1:0]            pf_insert;
  logic                           pf3_valid_r;
  logic [CTX_W-1:0]               pf3_ctx_r;
  logic [VPN_W-1:0]               pf3_vpn_r;
  logic                           pf3_walking;
  logic [NUM_PORTS-1:0]           pf3_port_match;
  logic                           pf3_same_demand;

  logic                           unused_fields;

  // Count the free slots
  always_comb begin
    free_count = '0;
    for (int s = 0; s < NUM_WALK; s++) begin
      free_count = free_count + COUNT_W'(i_slot_free[s]);
    end
  end

  // Take the next page of every accepted request of a prefetching context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf1_valid_r <= 1'b0;
      pf2_valid_r <= 1'b0;
      pf3_valid_r <= 1'b0;
    end else begin
      pf1_valid_r <= i_accept && i_accept_pf_en;
      pf2_valid_r <= pf1_valid_r && pf1_in_range;
      pf3_valid_r <= pf_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    pf1_ctx_r <= i_accept_ctx;
    pf1_vpn_r <= i_accept_vpn;
    pf2_ctx_r <= pf1_ctx_r;
    pf2_vpn_r <= pf1_vpn_r + 1'b1;
    pf3_ctx_r <= pf_ctx_r[0];
    pf3_vpn_r <= pf_vpn_r[0];
  end

  // Keep the next page inside the context's input range
  assign o_check_ctx = pf1_ctx_r;

  always_comb begin
    if (i_check_cfg.s1_en) begin
      pf1_page_bits = SZ_CALC_W'(VA_W + 16 - PAGE_OFS_W) - SZ_CALC_W'(clamp_size_field(i_check_cfg.t0sz, T0SZ_MIN, T0SZ_MAX));
    end else if (i_check_cfg.s2_en) begin
      pf1_page_bits = SZ_CALC_W'(VA_W + 16 - PAGE_OFS_W) - SZ_CALC_W'(clamp_size_field(i_check_cfg.vt0sz, VT0SZ_MIN, VT0SZ_MAX));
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
      pf3_port_match[p] = (i_port_req[p].ctx == pf3_ctx_r) && (i_port_req[p].vpn == pf3_vpn_r);
    end
  end

  // Start a prefetch walk only with another slot left free for demand walks
  always_comb begin
    pf3_walking = 1'b0;
    o_pick      = '0;
    for (int s = 0; s < NUM_WALK; s++) begin
      pf3_walking = pf3_walking || (i_slot_live[s] && (i_slot_ctx[s] == pf3_ctx_r) && (i_slot_vpn[s] == pf3_vpn_r));
      if (i_slot_free[s]) begin
        o_pick = NUM_WALK'(1) << s;
      end
    end
    pf3_same_demand = i_demand_start && (|(i_port_grant & pf3_port_match));
    o_start         = pf3_valid_r && !i_probe_hit && !pf3_walking && !pf3_same_demand &&
                      (free_count >= COUNT_W'(2 + 32'(i_demand_start)));
  end

  assign o_ctx = pf3_ctx_r;
  assign o_vpn = pf3_vpn_r;

  // Fields of the context and request words left unread
  assign unused_fields = ^{i_check_cfg, i_port_req};

`ifndef SYNTHESIS
  prefetch_queue_packed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((pf_valid_r + 1'b1) & pf_valid_r) == '0);
  start_has_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> ((o_pick & i_slot_free) != '0));
`endif

endmodule

// Page table walk slot

module clb_mmu_ptw_slot
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WALK = 4
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Start and join
  input  logic                   i_start,
  input  logic [CTX_W-1:0]       i_start_ctx,
  input  logic [VPN_W-1:0]       i_start_vpn,
  input  logic                   i_start_demand,
  input  ctx_cfg_t               i_start_cfg,
  input  logic                   i_start_gen,
  input  logic                   i_join,
  input  logic                   i_inv_valid,

  // Status
  output logic                   o_busy,
  output logic                   o_joinable,
  output logic                   o_live,
  output logic [CTX_W-1:0]       o_ctx,
  output logic [VPN_W-1:0]       o_vpn,
  output logic                   o_gen,
  output logic                   o_demand,
  output logic                   o_stale,

  // Walk cache lookup
  output logic                   o_lookup_req,
  output wc_lookup_t             o_lookup,
  input  logic                   i_lookup_grant,
  input  logic                   i_lookup_done,
  input  wc_result_t             i_lookup_result,

  // Descriptor read
  output logic                   o_read_req,
  output logic [PA_W-1:0]        o_read_addr,
  output logic                   o_read_ns,
  input  logic                   i_read_grant,
  input  logic                   i_read_valid,
  input  logic [WALK_DATA_W-1:0] i_read_data,
  input  logic                   i_read_err,

  // Walk cache fill
  output logic                   o_fill_req,
  output wc_entry_t              o_fill,
  input  logic                   i_fill_grant,

  // Result
  output logic                   o_done_req,
  output walk_result_t           o_result,
  input  logic                   i_done_grant
);

  localparam int LEVEL_W = 2;
  localparam int AP_W = 2;

  localparam logic [LEVEL_W-1:0] LEVEL_0 = 2'd0;

  // Cycles from a descriptor reaching the slot to its release, with no further read
  localparam int DONE_BOUND = 2 * NUM_WALK + 5;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_INIT,
    ST_S1_LOOKUP,
    ST_S1_LOOKUP_WAIT,
    ST_S1_READ,
    ST_S1_WAIT,
    ST_S2_START,
    ST_S2_LOOKUP,
    ST_S2_LOOKUP_WAIT,
    ST_S2_READ,
    ST_S2_WAIT,
    ST_DONE,
    ST_BCAST
  } slot_state_e;

  typedef struct packed {
    fault_e             kind;
    logic               stage2;
    logic [LEVEL_W-1:0] level;
    logic               s1walk;
  } slot_fault_t;

  // Slot state
  slot_state_e         state_r;
  slot_state_e         state_nxt;
  logic [CTX_W-1:0]    ctx_r;
  logic [VPN_W-1:0]    vpn_r;
  logic                demand_r;
  logic                demand_nxt;
  logic                stale_r;
  logic                stale_nxt;
  logic                gen_r;

  // Context snapshot
  logic                s1_en_r;
  logic                s2_en_r;
  logic                ns_r;
  logic [SZ_W-1:0]     t0sz_r;
  logic [SZ_W-1:0]     vt0sz_r;
  logic [1:0]          sl0_r;
  logic [IPA_W-1:0]    ttbr_r;
  logic [IPA_W-1:0]    ttbr_nxt;
  logic [PA_W-1:0]     vttbr_r;
  logic [PA_W-1:0]     vttbr_nxt;
  logic [LEVEL_W-1:0]  s1_root_level_r;
  logic [LEVEL_W-1:0]  s1_root_level_nxt;
  logic [LEVEL_W-1:0]  s2_root_level_r;
  logic [LEVEL_W-1:0]  s2_root_level_nxt;
  logic                s2_cfg_bad_r;
  logic                s2_cfg_bad_nxt;
  logic [PPN_W-1:0]    ipa_limit_r;
  logic [PPN_W-1:0]    ipa_limit_nxt;

  // Stage-1 walk
  logic [LEVEL_W-1:0]  s1_level_r;
  logic [LEVEL_W-1:0]  s1_level_nxt;
  logic [AP_W-1:0]     s1_ap_r;
  logic [AP_W-1:0]     s1_ap_nxt;
  logic                s1_pxn_r;
  logic                s1_pxn_nxt;
  logic                s1_uxn_r;
  logic                s1_uxn_nxt;
  logic [PPN_W-1:0]    ipa_ppn_r;
  logic [PPN_W-1:0]    ipa_ppn_nxt;

  // Stage-2 walk
  logic                s2_table_r;
  logic                s2_table_nxt;
  logic [IPA_W-1:0]    s2_ipa_r;
  logic [IPA_W-1:0]    s2_ipa_nxt;
  logic [LEVEL_W-1:0]  s2_level_r;
  logic [LEVEL_W-1:0]  s2_level_nxt;
  logic [AP_W-1:0]     s2_ap_r;
  logic [AP_W-1:0]     s2_ap_nxt;
  logic                s2_xn_r;
  logic                s2_xn_nxt;
  logic [PPN_W-1:0]    ppn_r;
  logic [PPN_W-1:0]    ppn_nxt;

  // Read address and fault
  logic [PA_W-1:0]     araddr_r;
  logic [PA_W-1:0]     araddr_nxt;
  slot_fault_t         fault_r;
  slot_fault_t         fault_nxt;

  // Walk cache fills
  logic                fill_pending;
  logic                s1_table;
  logic                s2_table;
  logic                s2_leaf;
  logic                s1_read;
  logic                stale_now;
  logic                va_wide;
  logic                s2_va_wide;

  // Descriptor decode
  fault_e              desc_fault;
  logic                desc_table;
  logic [PPN_W-1:0]    desc_oa;
  logic [PPN_W-1:0]    desc_block;
  logic [PPN_W-1:0]    s1_leaf_ppn;

  // Next table step of each stage
  logic                s1_step;
  logic [LEVEL_W-1:0]  s1_step_level;
  logic [IPA_W-1:0]    s1_base;
  logic                s1_base_pa;
  logic [LEVEL_BITS+2:0] s1_offset;
  logic                s2_step;
  logic [LEVEL_W-1:0]  s2_step_level;
  logic [PA_W-1:0]     s2_base;
  logic [LEVEL_BITS+6:0] s2_offset;

  // Stage-2 leaf, from the walk cache or a descriptor
  logic                leaf_found;
  logic [LEVEL_W-1:0]  leaf_level;
  logic [PPN_W-1:0]    leaf_ppn;
  logic [AP_W-1:0]     leaf_ap;
  logic                leaf_xn;

  // Result
  page_size_e          size;
  page_size_e          s1_size;

  logic                unused_cfg;

  // With stage 1 off the VA is the IPA, so VA bits above 39 lie beyond every IPA size
  assign s2_va_wide = !s1_en_r && (|vpn_r[VPN_W-1:PPN_W]);
  assign stale_now  = stale_r || i_inv_valid;

  // Derive the start levels, table alignment and input limits from the snapshot
  clb_mmu_ptw_cfg u_cfg (
    .i_t0sz(t0sz_r),
    .i_vt0sz(vt0sz_r),
    .i_sl0(sl0_r),
    .i_ttbr(ttbr_r),
    .i_vttbr(vttbr_r),
    .i_vpn(vpn_r),
    .o_va_wide(va_wide),
    .o_s1_root_level(s1_root_level_nxt),
    .o_ttbr(ttbr_nxt),
    .o_s2_root_level(s2_root_level_nxt),
    .o_s2_cfg_bad(s2_cfg_bad_nxt),
    .o_vttbr(vttbr_nxt),
    .o_ipa_limit(ipa_limit_nxt)
  );

  // Decode the descriptor and the next table of each stage
  clb_mmu_ptw_step u_step (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_s1_lookup((state_r == ST_S1_LOOKUP_WAIT) && i_lookup_done),
    .i_s2_lookup((state_r == ST_S2_LOOKUP_WAIT) && i_lookup_done),
    .i_s2_read(state_r == ST_S2_WAIT),
    .i_s1_en(s1_en_r),
    .i_s2_en(s2_en_r),
    .i_vpn(vpn_r),
    .i_s2_page(s2_ipa_r[IPA_W-1:PAGE_OFS_W]),
    .i_s1_level(s1_level_r),
    .i_s2_level(s2_level_r),
    .i_s1_root_level(s1_root_level_r),
    .i_s2_root_level(s2_root_level_r),
    .i_ttbr(ttbr_r),
    .i_vttbr(vttbr_r),
    .i_lookup_result(i_lookup_result),
    .i_data(i_read_data),
    .i_err(i_read_err),
    .o_fault(desc_fault),
    .o_table(desc_table),
    .o_oa(desc_oa),
    .o_block(desc_block),
    .o_s1_leaf_ppn(s1_leaf_ppn),
    .o_s1_level(s1_step_level),
    .o_s1_base(s1_base),
    .o_s1_pa(s1_base_pa),
    .o_s1_offset(s1_offset),
    .o_s2_level(s2_step_level),
    .o_s2_base(s2_base),
    .o_s2_offset(s2_offset),
    .o_leaf_level(leaf_level),
    .o_leaf_ppn(leaf_ppn),
    .o_leaf_ap(leaf_ap),
    .o_leaf_xn(leaf_xn),
    .o_size(size),
    .o_s1_size(s1_size)
  );

  // Find the descriptors that walk on or end a stage
  assign s1_table   = (state_r == ST_S1_WAIT) && i_read_valid && (desc_fault == FAULT_NONE) && desc_table;
  assign s2_table   = (state_r == ST_S2_WAIT) && i_read_valid && (desc_fault == FAULT_NONE) && desc_table;
  assign s2_leaf    = (state_r == ST_S2_WAIT) && i_read_valid && (desc_fault == FAULT_NONE) && !desc_table;
  assign leaf_found = s2_leaf || ((state_r == ST_S2_LOOKUP_WAIT) && i_lookup_done && i_lookup_result.leaf_hit);
  assign s1_read    = leaf_found && s2_table_r && leaf_ap[0];

  // Sequence the walk
  always_comb begin
    state_nxt    = state_r;
    demand_nxt   = demand_r || i_join;
    stale_nxt    = stale_r || (i_inv_valid && (state_r != ST_IDLE));
    s1_level_nxt = s1_level_r;
    s1_ap_nxt    = s1_ap_r;
    s1_pxn_nxt   = s1_pxn_r;
    s1_uxn_nxt   = s1_uxn_r;
    ipa_ppn_nxt  = ipa_ppn_r;
    s2_table_nxt = s2_table_r;
    s2_ipa_nxt   = s2_ipa_r;
    s2_level_nxt = s2_level_r;
    s2_ap_nxt    = s2_ap_r;
    s2_xn_nxt    = s2_xn_r;
    ppn_nxt      = ppn_r;
    araddr_nxt   = araddr_r;
    fault_nxt    = fault_r;
    s1_step      = 1'b0;
    s2_step      = 1'b0;

    case (state_r)
      ST_INIT: begin
        if (!s1_en_r && !s2_en_r && (|vpn_r[VPN_W-1:PPN_W])) begin
          fault_nxt = '{kind: FAULT_ADDR_SIZE, stage2: 1'b0, level: LEVEL_0, s1walk: 1'b0};
          state_nxt = ST_DONE;
        end else if (s1_en_r && va_wide) begin
          fault_nxt = '{kind: FAULT_ADDR_SIZE, stage2: 1'b0, level: LEVEL_0, s1walk: 1'b0};
          state_nxt = ST_DONE;
        end else if (s1_en_r) begin
          state_nxt = ST_S1_LOOKUP;
        end else if (s2_en_r) begin
          ipa_ppn_nxt  = vpn_r[PPN_W-1:0];
          s2_ipa_nxt   = {vpn_r[PPN_W-1:0], PAGE_OFS_W'(0)};
          s2_table_nxt = 1'b0;
          state_nxt    = ST_S2_START;
        end else begin
          ipa_ppn_nxt = vpn_r[PPN_W-1:0];
          ppn_nxt     = vpn_r[PPN_W-1:0];
          state_nxt   = ST_DONE;
        end
      end

      ST_S1_LOOKUP: begin
        if (i_lookup_grant) begin
          state_nxt = ST_S1_LOOKUP_WAIT;
        end
      end

      ST_S1_LOOKUP_WAIT: begin
        s1_step = i_lookup_done;
      end

      ST_S1_READ: begin
        if (i_read_grant) begin
          state_nxt = ST_S1_WAIT;
        end
      end

      ST_S1_WAIT: begin
        if (i_read_valid && (desc_fault != FAULT_NONE)) begin
          fault_nxt = '{kind: desc_fault, stage2: 1'b0, level: s1_level_r, s1walk: 1'b0};
          state_nxt = ST_DONE;
        end else if (s1_table) begin
          s1_step = 1'b1;
        end else if (i_read_valid) begin
          s1_ap_nxt   = i_read_data[DESC_AP_HI:DESC_AP_LO];
          s1_pxn_nxt  = i_read_data[DESC_PXN];
          s1_uxn_nxt  = i_read_data[DESC_XN];
          ipa_ppn_nxt = s1_leaf_ppn;
          if (s2_en_r) begin
            s2_ipa_nxt   = {s1_leaf_ppn, PAGE_OFS_W'(0)};
            s2_table_nxt = 1'b0;
            state_nxt    = ST_S2_START;
          end else begin
            ppn_nxt   = s1_leaf_ppn;
            state_nxt = ST_DONE;
          end
        end
      end

      ST_S2_START: begin
        if (s2_cfg_bad_r) begin
          fault_nxt = '{kind: FAULT_TRANSLATION, stage2: 1'b1, level: LEVEL_0, s1walk: s2_table_r};
          state_nxt = ST_DONE;
        end else if ((|(s2_ipa_r[IPA_W-1:PAGE_OFS_W] & ipa_limit_r)) || s2_va_wide) begin
          fault_nxt = '{kind: FAULT_ADDR_SIZE, stage2: 1'b1, level: LEVEL_0, s1walk: s2_table_r};
          state_nxt = ST_DONE;
        end else begin
          state_nxt = ST_S2_LOOKUP;
        end
      end

      ST_S2_LOOKUP: begin
        if (i_lookup_grant) begin
          state_nxt = ST_S2_LOOKUP_WAIT;
        end
      end

      // Take a cached leaf, else walk from the deepest cached table
      ST_S2_LOOKUP_WAIT: begin
        s2_step = i_lookup_done && !i_lookup_result.leaf_hit;
      end

      ST_S2_READ: begin
        if (i_read_grant) begin
          state_nxt = ST_S2_WAIT;
        end
      end

      ST_S2_WAIT: begin
        if (i_read_valid && (desc_fault != FAULT_NONE)) begin
          fault_nxt = '{kind: desc_fault, stage2: 1'b1, level: s2_level_r, s1walk: s2_table_r};
          state_nxt = ST_DONE;
        end else if (s2_table) begin
          s2_step = 1'b1;
        end
      end

      ST_DONE: begin
        if (i_done_grant) begin
          state_nxt = ST_BCAST;
        end
      end

      // Release after the broadcast cycle
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    // Form the next stage-1 descriptor address, a PA or an IPA that stage 2 translates first
    if (s1_step) begin
      s1_level_nxt = s1_step_level;
      if (s1_base_pa) begin
        araddr_nxt = s1_base | PA_W'(s1_offset);
        state_nxt  = ST_S1_READ;
      end else begin
        s2_ipa_nxt   = s1_base | IPA_W'(s1_offset);
        s2_table_nxt = 1'b1;
        state_nxt    = ST_S2_START;
      end
    end

    // Form the next stage-2 descriptor address
    if (s2_step) begin
      s2_level_nxt = s2_step_level;
      araddr_nxt   = s2_base | PA_W'(s2_offset);
      state_nxt    = ST_S2_READ;
    end

    // Finish a stage-2 translation: a stage-1 table read needs read access at stage 2
    if (leaf_found) begin
      s2_level_nxt = leaf_level;
      s2_ap_nxt    = leaf_ap;
      s2_xn_nxt    = leaf_xn;
      if (s2_table_r && !leaf_ap[0]) begin
        fault_nxt = '{kind: FAULT_PERMISSION, stage2: 1'b1, level: leaf_level, s1walk: 1'b1};
        state_nxt = ST_DONE;
      end else if (s2_table_r) begin
        araddr_nxt = {leaf_ppn, s2_ipa_r[PAGE_OFS_W-1:0]};
        state_nxt  = ST_S1_READ;
      end else begin
        ppn_nxt   = leaf_ppn;
        state_nxt = ST_DONE;
      end
    end

    // End a stale prefetch walk that nobody waits on at the next step with nothing in flight
    if (stale_now && !demand_r && ((state_nxt == ST_INIT) || (state_nxt == ST_S1_LOOKUP) ||
                                   (state_nxt == ST_S1_READ) || (state_nxt == ST_S2_START) ||
                                   (state_nxt == ST_S2_LOOKUP) || (state_nxt == ST_S2_READ))) begin
      state_nxt = ST_DONE;
    end
  end

  // Queue the walk cache fills of the tables and leaves found
  clb_mmu_ptw_fill u_fill (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_start),
    .i_stale(stale_now),
    .i_ctx(ctx_r),
    .i_vpn(vpn_r),
    .i_s2_en(s2_en_r),
    .i_s1_table(s1_table),
    .i_s1_level(s1_level_r),
    .i_s2_table(s2_table),
    .i_s2_leaf(s2_leaf),
    .i_s2_level(s2_level_r),
    .i_s2_page(VPN_W'(s2_ipa_r[IPA_W-1:PAGE_OFS_W])),
    .i_oa(desc_oa),
    .i_block(desc_block),
    .i_ap(leaf_ap),
    .i_xn(leaf_xn),
    .i_s1_read(s1_read),
    .i_s1_ppn(leaf_ppn),
    .o_pending(fill_pending),
    .o_req(o_fill_req),
    .o_fill(o_fill),
    .i_grant(i_fill_grant)
  );

  // Slot registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      demand_r <= 1'b0;
      stale_r  <= 1'b0;
      gen_r    <= 1'b0;
    end else if (i_start) begin
      state_r  <= ST_INIT;
      demand_r <= i_start_demand;
      stale_r  <= 1'b0;
      gen_r    <= i_start_gen;
    end else begin
      state_r  <= state_nxt;
      demand_r <= demand_nxt;
      stale_r  <= stale_nxt;
    end
  end

  // Snapshot and walk data; an idle slot loads the start data every cycle, so that the late start
  // decision reaches only the control registers
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      ctx_r      <= i_start_ctx;
      vpn_r      <= i_start_vpn;
      s1_en_r    <= i_start_cfg.s1_en;
      s2_en_r    <= i_start_cfg.s2_en;
      ns_r       <= i_start_cfg.ns;
      t0sz_r     <= i_start_cfg.t0sz;
      vt0sz_r    <= i_start_cfg.vt0sz;
      sl0_r      <= i_start_cfg.sl0;
      ttbr_r     <= i_start_cfg.ttbr;
      vttbr_r    <= i_start_cfg.vttbr;
      s1_level_r <= LEVEL_0;
      s2_level_r <= LEVEL_0;
      fault_r    <= '{kind: FAULT_NONE, stage2: 1'b0, level: LEVEL_0, s1walk: 1'b0};
    end else begin
      if (state_r == ST_INIT) begin
        ttbr_r          <= ttbr_nxt;
        vttbr_r         <= vttbr_nxt;
        s1_root_level_r <= s1_root_level_nxt;
        s2_root_level_r <= s2_root_level_nxt;
        s2_cfg_bad_r    <= s2_cfg_bad_nxt;
        ipa_limit_r     <= ipa_limit_nxt;
      end
      s1_level_r <= s1_level_nxt;
      s2_level_r <= s2_level_nxt;
      fault_r    <= fault_nxt;
    end
    s1_ap_r    <= s1_ap_nxt;
    s1_pxn_r   <= s1_pxn_nxt;
    s1_uxn_r   <= s1_uxn_nxt;
    ipa_ppn_r  <= ipa_ppn_nxt;
    s2_table_r <= s2_table_nxt;
    s2_ipa_r   <= s2_ipa_nxt;
    s2_ap_r    <= s2_ap_nxt;
    s2_xn_r    <= s2_xn_nxt;
    ppn_r      <= ppn_nxt;
    araddr_r   <= araddr_nxt;
  end

  // Status
  assign o_busy     = state_r != ST_IDLE;
  assign o_joinable = (state_r != ST_IDLE) && (state_r != ST_BCAST) && !stale_now;
  assign o_live     = (state_r != ST_IDLE) && !stale_r;
  assign o_ctx      = ctx_r;
  assign o_vpn      = vpn_r;
  assign o_gen      = gen_r;
  assign o_demand   = demand_r || i_join;
  assign o_stale    = stale_now;

  // Walk cache lookup
  assign o_lookup_req = ((state_r == ST_S1_LOOKUP) || (state_r == ST_S2_LOOKUP)) && !fill_pending;
  assign o_lookup     = '{
    stage2: state_r == ST_S2_LOOKUP,
    ctx: ctx_r,
    page: (state_r == ST_S2_LOOKUP) ? VPN_W'(s2_ipa_r[IPA_W-1:PAGE_OFS_W]) : vpn_r
  };

  // Descriptor read
  assign o_read_req  = ((state_r == ST_S1_READ) || (state_r == ST_S2_READ)) && !fill_pending;
  assign o_read_addr = araddr_r;
  assign o_read_ns   = ns_r;

  // Result
  assign o_done_req = (state_r == ST_DONE) && !fill_pending;
  assign o_result   = '{
    fault: fault_r.kind,
    fault_stage2: fault_r.stage2,
    fault_level: fault_r.level,
    fault_s1walk: fault_r.s1walk,
    fault_ipa: fault_r.stage2 ? s2_ipa_r : '0,
    ppn: ppn_r,
    ipa_ppn: ipa_ppn_r,
    size: size,
    s1_size: s1_size,
    perm: '{
      s1_ap: s1_en_r ? s1_ap_r : PERM_ALL.s1_ap,
      s1_pxn: s1_en_r ? s1_pxn_r : PERM_ALL.s1_pxn,
      s1_uxn: s1_en_r ? s1_uxn_r : PERM_ALL.s1_uxn,
      s2_ap: s2_en_r ? s2_ap_r : PERM_ALL.s2_ap,
      s2_xn: s2_en_r ? s2_xn_r : PERM_ALL.s2_xn
    },
    s1_level: s1_en_r ? s1_level_r : LEVEL_0,
    s2_level: s2_en_r ? s2_level_r : LEVEL_0
  };

  // Context bits that the walk ignores
  assign unused_cfg = ^{i_start_cfg.pf_en, i_start_cfg.irq_en};

`ifndef SYNTHESIS
  // Count the cycles from a descriptor to the release, unless another read follows
  logic [7:0] since_read_r;
  logic       since_armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      since_armed_r <= 1'b0;
      since_read_r  <= '0;
    end else if (i_read_valid) begin
      since_armed_r <= 1'b1;
      since_read_r  <= '0;
    end else if ((state_r == ST_S1_READ) || (state_r == ST_S2_READ)) begin
      since_armed_r <= 1'b0;
    end else if (since_armed_r && (state_r != ST_IDLE)) begin
      since_read_r <= since_read_r + 1'b1;
    end
  end

  start_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));
  join_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_join |-> o_joinable);
  lookup_grant_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_grant |-> o_lookup_req);
  read_grant_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_grant |-> o_read_req);
  done_grant_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_grant |-> o_done_req);
  lookup_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lookup_done |-> ((state_r == ST_S1_LOOKUP_WAIT) || (state_r == ST_S2_LOOKUP_WAIT)));
  read_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid |-> ((state_r == ST_S1_WAIT) || (state_r == ST_S2_WAIT)));
  bcast_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_BCAST) |=> (state_r == ST_IDLE));
  no_fill_when_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_IDLE) |-> !fill_pending);
  done_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) since_armed_r |-> (since_read_r <= 8'(DONE_BOUND)));
`endif

endmodule

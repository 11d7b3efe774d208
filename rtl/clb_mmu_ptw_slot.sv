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
  localparam int S1_INDEX_W = LEVEL_BITS;
  localparam int S2_INDEX_W = LEVEL_BITS + 4;
  localparam int DESC_SHIFT = 3;
  localparam int AP_W = 2;

  localparam logic [LEVEL_W-1:0] LEVEL_0 = 2'd0;
  localparam logic [LEVEL_W-1:0] LEVEL_1 = 2'd1;
  localparam logic [LEVEL_W-1:0] LEVEL_2 = 2'd2;
  localparam logic [LEVEL_W-1:0] LEVEL_3 = 2'd3;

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

  // Block size of a leaf level
  function automatic page_size_e level_size(input logic [LEVEL_W-1:0] level);
    case (level)
      LEVEL_1: return PAGE_1G;
      LEVEL_2: return PAGE_2M;
      default: return PAGE_4K;
    endcase
  endfunction

  // Page bits that a leaf at this level leaves to the input address
  function automatic logic [PPN_W-1:0] level_mask(input logic [LEVEL_W-1:0] level);
    return PPN_W'(size_vpn_mask(level_size(level)));
  endfunction

  // Stage-1 table index of a VA page
  function automatic logic [S1_INDEX_W-1:0] s1_index(input logic [VPN_W-1:0] vpn, input logic [LEVEL_W-1:0] level);
    case (level)
      LEVEL_0: return vpn[4*LEVEL_BITS-1:3*LEVEL_BITS];
      LEVEL_1: return vpn[3*LEVEL_BITS-1:2*LEVEL_BITS];
      LEVEL_2: return vpn[2*LEVEL_BITS-1:LEVEL_BITS];
      default: return vpn[LEVEL_BITS-1:0];
    endcase
  endfunction

  // Stage-2 table index of an IPA page, widened at the start level for concatenated tables
  function automatic logic [S2_INDEX_W-1:0] s2_index(input logic [PPN_W-1:0] page, input logic [LEVEL_W-1:0] level,
                                                     input logic root);
    case (level)
      LEVEL_0: return S2_INDEX_W'(page[PPN_W-1]);
      LEVEL_1: return root ? S2_INDEX_W'(page[PPN_W-1:2*LEVEL_BITS]) : S2_INDEX_W'(page[3*LEVEL_BITS-1:2*LEVEL_BITS]);
      LEVEL_2: return root ? page[S2_INDEX_W+LEVEL_BITS-1:LEVEL_BITS] : S2_INDEX_W'(page[2*LEVEL_BITS-1:LEVEL_BITS]);
      default: return S2_INDEX_W'(page[LEVEL_BITS-1:0]);
    endcase
  endfunction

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

  // Walk cache fills, stage 2 before stage 1
  logic                fill1_pending_r;
  logic                fill1_pending_nxt;
  logic                fill1_want_r;
  logic                fill1_want_nxt;
  logic [LEVEL_W-1:0]  fill1_level_r;
  logic [LEVEL_W-1:0]  fill1_level_nxt;
  logic [PPN_W-1:0]    fill1_ppn_r;
  logic [PPN_W-1:0]    fill1_ppn_nxt;
  logic                fill2_pending_r;
  logic                fill2_pending_nxt;
  wc_entry_t           fill2_r;
  wc_entry_t           fill2_nxt;
  logic                fill_pending;
  logic                stale_now;
  logic                va_wide;
  logic                s2_va_wide;

  // Descriptor decode
  logic [LEVEL_W-1:0]  desc_level;
  logic [PPN_W-1:0]    desc_oa;
  logic [PPN_W-1:0]    desc_mask;
  logic                desc_bad;
  logic                desc_oa_wide;
  logic                desc_table;
  logic                desc_no_af;
  logic [PPN_W-1:0]    s1_leaf_ppn;

  // Next table step of each stage
  logic                s1_step;
  logic [IPA_W-1:0]    s1_base;
  logic                s1_base_pa;
  logic                s2_step;
  logic [PA_W-1:0]     s2_base;
  logic                s2_root;

  // Stage-2 leaf, from the walk cache or a descriptor
  logic                leaf_found;
  logic [LEVEL_W-1:0]  leaf_level;
  logic [PPN_W-1:0]    leaf_ppn;
  logic [AP_W-1:0]     leaf_ap;
  logic                leaf_xn;
  logic [PPN_W-1:0]    wc_leaf_mask;

  // Result
  page_size_e          s1_size;
  page_size_e          s2_size;
  page_size_e          size;

  logic                unused_desc;

  assign fill_pending = fill1_pending_r || fill2_pending_r;

  // With stage 1 off the VA is the IPA, so VA bits above 39 lie beyond every IPA size
  assign s2_va_wide = !s1_en_r && (|vpn_r[VPN_W-1:PPN_W]);
  assign stale_now    = stale_r || i_inv_valid;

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

  // Decode the returned descriptor at the level being read
  assign desc_level   = (state_r == ST_S2_WAIT) ? s2_level_r : s1_level_r;
  assign desc_oa      = i_read_data[PA_W-1:DESC_OA_LO];
  assign desc_mask    = level_mask(desc_level);
  assign desc_bad     = !i_read_data[DESC_VALID] ||
                        (!i_read_data[DESC_TABLE] && (desc_level == LEVEL_0 || desc_level == LEVEL_3));
  assign desc_oa_wide = |i_read_data[DESC_OA_HI:PA_W];
  assign desc_table   = i_read_data[DESC_TABLE] && (desc_level != LEVEL_3);
  assign desc_no_af   = !i_read_data[DESC_AF];
  assign s1_leaf_ppn  = (desc_oa & ~desc_mask) | (vpn_r[PPN_W-1:0] & desc_mask);
  assign wc_leaf_mask = level_mask(i_lookup_result.leaf_level);

  // Sequence the walk
  always_comb begin
    state_nxt         = state_r;
    demand_nxt        = demand_r || i_join;
    stale_nxt         = stale_r || (i_inv_valid && (state_r != ST_IDLE));
    s1_level_nxt      = s1_level_r;
    s1_base           = '0;
    s1_base_pa        = 1'b0;
    s1_ap_nxt         = s1_ap_r;
    s1_pxn_nxt        = s1_pxn_r;
    s1_uxn_nxt        = s1_uxn_r;
    ipa_ppn_nxt       = ipa_ppn_r;
    s2_table_nxt      = s2_table_r;
    s2_ipa_nxt        = s2_ipa_r;
    s2_level_nxt      = s2_level_r;
    s2_base           = '0;
    s2_root           = 1'b0;
    s2_ap_nxt         = s2_ap_r;
    s2_xn_nxt         = s2_xn_r;
    ppn_nxt           = ppn_r;
    araddr_nxt        = araddr_r;
    fault_nxt         = fault_r;
    fill1_pending_nxt = fill1_pending_r;
    fill1_want_nxt    = fill1_want_r;
    fill1_level_nxt   = fill1_level_r;
    fill1_ppn_nxt     = fill1_ppn_r;
    fill2_pending_nxt = fill2_pending_r;
    fill2_nxt         = fill2_r;
    leaf_found        = 1'b0;
    s1_step           = 1'b0;
    s2_step           = 1'b0;
    leaf_level        = i_lookup_result.leaf_level;
    leaf_ppn          = (i_lookup_result.leaf_ppn & ~wc_leaf_mask) | (s2_ipa_r[IPA_W-1:PAGE_OFS_W] & wc_leaf_mask);
    leaf_ap           = i_lookup_result.leaf_s2_ap;
    leaf_xn           = i_lookup_result.leaf_s2_xn;

    // Retire the granted fill
    if (i_fill_grant) begin
      if (fill2_pending_r) begin
        fill2_pending_nxt = 1'b0;
      end else begin
        fill1_pending_nxt = 1'b0;
      end
    end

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

      // Start below the deepest cached stage-1 table, whose address is already a PA
      ST_S1_LOOKUP_WAIT: begin
        if (i_lookup_done) begin
          if (i_lookup_result.table_hit) begin
            s1_level_nxt = i_lookup_result.table_level + 1'b1;
            s1_base      = {i_lookup_result.table_ppn, PAGE_OFS_W'(0)};
            s1_base_pa   = 1'b1;
          end else begin
            s1_level_nxt = s1_root_level_r;
            s1_base      = ttbr_r;
            s1_base_pa   = !s2_en_r;
          end
          s1_step = 1'b1;
        end
      end

      ST_S1_READ: begin
        if (i_read_grant) begin
          state_nxt = ST_S1_WAIT;
        end
      end

      ST_S1_WAIT: begin
        if (i_read_valid) begin
          if (i_read_err) begin
            fault_nxt = '{kind: FAULT_EXTERNAL, stage2: 1'b0, level: s1_level_r, s1walk: 1'b0};
            state_nxt = ST_DONE;
          end else if (desc_bad) begin
            fault_nxt = '{kind: FAULT_TRANSLATION, stage2: 1'b0, level: s1_level_r, s1walk: 1'b0};
            state_nxt = ST_DONE;
          end else if (desc_oa_wide) begin
            fault_nxt = '{kind: FAULT_ADDR_SIZE, stage2: 1'b0, level: s1_level_r, s1walk: 1'b0};
            state_nxt = ST_DONE;
          end else if (desc_table) begin
            // The next table's PA is known only after stage 2, so its cache fill waits
            s1_level_nxt      = s1_level_r + 1'b1;
            s1_base           = {desc_oa, PAGE_OFS_W'(0)};
            s1_base_pa        = !s2_en_r;
            fill1_level_nxt   = s1_level_r;
            fill1_ppn_nxt     = desc_oa;
            fill1_pending_nxt = !s2_en_r;
            fill1_want_nxt    = s2_en_r;
            s1_step           = 1'b1;
          end else if (desc_no_af) begin
            fault_nxt = '{kind: FAULT_ACCESS, stage2: 1'b0, level: s1_level_r, s1walk: 1'b0};
            state_nxt = ST_DONE;
          end else begin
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
        if (i_lookup_done) begin
          if (i_lookup_result.leaf_hit) begin
            leaf_found = 1'b1;
          end else if (i_lookup_result.table_hit) begin
            s2_level_nxt = i_lookup_result.table_level + 1'b1;
            s2_base      = {i_lookup_result.table_ppn, PAGE_OFS_W'(0)};
            s2_root      = 1'b0;
            s2_step      = 1'b1;
          end else begin
            s2_level_nxt = s2_root_level_r;
            s2_base      = vttbr_r;
            s2_root      = 1'b1;
            s2_step      = 1'b1;
          end
        end
      end

      ST_S2_READ: begin
        if (i_read_grant) begin
          state_nxt = ST_S2_WAIT;
        end
      end

      ST_S2_WAIT: begin
        if (i_read_valid) begin
          if (i_read_err) begin
            fault_nxt = '{kind: FAULT_EXTERNAL, stage2: 1'b1, level: s2_level_r, s1walk: s2_table_r};
            state_nxt = ST_DONE;
          end else if (desc_bad) begin
            fault_nxt = '{kind: FAULT_TRANSLATION, stage2: 1'b1, level: s2_level_r, s1walk: s2_table_r};
            state_nxt = ST_DONE;
          end else if (desc_oa_wide) begin
            fault_nxt = '{kind: FAULT_ADDR_SIZE, stage2: 1'b1, level: s2_level_r, s1walk: s2_table_r};
            state_nxt = ST_DONE;
          end else if (desc_table) begin
            s2_level_nxt      = s2_level_r + 1'b1;
            s2_base           = {desc_oa, PAGE_OFS_W'(0)};
            s2_root           = 1'b0;
            fill2_pending_nxt = 1'b1;
            fill2_nxt         = '{
              kind: WC_S2_TABLE,
              ctx: ctx_r,
              level: s2_level_r,
              page: VPN_W'(s2_ipa_r[IPA_W-1:PAGE_OFS_W]),
              ppn: desc_oa,
              s2_ap: '0,
              s2_xn: 1'b0
            };
            s2_step           = 1'b1;
          end else if (desc_no_af) begin
            fault_nxt = '{kind: FAULT_ACCESS, stage2: 1'b1, level: s2_level_r, s1walk: s2_table_r};
            state_nxt = ST_DONE;
          end else begin
            leaf_found        = 1'b1;
            leaf_level        = s2_level_r;
            leaf_ppn          = (desc_oa & ~desc_mask) | (s2_ipa_r[IPA_W-1:PAGE_OFS_W] & desc_mask);
            leaf_ap           = i_read_data[DESC_AP_HI:DESC_AP_LO];
            leaf_xn           = i_read_data[DESC_XN];
            fill2_pending_nxt = 1'b1;
            fill2_nxt         = '{
              kind: WC_S2_LEAF,
              ctx: ctx_r,
              level: s2_level_r,
              page: VPN_W'(s2_ipa_r[IPA_W-1:PAGE_OFS_W]),
              ppn: desc_oa & ~desc_mask,
              s2_ap: i_read_data[DESC_AP_HI:DESC_AP_LO],
              s2_xn: i_read_data[DESC_XN]
            };
          end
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
      if (s1_base_pa) begin
        araddr_nxt = s1_base | PA_W'({s1_index(vpn_r, s1_level_nxt), DESC_SHIFT'(0)});
        state_nxt  = ST_S1_READ;
      end else begin
        s2_ipa_nxt   = s1_base | IPA_W'({s1_index(vpn_r, s1_level_nxt), DESC_SHIFT'(0)});
        s2_table_nxt = 1'b1;
        state_nxt    = ST_S2_START;
      end
    end

    // Form the next stage-2 descriptor address
    if (s2_step) begin
      araddr_nxt = s2_base | PA_W'({s2_index(s2_ipa_r[IPA_W-1:PAGE_OFS_W], s2_level_nxt, s2_root), DESC_SHIFT'(0)});
      state_nxt  = ST_S2_READ;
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
        araddr_nxt        = {leaf_ppn, s2_ipa_r[PAGE_OFS_W-1:0]};
        fill1_pending_nxt = fill1_want_r;
        fill1_want_nxt    = 1'b0;
        fill1_ppn_nxt     = leaf_ppn;
        state_nxt         = ST_S1_READ;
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

    // Drop the fills of a stale walk
    if (stale_now) begin
      fill1_pending_nxt = 1'b0;
      fill1_want_nxt    = 1'b0;
      fill2_pending_nxt = 1'b0;
    end
  end

  // Slot registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      demand_r        <= 1'b0;
      stale_r         <= 1'b0;
      gen_r           <= 1'b0;
      fill1_pending_r <= 1'b0;
      fill1_want_r    <= 1'b0;
      fill2_pending_r <= 1'b0;
    end else if (i_start) begin
      state_r         <= ST_INIT;
      demand_r        <= i_start_demand;
      stale_r         <= 1'b0;
      gen_r           <= i_start_gen;
      fill1_pending_r <= 1'b0;
      fill1_want_r    <= 1'b0;
      fill2_pending_r <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      demand_r        <= demand_nxt;
      stale_r         <= stale_nxt;
      fill1_pending_r <= fill1_pending_nxt;
      fill1_want_r    <= fill1_want_nxt;
      fill2_pending_r <= fill2_pending_nxt;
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
    s1_ap_r      <= s1_ap_nxt;
    s1_pxn_r     <= s1_pxn_nxt;
    s1_uxn_r     <= s1_uxn_nxt;
    ipa_ppn_r    <= ipa_ppn_nxt;
    s2_table_r   <= s2_table_nxt;
    s2_ipa_r     <= s2_ipa_nxt;
    s2_ap_r      <= s2_ap_nxt;
    s2_xn_r      <= s2_xn_nxt;
    ppn_r        <= ppn_nxt;
    araddr_r     <= araddr_nxt;
    fill1_level_r <= fill1_level_nxt;
    fill1_ppn_r  <= fill1_ppn_nxt;
    fill2_r      <= fill2_nxt;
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

  // Walk cache fill
  assign o_fill_req = fill_pending && !stale_now;
  assign o_fill     = fill2_pending_r ? fill2_r : '{
    kind: WC_S1_TABLE,
    ctx: ctx_r,
    level: fill1_level_r,
    page: vpn_r,
    ppn: fill1_ppn_r,
    s2_ap: '0,
    s2_xn: 1'b0
  };

  // Combined size is the smaller of the two stage sizes
  always_comb begin
    s1_size = s1_en_r ? level_size(s1_level_r) : PAGE_1G;
    s2_size = s2_en_r ? level_size(s2_level_r) : PAGE_1G;
    if (!s1_en_r && !s2_en_r) begin
      size = PAGE_4K;
    end else if (s1_size < s2_size) begin
      size = s1_size;
    end else begin
      size = s2_size;
    end
  end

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
    s1_size: s1_en_r ? s1_size : size,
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

  // Descriptor bits that the walk ignores
  assign unused_desc = ^{i_read_data[WALK_DATA_W-1:DESC_XN+1],
                         i_read_data[DESC_PXN-1:DESC_OA_HI+1], i_read_data[DESC_OA_LO-1:DESC_AF+1],
                         i_read_data[DESC_AF-1:DESC_AP_HI+1], i_read_data[DESC_AP_LO-1:DESC_TABLE+1],
                         i_start_cfg.pf_en, i_start_cfg.irq_en};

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
  fill_grant_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_grant |-> o_fill_req);
  done_grant_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_grant |-> o_done_req);
  lookup_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lookup_done |-> ((state_r == ST_S1_LOOKUP_WAIT) || (state_r == ST_S2_LOOKUP_WAIT)));
  read_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_valid |-> ((state_r == ST_S1_WAIT) || (state_r == ST_S2_WAIT)));
  cached_table_level_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_lookup_done && i_lookup_result.table_hit && !i_lookup_result.leaf_hit) |->
      (i_lookup_result.table_level != LEVEL_3));
  bcast_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_BCAST) |=> (state_r == ST_IDLE));
  no_fill_when_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_IDLE) |-> !fill_pending);
  done_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) since_armed_r |-> (since_read_r <= 8'(DONE_BOUND)));
`endif

endmodule

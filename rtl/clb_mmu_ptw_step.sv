// Walk step decode

module clb_mmu_ptw_step
  import clb_mmu_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Walk position
  input  logic                   i_s1_lookup,
  input  logic                   i_s2_lookup,
  input  logic                   i_s2_read,
  input  logic                   i_s1_en,
  input  logic                   i_s2_en,
  input  logic [VPN_W-1:0]       i_vpn,
  input  logic [PPN_W-1:0]       i_s2_page,
  input  logic [1:0]             i_s1_level,
  input  logic [1:0]             i_s2_level,
  input  logic [1:0]             i_s1_root_level,
  input  logic [1:0]             i_s2_root_level,
  input  logic [IPA_W-1:0]       i_ttbr,
  input  logic [PA_W-1:0]        i_vttbr,

  // Walk cache result and descriptor
  input  wc_result_t             i_lookup_result,
  input  logic [WALK_DATA_W-1:0] i_data,
  input  logic                   i_err,

  // Descriptor
  output fault_e                 o_fault,
  output logic                   o_table,
  output logic [PPN_W-1:0]       o_oa,
  output logic [PPN_W-1:0]       o_block,
  output logic [PPN_W-1:0]       o_s1_leaf_ppn,

  // Next stage-1 table
  output logic [1:0]             o_s1_level,
  output logic [IPA_W-1:0]       o_s1_base,
  output logic                   o_s1_pa,
  output logic [LEVEL_BITS+2:0]  o_s1_offset,

  // Next stage-2 table
  output logic [1:0]             o_s2_level,
  output logic [PA_W-1:0]        o_s2_base,
  output logic [LEVEL_BITS+6:0]  o_s2_offset,

  // Stage-2 leaf
  output logic [1:0]             o_leaf_level,
  output logic [PPN_W-1:0]       o_leaf_ppn,
  output logic [1:0]             o_leaf_ap,
  output logic                   o_leaf_xn,

  // Result size
  output page_size_e             o_size,
  output page_size_e             o_s1_size
);

  localparam int LEVEL_W = 2;
  localparam int S1_INDEX_W = LEVEL_BITS;
  localparam int S2_INDEX_W = LEVEL_BITS + 4;
  localparam int DESC_SHIFT = 3;

  localparam logic [LEVEL_W-1:0] LEVEL_0 = 2'd0;
  localparam logic [LEVEL_W-1:0] LEVEL_1 = 2'd1;
  localparam logic [LEVEL_W-1:0] LEVEL_2 = 2'd2;
  localparam logic [LEVEL_W-1:0] LEVEL_3 = 2'd3;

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

  logic [LEVEL_W-1:0] desc_level;
  logic [PPN_W-1:0]   desc_mask;
  logic               desc_bad;
  logic               desc_oa_wide;
  logic               desc_no_af;
  logic [PPN_W-1:0]   wc_leaf_mask;
  logic               s2_root;
  page_size_e         s1_size;
  page_size_e         s2_size;
  logic               unused_data;

  // Decode the returned descriptor at the level being read
  assign desc_level    = i_s2_read ? i_s2_level : i_s1_level;
  assign o_oa          = i_data[PA_W-1:DESC_OA_LO];
  assign desc_mask     = level_mask(desc_level);
  assign desc_bad      = !i_data[DESC_VALID] || (!i_data[DESC_TABLE] && (desc_level == LEVEL_0 || desc_level == LEVEL_3));
  assign desc_oa_wide  = |i_data[DESC_OA_HI:PA_W];
  assign o_table       = i_data[DESC_TABLE] && (desc_level != LEVEL_3);
  assign desc_no_af    = !i_data[DESC_AF];
  assign o_block       = o_oa & ~desc_mask;
  assign o_s1_leaf_ppn = (o_oa & ~desc_mask) | (i_vpn[PPN_W-1:0] & desc_mask);

  // Rank the faults of a descriptor, where a table has no access flag
  always_comb begin
    if (i_err) begin
      o_fault = FAULT_EXTERNAL;
    end else if (desc_bad) begin
      o_fault = FAULT_TRANSLATION;
    end else if (desc_oa_wide) begin
      o_fault = FAULT_ADDR_SIZE;
    end else if (desc_no_af && !o_table) begin
      o_fault = FAULT_ACCESS;
    end else begin
      o_fault = FAULT_NONE;
    end
  end

  // Start below the deepest cached stage-1 table, whose address is already a PA, else at the root
  // or below the table descriptor
  always_comb begin
    if (i_s1_lookup && i_lookup_result.table_hit) begin
      o_s1_level = i_lookup_result.table_level + 1'b1;
      o_s1_base  = {i_lookup_result.table_ppn, PAGE_OFS_W'(0)};
      o_s1_pa    = 1'b1;
    end else if (i_s1_lookup) begin
      o_s1_level = i_s1_root_level;
      o_s1_base  = i_ttbr;
      o_s1_pa    = !i_s2_en;
    end else begin
      o_s1_level = i_s1_level + 1'b1;
      o_s1_base  = {o_oa, PAGE_OFS_W'(0)};
      o_s1_pa    = !i_s2_en;
    end
  end

  assign o_s1_offset = {s1_index(i_vpn, o_s1_level), DESC_SHIFT'(0)};

  // Walk stage 2 from the deepest cached table, the root or the table descriptor
  always_comb begin
    if (i_s2_lookup && i_lookup_result.table_hit) begin
      o_s2_level = i_lookup_result.table_level + 1'b1;
      o_s2_base  = {i_lookup_result.table_ppn, PAGE_OFS_W'(0)};
      s2_root    = 1'b0;
    end else if (i_s2_lookup) begin
      o_s2_level = i_s2_root_level;
      o_s2_base  = i_vttbr;
      s2_root    = 1'b1;
    end else begin
      o_s2_level = i_s2_level + 1'b1;
      o_s2_base  = {o_oa, PAGE_OFS_W'(0)};
      s2_root    = 1'b0;
    end
  end

  assign o_s2_offset = {s2_index(i_s2_page, o_s2_level, s2_root), DESC_SHIFT'(0)};

  // Take the stage-2 leaf from the descriptor being read, else from the walk cache
  assign wc_leaf_mask = level_mask(i_lookup_result.leaf_level);

  always_comb begin
    if (i_s2_read) begin
      o_leaf_level = i_s2_level;
      o_leaf_ppn   = (o_oa & ~desc_mask) | (i_s2_page & desc_mask);
      o_leaf_ap    = i_data[DESC_AP_HI:DESC_AP_LO];
      o_leaf_xn    = i_data[DESC_XN];
    end else begin
      o_leaf_level = i_lookup_result.leaf_level;
      o_leaf_ppn   = (i_lookup_result.leaf_ppn & ~wc_leaf_mask) | (i_s2_page & wc_leaf_mask);
      o_leaf_ap    = i_lookup_result.leaf_s2_ap;
      o_leaf_xn    = i_lookup_result.leaf_s2_xn;
    end
  end

  // Combined size is the smaller of the two stage sizes
  always_comb begin
    s1_size = i_s1_en ? level_size(i_s1_level) : PAGE_1G;
    s2_size = i_s2_en ? level_size(i_s2_level) : PAGE_1G;
    if (!i_s1_en && !i_s2_en) begin
      o_size = PAGE_4K;
    end else if (s1_size < s2_size) begin
      o_size = s1_size;
    end else begin
      o_size = s2_size;
    end
  end

  assign o_s1_size = i_s1_en ? s1_size : o_size;

  // Descriptor bits that the walk ignores
  assign unused_data = ^{i_data[WALK_DATA_W-1:DESC_XN+1], i_data[DESC_PXN:DESC_OA_HI+1],
                         i_data[DESC_OA_LO-1:DESC_AF+1], i_data[DESC_AF-1:DESC_AP_HI+1],
                         i_data[DESC_AP_LO-1:DESC_TABLE+1]};

`ifndef SYNTHESIS
  cached_table_level_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_s1_lookup || i_s2_lookup) && i_lookup_result.table_hit && !i_lookup_result.leaf_hit) |->
      (i_lookup_result.table_level != LEVEL_3));
`endif

endmodule

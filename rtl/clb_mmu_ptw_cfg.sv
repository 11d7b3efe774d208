// Walk start from a context snapshot

module clb_mmu_ptw_cfg
  import clb_mmu_pkg::*;
(
  input  logic [5:0]       i_t0sz,
  input  logic [5:0]       i_vt0sz,
  input  logic [1:0]       i_sl0,
  input  logic [IPA_W-1:0] i_ttbr,
  input  logic [PA_W-1:0]  i_vttbr,
  input  logic [VPN_W-1:0] i_vpn,

  output logic             o_va_wide,
  output logic [1:0]       o_s1_root_level,
  output logic [IPA_W-1:0] o_ttbr,
  output logic [1:0]       o_s2_root_level,
  output logic             o_s2_cfg_bad,
  output logic [PA_W-1:0]  o_vttbr,
  output logic [PPN_W-1:0] o_ipa_limit
);

  localparam int CALC_W = 7;
  localparam int DESC_ALIGN = 3;

  localparam logic [1:0] LEVEL_0 = 2'd0;
  localparam logic [1:0] LEVEL_1 = 2'd1;
  localparam logic [1:0] LEVEL_2 = 2'd2;

  // Stage-2 start levels from SL0
  localparam logic [1:0] SL0_LEVEL_2 = 2'd0;
  localparam logic [1:0] SL0_LEVEL_1 = 2'd1;
  localparam logic [1:0] SL0_LEVEL_0 = 2'd2;

  // Page bits of an input size 64 - SZ are 52 - SZ
  localparam logic [CALC_W-1:0] PAGE_BITS_BIAS = CALC_W'(64 - PAGE_OFS_W);

  logic [SZ_W-1:0]   t0sz;
  logic [SZ_W-1:0]   vt0sz;
  logic [CALC_W-1:0] va_page_bits;
  logic [CALC_W-1:0] ipa_page_bits;
  logic [CALC_W-1:0] s1_align;
  logic [CALC_W-1:0] s2_align;

  // Check the input against its size
  assign t0sz          = clamp_size_field(i_t0sz, T0SZ_MIN, T0SZ_MAX);
  assign vt0sz         = clamp_size_field(i_vt0sz, VT0SZ_MIN, VT0SZ_MAX);
  assign va_page_bits  = PAGE_BITS_BIAS - CALC_W'(t0sz);
  assign ipa_page_bits = PAGE_BITS_BIAS - CALC_W'(vt0sz);
  assign o_va_wide     = |(i_vpn & ({VPN_W{1'b1}} << va_page_bits));
  assign o_ipa_limit   = {PPN_W{1'b1}} << ipa_page_bits;

  // Start level 0 for VA sizes 40 to 48, 1 for 31 to 39, 2 for 25 to 30
  always_comb begin
    if (t0sz <= 6'd24) begin
      o_s1_root_level = LEVEL_0;
      s1_align        = CALC_W'(28) - CALC_W'(t0sz);
    end else if (t0sz <= 6'd33) begin
      o_s1_root_level = LEVEL_1;
      s1_align        = CALC_W'(37) - CALC_W'(t0sz);
    end else begin
      o_s1_root_level = LEVEL_2;
      s1_align        = CALC_W'(46) - CALC_W'(t0sz);
    end
  end

  // Refuse SL0 = 3 and a level-2 start that needs more than 16 tables; a start table that the IPA
  // size does not fill is used from entry 0 and aligned to 8 bytes or more
  always_comb begin
    case (i_sl0)
      SL0_LEVEL_2: begin
        o_s2_root_level = LEVEL_2;
        o_s2_cfg_bad    = vt0sz < 6'd30;
        s2_align        = CALC_W'(46) - CALC_W'(vt0sz);
      end
      SL0_LEVEL_1: begin
        o_s2_root_level = LEVEL_1;
        o_s2_cfg_bad    = 1'b0;
        s2_align        = (vt0sz <= 6'd34) ? CALC_W'(37) - CALC_W'(vt0sz) : CALC_W'(DESC_ALIGN);
      end
      SL0_LEVEL_0: begin
        o_s2_root_level = LEVEL_0;
        o_s2_cfg_bad    = 1'b0;
        s2_align        = (vt0sz <= 6'd25) ? CALC_W'(28) - CALC_W'(vt0sz) : CALC_W'(DESC_ALIGN);
      end
      default: begin
        o_s2_root_level = LEVEL_0;
        o_s2_cfg_bad    = 1'b1;
        s2_align        = CALC_W'(PAGE_OFS_W);
      end
    endcase
  end

  // Clear the base bits below the start table's size
  assign o_ttbr  = i_ttbr & ({IPA_W{1'b1}} << s1_align);
  assign o_vttbr = i_vttbr & ({PA_W{1'b1}} << s2_align);

endmodule

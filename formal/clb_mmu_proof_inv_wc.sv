// MMU walk cache invalidation proof harness

module clb_mmu_proof_inv_wc
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WC = 4,
  localparam int MARK_LO = 2 * LEVEL_BITS,
  localparam int MARK_W = PPN_W - MARK_LO,
  localparam int IPA_PAGE_W = IPA_W - PAGE_OFS_W
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_lookup_valid,
  input wc_lookup_t        i_lookup,
  input logic              i_fill_valid,
  input wc_entry_t         i_fill,
  input logic              i_inv_valid,
  input inv_cmd_t          i_inv,
  input logic [MARK_W-1:0] i_mark
);

  logic       o_result_valid;
  wc_result_t o_result;

  clb_mmu_wcache #(
    .NUM_WC(NUM_WC)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_lookup_valid(i_lookup_valid),
    .i_lookup      (i_lookup),
    .o_result_valid(o_result_valid),
    .o_result      (o_result),
    .i_fill_valid  (i_fill_valid),
    .i_fill        (i_fill),
    .i_inv_valid   (i_inv_valid),
    .i_inv         (i_inv)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Page bits below what a descriptor at a level covers
  function automatic logic [VPN_W-1:0] level_mask(input logic [1:0] level);
    case (level)
      2'd0:    return VPN_W'((1 << (3 * LEVEL_BITS)) - 1);
      2'd1:    return VPN_W'((1 << (2 * LEVEL_BITS)) - 1);
      2'd2:    return VPN_W'((1 << LEVEL_BITS) - 1);
      default: return '0;
    endcase
  endfunction

  // Decide from the command table whether a command removes an entry
  function automatic logic removes(input inv_cmd_t inv, input wc_entry_t entry);
    logic ctx_hit;
    logic stage1;
    ctx_hit = entry.ctx == inv.ctx;
    stage1  = entry.kind == WC_S1_TABLE;
    case (inv.kind)
      INV_ALL: return 1'b1;
      INV_CTX: return ctx_hit;
      INV_VA:  return ctx_hit && stage1;
      default: return ctx_hit && (stage1 || ((((entry.page ^ inv.page) & ~level_mask(entry.level)) & VPN_W'((1 << IPA_PAGE_W) - 1)) == '0));
    endcase
  endfunction

  // Walker rules at the fill port: legal kinds, leaves below level 0, stage-2 prefixes inside the IPA
  always_comb begin
    if (i_fill_valid) begin
      assume (i_fill.kind inside {WC_S1_TABLE, WC_S2_TABLE, WC_S2_LEAF});
      if (i_fill.kind == WC_S2_LEAF) assume (i_fill.level != 2'd0);
      if (i_fill.kind != WC_S1_TABLE) assume (i_fill.page[VPN_W-1:IPA_PAGE_W] == '0);
    end
  end

  // Marked entry: the one fill whose upper PPN bits equal the mark
  logic [MARK_W-1:0] mark_r;
  logic              mark_now;
  logic              mark_seen_r;
  wc_entry_t         mark_fill_r;
  logic              removed_r;

  always_ff @(posedge i_clk) mark_r <= i_mark;

  assign mark_now = i_fill_valid && (i_fill.ppn[PPN_W-1:MARK_LO] == i_mark);

  always_comb begin
    if (started_r) assume (i_mark == mark_r);
    if (mark_seen_r) assume (!mark_now);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_seen_r <= 1'b0;
      removed_r   <= 1'b0;
    end else begin
      if (mark_now) begin
        mark_seen_r <= 1'b1;
        mark_fill_r <= i_fill;
      end
      if (i_inv_valid && mark_now && removes(i_inv, i_fill)) removed_r <= 1'b1;
      if (i_inv_valid && mark_seen_r && removes(i_inv, mark_fill_r)) removed_r <= 1'b1;
    end
  end

  // Entry table
  logic [NUM_WC-1:0] valid;
  logic              pend;
  wc_entry_t         pend_entry;
  logic [NUM_WC-1:0] pend_target;
  logic [NUM_WC-1:0] pend_match;
  logic              table_mark;
  logic              leaf_mark;

  assign valid       = u_dut.entry_valid;
  assign pend        = u_dut.u_fill.fill_pend_r;
  assign pend_entry  = u_dut.pend_entry;
  assign pend_target = u_dut.u_fill.fill_target_r;
  assign pend_match  = u_dut.u_fill.fill_match_r;
  assign table_mark  = o_result.table_hit && (o_result.table_ppn[PPN_W-1:MARK_LO] == mark_r);
  assign leaf_mark   = o_result.leaf_hit && (o_result.leaf_ppn[PPN_W-1:MARK_LO] == mark_r);

  // Decide whether two entries hold one key
  function automatic logic same_key(input wc_entry_t a, input wc_entry_t b);
    return (a.kind == b.kind) && (a.ctx == b.ctx) && (a.level == b.level)
        && (((a.page ^ b.page) & ~level_mask(a.level)) == '0);
  endfunction

  logic pend_apart;

  always_comb begin
    pend_apart = 1'b1;
    for (int i = 0; i < NUM_WC; i++) begin
      if (pend && valid[i] && !pend_target[i] && same_key(pend_entry, u_dut.entry_r[i]) && !pend_match[i])
        pend_apart = 1'b0;
    end
  end

  // Witness state
  logic inv_r;
  logic mark_hit_r;
  logic killed_fill_r;
  logic key_lookup;
  logic key1_r;
  logic key2_r;
  logic late_r;
  logic late_miss_r;

  assign key_lookup = i_lookup_valid && mark_seen_r && (i_lookup.ctx == mark_fill_r.ctx)
                   && (((i_lookup.page ^ mark_fill_r.page) & ~level_mask(mark_fill_r.level)) == '0)
                   && (i_lookup.stage2 == (mark_fill_r.kind != WC_S1_TABLE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_r         <= 1'b0;
      mark_hit_r    <= 1'b0;
      killed_fill_r <= 1'b0;
      key1_r        <= 1'b0;
      key2_r        <= 1'b0;
      late_r        <= 1'b0;
      late_miss_r   <= 1'b0;
    end else begin
      key1_r <= key_lookup;
      key2_r <= key1_r;
      inv_r <= i_inv_valid;
      if (table_mark || leaf_mark) mark_hit_r <= 1'b1;
      if (mark_now && i_inv_valid && removes(i_inv, i_fill)) killed_fill_r <= 1'b1;
      late_r <= key_lookup && inv_r && removed_r && mark_hit_r;
      late_miss_r <= late_r;
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // A removed entry is never returned by a lookup answered after the command
      if (removed_r) assert (!table_mark && !leaf_mark);

      // Invariants that make the induction close
      assert (pend_apart);
      for (int e = 0; e < NUM_WC; e++) begin
        if (valid[e] && (u_dut.entry_r[e].kind != WC_S1_TABLE)) assert (u_dut.entry_r[e].page[VPN_W-1:IPA_PAGE_W] == '0);
        if (valid[e] && (u_dut.entry_r[e].kind == WC_S2_LEAF)) assert (u_dut.entry_r[e].level != 2'd0);
      end
      if (pend && (pend_entry.kind != WC_S1_TABLE)) assert (pend_entry.page[VPN_W-1:IPA_PAGE_W] == '0);
      if (pend && (pend_entry.kind == WC_S2_LEAF)) assert (pend_entry.level != 2'd0);
      if (!mark_seen_r) begin
        assert (!removed_r);
        for (int e = 0; e < NUM_WC; e++) begin
          if (valid[e]) assert (u_dut.entry_r[e].ppn[PPN_W-1:MARK_LO] != mark_r);
        end
        if (pend) assert (pend_entry.ppn[PPN_W-1:MARK_LO] != mark_r);
      end else begin
        assert (mark_fill_r.ppn[PPN_W-1:MARK_LO] == mark_r);
        for (int e = 0; e < NUM_WC; e++) begin
          if (valid[e] && (u_dut.entry_r[e].ppn[PPN_W-1:MARK_LO] == mark_r)) begin
            assert (u_dut.entry_r[e] == mark_fill_r);
            if (removed_r) assert (1'b0);
          end
        end
        if (pend && (pend_entry.ppn[PPN_W-1:MARK_LO] == mark_r)) begin
          assert (pend_entry == mark_fill_r);
          if (removed_r) assert (1'b0);
        end
      end

      // Witnesses: a fill removed in its own cycle, a hit answered in the cycle of the command
      // that removes it, and a lookup sent in the cycle after that command
      cover (killed_fill_r && key2_r && o_result_valid);
      cover (i_inv_valid && mark_seen_r && !removed_r && removes(i_inv, mark_fill_r) && (table_mark || leaf_mark));
      cover (late_miss_r && o_result_valid);
    end
  end

endmodule

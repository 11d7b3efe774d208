// MMU TLB proof harness

module clb_mmu_proof_tlb
  import clb_mmu_pkg::*;
#(
  parameter int NUM_TLB = 4,
  parameter int NUM_PORTS = 2,
  localparam int MARK_LO = 2 * LEVEL_BITS,
  localparam int MARK_W = PPN_W - MARK_LO
) (
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic [NUM_PORTS-1:0]            i_lookup_valid,
  input logic [NUM_PORTS-1:0][CTX_W-1:0] i_lookup_ctx,
  input logic [NUM_PORTS-1:0][VPN_W-1:0] i_lookup_vpn,
  input logic [NUM_PORTS-1:0][PROT_W-1:0] i_lookup_prot,
  input logic [NUM_PORTS-1:0]            i_lookup_write,
  input logic                            i_probe_valid,
  input logic [CTX_W-1:0]                i_probe_ctx,
  input logic [VPN_W-1:0]                i_probe_vpn,
  input logic                            i_fill_valid,
  input tlb_entry_t                      i_fill,
  input logic                            i_inv_valid,
  input inv_cmd_t                        i_inv,
  input logic [MARK_W-1:0]               i_mark
);

  logic [NUM_PORTS-1:0]             o_lookup_hit;
  logic [NUM_PORTS-1:0]             o_lookup_perm_ok;
  logic [NUM_PORTS-1:0]             o_lookup_first_use;
  logic [NUM_PORTS-1:0][PPN_W-1:0]  o_lookup_ppn;
  logic                             o_probe_hit;

  clb_mmu_tlb #(
    .NUM_TLB(NUM_TLB),
    .NUM_PORTS(NUM_PORTS)
  ) u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_lookup_valid    (i_lookup_valid),
    .i_lookup_ctx      (i_lookup_ctx),
    .i_lookup_vpn      (i_lookup_vpn),
    .i_lookup_prot     (i_lookup_prot),
    .i_lookup_write    (i_lookup_write),
    .o_lookup_hit      (o_lookup_hit),
    .o_lookup_perm_ok  (o_lookup_perm_ok),
    .o_lookup_first_use(o_lookup_first_use),
    .o_lookup_ppn      (o_lookup_ppn),
    .i_probe_valid     (i_probe_valid),
    .i_probe_ctx       (i_probe_ctx),
    .i_probe_vpn       (i_probe_vpn),
    .o_probe_hit       (o_probe_hit),
    .i_fill_valid      (i_fill_valid),
    .i_fill            (i_fill),
    .i_inv_valid       (i_inv_valid),
    .i_inv             (i_inv)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Decide from the command table whether a command removes a translation. A VA command matches
  // under the stage-1 size, and an IPA command removes every TLB entry of its context.
  function automatic logic removes(input inv_cmd_t inv, input logic [CTX_W-1:0] ctx,
                                   input logic [VPN_W-1:0] vpn, input page_size_e s1_size);
    case (inv.kind)
      INV_ALL: return 1'b1;
      INV_VA:  return (ctx == inv.ctx) && (((vpn ^ inv.page) & ~size_vpn_mask(s1_size)) == '0);
      default: return ctx == inv.ctx;
    endcase
  endfunction

  // Decide whether one lookup can match both of two translations
  function automatic logic overlaps(input tlb_entry_t a, input tlb_entry_t b);
    return (a.ctx == b.ctx)
        && (((a.vpn ^ b.vpn) & ~(size_vpn_mask(a.size) | size_vpn_mask(b.size))) == '0);
  endfunction

  // Walker rules at the fill port, which the TLB also asserts
  always_comb begin
    if (i_fill_valid) begin
      assume (i_fill.size inside {PAGE_4K, PAGE_2M, PAGE_1G});
      assume (i_fill.s1_size inside {PAGE_4K, PAGE_2M, PAGE_1G});
    end
  end

  // Marked translation: the one fill whose upper PPN bits equal the mark, held for the whole run
  logic [MARK_W-1:0] mark_r;
  logic              mark_now;
  logic              mark_seen_r;
  tlb_entry_t        mark_fill_r;
  logic              removed_r;

  always_ff @(posedge i_clk) mark_r <= i_mark;

  always_comb begin
    if (started_r) assume (i_mark == mark_r);
  end

  assign mark_now = i_fill_valid && (i_fill.ppn[PPN_W-1:MARK_LO] == i_mark);

  always_comb begin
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
      if (i_inv_valid && mark_now && removes(i_inv, i_fill.ctx, i_fill.vpn, i_fill.s1_size)) begin
        removed_r <= 1'b1;
      end
      if (i_inv_valid && mark_seen_r && removes(i_inv, mark_fill_r.ctx, mark_fill_r.vpn, mark_fill_r.s1_size)) begin
        removed_r <= 1'b1;
      end
    end
  end

  // Entry table as the ports see it
  logic [NUM_TLB-1:0] valid;
  logic               pend;
  tlb_entry_t         pend_entry;
  logic [NUM_TLB-1:0] pend_target;
  logic [NUM_TLB-1:0] pend_match;
  logic [NUM_TLB-1:0] victim;
  logic [NUM_TLB-1:0] target;
  logic [NUM_TLB-1:0] touch;
  logic [NUM_TLB-1:0] write;

  assign valid       = u_dut.entry_valid;
  assign pend        = u_dut.u_fill.fill_pend_r;
  assign pend_entry  = u_dut.pend_entry;
  assign pend_target = u_dut.u_fill.fill_target_r;
  assign pend_match  = u_dut.u_fill.fill_match_r;
  assign victim      = u_dut.u_alloc.victim;
  assign target      = u_dut.u_alloc.o_target;
  assign touch       = u_dut.lookup_touch;
  assign write       = u_dut.fill_busy;

  logic [NUM_TLB-1:0] match0;
  logic [NUM_TLB-1:0] match1;

  assign match0 = u_dut.g_port[0].u_port.match;
  assign match1 = u_dut.g_port[1].u_port.match;

  logic overlap;
  logic pend_apart;

  always_comb begin
    overlap    = 1'b0;
    pend_apart = 1'b1;
    for (int i = 0; i < NUM_TLB; i++) begin
      for (int j = i + 1; j < NUM_TLB; j++) begin
        if (valid[i] && valid[j] && overlaps(u_dut.entry_r[i], u_dut.entry_r[j])) overlap = 1'b1;
      end
      if (pend && valid[i] && !pend_target[i] && overlaps(pend_entry, u_dut.entry_r[i]) && !pend_match[i])
        pend_apart = 1'b0;
    end
  end

  // Replacement history
  logic [NUM_TLB-1:0] touch_r;
  logic [NUM_TLB-1:0] write_r;
  logic               after_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touch_r <= '0;
      write_r <= '0;
      after_r <= 1'b0;
    end else begin
      touch_r <= touch;
      write_r <= write;
      after_r <= 1'b1;
    end
  end

  // Lookups as the ports see them, for the witnesses
  logic [NUM_PORTS-1:0]                 lk1_mark_r;
  logic [NUM_PORTS-1:0]                 lk2_mark_r;
  logic [NUM_PORTS-1:0]                 lk1_late_r;
  logic [NUM_PORTS-1:0]                 lk2_late_r;
  logic [NUM_PORTS-1:0][CTX_W-1:0]      ctx1_r;
  logic [NUM_PORTS-1:0][CTX_W-1:0]      ctx2_r;
  logic [NUM_PORTS-1:0][VPN_W-1:0]      vpn1_r;
  logic [NUM_PORTS-1:0][VPN_W-1:0]      vpn2_r;
  logic [NUM_PORTS-1:0][PROT_W-1:0]     prot1_r;
  logic [NUM_PORTS-1:0][PROT_W-1:0]     prot2_r;
  logic [NUM_PORTS-1:0]                 write1_r;
  logic [NUM_PORTS-1:0]                 write2_r;
  logic                                 killed_fill_r;
  logic                                 inv_r;
  logic                                 fill_r;
  tlb_entry_t                           fill_prev_r;
  logic                                 race_r;
  logic                                 mark_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk1_mark_r    <= '0;
      lk2_mark_r    <= '0;
      lk1_late_r    <= '0;
      lk2_late_r    <= '0;
      killed_fill_r <= 1'b0;
      inv_r         <= 1'b0;
      fill_r        <= 1'b0;
      race_r        <= 1'b0;
      mark_hit_r    <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        lk1_mark_r[p] <= i_lookup_valid[p] && mark_seen_r && (i_lookup_ctx[p] == mark_fill_r.ctx)
                      && (((i_lookup_vpn[p] ^ mark_fill_r.vpn) & ~size_vpn_mask(mark_fill_r.size)) == '0);
        lk1_late_r[p] <= i_lookup_valid[p] && inv_r && removed_r;
      end
      lk2_mark_r <= lk1_mark_r;
      lk2_late_r <= lk1_late_r;
      inv_r      <= i_inv_valid;
      fill_r     <= i_fill_valid;
      if (mark_now && i_inv_valid && removes(i_inv, i_fill.ctx, i_fill.vpn, i_fill.s1_size)) killed_fill_r <= 1'b1;
      if (o_lookup_hit[0] && (o_lookup_ppn[0][PPN_W-1:MARK_LO] == mark_r)) mark_hit_r <= 1'b1;
      if (mark_now && fill_r && overlaps(fill_prev_r, i_fill) && !inv_r && !i_inv_valid) race_r <= 1'b1;
    end
    fill_prev_r <= i_fill;
    ctx1_r      <= i_lookup_ctx;
    ctx2_r      <= ctx1_r;
    vpn1_r      <= i_lookup_vpn;
    vpn2_r      <= vpn1_r;
    prot1_r     <= i_lookup_prot;
    prot2_r     <= prot1_r;
    write1_r    <= i_lookup_write;
    write2_r    <= write1_r;
  end

  // Select stage of each port, for the hit invariants
  logic [NUM_PORTS-1:0][NUM_TLB-1:0] s1_match;
  logic [NUM_PORTS-1:0]              s1_valid;
  logic [NUM_PORTS-1:0][2*LEVEL_BITS-1:0] s1_vpn;
  logic [NUM_PORTS-1:0][PROT_W-1:0]     s1_prot;
  logic [NUM_PORTS-1:0]                 s1_write;

  assign s1_match = {u_dut.g_port[1].u_port.s1_match_r, u_dut.g_port[0].u_port.s1_match_r};
  assign s1_valid = {u_dut.g_port[1].u_port.s1_valid_r, u_dut.g_port[0].u_port.s1_valid_r};
  assign s1_vpn   = {u_dut.g_port[1].u_port.s1_vpn_r, u_dut.g_port[0].u_port.s1_vpn_r};
  assign s1_prot  = {u_dut.g_port[1].u_port.s1_prot_r, u_dut.g_port[0].u_port.s1_prot_r};
  assign s1_write = {u_dut.g_port[1].u_port.s1_write_r, u_dut.g_port[0].u_port.s1_write_r};

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_MMU_PROOF_TLB_OVERLAP
      // No two valid entries that one lookup can match, and no pending fill that lands beside one
      assert (!overlap);
      assert (pend_apart);
      if (pend) assert ((pend_target & (pend_target - 1'b1)) == '0 && pend_target != '0);

      // Every lookup compare matches at most one entry
      assert ((match0 & (match0 - 1'b1)) == '0);
      assert ((match1 & (match1 - 1'b1)) == '0);

      // Victim and target are one-hot, and the target avoids the entry being written
      assert (victim != '0 && (victim & (victim - 1'b1)) == '0);
      assert (target != '0 && (target & (target - 1'b1)) == '0);
      assert ((target & write) == '0);

      // The target holds the fill's page if one does, else a free entry if one exists
      if (u_dut.fill_match != '0) assert ((target & u_dut.fill_match) != '0);
      else if ((~valid & ~write) != '0) assert ((target & valid) == '0);

      // Without a write in this cycle, an entry hit in the previous cycle is never the victim, nor is
      // one written in a previous cycle without hits
      if (after_r && (write == '0)) begin
        assert ((victim & touch_r) == '0);
        if (touch_r == '0) assert ((victim & write_r) == '0);
      end

      cover (race_r && o_lookup_hit[0] && lk2_mark_r[0] && (o_lookup_ppn[0][PPN_W-1:MARK_LO] == mark_r));
      cover (race_r && (valid == '1) && i_fill_valid && !u_dut.fill_on_pend && (u_dut.fill_match == '0));
`endif
`ifdef CLB_MMU_PROOF_TLB_INV
      // A removed translation is never returned by a lookup answered after the command
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (removed_r && o_lookup_hit[p]) assert (o_lookup_ppn[p][PPN_W-1:MARK_LO] != mark_r);
      end

      // A hit that carries the marked translation answers a lookup that the translation covers,
      // with its page, the lookup's offset bits below the page size and its permission check
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (mark_seen_r && o_lookup_hit[p] && (o_lookup_ppn[p][PPN_W-1:MARK_LO] == mark_r)) begin
          assert (ctx2_r[p] == mark_fill_r.ctx);
          assert (((vpn2_r[p] ^ mark_fill_r.vpn) & ~size_vpn_mask(mark_fill_r.size)) == '0);
          assert (o_lookup_ppn[p] == ((mark_fill_r.ppn & ~PPN_W'(size_vpn_mask(mark_fill_r.size)))
                                     | (PPN_W'(vpn2_r[p]) & PPN_W'(size_vpn_mask(mark_fill_r.size)))));
          assert (o_lookup_perm_ok[p] == perm_ok(mark_fill_r.perm, prot2_r[p], write2_r[p]));
        end
      end

      // Invariants that make the induction close
      assert (!overlap);
      assert (pend_apart);
      for (int p = 0; p < NUM_PORTS; p++) begin
        assert (s1_vpn[p] == vpn1_r[p][2*LEVEL_BITS-1:0]);
        assert (s1_prot[p] == prot1_r[p]);
        assert (s1_write[p] == write1_r[p]);
        for (int e = 0; e < NUM_TLB; e++) begin
          if (s1_valid[p] && s1_match[p][e] && valid[e]) begin
            assert (u_dut.entry_r[e].ctx == ctx1_r[p]);
            assert (((u_dut.entry_r[e].vpn ^ vpn1_r[p]) & ~size_vpn_mask(u_dut.entry_r[e].size)) == '0);
          end
        end
      end
      if (removed_r) begin
        for (int e = 0; e < NUM_TLB; e++) begin
          if (valid[e]) assert (u_dut.entry_r[e].ppn[PPN_W-1:MARK_LO] != mark_r);
        end
        if (pend) assert (pend_entry.ppn[PPN_W-1:MARK_LO] != mark_r);
      end
      if (!mark_seen_r) begin
        assert (!removed_r);
        for (int e = 0; e < NUM_TLB; e++) begin
          if (valid[e]) assert (u_dut.entry_r[e].ppn[PPN_W-1:MARK_LO] != mark_r);
        end
        if (pend) assert (pend_entry.ppn[PPN_W-1:MARK_LO] != mark_r);
      end else begin
        assert (mark_fill_r.ppn[PPN_W-1:MARK_LO] == mark_r);
        for (int e = 0; e < NUM_TLB; e++) begin
          if (valid[e] && (u_dut.entry_r[e].ppn[PPN_W-1:MARK_LO] == mark_r))
            assert (u_dut.entry_r[e][$bits(tlb_entry_t)-1:1] == mark_fill_r[$bits(tlb_entry_t)-1:1]);
        end
        if (pend && (pend_entry.ppn[PPN_W-1:MARK_LO] == mark_r))
          assert (pend_entry[$bits(tlb_entry_t)-1:1] == mark_fill_r[$bits(tlb_entry_t)-1:1]);
      end

      // Witnesses: a fill removed in its own cycle and then looked up, the last hit before a
      // command takes effect, and a lookup of a removed page answered in the cycle after a command
      cover (killed_fill_r && lk2_mark_r[0]);
      cover (i_inv_valid && mark_seen_r && !removed_r && removes(i_inv, mark_fill_r.ctx, mark_fill_r.vpn, mark_fill_r.s1_size)
             && o_lookup_hit[0] && (o_lookup_ppn[0][PPN_W-1:MARK_LO] == mark_r));
      cover (lk2_late_r[1] && lk2_mark_r[1] && mark_hit_r);
`endif
    end
  end

endmodule

// Walk cache fills of a walk slot

module clb_mmu_ptw_fill
  import clb_mmu_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_rst_n,

  // Walk
  input  logic             i_start,
  input  logic             i_stale,
  input  logic [CTX_W-1:0] i_ctx,
  input  logic [VPN_W-1:0] i_vpn,
  input  logic             i_s2_en,

  // Tables and leaves found
  input  logic             i_s1_table,
  input  logic [1:0]       i_s1_level,
  input  logic             i_s2_table,
  input  logic             i_s2_leaf,
  input  logic [1:0]       i_s2_level,
  input  logic [VPN_W-1:0] i_s2_page,
  input  logic [PPN_W-1:0] i_oa,
  input  logic [PPN_W-1:0] i_block,
  input  logic [1:0]       i_ap,
  input  logic             i_xn,
  input  logic             i_s1_read,
  input  logic [PPN_W-1:0] i_s1_ppn,

  // Fill port
  output logic             o_pending,
  output logic             o_req,
  output wc_entry_t        o_fill,
  input  logic             i_grant
);

  logic             fill1_pending_r;
  logic             fill1_pending_nxt;
  logic             fill1_want_r;
  logic             fill1_want_nxt;
  logic [1:0]       fill1_level_r;
  logic [1:0]       fill1_level_nxt;
  logic [PPN_W-1:0] fill1_ppn_r;
  logic [PPN_W-1:0] fill1_ppn_nxt;
  logic             fill2_pending_r;
  logic             fill2_pending_nxt;
  wc_entry_t        fill2_r;
  wc_entry_t        fill2_nxt;

  // Queue the fills, stage 2 before stage 1
  always_comb begin
    fill1_pending_nxt = fill1_pending_r;
    fill1_want_nxt    = fill1_want_r;
    fill1_level_nxt   = fill1_level_r;
    fill1_ppn_nxt     = fill1_ppn_r;
    fill2_pending_nxt = fill2_pending_r;
    fill2_nxt         = fill2_r;

    // Retire the granted fill
    if (i_grant) begin
      if (fill2_pending_r) begin
        fill2_pending_nxt = 1'b0;
      end else begin
        fill1_pending_nxt = 1'b0;
      end
    end

    // Hold a stage-1 table, whose PA is known only after stage 2 when that is on
    if (i_s1_table) begin
      fill1_level_nxt   = i_s1_level;
      fill1_ppn_nxt     = i_oa;
      fill1_pending_nxt = !i_s2_en;
      fill1_want_nxt    = i_s2_en;
    end

    // Take a stage-2 table or leaf
    if (i_s2_table) begin
      fill2_pending_nxt = 1'b1;
      fill2_nxt         = '{
        kind: WC_S2_TABLE,
        ctx: i_ctx,
        level: i_s2_level,
        page: i_s2_page,
        ppn: i_oa,
        s2_ap: '0,
        s2_xn: 1'b0
      };
    end else if (i_s2_leaf) begin
      fill2_pending_nxt = 1'b1;
      fill2_nxt         = '{
        kind: WC_S2_LEAF,
        ctx: i_ctx,
        level: i_s2_level,
        page: i_s2_page,
        ppn: i_block,
        s2_ap: i_ap,
        s2_xn: i_xn
      };
    end

    // Release the held stage-1 table once stage 2 gives its PA
    if (i_s1_read) begin
      fill1_pending_nxt = fill1_want_r;
      fill1_want_nxt    = 1'b0;
      fill1_ppn_nxt     = i_s1_ppn;
    end

    // Drop the fills of a stale walk
    if (i_stale) begin
      fill1_pending_nxt = 1'b0;
      fill1_want_nxt    = 1'b0;
      fill2_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      fill1_pending_r <= 1'b0;
      fill1_want_r    <= 1'b0;
      fill2_pending_r <= 1'b0;
    end else begin
      fill1_pending_r <= fill1_pending_nxt;
      fill1_want_r    <= fill1_want_nxt;
      fill2_pending_r <= fill2_pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    fill1_level_r <= fill1_level_nxt;
    fill1_ppn_r   <= fill1_ppn_nxt;
    fill2_r       <= fill2_nxt;
  end

  // Offer a stage-2 fill ahead of a stage-1 fill
  assign o_pending = fill1_pending_r || fill2_pending_r;
  assign o_req     = o_pending && !i_stale;
  assign o_fill    = fill2_pending_r ? fill2_r : '{
    kind: WC_S1_TABLE,
    ctx: i_ctx,
    level: fill1_level_r,
    page: i_vpn,
    ppn: fill1_ppn_r,
    s2_ap: '0,
    s2_xn: 1'b0
  };

`ifndef SYNTHESIS
  fill_grant_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req);
  want_not_pending_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill1_want_r && fill1_pending_r));
`endif

endmodule

// TLB lookup port

module clb_mmu_tlb_port
  import clb_mmu_pkg::*;
#(
  parameter int NUM_TLB = 64
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Entry table, as it stands in this cycle
  input  logic [NUM_TLB-1:0][CTX_W-1:0] i_entry_ctx,
  input  logic [NUM_TLB-1:0][VPN_W-1:0] i_entry_vpn,
  input  page_size_e [NUM_TLB-1:0]      i_entry_size,
  input  logic [NUM_TLB-1:0][PPN_W-1:0] i_entry_ppn,
  input  perm_t [NUM_TLB-1:0]           i_entry_perm,
  input  logic [NUM_TLB-1:0]            i_entry_used,
  input  logic [NUM_TLB-1:0]            i_entry_valid,
  input  logic [NUM_TLB-1:0]            i_entry_write,
  input  logic [NUM_TLB-1:0]            i_entry_kill,

  // Lookup request
  input  logic                          i_valid,
  input  logic [CTX_W-1:0]              i_ctx,
  input  logic [VPN_W-1:0]              i_vpn,
  input  logic [PROT_W-1:0]             i_prot,
  input  logic                          i_write,

  // Registered result, TLB_LOOKUP_LAT cycles after the request
  output logic                          o_hit,
  output logic                          o_perm_ok,
  output logic                          o_first_use,
  output logic [PPN_W-1:0]              o_ppn,

  // First uses claimed by lower ports, and by this one, in this cycle
  input  logic [NUM_TLB-1:0]            i_touched,
  output logic [NUM_TLB-1:0]            o_touch,

  // Entry read by the select stage in this cycle, for replacement
  output logic [NUM_TLB-1:0]            o_sel
);

  // Page bits that the block sizes leave to the offset
  localparam int BLOCK_VPN_W = 2 * LEVEL_BITS;

  // Compare stage
  logic [NUM_TLB-1:0]     match;
  logic [NUM_TLB-1:0]     match_first;
  logic                   s1_valid_r;
  logic [NUM_TLB-1:0]     s1_match_r;
  logic [BLOCK_VPN_W-1:0] s1_vpn_r;
  logic [PROT_W-1:0]      s1_prot_r;
  logic                   s1_write_r;

  // Select stage
  logic [NUM_TLB-1:0]     sel;
  logic [PPN_W-1:0]       hit_ppn;
  logic [1:0]             hit_size_bits;
  page_size_e             hit_size;
  perm_t                  hit_perm;
  logic                   hit_used;
  logic [PPN_W-1:0]       block_mask;
  logic                   hit;
  logic                   first_use;

  // Keep the lowest set bit of a vector
  function automatic logic [NUM_TLB-1:0] first_set(input logic [NUM_TLB-1:0] vec);
    logic [NUM_TLB-1:0] below;
    below = vec << 1;
    for (int shift = 1; shift < NUM_TLB; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vec & ~below;
  endfunction

  // Compare ctx and page under each entry's combined size
  always_comb begin
    for (int e = 0; e < NUM_TLB; e++) begin
      match[e] = i_entry_valid[e] && (i_entry_ctx[e] == i_ctx) &&
        (((i_entry_vpn[e] ^ i_vpn) & ~size_vpn_mask(i_entry_size[e])) == '0);
    end
  end

  // Register the lowest matching entry. An entry rewritten at the end of this cycle is dropped, because the
  // select stage would read its new contents.
  assign match_first = first_set(match) & ~i_entry_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_match_r <= '0;
    end else begin
      s1_valid_r <= i_valid;
      s1_match_r <= i_valid ? match_first : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_vpn_r   <= i_vpn[BLOCK_VPN_W-1:0];
    s1_prot_r  <= i_prot;
    s1_write_r <= i_write;
  end

  // Drop an entry invalidated since the compare
  assign sel   = s1_match_r & i_entry_valid;
  assign o_sel = sel;

  // Mux the hit entry
  always_comb begin
    hit_ppn       = '0;
    hit_size_bits = '0;
    hit_perm      = '0;
    hit_used      = 1'b0;
    for (int e = 0; e < NUM_TLB; e++) begin
      hit_ppn       = hit_ppn | (i_entry_ppn[e] & {PPN_W{sel[e]}});
      hit_size_bits = hit_size_bits | (i_entry_size[e] & {2{sel[e]}});
      hit_perm      = hit_perm | (i_entry_perm[e] & {$bits(perm_t){sel[e]}});
      hit_used      = hit_used | (i_entry_used[e] & sel[e]);
    end
  end

  assign hit_size = page_size_e'(hit_size_bits);

  // Suppress a hit on an entry that this cycle's invalidation removes
  assign hit = |(sel & ~i_entry_kill);

  // Claim the first use unless a lower port took it in this cycle. The used bit is set even on an entry that
  // this cycle's command removes, which keeps the invalidation compare off the used-bit path.
  assign first_use = (|sel) && !hit_used && !(|(sel & i_touched));
  assign o_touch   = i_touched | (sel & {NUM_TLB{first_use}});

  // Take the page bits below the block size from the lookup
  assign block_mask = PPN_W'(size_vpn_mask(hit_size));

  // Result registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hit       <= 1'b0;
      o_perm_ok   <= 1'b0;
      o_first_use <= 1'b0;
    end else begin
      o_hit       <= s1_valid_r && hit;
      o_perm_ok   <= s1_valid_r && hit && perm_ok(hit_perm, s1_prot_r, s1_write_r);
      o_first_use <= s1_valid_r && hit && first_use;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ppn <= (hit_ppn & ~block_mask) | (PPN_W'(s1_vpn_r) & block_mask);
  end

`ifndef SYNTHESIS
  match_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(s1_match_r));
  match_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !s1_valid_r |-> (s1_match_r == '0));
  killed_no_hit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |(sel & i_entry_kill) |=> !o_hit);
  first_use_hit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first_use |-> o_hit);
  perm_hit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_perm_ok |-> o_hit);
  touch_lower_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_touch & ~i_touched));
`endif

endmodule

// Translation queue walk requests

module clb_mmu_req_walk
  import clb_mmu_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int NUM_Q = 16,
  localparam int IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Entries that need a demand walk, oldest first
  input  logic [NUM_Q-1:0]            i_miss,
  input  logic [NUM_Q-1:0][NUM_Q-1:0] i_older,
  input  logic [NUM_Q-1:0][CTX_W-1:0] i_entry_ctx,
  input  logic [NUM_Q-1:0][VPN_W-1:0] i_entry_vpn,
  output logic [NUM_Q-1:0]            o_take,
  output logic                        o_accept,
  output logic [IDX_W-1:0]            o_accept_idx,

  // First use of a prefetched page
  input  logic                        i_hint_valid,
  input  logic [CTX_W-1:0]            i_hint_ctx,
  input  logic [VPN_W-1:0]            i_hint_vpn,

  // Walker request port
  output logic                        o_walk_valid,
  output walk_req_t                   o_walk_req,
  input  logic                        i_walk_ready
);

  logic             req_valid_r;
  logic [IDX_W-1:0] req_idx_r;
  logic [CTX_W-1:0] req_ctx_r;
  logic [VPN_W-1:0] req_vpn_r;
  logic             hint_valid_r;
  logic [CTX_W-1:0] hint_ctx_r;
  logic [VPN_W-1:0] hint_vpn_r;
  logic             hint_accept;
  logic             load;
  logic [IDX_W-1:0] take_idx;
  logic [NUM_Q-1:0] oldest_miss;

  // Pick the oldest waiting entry
  clb_mmu_req_oldest #(
    .NUM_Q(NUM_Q)
  ) u_pick (
    .i_req  (i_miss),
    .i_older(i_older),
    .o_grant(oldest_miss)
  );

  assign o_take = load ? oldest_miss : '0;

  // A demand request is held until taken, and a hint goes out only while none is waiting
  assign o_accept     = req_valid_r && i_walk_ready;
  assign o_accept_idx = req_idx_r;
  assign hint_accept  = !req_valid_r && hint_valid_r && i_walk_ready;
  assign load         = (!req_valid_r || o_accept) && (|i_miss);
  assign take_idx     = IDX_W'(onehot_encode(onehot_vec_t'(o_take)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r  <= 1'b0;
      req_idx_r    <= '0;
      req_ctx_r    <= '0;
      req_vpn_r    <= '0;
      hint_valid_r <= 1'b0;
      hint_ctx_r   <= '0;
      hint_vpn_r   <= '0;
    end else begin
      if (load) begin
        req_valid_r <= 1'b1;
        req_idx_r   <= take_idx;
        req_ctx_r   <= i_entry_ctx[take_idx];
        req_vpn_r   <= i_entry_vpn[take_idx];
      end else if (o_accept) begin
        req_valid_r <= 1'b0;
      end

      // A newer hint replaces one not yet sent
      if (i_hint_valid) begin
        hint_valid_r <= 1'b1;
        hint_ctx_r   <= i_hint_ctx;
        hint_vpn_r   <= i_hint_vpn;
      end else if (hint_accept) begin
        hint_valid_r <= 1'b0;
      end
    end
  end

  assign o_walk_valid = (req_valid_r || hint_valid_r) && i_rst_n;

  always_comb begin
    o_walk_req = '{ctx: hint_ctx_r, vpn: hint_vpn_r, hint: 1'b1};
    if (req_valid_r) begin
      o_walk_req = '{ctx: req_ctx_r, vpn: req_vpn_r, hint: 1'b0};
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  // A demand request holds until the walker takes it
  req_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r && !i_walk_ready |=> req_valid_r && $stable(o_walk_req));

  take_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_take) && (load == (|o_take)));

  // The entry in the register no longer asks
  req_not_miss_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r |-> !i_miss[req_idx_r]);
  // verilog_format: on
`endif

endmodule

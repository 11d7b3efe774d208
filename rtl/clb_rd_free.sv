// Read tracker free offer

module clb_rd_free
  import clb_onehot_pkg::*;
#(
  parameter int NUM_RD = 96,
  localparam int RD_IDX_W = $clog2(NUM_RD)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  input  logic [NUM_RD-1:0]   i_busy,
  input  logic                i_alloc,
  input  logic                i_rfree_valid,
  input  logic [RD_IDX_W-1:0] i_rfree_idx,

  output logic                o_free_valid,
  output logic [RD_IDX_W-1:0] o_free_idx
);

  typedef logic [NUM_RD-1:0] rd_vec_t;

  logic                  offer_valid_r;
  logic [RD_IDX_W-1:0]   offer_idx_r;
  rd_vec_t               offer_vec;
  rd_vec_t               offer_vec_r;
  rd_vec_t               offer_first;
  rd_vec_t               offer_second;
  rd_vec_t               idle_vec;
  rd_vec_t               idle_other;
  rd_vec_t               base_vec;
  logic [RD_IDX_W-1:0]   base_idx;
  rd_vec_t               base_avail;
  logic                  base_valid;
  rd_vec_t               rfree_vec;
  rd_vec_t               rfree_below;
  logic                  rfree_wins;

  assign rfree_vec = rd_vec_t'(onehot_decode(i_rfree_valid, onehot_idx_t'(i_rfree_idx)));

  // Offer the lowest free tracker other than the one taken this cycle
  assign idle_vec     = ~i_busy;
  assign idle_other   = ~i_busy & ~offer_vec_r;
  assign offer_first  = rd_vec_t'(onehot_lowest(onehot_vec_t'(idle_vec)));
  assign offer_second = rd_vec_t'(onehot_lowest(onehot_vec_t'(idle_other)));
  assign base_vec     = i_alloc ? offer_second : offer_first;
  assign base_avail   = i_alloc ? idle_other : idle_vec;
  assign base_valid   = (base_avail != '0);
  assign base_idx     = RD_IDX_W'(onehot_encode(onehot_vec_t'(base_vec)));
  assign rfree_below  = ~(~rd_vec_t'(0) << i_rfree_idx);
  assign rfree_wins   = i_rfree_valid && (32'(i_rfree_idx) < NUM_RD) &&
                        !(i_alloc && (i_rfree_idx == offer_idx_r)) &&
                        ((base_avail & rfree_below) == '0);
  assign offer_vec    = rfree_wins ? rfree_vec : base_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
      offer_idx_r   <= '0;
      offer_vec_r   <= rd_vec_t'(1);
    end else begin
      offer_valid_r <= rfree_wins || base_valid;
      offer_idx_r   <= rfree_wins ? i_rfree_idx : base_idx;
      offer_vec_r   <= offer_vec;
    end
  end

  assign o_free_valid = offer_valid_r && i_rst_n;
  assign o_free_idx   = offer_idx_r;

`ifndef SYNTHESIS
  offer_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> !i_busy[o_free_idx]);
  offer_matches_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offer_valid_r |-> (offer_vec_r == rd_vec_t'(onehot_decode(1'b1, onehot_idx_t'(offer_idx_r)))));
`endif

endmodule

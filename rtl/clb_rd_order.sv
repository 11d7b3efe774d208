// Read order lists and return pick

module clb_rd_order
  import clb_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int NUM_RD = 96,
  localparam int RD_IDX_W = $clog2(NUM_RD)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // Allocation appends to the list of its ID
  input  logic                i_alloc_valid,
  input  logic [RD_IDX_W-1:0] i_alloc_idx,
  input  logic [ID_W-1:0]     i_alloc_id,

  // Tracker state
  input  logic [NUM_RD-1:0]   i_busy,
  input  logic [NUM_RD-1:0]   i_free_vec,
  input  logic [NUM_RD-1:0]   i_complete,
  input  logic [NUM_RD-1:0]   i_pass,
  input  logic [NUM_RD-1:0]   i_err,

  // Line picked for return
  input  logic                i_ret_space,
  output logic                o_ret_valid,
  output logic [RD_IDX_W-1:0] o_ret_idx,
  output logic [NUM_RD-1:0]   o_ret_vec,
  output logic                o_ret_fail,
  output logic                o_ret_err
);

  typedef logic [NUM_RD-1:0] rd_vec_t;

  rd_vec_t               head_r;
  rd_vec_t               tail_r;
  logic [ID_W-1:0]       id_r [NUM_RD];
  logic [RD_IDX_W-1:0]   next_r [NUM_RD];

  rd_vec_t               alloc_vec;
  rd_vec_t               tail_hit;
  logic                  tail_found;
  logic [RD_IDX_W-1:0]   tail_idx;
  logic                  new_head;

  rd_vec_t               ret_ready;
  rd_vec_t               ret_masked;
  rd_vec_t               ret_mask_r;
  rd_vec_t               ret_low;
  rd_vec_t               ret_high;
  rd_vec_t               pick_vec;
  rd_vec_t               promote_vec;
  logic                  ret_any;
  logic [RD_IDX_W-1:0]   ret_idx;
  logic [RD_IDX_W-1:0]   ret_next;
  logic                  ret_is_tail;

  assign alloc_vec = rd_vec_t'(onehot_decode(i_alloc_valid, onehot_idx_t'(i_alloc_idx)));

  // Find the tail of the ID list that the new line joins
  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      tail_hit[i] = tail_r[i] && (id_r[i] == i_alloc_id);
    end
  end

  assign tail_found = (tail_hit != '0);
  assign tail_idx   = RD_IDX_W'(onehot_encode(onehot_vec_t'(tail_hit)));

  // A tail picked in the cycle of the append leaves the new line at the head
  assign new_head = !tail_found || (ret_any && (ret_idx == tail_idx));

  // Pick a complete head, round-robin over the lists
  assign ret_ready  = head_r & i_complete;
  assign ret_masked = ret_ready & ret_mask_r;
  assign ret_low    = rd_vec_t'(onehot_lowest(onehot_vec_t'(ret_ready)));
  assign ret_high   = rd_vec_t'(onehot_lowest(onehot_vec_t'(ret_masked)));
  assign pick_vec   = !i_ret_space ? '0 : (ret_high != '0) ? ret_high : ret_low;
  assign ret_any    = i_ret_space && (ret_ready != '0);
  assign ret_idx    = RD_IDX_W'(onehot_encode(onehot_vec_t'(pick_vec)));

  // Move the head to the next line of the list at pick
  always_comb begin
    ret_next    = '0;
    ret_is_tail = 1'b0;
    o_ret_fail  = 1'b0;
    o_ret_err   = 1'b0;
    for (int i = 0; i < NUM_RD; i++) begin
      if (pick_vec[i]) begin
        ret_next    = ret_next | next_r[i];
        ret_is_tail = ret_is_tail | tail_r[i];
        o_ret_fail  = o_ret_fail | !i_pass[i];
        o_ret_err   = o_ret_err | i_err[i];
      end
    end
  end

  assign promote_vec = rd_vec_t'(onehot_decode(ret_any && !ret_is_tail, onehot_idx_t'(ret_next)));

  assign o_ret_valid = ret_any;
  assign o_ret_idx   = ret_idx;
  assign o_ret_vec   = pick_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_mask_r <= '0;
    end else if (ret_any) begin
      ret_mask_r <= (ret_masked != '0) ? rd_vec_t'(onehot_above_lowest(onehot_vec_t'(ret_masked))) :
                                         rd_vec_t'(onehot_above_lowest(onehot_vec_t'(ret_ready)));
    end
  end

  // Head and tail flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
    end else begin
      for (int i = 0; i < NUM_RD; i++) begin
        if (i_free_vec[i]) begin
          head_r[i] <= 1'b0;
          tail_r[i] <= 1'b0;
        end else if (alloc_vec[i]) begin
          head_r[i] <= new_head;
          tail_r[i] <= 1'b1;
        end else begin
          if (pick_vec[i]) begin
            head_r[i] <= 1'b0;
          end else if (promote_vec[i]) begin
            head_r[i] <= 1'b1;
          end
          if ((pick_vec[i] && tail_r[i]) || (i_alloc_valid && tail_hit[i])) begin
            tail_r[i] <= 1'b0;
          end
        end
      end
    end
  end

  // List links and IDs
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_RD; i++) begin
      if (alloc_vec[i]) begin
        id_r[i] <= i_alloc_id;
      end
      if (i_alloc_valid && tail_hit[i]) begin
        next_r[i] <= i_alloc_idx;
      end
    end
  end

`ifndef SYNTHESIS
  rd_vec_t picked_r;

  // Track returned lines for the checks below
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= '0;
    end else begin
      picked_r <= (picked_r | pick_vec) & ~i_free_vec;
    end
  end

  tail_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> $onehot0(tail_hit));
  pick_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_vec));
  order_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((head_r | tail_r) & ~i_busy) == '0);
  head_unpicked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_r & picked_r) == '0);
  tail_unpicked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tail_r & picked_r) == '0);
`endif

endmodule

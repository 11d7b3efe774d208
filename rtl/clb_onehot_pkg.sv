// One-hot vector functions

package clb_onehot_pkg;

  // Widest tracker vector; callers zero-extend their vectors and truncate the result
  localparam int ONEHOT_W = 128;
  localparam int ONEHOT_IDX_W = $clog2(ONEHOT_W);

  typedef logic [ONEHOT_W-1:0] onehot_vec_t;
  typedef logic [ONEHOT_IDX_W-1:0] onehot_idx_t;

  // Lowest set bit of a vector
  function automatic onehot_vec_t onehot_lowest(input onehot_vec_t vec);
    return vec & (~vec + 1'b1);
  endfunction

  // OR-encode a vector that is one-hot or zero
  function automatic onehot_idx_t onehot_encode(input onehot_vec_t vec);
    onehot_idx_t idx;
    idx = '0;
    for (int i = 0; i < ONEHOT_W; i++) begin
      if (vec[i]) begin
        idx = idx | ONEHOT_IDX_W'(i);
      end
    end
    return idx;
  endfunction

  // Decode an index to a one-hot vector when enabled
  function automatic onehot_vec_t onehot_decode(input logic enable, input onehot_idx_t idx);
    return enable ? (onehot_vec_t'(1) << idx) : '0;
  endfunction

  // Bit of a vector; an index past the caller's width reads zero
  function automatic logic onehot_bit(input onehot_vec_t vec, input onehot_idx_t idx);
    return (vec & onehot_decode(1'b1, idx)) != '0;
  endfunction

  // Mask of the positions above the lowest set bit
  function automatic onehot_vec_t onehot_above_lowest(input onehot_vec_t vec);
    return ~(vec ^ (vec - 1'b1));
  endfunction

  // Mask of the positions above an index
  function automatic onehot_vec_t onehot_above_index(input onehot_idx_t idx);
    return ~onehot_vec_t'(0) << (idx + 1'b1);
  endfunction

endpackage

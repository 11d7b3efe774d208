// Read trackers and reorder buffer

module clb_rd_trk
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // Free tracker offer and allocation
  output logic                 o_free_valid,
  output logic [RD_IDX_W-1:0]  o_free_idx,
  input  logic                 i_alloc_rd,
  input  logic [RD_IDX_W-1:0]  i_alloc_rd_idx,
  input  line_desc_t           i_alloc_desc,
  input  logic                 i_alloc_pend,
  input  logic [AW_SEQ_W-1:0]  i_alloc_exit_seq,

  // Write allocations, which move the hold of a pending read
  input  logic                 i_alloc_wr,
  input  logic [WR_IDX_W-1:0]  i_alloc_wr_idx,

  // Strong-mode hazard, valid in the allocation cycle
  input  logic                 i_hold_valid,
  input  logic [WR_IDX_W-1:0]  i_hold_idx,
  input  logic [NUM_WR-1:0]    i_done_vec,

  // Pending reads: AWs fully split, check of a read that leaves the pending state
  input  logic [AW_SEQ_W-1:0]  i_split_seq,
  input  logic                 i_stop_rd,
  output logic                 o_pend_chk_valid,
  output logic [RD_IDX_W-1:0]  o_pend_chk_idx,
  output logic [LINE_ADDR_W-1:0] o_pend_chk_line,
  output logic [MASTER_W-1:0]  o_pend_chk_master,
  output logic [TAG_W-1:0]     o_pend_chk_tag,
  output logic                 o_pend_chk_nonsecure,
  output logic                 o_pend_any,

  // Check result
  input  logic                 i_chk_valid,
  input  logic [RD_IDX_W-1:0]  i_chk_idx,
  input  logic                 i_chk_pass,
  input  logic                 i_chk_snoop,

  // Request to TXREQ; a resend needs a read credit
  output logic                 o_req_valid,
  input  logic                 i_req_ready,
  output txreq_t               o_req,
  output logic                 o_req_resend,
  input  logic                 i_credit_avail,

  // Read retries
  input  logic [RSP_LANES-1:0] i_retry_valid,
  input  logic [RSP_LANES-1:0][RD_IDX_W-1:0] i_retry_idx,

  // Read data flits
  input  logic                 i_rxdat_valid,
  output logic                 o_rxdat_ready,
  input  rxdat_t               i_rxdat,
  input  logic [DATA_W-1:0]    i_rxdat_data,

  // Lines in ID order to the R sequencer
  output logic                 o_rline_valid,
  input  logic                 i_rline_ready,
  output logic [RD_IDX_W-1:0]  o_rline_idx,
  output logic [LINE_W-1:0]    o_rline_data,
  output logic                 o_rline_err,

  // Tracker freed after its last beat
  input  logic                 i_rfree_valid,
  input  logic [RD_IDX_W-1:0]  i_rfree_idx,

  // Status
  output logic                 o_unaccepted,
  output logic                 o_unexpected
);

  typedef logic [NUM_RD-1:0] rd_vec_t;

  // Tracker state
  rd_vec_t               busy_r;
  rd_vec_t               chk_r;
  rd_vec_t               pass_r;
  rd_vec_t               hold_r;
  rd_vec_t               sent_r;
  rd_vec_t               retried_r;
  rd_vec_t               resent_r;
  rd_vec_t               rx_done_r;
  rd_vec_t               complete_r;
  rd_vec_t               err_r;
  rd_vec_t               head_r;
  rd_vec_t               tail_r;
  rd_vec_t               pend_r;
  rd_vec_t               chk_due_r;

  // Tracker payload
  logic [LINE_ADDR_W-1:0] line_r [NUM_RD];
  logic [TAG_W-1:0]       tag_r [NUM_RD];
  logic [MASTER_W-1:0]    master_r [NUM_RD];
  logic [ID_W-1:0]        id_r [NUM_RD];
  logic [WR_IDX_W-1:0]    hold_idx_r [NUM_RD];
  logic [RD_IDX_W-1:0]    next_r [NUM_RD];
  logic [AW_SEQ_W-1:0]    exit_seq_r [NUM_RD];
  rd_vec_t                non_secure_r;
  rd_vec_t                snoop_r;

  // Events of this cycle, one bit per tracker
  rd_vec_t               alloc_vec;
  rd_vec_t               chk_vec;
  rd_vec_t               hold_clear_vec;
  rd_vec_t               send_vec;
  rd_vec_t               resend_vec;
  rd_vec_t               retry_vec;
  rd_vec_t               rx_done_vec;
  rd_vec_t               written_vec;
  rd_vec_t               pick_vec;
  rd_vec_t               promote_vec;
  rd_vec_t               rfree_vec;
  rd_vec_t               move_vec;
  rd_vec_t               exit_vec;
  rd_vec_t               due_take_vec;

  // Free offer
  logic                  offer_valid_r;
  logic [RD_IDX_W-1:0]   offer_idx_r;
  rd_vec_t               offer_vec;
  rd_vec_t               offer_vec_r;
  rd_vec_t               offer_first;
  rd_vec_t               offer_second;
  rd_vec_t               base_vec;
  logic [RD_IDX_W-1:0]   base_idx;
  rd_vec_t               base_avail;
  logic                  base_valid;
  rd_vec_t               rfree_below;
  logic                  rfree_wins;
  rd_vec_t               req_mask_nxt;
  rd_vec_t               ret_ready;
  rd_vec_t               ret_masked;

  // Order lists
  rd_vec_t               tail_hit;
  logic                  tail_found;
  logic [RD_IDX_W-1:0]   tail_idx;
  logic                  new_head;

  // Strong-mode hold release
  logic                  done_any;
  logic [WR_IDX_W-1:0]   done_idx;

  // Write allocation of the last cycle, compared against pending reads
  logic                  move_valid_r;
  logic [WR_IDX_W-1:0]   move_idx_r;
  logic [LINE_ADDR_W-1:0] move_line_r;

  // Pending read check offer
  logic                  due_load;
  rd_vec_t               due_pick;
  logic [LINE_ADDR_W-1:0] due_line;
  logic [MASTER_W-1:0]   due_master;
  logic [TAG_W-1:0]      due_tag;
  logic                  due_nonsecure;
  logic                  pend_chk_valid_r;
  logic [RD_IDX_W-1:0]   pend_chk_idx_r;
  logic [LINE_ADDR_W-1:0] pend_chk_line_r;
  logic [MASTER_W-1:0]   pend_chk_master_r;
  logic [TAG_W-1:0]      pend_chk_tag_r;
  logic                  pend_chk_nonsecure_r;
  logic                  pend_chk_fire;

  // Request pick
  rd_vec_t               req_elig;
  rd_vec_t               req_mask_r;
  rd_vec_t               req_low;
  rd_vec_t               req_high;
  rd_vec_t               req_pick;
  logic                  req_any;
  logic                  bypass;
  logic                  resend_ready;
  logic                  lock_r;
  logic [RD_IDX_W-1:0]   lock_idx_r;
  logic                  lock_resend_r;
  rd_vec_t               sel_vec;
  logic [RD_IDX_W-1:0]   sel_idx;
  logic                  sel_resend;
  logic                  sel_bypass;
  logic                  sel_snoop;
  logic                  req_fire;

  // Retries and read data
  rd_vec_t               waiting_data;
  logic [RD_IDX_W-1:0]   resend_idx;
  logic                  resend_pending;
  logic                  written_err;

  // Return pick
  rd_vec_t               ret_mask_r;
  rd_vec_t               ret_low;
  rd_vec_t               ret_high;
  logic                  ret_space;
  logic                  ret_any;
  logic [RD_IDX_W-1:0]   ret_idx;
  logic [RD_IDX_W-1:0]   ret_next;
  logic                  ret_is_tail;
  logic                  ret_fail;
  logic                  ret_err;

  // Lowest set bit of a vector
  function automatic rd_vec_t lowest(input rd_vec_t vec);
    return vec & (~vec + 1'b1);
  endfunction

  // OR-encode a vector that is one-hot or zero
  function automatic logic [RD_IDX_W-1:0] encode(input rd_vec_t vec);
    logic [RD_IDX_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < NUM_RD; i++) begin
      if (vec[i]) begin
        idx = idx | RD_IDX_W'(i);
      end
    end
    return idx;
  endfunction

  // Decode an index to a one-hot vector
  function automatic rd_vec_t decode(input logic valid, input logic [RD_IDX_W-1:0] idx);
    return valid ? (rd_vec_t'(1) << idx) : '0;
  endfunction

  // Bit of a tracker vector; an index past the last tracker reads zero
  function automatic logic bit_of(input rd_vec_t vec, input logic [RD_IDX_W-1:0] idx);
    return (vec & decode(1'b1, idx)) != '0;
  endfunction

  // Round-robin pick that starts above the last winner
  function automatic rd_vec_t rr_pick(input rd_vec_t low, input rd_vec_t high);
    return (high != '0) ? high : low;
  endfunction

  // Mask of the positions above the lowest set bit, taken from the vector itself
  function automatic rd_vec_t above_lowest(input rd_vec_t vec);
    return ~(vec ^ (vec - 1'b1));
  endfunction

  // Mask of the positions above an index
  function automatic rd_vec_t above_index(input logic [RD_IDX_W-1:0] idx);
    return ~rd_vec_t'(0) << (idx + 1'b1);
  endfunction

  // Only the fields that a read returns are kept
  line_desc_t unused_desc;
  assign unused_desc = i_alloc_desc;

  // ---------------------------------------------------------------------------------------------
  // Allocation and free offer

  assign alloc_vec = decode(i_alloc_rd, i_alloc_rd_idx);
  assign rfree_vec = decode(i_rfree_valid, i_rfree_idx);

  // Offer the lowest free tracker other than the one taken this cycle
  assign offer_first  = lowest(~busy_r);
  assign offer_second = lowest(~busy_r & ~offer_vec_r);
  assign base_vec     = i_alloc_rd ? offer_second : offer_first;
  assign base_avail   = i_alloc_rd ? (~busy_r & ~offer_vec_r) : ~busy_r;
  assign base_valid   = (base_avail != '0);
  assign base_idx     = i_alloc_rd ? encode(offer_second) : encode(offer_first);
  assign rfree_below  = ~(~rd_vec_t'(0) << i_rfree_idx);
  assign rfree_wins   = i_rfree_valid && (32'(i_rfree_idx) < NUM_RD) &&
                        !(i_alloc_rd && (i_rfree_idx == offer_idx_r)) &&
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

  // Find the tail of the ID list that the new line joins
  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      tail_hit[i] = tail_r[i] && (id_r[i] == i_alloc_desc.id);
    end
  end

  assign tail_found = (tail_hit != '0);
  assign tail_idx   = encode(tail_hit);

  // A tail picked in the cycle of the append leaves the new line at the head
  assign new_head = !tail_found || (ret_any && (ret_idx == tail_idx));

  // ---------------------------------------------------------------------------------------------
  // Check results and holds

  assign chk_vec = decode(i_chk_valid, i_chk_idx);

  assign done_any = (i_done_vec != '0);

  always_comb begin
    done_idx = '0;
    for (int w = 0; w < NUM_WR; w++) begin
      if (i_done_vec[w]) begin
        done_idx = done_idx | WR_IDX_W'(w);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      hold_clear_vec[i] = hold_r[i] && done_any && (hold_idx_r[i] == done_idx);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pending reads

  // Register each write allocation before the compare against every read tracker. A read that
  // turns pending in the next cycle finds that write in its own CAM lookup instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_valid_r <= 1'b0;
    end else begin
      move_valid_r <= i_alloc_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_wr) begin
      move_idx_r  <= i_alloc_wr_idx;
      move_line_r <= i_alloc_desc.line;
    end
  end

  // Writes come from the oldest AW still being split, so a read that is still pending is younger
  // than the write compared here. The last match is therefore the youngest older write.
  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      move_vec[i] = move_valid_r && pend_r[i] && (line_r[i] == move_line_r);
    end
  end

  // Leave the pending state once every older AW that covers the line is fully split
  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      exit_vec[i] = pend_r[i] && !seq_older(i_split_seq, exit_seq_r[i]);
    end
  end

  assign o_pend_any = (pend_r != '0);

  // Offer one check at a time, held while reads are stopped
  assign pend_chk_fire = pend_chk_valid_r && !i_stop_rd;
  assign due_load      = !pend_chk_valid_r || pend_chk_fire;
  assign due_pick      = lowest(chk_due_r);
  assign due_take_vec  = due_load ? due_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_chk_valid_r <= 1'b0;
    end else if (due_load) begin
      pend_chk_valid_r <= (chk_due_r != '0);
    end
  end

  // Mux the picked tracker's fields by the one-hot pick
  always_comb begin
    due_line      = '0;
    due_master    = '0;
    due_tag       = '0;
    due_nonsecure = 1'b0;
    for (int i = 0; i < NUM_RD; i++) begin
      if (due_pick[i]) begin
        due_line      = due_line | line_r[i];
        due_master    = due_master | master_r[i];
        due_tag       = due_tag | tag_r[i];
        due_nonsecure = due_nonsecure | non_secure_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (due_load) begin
      pend_chk_idx_r       <= encode(due_pick);
      pend_chk_line_r      <= due_line;
      pend_chk_master_r    <= due_master;
      pend_chk_tag_r       <= due_tag;
      pend_chk_nonsecure_r <= due_nonsecure;
    end
  end

  assign o_pend_chk_valid     = pend_chk_fire && i_rst_n;
  assign o_pend_chk_idx       = pend_chk_idx_r;
  assign o_pend_chk_line      = pend_chk_line_r;
  assign o_pend_chk_master    = pend_chk_master_r;
  assign o_pend_chk_tag       = pend_chk_tag_r;
  assign o_pend_chk_nonsecure = pend_chk_nonsecure_r;

  // ---------------------------------------------------------------------------------------------
  // Request pick

  // Eligible from registered state; a line checked this cycle can go when nothing else waits
  assign req_elig = busy_r & chk_r & pass_r & ~hold_r & ~sent_r;
  assign req_low  = lowest(req_elig);
  assign req_high = lowest(req_elig & req_mask_r);
  assign req_pick = rr_pick(req_low, req_high);
  assign req_any  = (req_elig != '0);
  assign bypass   = i_chk_valid && i_chk_pass && !bit_of(hold_r, i_chk_idx);

  assign resend_ready = resend_pending && i_credit_avail;

  // Keep an offered request until it is taken, so the payload stays stable
  always_comb begin
    sel_resend = 1'b0;
    sel_bypass = 1'b0;
    if (lock_r) begin
      sel_vec    = decode(1'b1, lock_idx_r);
      sel_resend = lock_resend_r;
    end else if (resend_ready) begin
      sel_vec    = decode(1'b1, resend_idx);
      sel_resend = 1'b1;
    end else if (req_any) begin
      sel_vec = req_pick;
    end else begin
      sel_vec    = decode(bypass, i_chk_idx);
      sel_bypass = bypass;
    end
  end

  assign sel_idx = encode(sel_vec);

  // Next round-robin mask, from the words that the pick starts from
  always_comb begin
    if (lock_r) begin
      req_mask_nxt = above_index(lock_idx_r);
    end else if (req_any) begin
      req_mask_nxt = ((req_elig & req_mask_r) != '0) ? above_lowest(req_elig & req_mask_r) : above_lowest(req_elig);
    end else begin
      req_mask_nxt = above_index(i_chk_idx);
    end
  end

  // Mux the payload by the one-hot selection
  always_comb begin
    o_req.line       = '0;
    o_req.tag        = '0;
    o_req.master     = '0;
    o_req.non_secure = 1'b0;
    sel_snoop        = 1'b0;
    for (int i = 0; i < NUM_RD; i++) begin
      if (sel_vec[i]) begin
        o_req.line       = o_req.line | line_r[i];
        o_req.tag        = o_req.tag | tag_r[i];
        o_req.master     = o_req.master | master_r[i];
        o_req.non_secure = o_req.non_secure | non_secure_r[i];
        sel_snoop        = sel_snoop | snoop_r[i];
      end
    end
    if (sel_bypass) begin
      sel_snoop = i_chk_snoop;
    end
    o_req.op          = sel_snoop ? OP_READ_ONCE : OP_READ_NO_SNOOP;
    o_req.txn_id      = {1'b0, TXN_IDX_W'(sel_idx)};
    o_req.allow_retry = !sel_resend;
  end

  assign o_req_valid  = (sel_vec != '0) && i_rst_n;
  assign o_req_resend = sel_resend;
  assign req_fire     = o_req_valid && i_req_ready;
  assign send_vec     = (req_fire && !sel_resend) ? sel_vec : '0;
  assign resend_vec   = (req_fire && sel_resend) ? sel_vec : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r        <= 1'b0;
      lock_idx_r    <= '0;
      lock_resend_r <= 1'b0;
      req_mask_r    <= '0;
    end else begin
      lock_r        <= o_req_valid && !i_req_ready;
      lock_idx_r    <= sel_idx;
      lock_resend_r <= sel_resend;
      if (req_fire && !sel_resend) begin
        req_mask_r <= req_mask_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Retries and read data

  assign waiting_data = busy_r & sent_r & ~retried_r & ~rx_done_r;

  clb_rd_receive #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD)
  ) u_receive (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_waiting_data(waiting_data),
    .i_resent      (resent_r),
    .i_retry_valid (i_retry_valid),
    .i_retry_idx   (i_retry_idx),
    .o_retry_vec   (retry_vec),
    .o_resend_valid(resend_pending),
    .o_resend_idx  (resend_idx),
    .i_resend_take (req_fire && sel_resend),
    .i_rxdat_valid (i_rxdat_valid),
    .o_rxdat_ready (o_rxdat_ready),
    .i_rxdat       (i_rxdat),
    .i_rxdat_data  (i_rxdat_data),
    .o_rx_done_vec (rx_done_vec),
    .o_written_vec (written_vec),
    .o_written_err (written_err),
    .o_ret_space   (ret_space),
    .i_ret_valid   (ret_any),
    .i_ret_idx     (ret_idx),
    .i_ret_fail    (ret_fail),
    .i_ret_err     (ret_err),
    .o_rline_valid (o_rline_valid),
    .i_rline_ready (i_rline_ready),
    .o_rline_idx   (o_rline_idx),
    .o_rline_data  (o_rline_data),
    .o_rline_err   (o_rline_err),
    .o_unexpected  (o_unexpected)
  );

  // ---------------------------------------------------------------------------------------------
  // Return pick

  assign ret_ready  = head_r & complete_r;
  assign ret_masked = ret_ready & ret_mask_r;
  assign ret_low    = lowest(ret_ready);
  assign ret_high   = lowest(ret_masked);
  assign pick_vec   = ret_space ? rr_pick(ret_low, ret_high) : '0;
  assign ret_any    = ret_space && (ret_ready != '0);
  assign ret_idx  = encode(pick_vec);

  // Move the head to the next line of the list at pick
  always_comb begin
    ret_next    = '0;
    ret_is_tail = 1'b0;
    ret_fail    = 1'b0;
    ret_err     = 1'b0;
    for (int i = 0; i < NUM_RD; i++) begin
      if (pick_vec[i]) begin
        ret_next    = ret_next | next_r[i];
        ret_is_tail = ret_is_tail | tail_r[i];
        ret_fail    = ret_fail | !pass_r[i];
        ret_err     = ret_err | err_r[i];
      end
    end
  end

  assign promote_vec = decode(ret_any && !ret_is_tail, ret_next);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_mask_r <= '0;
    end else if (ret_any) begin
      ret_mask_r <= (ret_masked != '0) ? above_lowest(ret_masked) : above_lowest(ret_ready);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tracker state

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      chk_r      <= '0;
      pass_r     <= '0;
      hold_r     <= '0;
      sent_r     <= '0;
      retried_r  <= '0;
      resent_r   <= '0;
      rx_done_r  <= '0;
      complete_r <= '0;
      err_r      <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      pend_r     <= '0;
      chk_due_r  <= '0;
    end else begin
      for (int i = 0; i < NUM_RD; i++) begin
        if (rfree_vec[i]) begin
          busy_r[i]     <= 1'b0;
          chk_r[i]      <= 1'b0;
          pass_r[i]     <= 1'b0;
          hold_r[i]     <= 1'b0;
          sent_r[i]     <= 1'b0;
          retried_r[i]  <= 1'b0;
          resent_r[i]   <= 1'b0;
          rx_done_r[i]  <= 1'b0;
          complete_r[i] <= 1'b0;
          err_r[i]      <= 1'b0;
          head_r[i]     <= 1'b0;
          tail_r[i]     <= 1'b0;
          pend_r[i]     <= 1'b0;
          chk_due_r[i]  <= 1'b0;
        end else if (alloc_vec[i]) begin
          busy_r[i]     <= 1'b1;
          chk_r[i]      <= 1'b0;
          pass_r[i]     <= 1'b0;
          hold_r[i]     <= i_hold_valid;
          sent_r[i]     <= 1'b0;
          retried_r[i]  <= 1'b0;
          resent_r[i]   <= 1'b0;
          rx_done_r[i]  <= 1'b0;
          complete_r[i] <= 1'b0;
          err_r[i]      <= 1'b0;
          head_r[i]     <= new_head;
          tail_r[i]     <= 1'b1;
          pend_r[i]     <= i_alloc_pend;
          chk_due_r[i]  <= 1'b0;
        end else begin
          // Check result; a failing read is complete at once
          if (chk_vec[i]) begin
            chk_r[i]  <= 1'b1;
            pass_r[i] <= i_chk_pass;
            if (!i_chk_pass) begin
              complete_r[i] <= 1'b1;
              err_r[i]      <= 1'b1;
            end
          end

          // A move in the cycle of a done broadcast names the newer write
          if (hold_clear_vec[i]) begin
            hold_r[i] <= 1'b0;
          end
          if (move_vec[i]) begin
            hold_r[i] <= 1'b1;
          end

          // Pending state and its deferred check
          if (exit_vec[i]) begin
            pend_r[i]    <= 1'b0;
            chk_due_r[i] <= 1'b1;
          end
          if (due_take_vec[i]) begin
            chk_due_r[i] <= 1'b0;
          end

          // Request and retry
          if (send_vec[i]) begin
            sent_r[i] <= 1'b1;
          end
          if (retry_vec[i]) begin
            retried_r[i] <= 1'b1;
          end
          if (resend_vec[i]) begin
            retried_r[i] <= 1'b0;
            resent_r[i]  <= 1'b1;
          end

          // Data
          if (rx_done_vec[i]) begin
            rx_done_r[i] <= 1'b1;
          end
          if (written_vec[i]) begin
            complete_r[i] <= 1'b1;
            err_r[i]      <= written_err;
          end

          // Order list
          if (pick_vec[i]) begin
            head_r[i] <= 1'b0;
          end else if (promote_vec[i]) begin
            head_r[i] <= 1'b1;
          end
          if ((pick_vec[i] && tail_r[i]) || (i_alloc_rd && tail_hit[i])) begin
            tail_r[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Tracker payload
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_RD; i++) begin
      if (alloc_vec[i]) begin
        line_r[i]       <= i_alloc_desc.line;
        tag_r[i]        <= i_alloc_desc.tag;
        master_r[i]     <= i_alloc_desc.master;
        id_r[i]         <= i_alloc_desc.id;
        non_secure_r[i] <= i_alloc_desc.prot[1];
        hold_idx_r[i]   <= i_hold_idx;
        exit_seq_r[i]   <= i_alloc_exit_seq;
      end else if (move_vec[i]) begin
        hold_idx_r[i] <= move_idx_r;
      end
      if (chk_vec[i]) begin
        snoop_r[i] <= i_chk_snoop;
      end
      if (i_alloc_rd && tail_hit[i]) begin
        next_r[i] <= i_alloc_rd_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status

  assign o_unaccepted = ((busy_r & chk_r & pass_r & ~rx_done_r) != '0);

`ifndef SYNTHESIS
  rd_vec_t picked_r;

  // Track returned lines for the checks below
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= '0;
    end else begin
      picked_r <= (picked_r | pick_vec) & ~rfree_vec;
    end
  end

  // Write trackers from allocation to done, for the hold checks
  logic [NUM_WR-1:0]     wr_live_r;
  logic [AW_SEQ_W-1:0]   move_seq_r;
  rd_vec_t               hold_dead;
  rd_vec_t               move_not_older;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_live_r <= '0;
    end else begin
      wr_live_r <= (wr_live_r & ~i_done_vec) | (i_alloc_wr ? (NUM_WR'(1) << i_alloc_wr_idx) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_wr) begin
      move_seq_r <= i_alloc_desc.aw_seq;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      hold_dead[i]      = hold_r[i] && !wr_live_r[hold_idx_r[i]];
      move_not_older[i] = move_vec[i] && !seq_older(move_seq_r, exit_seq_r[i]);
    end
  end

  alloc_offer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_rd |-> (o_free_valid && (i_alloc_rd_idx == o_free_idx)));
  alloc_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_rd |-> !busy_r[i_alloc_rd_idx]);
  offer_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> !busy_r[o_free_idx]);
  chk_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk_valid |-> (busy_r[i_chk_idx] && !chk_r[i_chk_idx]));
  rfree_picked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rfree_valid |-> (busy_r[i_rfree_idx] && picked_r[i_rfree_idx]));
  done_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_done_vec));
  tail_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_rd |-> $onehot0(tail_hit));
  sel_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sel_vec));
  pick_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_vec));
  req_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && !i_req_ready) |=> (o_req_valid && $stable(
    o_req
  ) && $stable(
    o_req_resend
  )));
  req_unsent_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && !o_req_resend) |-> !sent_r[sel_idx]);
  resend_retried_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && o_req_resend) |-> retried_r[sel_idx]);
  resend_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && o_req_resend && !lock_r) |-> i_credit_avail);
  state_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((chk_r | hold_r | sent_r | complete_r | head_r | tail_r | pend_r | chk_due_r) & ~busy_r) == '0);
  pend_unchecked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((pend_r | chk_due_r) & (chk_r | sent_r)) == '0);
  pend_due_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_r & chk_due_r) == '0);
  pend_no_req_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> !pend_r[sel_idx] && !chk_due_r[sel_idx] && !(pend_chk_valid_r && (pend_chk_idx_r == sel_idx)));
  pend_no_result_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chk_valid |-> !pend_r[i_chk_idx] && !chk_due_r[i_chk_idx] && !(pend_chk_valid_r && (pend_chk_idx_r == i_chk_idx)));
  pend_chk_offer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_chk_valid_r |-> busy_r[pend_chk_idx_r] && !pend_r[pend_chk_idx_r] && !chk_due_r[pend_chk_idx_r] && !chk_r[pend_chk_idx_r]);
  pend_chk_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pend_chk_valid_r && !pend_chk_fire) |=> (pend_chk_valid_r && $stable(
    pend_chk_idx_r
  )));
  pend_chk_stop_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_rd |-> !o_pend_chk_valid);
  pend_alloc_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc_rd && i_alloc_pend) |-> !i_alloc_wr);
  hold_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_dead == '0);
  move_older_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move_not_older == '0);
  move_not_done_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move_valid_r |-> !i_done_vec[move_idx_r]);
  head_unpicked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_r & picked_r) == '0);
  tail_unpicked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tail_r & picked_r) == '0);
`endif

endmodule

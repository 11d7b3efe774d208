// Read trackers and reorder buffer

module clb_rd_trk
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_onehot_pkg::*;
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
  output logic [RSP_LANES-1:0] o_retry_ok,

  // Read data flits
  input  logic                 i_rxdat_valid,
  output logic                 o_rxdat_ready,
  input  rxdat_t               i_rxdat,
  input  logic [DATA_W-1:0]    i_rxdat_data,

  // Reads that may take a data flit now, and a flit entering the link's RXDAT buffer
  output logic [NUM_RD-1:0]    o_rd_expect,
  input  logic                 i_rxdat_seen_valid,
  input  logic [RD_IDX_W-1:0]  i_rxdat_seen_idx,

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
  rd_vec_t               answered_r;
  rd_vec_t               rx_done_r;
  rd_vec_t               complete_r;
  rd_vec_t               err_r;

  // Tracker payload
  logic [LINE_ADDR_W-1:0] line_r [NUM_RD];
  logic [TAG_W-1:0]       tag_r [NUM_RD];
  logic [MASTER_W-1:0]    master_r [NUM_RD];
  logic [WR_IDX_W-1:0]    hold_idx_r [NUM_RD];
  rd_vec_t                non_secure_r;
  rd_vec_t                snoop_r;

  // Events of this cycle, one bit per tracker
  rd_vec_t               alloc_vec;
  rd_vec_t               chk_vec;
  rd_vec_t               hold_clear_vec;
  rd_vec_t               send_vec;
  rd_vec_t               resend_vec;
  rd_vec_t               retry_vec;
  rd_vec_t               seen_vec;
  rd_vec_t               rx_done_vec;
  rd_vec_t               written_vec;
  rd_vec_t               pick_vec;
  rd_vec_t               rfree_vec;
  rd_vec_t               move_vec;
  rd_vec_t               unchecked;

  // Strong-mode hold release
  logic                  done_any;
  logic [WR_IDX_W-1:0]   done_idx;

  // Hold moved by a write allocation
  logic                  move_valid;
  logic [WR_IDX_W-1:0]   move_idx;

  // Request pick
  rd_vec_t               req_elig;
  rd_vec_t               req_mask_r;
  rd_vec_t               req_masked;
  rd_vec_t               req_mask_nxt;
  rd_vec_t               req_low;
  rd_vec_t               req_high;
  rd_vec_t               req_pick;
  logic                  req_any;
  logic                  bypass;
  logic                  resend_ready;
  logic                  lock_r;
  logic [RD_IDX_W-1:0]   lock_idx_r;
  rd_vec_t               sel_vec;
  logic [RD_IDX_W-1:0]   sel_idx;
  logic                  sel_resend;
  logic                  sel_bypass;
  logic                  sel_snoop;
  logic                  req_fire;

  // Retries and read data
  rd_vec_t               waiting_data;
  rd_vec_t               retry_open;
  logic [RD_IDX_W-1:0]   resend_idx;
  logic                  resend_pending;
  logic                  written_err;

  // Return pick
  logic                  ret_space;
  logic                  ret_any;
  logic [RD_IDX_W-1:0]   ret_idx;
  logic                  ret_fail;
  logic                  ret_err;

  // Only the fields that a read returns are kept
  line_desc_t unused_desc;
  assign unused_desc = i_alloc_desc;

  // ---------------------------------------------------------------------------------------------
  // Allocation and free offer

  assign alloc_vec = rd_vec_t'(onehot_decode(i_alloc_rd, onehot_idx_t'(i_alloc_rd_idx)));
  assign rfree_vec = rd_vec_t'(onehot_decode(i_rfree_valid, onehot_idx_t'(i_rfree_idx)));

  clb_rd_free #(
    .NUM_RD(NUM_RD)
  ) u_free (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_busy       (busy_r),
    .i_alloc      (i_alloc_rd),
    .i_rfree_valid(i_rfree_valid),
    .i_rfree_idx  (i_rfree_idx),
    .o_free_valid (o_free_valid),
    .o_free_idx   (o_free_idx)
  );

  // ---------------------------------------------------------------------------------------------
  // Check results and holds

  assign chk_vec = rd_vec_t'(onehot_decode(i_chk_valid, onehot_idx_t'(i_chk_idx)));

  assign done_any = (i_done_vec != '0);

  assign done_idx = WR_IDX_W'(onehot_encode(onehot_vec_t'(i_done_vec)));

  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      hold_clear_vec[i] = hold_r[i] && done_any && (hold_idx_r[i] == done_idx);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pending reads

  clb_rd_pend #(
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_pend (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_alloc_rd      (i_alloc_rd),
    .i_alloc_rd_idx  (i_alloc_rd_idx),
    .i_alloc_pend    (i_alloc_pend),
    .i_alloc_exit_seq(i_alloc_exit_seq),
    .i_free_vec      (rfree_vec),
    .i_alloc_wr      (i_alloc_wr),
    .i_alloc_wr_idx  (i_alloc_wr_idx),
    .i_alloc_line    (i_alloc_desc.line),
    .i_alloc_aw_seq  (i_alloc_desc.aw_seq),
    .i_busy          (busy_r),
    .i_checked       (chk_r),
    .i_line          (line_r),
    .i_master        (master_r),
    .i_tag           (tag_r),
    .i_non_secure    (non_secure_r),
    .o_move_vec      (move_vec),
    .o_move_valid    (move_valid),
    .o_move_idx      (move_idx),
    .i_split_seq     (i_split_seq),
    .i_stop_rd       (i_stop_rd),
    .o_chk_valid     (o_pend_chk_valid),
    .o_chk_idx       (o_pend_chk_idx),
    .o_chk_line      (o_pend_chk_line),
    .o_chk_master    (o_pend_chk_master),
    .o_chk_tag       (o_pend_chk_tag),
    .o_chk_nonsecure (o_pend_chk_nonsecure),
    .o_unchecked     (unchecked),
    .o_pend_any      (o_pend_any)
  );

  // ---------------------------------------------------------------------------------------------
  // Request pick

  // Eligible from registered state; a line checked this cycle can go when nothing else waits
  assign req_elig   = busy_r & chk_r & pass_r & ~hold_r & ~sent_r;
  assign req_masked = req_elig & req_mask_r;
  assign req_low    = rd_vec_t'(onehot_lowest(onehot_vec_t'(req_elig)));
  assign req_high   = rd_vec_t'(onehot_lowest(onehot_vec_t'(req_masked)));
  assign req_pick   = (req_high != '0) ? req_high : req_low;
  assign req_any    = (req_elig != '0);
  assign bypass     = i_chk_valid && i_chk_pass && !onehot_bit(onehot_vec_t'(hold_r), onehot_idx_t'(i_chk_idx));

  assign resend_ready = resend_pending && i_credit_avail;

  // A ready resend takes the place of a held new request, because the link only puts resends
  // first when they are offered. A resend not taken stays at the head of the retry queue.
  always_comb begin
    sel_resend = 1'b0;
    sel_bypass = 1'b0;
    if (resend_ready) begin
      sel_vec    = rd_vec_t'(onehot_decode(1'b1, onehot_idx_t'(resend_idx)));
      sel_resend = 1'b1;
    end else if (lock_r) begin
      sel_vec = rd_vec_t'(onehot_decode(1'b1, onehot_idx_t'(lock_idx_r)));
    end else if (req_any) begin
      sel_vec = req_pick;
    end else begin
      sel_vec    = rd_vec_t'(onehot_decode(bypass, onehot_idx_t'(i_chk_idx)));
      sel_bypass = bypass;
    end
  end

  assign sel_idx = RD_IDX_W'(onehot_encode(onehot_vec_t'(sel_vec)));

  // Next round-robin mask, from the words that the pick starts from
  always_comb begin
    if (lock_r) begin
      req_mask_nxt = rd_vec_t'(onehot_above_index(onehot_idx_t'(lock_idx_r)));
    end else if (req_any) begin
      req_mask_nxt = (req_masked != '0) ? rd_vec_t'(onehot_above_lowest(onehot_vec_t'(req_masked))) :
                                          rd_vec_t'(onehot_above_lowest(onehot_vec_t'(req_elig)));
    end else begin
      req_mask_nxt = rd_vec_t'(onehot_above_index(onehot_idx_t'(i_chk_idx)));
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
      lock_r     <= 1'b0;
      lock_idx_r <= '0;
      req_mask_r <= '0;
    end else begin
      lock_r     <= o_req_valid && !i_req_ready && !sel_resend;
      lock_idx_r <= sel_idx;
      if (req_fire && !sel_resend) begin
        req_mask_r <= req_mask_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Retries and read data

  assign waiting_data = busy_r & sent_r & ~retried_r & ~rx_done_r;

  // The link judges each read flit against this state in the cycle it enters the RXDAT buffer
  assign o_rd_expect = waiting_data;

  // Decode the flit entering the RXDAT buffer, which answers its read before the tracker takes it
  assign seen_vec = rd_vec_t'(onehot_decode(i_rxdat_seen_valid, onehot_idx_t'(i_rxdat_seen_idx)));

  // Leave a retry open only to a first request with no flit sampled
  assign retry_open = waiting_data & ~resent_r & ~answered_r;

  clb_rd_receive #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD)
  ) u_receive (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_waiting_data     (waiting_data),
    .i_retry_open       (retry_open),
    .i_rxdat_seen_valid (i_rxdat_seen_valid),
    .i_rxdat_seen_idx   (i_rxdat_seen_idx),
    .i_retry_valid      (i_retry_valid),
    .i_retry_idx        (i_retry_idx),
    .o_retry_ok         (o_retry_ok),
    .o_retry_vec        (retry_vec),
    .o_resend_valid     (resend_pending),
    .o_resend_idx       (resend_idx),
    .i_resend_take      (req_fire && sel_resend),
    .i_rxdat_valid      (i_rxdat_valid),
    .o_rxdat_ready      (o_rxdat_ready),
    .i_rxdat            (i_rxdat),
    .i_rxdat_data       (i_rxdat_data),
    .o_rx_done_vec      (rx_done_vec),
    .o_written_vec      (written_vec),
    .o_written_err      (written_err),
    .o_ret_space        (ret_space),
    .i_ret_valid        (ret_any),
    .i_ret_idx          (ret_idx),
    .i_ret_fail         (ret_fail),
    .i_ret_err          (ret_err),
    .o_rline_valid      (o_rline_valid),
    .i_rline_ready      (i_rline_ready),
    .o_rline_idx        (o_rline_idx),
    .o_rline_data       (o_rline_data),
    .o_rline_err        (o_rline_err),
    .o_unexpected       (o_unexpected)
  );

  // ---------------------------------------------------------------------------------------------
  // Order lists and return pick

  clb_rd_order #(
    .NUM_RD(NUM_RD)
  ) u_order (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alloc_valid(i_alloc_rd),
    .i_alloc_idx  (i_alloc_rd_idx),
    .i_alloc_id   (i_alloc_desc.id),
    .i_busy       (busy_r),
    .i_free_vec   (rfree_vec),
    .i_complete   (complete_r),
    .i_pass       (pass_r),
    .i_err        (err_r),
    .i_ret_space  (ret_space),
    .o_ret_valid  (ret_any),
    .o_ret_idx    (ret_idx),
    .o_ret_vec    (pick_vec),
    .o_ret_fail   (ret_fail),
    .o_ret_err    (ret_err)
  );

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
      answered_r <= '0;
      rx_done_r  <= '0;
      complete_r <= '0;
      err_r      <= '0;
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
          answered_r[i] <= 1'b0;
          rx_done_r[i]  <= 1'b0;
          complete_r[i] <= 1'b0;
          err_r[i]      <= 1'b0;
        end else if (alloc_vec[i]) begin
          busy_r[i]     <= 1'b1;
          chk_r[i]      <= 1'b0;
          pass_r[i]     <= 1'b0;
          hold_r[i]     <= i_hold_valid;
          sent_r[i]     <= 1'b0;
          retried_r[i]  <= 1'b0;
          resent_r[i]   <= 1'b0;
          answered_r[i] <= 1'b0;
          rx_done_r[i]  <= 1'b0;
          complete_r[i] <= 1'b0;
          err_r[i]      <= 1'b0;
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
          if (seen_vec[i]) begin
            answered_r[i] <= 1'b1;
          end
          if (rx_done_vec[i]) begin
            rx_done_r[i] <= 1'b1;
          end
          if (written_vec[i]) begin
            complete_r[i] <= 1'b1;
            err_r[i]      <= written_err;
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
        non_secure_r[i] <= i_alloc_desc.prot[1];
        hold_idx_r[i]   <= i_hold_idx;
      end else if (move_vec[i]) begin
        hold_idx_r[i] <= move_idx;
      end
      if (chk_vec[i]) begin
        snoop_r[i] <= i_chk_snoop;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status

  assign o_unaccepted = ((busy_r & chk_r & pass_r & ~rx_done_r) != '0);

`ifndef SYNTHESIS
  initial begin
    assert (NUM_RD <= ONEHOT_W)
    else $fatal(1, "NUM_RD must fit the one-hot functions");
  end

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
  rd_vec_t               hold_dead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_live_r <= '0;
    end else begin
      wr_live_r <= (wr_live_r & ~i_done_vec) | NUM_WR'(onehot_decode(i_alloc_wr, onehot_idx_t'(i_alloc_wr_idx)));
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_RD; i++) begin
      hold_dead[i] = hold_r[i] && !wr_live_r[hold_idx_r[i]];
    end
  end

  alloc_offer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_rd |-> (o_free_valid && (i_alloc_rd_idx == o_free_idx)));
  alloc_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_rd |-> !busy_r[i_alloc_rd_idx]);
  chk_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk_valid |-> (busy_r[i_chk_idx] && !chk_r[i_chk_idx]));
  rfree_picked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rfree_valid |-> (busy_r[i_rfree_idx] && picked_r[i_rfree_idx]));
  done_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_done_vec));
  sel_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sel_vec));
  req_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_req_valid && o_req_resend && !i_req_ready) |=> (o_req_valid && o_req_resend && $stable(
    o_req
  )));
  req_unsent_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && !o_req_resend) |-> !sent_r[sel_idx]);
  resend_retried_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && o_req_resend) |-> retried_r[sel_idx]);
  resend_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && o_req_resend) |-> i_credit_avail);
  state_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((chk_r | hold_r | sent_r | complete_r) & ~busy_r) == '0);
  pend_unchecked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (unchecked & (chk_r | sent_r)) == '0);
  pend_no_req_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> !unchecked[sel_idx]);
  pend_no_result_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chk_valid |-> !unchecked[i_chk_idx]);
  pend_alloc_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc_rd && i_alloc_pend) |-> !i_alloc_wr);
  hold_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_dead == '0);
  move_not_done_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move_valid |-> !i_done_vec[move_idx]);
  answered_sent_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (answered_r & ~sent_r) == '0);
  seen_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rxdat_seen_valid |-> waiting_data[i_rxdat_seen_idx]);
  for (genvar l = 0; l < RSP_LANES; l++) begin : g_retry_checks
    retry_answered_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retry_ok[l] |-> !answered_r[i_retry_idx[l]]);
  end
`endif

endmodule

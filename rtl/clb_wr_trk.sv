// Write trackers and ordering chains

module clb_wr_trk
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int NUM_WR = 64,
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  input  logic                 i_strong,

  // Free tracker offer and allocation
  output logic                 o_free_valid,
  output logic [WR_IDX_W-1:0]  o_free_idx,
  input  logic                 i_alloc_wr,
  input  logic [WR_IDX_W-1:0]  i_alloc_wr_idx,
  input  line_desc_t           i_alloc_desc,

  // Same-line hold, valid in the allocation cycle
  input  logic                 i_hold_valid,
  input  logic [WR_IDX_W-1:0]  i_hold_idx,

  // Check result
  input  logic                 i_chk_valid,
  input  logic [WR_IDX_W-1:0]  i_chk_idx,
  input  logic                 i_chk_pass,
  input  logic                 i_chk_snoop,

  // Line data complete
  input  logic                 i_wdata_valid,
  input  logic [WR_IDX_W-1:0]  i_wdata_idx,
  input  logic                 i_wdata_full,

  // Request to TXREQ; a resend needs a write credit
  output logic                 o_req_valid,
  input  logic                 i_req_ready,
  output txreq_t               o_req,
  output logic                 o_req_resend,
  input  logic                 i_credit_avail,

  // Write responses: WriteGrant, Comp and write Retry
  input  logic [RSP_LANES-1:0] i_rsp_valid,
  input  rxrsp_t [RSP_LANES-1:0] i_rsp,

  // Data send commands
  output logic                 o_dsend_valid,
  input  logic                 i_dsend_ready,
  output logic [WR_IDX_W-1:0]  o_dsend_idx,
  output logic [DBID_W-1:0]    o_dsend_dbid,

  // CompAck
  output logic                 o_ack_valid,
  input  logic                 i_ack_ready,
  output txrsp_t               o_ack,

  // Line done, at most one a cycle
  output logic                 o_wdone_valid,
  output logic [BT_IDX_W-1:0]  o_wdone_bt_idx,
  output logic                 o_wdone_err,
  output logic                 o_wdone_last,

  // Event broadcasts
  output logic [NUM_WR-1:0]    o_geq_vec,
  output logic [NUM_WR-1:0]    o_done_vec,

  // Status
  output logic                 o_wait_data,
  output logic                 o_unaccepted,
  output logic                 o_busy,
  output logic                 o_unexpected
);

  localparam int PICK_NEW = 0;
  localparam int PICK_RESEND = 1;
  localparam int PICK_DSEND = 2;
  localparam int NUM_PICK = 3;

  // Entry control state
  logic [NUM_WR-1:0] valid_r;
  logic [NUM_WR-1:0] tail_r;
  logic [NUM_WR-1:0] elder_sent_r;
  logic [NUM_WR-1:0] elder_done_r;
  logic [NUM_WR-1:0] hold_r;
  logic [NUM_WR-1:0] checked_r;
  logic [NUM_WR-1:0] pass_r;
  logic [NUM_WR-1:0] data_r;
  logic [NUM_WR-1:0] sent_r;
  logic [NUM_WR-1:0] outstanding_r;
  logic [NUM_WR-1:0] allow_retry_r;
  logic [NUM_WR-1:0] retried_r;
  logic [NUM_WR-1:0] granted_r;
  logic [NUM_WR-1:0] comp_r;
  logic [NUM_WR-1:0] comp_err_r;
  logic [NUM_WR-1:0] geq_r;
  logic [NUM_WR-1:0] dsend_r;

  // Entry payload
  logic [LINE_ADDR_W-1:0] line_r [NUM_WR];
  logic [TAG_W-1:0]       tag_r [NUM_WR];
  logic [MASTER_W-1:0]    master_r [NUM_WR];
  logic [ID_W-1:0]        id_r [NUM_WR];
  logic [BT_IDX_W-1:0]    bt_idx_r [NUM_WR];
  logic [DBID_W-1:0]      dbid_r [NUM_WR];
  logic [WR_IDX_W-1:0]    elder_idx_r [NUM_WR];
  logic [WR_IDX_W-1:0]    hold_idx_r [NUM_WR];
  logic [NUM_WR-1:0]      non_secure_r;
  logic [NUM_WR-1:0]      last_r;
  logic [NUM_WR-1:0]      snoop_r;
  logic [NUM_WR-1:0]      full_r;

  // Free offer
  logic                   free_valid_r;
  logic [WR_IDX_W-1:0]    free_idx_r;
  logic [NUM_WR-1:0]      free_cand;
  logic [NUM_WR-1:0]      free_first;
  logic [NUM_WR-1:0]      free_other;
  logic [NUM_WR-1:0]      other_first;

  // Input events
  logic [NUM_WR-1:0]      alloc_vec;
  logic [NUM_WR-1:0]      chk_vec;
  logic [NUM_WR-1:0]      wdata_vec;
  logic [NUM_WR-1:0]      pass_now;
  logic [NUM_WR-1:0]      fail_now;
  logic [NUM_WR-1:0]      failed;
  logic [NUM_WR-1:0]      data_now;
  logic [NUM_WR-1:0]      snoop_now;
  logic [NUM_WR-1:0]      full_now;

  // Chain lookup at allocation
  logic [NUM_WR-1:0]      tail_hit;
  logic                   has_elder;
  logic [WR_IDX_W-1:0]    alloc_elder_idx;
  logic                   alloc_elder_done;
  logic                   alloc_elder_sent;
  logic [NUM_WR-1:0]      counts_sent;

  // Request select
  logic [NUM_PICK-1:0][NUM_WR-1:0] pick_req;
  logic [NUM_PICK-1:0][NUM_WR-1:0] pick_oldest;
  logic [NUM_WR-1:0]      new_elig;
  logic [NUM_WR-1:0]      resend_cand;
  logic                   resend_go;
  logic                   req_held_r;
  logic [WR_IDX_W-1:0]    req_held_idx_r;
  logic                   req_held_resend_r;
  logic [NUM_WR-1:0]      held_vec;
  logic [NUM_WR-1:0]      sel_vec;
  logic [WR_IDX_W-1:0]    sel_idx;
  logic                   sel_resend;
  logic                   sel_snoop;
  logic                   sel_full;
  logic                   req_take;
  logic                   first_take;
  logic [NUM_WR-1:0]      take_vec;
  logic [NUM_WR-1:0]      first_take_vec;
  logic [NUM_WR-1:0]      resend_take_vec;

  // Responses
  logic [NUM_WR-1:0]      grant_vec;
  logic [NUM_WR-1:0]      comp_vec;
  logic [NUM_WR-1:0]      retry_vec;
  logic [NUM_WR-1:0]      lane0_grant_vec;
  logic [NUM_WR-1:0]      comp_err_vec;

  // Grant-equivalent and holds
  logic [NUM_WR-1:0]      fail_geq;
  logic [NUM_WR-1:0]      hold_clear;

  // Done
  logic [NUM_WR-1:0]      ack_req;
  logic [NUM_WR-1:0]      fail_req;
  logic [NUM_WR-1:0]      entry_err;
  logic                   done_valid;
  logic [WR_IDX_W-1:0]    done_idx;
  logic [NUM_WR-1:0]      done_vec;
  logic [NUM_WR-1:0]      elder_done_now;
  logic [NUM_WR-1:0]      elder_sent_now;

  // Data send
  logic                   dsend_held_r;
  logic [WR_IDX_W-1:0]    dsend_held_idx_r;
  logic [NUM_WR-1:0]      dsend_vec;
  logic [NUM_WR-1:0]      dsend_take_vec;
  line_desc_t             unused_desc;

  // OR-encode a vector that is one-hot or zero
  function automatic logic [WR_IDX_W-1:0] encode(input logic [NUM_WR-1:0] vec);
    logic [WR_IDX_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < NUM_WR; i++) begin
      if (vec[i]) begin
        idx = idx | WR_IDX_W'(i);
      end
    end
    return idx;
  endfunction

  // Decode an index when enabled
  function automatic logic [NUM_WR-1:0] decode(input logic enable, input logic [WR_IDX_W-1:0] idx);
    logic [NUM_WR-1:0] vec;
    vec = '0;
    vec[idx] = enable;
    return vec;
  endfunction

  // Burst geometry and stamps are not needed here
  assign unused_desc = i_alloc_desc;

  // Decode input events
  assign alloc_vec = decode(i_alloc_wr, i_alloc_wr_idx);
  assign chk_vec   = decode(i_chk_valid, i_chk_idx);
  assign wdata_vec = decode(i_wdata_valid, i_wdata_idx);

  // Merge this cycle's check and data events
  assign failed    = checked_r & ~pass_r;
  assign pass_now  = (checked_r & pass_r) | (chk_vec & {NUM_WR{i_chk_pass}});
  assign fail_now  = failed | (chk_vec & {NUM_WR{!i_chk_pass}});
  assign data_now  = data_r | wdata_vec;
  assign snoop_now = (chk_vec & {NUM_WR{i_chk_snoop}}) | (~chk_vec & snoop_r);
  assign full_now  = (wdata_vec & {NUM_WR{i_wdata_full}}) | (~wdata_vec & full_r);

  // A failing write counts as sent once its elder does and its own same-line hold is clear.
  // Without the hold term its younger chain writes can take every home tracker while the
  // line it waits on sits retried, and the chain deadlocks.
  assign counts_sent = sent_r | (failed & elder_sent_r & ~hold_r);

  // Find the chain tail for the new line
  always_comb begin
    for (int i = 0; i < NUM_WR; i++) begin
      tail_hit[i] = valid_r[i] && tail_r[i] && (i_strong || (id_r[i] == i_alloc_desc.id));
    end
  end

  assign has_elder        = |tail_hit;
  assign alloc_elder_idx  = encode(tail_hit);
  assign alloc_elder_done = |(tail_hit & done_vec);
  assign alloc_elder_sent = |(tail_hit & (counts_sent | first_take_vec));

  // Pick the oldest new request and the oldest retried write
  assign new_elig    = valid_r & ~sent_r & pass_now & data_now & ~hold_r & elder_sent_r;
  assign resend_cand = valid_r & retried_r;

  always_comb begin
    pick_req              = '0;
    pick_req[PICK_NEW]    = new_elig;
    pick_req[PICK_RESEND] = resend_cand;
    pick_req[PICK_DSEND]  = dsend_r;
  end

  clb_wr_age #(
    .NUM_WR  (NUM_WR),
    .NUM_PICK(NUM_PICK)
  ) u_age (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_alloc    (i_alloc_wr),
    .i_alloc_idx(i_alloc_wr_idx),
    .i_req      (pick_req),
    .o_oldest   (pick_oldest)
  );

  // Resends go first; an offer not taken is held so the payload stays stable
  assign resend_go  = i_credit_avail && (|resend_cand);
  assign held_vec   = decode(1'b1, req_held_idx_r);
  assign sel_resend = req_held_r ? req_held_resend_r : resend_go;

  always_comb begin
    if (req_held_r) begin
      sel_vec = held_vec;
    end else if (resend_go) begin
      sel_vec = pick_oldest[PICK_RESEND];
    end else begin
      sel_vec = pick_oldest[PICK_NEW];
    end
  end

  assign sel_idx     = encode(sel_vec);
  assign o_req_valid = i_rst_n && (req_held_r || resend_go || (|new_elig));

  // Build the request flit
  assign sel_snoop = |(sel_vec & snoop_now);
  assign sel_full  = |(sel_vec & full_now);

  always_comb begin
    o_req             = '0;
    o_req.txn_id      = {1'b1, TXN_IDX_W'(sel_idx)};
    o_req.non_secure  = |(sel_vec & non_secure_r);
    o_req.allow_retry = !sel_resend;
    if (!sel_snoop) begin
      o_req.op = OP_WRITE_NO_SNOOP;
    end else if (sel_full) begin
      o_req.op = OP_WRITE_UNIQUE_FULL;
    end else begin
      o_req.op = OP_WRITE_UNIQUE_PTL;
    end
    for (int i = 0; i < NUM_WR; i++) begin
      o_req.line   = o_req.line | (line_r[i] & {LINE_ADDR_W{sel_vec[i]}});
      o_req.tag    = o_req.tag | (tag_r[i] & {TAG_W{sel_vec[i]}});
      o_req.master = o_req.master | (master_r[i] & {MASTER_W{sel_vec[i]}});
    end
  end

  assign o_req_resend = sel_resend;

  // Request handshake
  assign req_take        = o_req_valid && i_req_ready;
  assign first_take      = req_take && !sel_resend;
  assign take_vec        = sel_vec & {NUM_WR{req_take}};
  assign first_take_vec  = take_vec & {NUM_WR{!sel_resend}};
  assign resend_take_vec = take_vec & {NUM_WR{sel_resend}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_held_r        <= 1'b0;
      req_held_idx_r    <= '0;
      req_held_resend_r <= 1'b0;
    end else begin
      req_held_r <= o_req_valid && !i_req_ready;
      if (o_req_valid) begin
        req_held_idx_r    <= sel_idx;
        req_held_resend_r <= sel_resend;
      end
    end
  end

  // Check each response against the state of its tracker
  clb_wr_rsp #(
    .NUM_WR(NUM_WR)
  ) u_rsp (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_rsp_valid      (i_rsp_valid),
    .i_rsp            (i_rsp),
    .i_valid          (valid_r),
    .i_outstanding    (outstanding_r),
    .i_allow_retry    (allow_retry_r),
    .i_granted        (granted_r),
    .i_comp           (comp_r),
    .o_grant_vec      (grant_vec),
    .o_comp_vec       (comp_vec),
    .o_comp_err_vec   (comp_err_vec),
    .o_retry_vec      (retry_vec),
    .o_lane0_grant_vec(lane0_grant_vec),
    .o_unexpected     (o_unexpected)
  );

  // Grant-equivalent events; a failing line needs its result and a clear hold
  assign fail_geq  = valid_r & ~geq_r & ~hold_r & fail_now;
  assign o_geq_vec = grant_vec | fail_geq;

  always_comb begin
    for (int i = 0; i < NUM_WR; i++) begin
      hold_clear[i] = o_geq_vec[hold_idx_r[i]];
    end
  end

  // Lines ready to finish; a Comp can be acknowledged in the cycle it arrives
  assign ack_req   = valid_r & (comp_r | comp_vec) & elder_done_r;
  assign fail_req  = valid_r & failed & data_r & elder_done_r & geq_r;
  assign entry_err = failed | comp_err_r | comp_err_vec;

  clb_wr_ack #(
    .NUM_WR(NUM_WR)
  ) u_ack (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ack_req    (ack_req),
    .i_fail_req   (fail_req),
    .i_dbid       (dbid_r),
    .i_bt_idx     (bt_idx_r),
    .i_last       (last_r),
    .i_err        (entry_err),
    .o_ack_valid  (o_ack_valid),
    .i_ack_ready  (i_ack_ready),
    .o_ack        (o_ack),
    .o_done_valid (done_valid),
    .o_done_idx   (done_idx),
    .o_done_vec   (done_vec),
    .o_done_bt_idx(o_wdone_bt_idx),
    .o_done_err   (o_wdone_err),
    .o_done_last  (o_wdone_last)
  );

  assign o_done_vec    = done_vec;
  assign o_wdone_valid = done_valid;

  // Follow the elder; the elder's own flag is read until it is done
  always_comb begin
    for (int i = 0; i < NUM_WR; i++) begin
      elder_done_now[i] = done_valid && (done_idx == elder_idx_r[i]);
      elder_sent_now[i] = elder_done_now[i] ||
                          (first_take && (sel_idx == elder_idx_r[i])) ||
                          counts_sent[elder_idx_r[i]];
    end
  end

  // Send the data of the oldest granted line first. CompAcks leave in age order, so a younger
  // line's data only delays the acknowledge that the whole chain waits on.
  assign dsend_vec     = dsend_held_r ? decode(1'b1, dsend_held_idx_r) : pick_oldest[PICK_DSEND];
  assign o_dsend_valid = i_rst_n && (dsend_held_r || (|dsend_r));
  assign o_dsend_idx   = encode(dsend_vec);

  always_comb begin
    o_dsend_dbid = '0;
    for (int i = 0; i < NUM_WR; i++) begin
      o_dsend_dbid = o_dsend_dbid | (dbid_r[i] & {DBID_W{dsend_vec[i]}});
    end
  end

  assign dsend_take_vec = dsend_vec & {NUM_WR{o_dsend_valid && i_dsend_ready}};

  // Keep an offer that is not taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dsend_held_r     <= 1'b0;
      dsend_held_idx_r <= '0;
    end else begin
      dsend_held_r <= o_dsend_valid && !i_dsend_ready;
      if (o_dsend_valid) begin
        dsend_held_idx_r <= o_dsend_idx;
      end
    end
  end

  // Entry control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      tail_r        <= '0;
      elder_sent_r  <= '0;
      elder_done_r  <= '0;
      hold_r        <= '0;
      checked_r     <= '0;
      pass_r        <= '0;
      data_r        <= '0;
      sent_r        <= '0;
      outstanding_r <= '0;
      allow_retry_r <= '0;
      retried_r     <= '0;
      granted_r     <= '0;
      comp_r        <= '0;
      comp_err_r    <= '0;
      geq_r         <= '0;
      dsend_r       <= '0;
    end else begin
      valid_r <= (valid_r & ~done_vec) | alloc_vec;
      tail_r  <= (tail_r & ~done_vec & ~(tail_hit & {NUM_WR{i_alloc_wr}})) | alloc_vec;

      for (int i = 0; i < NUM_WR; i++) begin
        if (alloc_vec[i]) begin
          elder_sent_r[i]  <= !has_elder || alloc_elder_done || alloc_elder_sent;
          elder_done_r[i]  <= !has_elder || alloc_elder_done;
          hold_r[i]        <= i_hold_valid;
          checked_r[i]     <= 1'b0;
          pass_r[i]        <= 1'b0;
          data_r[i]        <= wdata_vec[i];
          sent_r[i]        <= 1'b0;
          outstanding_r[i] <= 1'b0;
          allow_retry_r[i] <= 1'b0;
          retried_r[i]     <= 1'b0;
          granted_r[i]     <= 1'b0;
          comp_r[i]        <= 1'b0;
          comp_err_r[i]    <= 1'b0;
          geq_r[i]         <= 1'b0;
          dsend_r[i]       <= 1'b0;
        end else begin
          if (elder_sent_now[i]) begin
            elder_sent_r[i] <= 1'b1;
          end
          if (elder_done_now[i]) begin
            elder_done_r[i] <= 1'b1;
          end
          if (hold_clear[i]) begin
            hold_r[i] <= 1'b0;
          end
          if (chk_vec[i]) begin
            checked_r[i] <= 1'b1;
            pass_r[i]    <= i_chk_pass;
          end
          if (wdata_vec[i]) begin
            data_r[i] <= 1'b1;
          end
          if (first_take_vec[i]) begin
            sent_r[i] <= 1'b1;
          end
          if (take_vec[i]) begin
            outstanding_r[i] <= 1'b1;
            allow_retry_r[i] <= first_take_vec[i];
          end else if (grant_vec[i] || retry_vec[i]) begin
            outstanding_r[i] <= 1'b0;
          end
          if (retry_vec[i]) begin
            retried_r[i] <= 1'b1;
          end else if (resend_take_vec[i]) begin
            retried_r[i] <= 1'b0;
          end
          if (grant_vec[i]) begin
            granted_r[i] <= 1'b1;
          end
          if (comp_vec[i]) begin
            comp_r[i]     <= 1'b1;
            comp_err_r[i] <= comp_err_vec[i];
          end
          if (o_geq_vec[i]) begin
            geq_r[i] <= 1'b1;
          end
          if (grant_vec[i]) begin
            dsend_r[i] <= 1'b1;
          end else if (dsend_take_vec[i]) begin
            dsend_r[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_WR; i++) begin
      if (alloc_vec[i]) begin
        line_r[i]       <= i_alloc_desc.line;
        tag_r[i]        <= i_alloc_desc.tag;
        master_r[i]     <= i_alloc_desc.master;
        id_r[i]         <= i_alloc_desc.id;
        bt_idx_r[i]     <= i_alloc_desc.bt_idx;
        non_secure_r[i] <= i_alloc_desc.prot[1];
        last_r[i]       <= i_alloc_desc.last;
        elder_idx_r[i]  <= alloc_elder_idx;
        hold_idx_r[i]   <= i_hold_idx;
      end
      if (chk_vec[i]) begin
        snoop_r[i] <= i_chk_snoop;
      end
      if (wdata_vec[i]) begin
        full_r[i] <= i_wdata_full;
      end
      if (grant_vec[i]) begin
        dbid_r[i] <= lane0_grant_vec[i] ? i_rsp[0].dbid : i_rsp[1].dbid;
      end
    end
  end

  // Offer the lowest free index, skipping the current offer when it is taken. Both picks come
  // from registered state, so the late allocation strobe only steers the final mux. With no
  // other tracker free, the line done this cycle is offered next, one cycle before its valid
  // bit would show it free.
  assign free_cand   = ~valid_r;
  assign free_other  = ~valid_r & ~decode(1'b1, free_idx_r);
  assign free_first  = free_cand & (~free_cand + 1'b1);
  assign other_first = free_other & (~free_other + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_idx_r   <= '0;
    end else if (i_alloc_wr && (|free_other)) begin
      free_valid_r <= 1'b1;
      free_idx_r   <= encode(other_first);
    end else if (!i_alloc_wr && (|free_cand)) begin
      free_valid_r <= 1'b1;
      free_idx_r   <= encode(free_first);
    end else begin
      free_valid_r <= done_valid;
      free_idx_r   <= done_idx;
    end
  end

  assign o_free_valid = i_rst_n && free_valid_r;
  assign o_free_idx   = free_idx_r;

  // Status from registered state
  assign o_wait_data  = |(valid_r & ~data_r);
  assign o_unaccepted = |(valid_r & checked_r & pass_r & ~granted_r);
  assign o_busy       = |valid_r;

`ifndef SYNTHESIS
  logic [NUM_WR-1:0] resp_vec;
  assign resp_vec = grant_vec | comp_vec | retry_vec;

  alloc_offered_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_wr |-> (o_free_valid && (i_alloc_wr_idx == o_free_idx) && !valid_r[i_alloc_wr_idx]));
  single_tail_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_wr |-> $onehot0(tail_hit));
  strong_one_chain_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_strong |-> $onehot0(valid_r & tail_r));
  hold_not_self_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc_wr && i_hold_valid) |-> (i_hold_idx != i_alloc_wr_idx));
  chk_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chk_valid |-> (valid_r[i_chk_idx] && !checked_r[i_chk_idx]));
  wdata_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wdata_valid |-> ((valid_r[i_wdata_idx] && !data_r[i_wdata_idx]) || alloc_vec[i_wdata_idx]));
  no_fail_request_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> (|(sel_vec & pass_now & valid_r)));
  req_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> $onehot(sel_vec));
  req_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && !i_req_ready) |=> (o_req_valid && $stable(
    o_req
  ) && $stable(
    o_req_resend
  )));
  resend_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && o_req_resend) |-> i_credit_avail);
  resp_allocated_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (resp_vec & ~valid_r) == '0);
  done_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_done_vec));
  done_in_chain_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_done_vec & ~(valid_r & elder_done_r & geq_r)) == '0);
  done_data_sent_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_done_vec & dsend_r) == '0);
  elder_done_means_sent_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & elder_done_r & ~elder_sent_r) == '0);
  geq_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_geq_vec & (geq_r | ~valid_r)) == '0);
  dsend_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dsend_held_r |-> dsend_r[dsend_held_idx_r]);
  dsend_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_dsend_valid && !i_dsend_ready) |=> (o_dsend_valid && $stable(
    o_dsend_idx
  ) && $stable(
    o_dsend_dbid
  )));
  free_offer_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> !valid_r[o_free_idx]);
`endif

endmodule

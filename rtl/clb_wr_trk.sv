// Write trackers and ordering chains

module clb_wr_trk
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_onehot_pkg::*;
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
  output logic [RSP_LANES-1:0] o_retry_ok,

  // Data send commands
  output logic                 o_dsend_valid,
  input  logic                 i_dsend_ready,
  output logic [WR_IDX_W-1:0]  o_dsend_idx,
  output logic [DBID_W-1:0]    o_dsend_dbid,

  // Line whose last flit the home has sampled
  input  logic                 i_wline_delivered_valid,
  input  logic [WR_IDX_W-1:0]  i_wline_delivered_idx,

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
  logic [NUM_WR-1:0] delivered_r;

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
  logic [NUM_WR-1:0]      sel_vec;
  logic [WR_IDX_W-1:0]    sel_idx;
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
  logic [NUM_WR-1:0]      dsend_vec;
  logic                   dsend_held;
  logic [NUM_WR-1:0]      dsend_take_vec;
  logic [NUM_WR-1:0]      delivered_vec;
  line_desc_t             unused_desc;

  // Burst geometry and stamps are not needed here
  assign unused_desc = i_alloc_desc;

  // Decode input events
  assign alloc_vec     = NUM_WR'(onehot_decode(i_alloc_wr, onehot_idx_t'(i_alloc_wr_idx)));
  assign chk_vec       = NUM_WR'(onehot_decode(i_chk_valid, onehot_idx_t'(i_chk_idx)));
  assign wdata_vec     = NUM_WR'(onehot_decode(i_wdata_valid, onehot_idx_t'(i_wdata_idx)));
  assign delivered_vec = NUM_WR'(onehot_decode(i_wline_delivered_valid, onehot_idx_t'(i_wline_delivered_idx)));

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
  assign alloc_elder_idx  = WR_IDX_W'(onehot_encode(onehot_vec_t'(tail_hit)));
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

  clb_wr_req #(
    .NUM_WR(NUM_WR)
  ) u_req (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_new_any        (|new_elig),
    .i_new_pick       (pick_oldest[PICK_NEW]),
    .i_resend_any     (|resend_cand),
    .i_resend_pick    (pick_oldest[PICK_RESEND]),
    .i_credit_avail   (i_credit_avail),
    .i_line           (line_r),
    .i_tag            (tag_r),
    .i_master         (master_r),
    .i_non_secure     (non_secure_r),
    .i_snoop          (snoop_now),
    .i_full           (full_now),
    .o_req_valid      (o_req_valid),
    .i_req_ready      (i_req_ready),
    .o_req            (o_req),
    .o_req_resend     (o_req_resend),
    .o_sel_vec        (sel_vec),
    .o_sel_idx        (sel_idx),
    .o_first_take     (first_take),
    .o_take_vec       (take_vec),
    .o_first_take_vec (first_take_vec),
    .o_resend_take_vec(resend_take_vec)
  );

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
    .i_delivered      (delivered_r),
    .i_comp           (comp_r),
    .o_grant_vec      (grant_vec),
    .o_comp_vec       (comp_vec),
    .o_comp_err_vec   (comp_err_vec),
    .o_retry_vec      (retry_vec),
    .o_lane0_grant_vec(lane0_grant_vec),
    .o_retry_ok       (o_retry_ok),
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
  clb_wr_rr #(
    .NUM       (NUM_WR),
    .GIVEN_PICK(1'b1)
  ) u_dsend (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (dsend_r),
    .i_pick  (pick_oldest[PICK_DSEND]),
    .i_enable(1'b1),
    .o_valid (o_dsend_valid),
    .i_ready (i_dsend_ready),
    .o_grant (dsend_vec),
    .o_idx   (o_dsend_idx),
    .o_held  (dsend_held)
  );

  always_comb begin
    o_dsend_dbid = '0;
    for (int i = 0; i < NUM_WR; i++) begin
      o_dsend_dbid = o_dsend_dbid | (dbid_r[i] & {DBID_W{dsend_vec[i]}});
    end
  end

  assign dsend_take_vec = dsend_vec & {NUM_WR{o_dsend_valid && i_dsend_ready}};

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
      delivered_r   <= '0;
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
          delivered_r[i]   <= 1'b0;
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
          if (delivered_vec[i]) begin
            delivered_r[i] <= 1'b1;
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
  assign free_other  = ~valid_r & ~NUM_WR'(onehot_decode(1'b1, onehot_idx_t'(free_idx_r)));
  assign free_first  = NUM_WR'(onehot_lowest(onehot_vec_t'(free_cand)));
  assign other_first = NUM_WR'(onehot_lowest(onehot_vec_t'(free_other)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_idx_r   <= '0;
    end else if (i_alloc_wr && (|free_other)) begin
      free_valid_r <= 1'b1;
      free_idx_r   <= WR_IDX_W'(onehot_encode(onehot_vec_t'(other_first)));
    end else if (!i_alloc_wr && (|free_cand)) begin
      free_valid_r <= 1'b1;
      free_idx_r   <= WR_IDX_W'(onehot_encode(onehot_vec_t'(free_first)));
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
  initial begin
    assert (NUM_WR <= ONEHOT_W)
    else $fatal(1, "NUM_WR must fit the one-hot functions");
  end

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dsend_held |-> dsend_r[o_dsend_idx]);
  dsend_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_dsend_valid && !i_dsend_ready) |=> (o_dsend_valid && $stable(
    o_dsend_idx
  ) && $stable(
    o_dsend_dbid
  )));
  free_offer_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> !valid_r[o_free_idx]);
  delivered_after_dsend_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wline_delivered_valid |-> (valid_r[i_wline_delivered_idx] && granted_r[i_wline_delivered_idx]
                                 && !dsend_r[i_wline_delivered_idx] && !delivered_r[i_wline_delivered_idx]));
  comp_delivered_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((comp_r | comp_vec) & valid_r & ~delivered_r) == '0);
  ack_delivered_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ack_req & ~delivered_r) == '0);
`endif

endmodule

// Write tracker proof harness

`ifdef CLB_PROOF_WR_DONE
`define CLB_PROOF_WR_FAIR
`endif

module clb_proof_wr_trk
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int NUM_WR = 4,
  parameter int NUM_IDS = 2,
  parameter int CHK_BOUND = 4,
  parameter int DATA_BOUND = 4,
  parameter int HOME_BOUND = 4,
  parameter int READY_BOUND = 2,
  parameter int ACK_BOUND = 11,
  parameter int ACK_GAP = 2,
  parameter int FAIL_BOUND = 10,
  parameter int FAIL_REACH = FAIL_BOUND - 1,
  parameter int DSEND_BOUND = 12,
  parameter int REQ_BOUND = 24,
  parameter int DONE_BOUND = 64,
  parameter bit FAIR = 1'b0,
  localparam int WR_IDX_W = $clog2(NUM_WR),
  localparam int CNT_W = 8
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_strong,
  input logic                   i_alloc_wr,
  input line_desc_t             i_alloc_desc,
  input logic                   i_hold_valid,
  input logic [WR_IDX_W-1:0]    i_hold_idx,
  input logic                   i_chk_valid,
  input logic [WR_IDX_W-1:0]    i_chk_idx,
  input logic                   i_chk_pass,
  input logic                   i_chk_snoop,
  input logic                   i_wdata_valid,
  input logic [WR_IDX_W-1:0]    i_wdata_idx,
  input logic                   i_wdata_full,
  input logic                   i_req_ready,
  input logic                   i_credit_avail,
  input logic [RSP_LANES-1:0]   i_rsp_valid,
  input rxrsp_t [RSP_LANES-1:0] i_rsp,
  input logic                   i_dsend_ready,
  input logic                   i_wline_delivered_valid,
  input logic [WR_IDX_W-1:0]    i_wline_delivered_idx,
  input logic                   i_ack_ready
);

  // Home tracker states seen at the tracker ports
  localparam logic [2:0] H_IDLE = 3'd0;
  localparam logic [2:0] H_REQ = 3'd1;
  localparam logic [2:0] H_RETRIED = 3'd2;
  localparam logic [2:0] H_GRANTED = 3'd3;
  localparam logic [2:0] H_COMPED = 3'd4;

  logic                   o_free_valid;
  logic [WR_IDX_W-1:0]    o_free_idx;
  logic                   o_req_valid;
  txreq_t                 o_req;
  logic                   o_req_resend;
  logic                   o_dsend_valid;
  logic [WR_IDX_W-1:0]    o_dsend_idx;
  logic [DBID_W-1:0]      o_dsend_dbid;
  logic                   o_ack_valid;
  txrsp_t                 o_ack;
  logic                   o_wdone_valid;
  logic [BT_IDX_W-1:0]    o_wdone_bt_idx;
  logic                   o_wdone_err;
  logic                   o_wdone_last;
  logic [NUM_WR-1:0]      o_geq_vec;
  logic [NUM_WR-1:0]      o_done_vec;
  logic                   o_wait_data;
  logic                   o_unaccepted;
  logic                   o_busy;
  logic                   o_unexpected;
  logic [RSP_LANES-1:0]   o_retry_ok;

  clb_wr_trk #(
    .NUM_WR(NUM_WR)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_strong      (i_strong),
    .o_free_valid  (o_free_valid),
    .o_free_idx    (o_free_idx),
    .i_alloc_wr    (i_alloc_wr),
    .i_alloc_wr_idx(o_free_idx),
    .i_alloc_desc  (i_alloc_desc),
    .i_hold_valid  (i_hold_valid),
    .i_hold_idx    (i_hold_idx),
    .i_chk_valid   (i_chk_valid),
    .i_chk_idx     (i_chk_idx),
    .i_chk_pass    (i_chk_pass),
    .i_chk_snoop   (i_chk_snoop),
    .i_wdata_valid (i_wdata_valid),
    .i_wdata_idx   (i_wdata_idx),
    .i_wdata_full  (i_wdata_full),
    .o_req_valid   (o_req_valid),
    .i_req_ready   (i_req_ready),
    .o_req         (o_req),
    .o_req_resend  (o_req_resend),
    .i_credit_avail(i_credit_avail),
    .i_rsp_valid   (i_rsp_valid),
    .i_rsp         (i_rsp),
    .o_retry_ok    (o_retry_ok),
    .o_dsend_valid (o_dsend_valid),
    .i_dsend_ready (i_dsend_ready),
    .o_dsend_idx   (o_dsend_idx),
    .o_dsend_dbid  (o_dsend_dbid),
    .i_wline_delivered_valid(i_wline_delivered_valid),
    .i_wline_delivered_idx  (i_wline_delivered_idx),
    .o_ack_valid   (o_ack_valid),
    .i_ack_ready   (i_ack_ready),
    .o_ack         (o_ack),
    .o_wdone_valid (o_wdone_valid),
    .o_wdone_bt_idx(o_wdone_bt_idx),
    .o_wdone_err   (o_wdone_err),
    .o_wdone_last  (o_wdone_last),
    .o_geq_vec     (o_geq_vec),
    .o_done_vec    (o_done_vec),
    .o_wait_data   (o_wait_data),
    .o_unaccepted  (o_unaccepted),
    .o_busy        (o_busy),
    .o_unexpected  (o_unexpected)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Port events
  logic [NUM_WR-1:0] alloc_vec;
  logic [NUM_WR-1:0] chk_vec;
  logic [NUM_WR-1:0] wdata_vec;
  logic [NUM_WR-1:0] req_take_vec;
  logic [NUM_WR-1:0] req_vec;
  logic [NUM_WR-1:0] dsend_vec;
  logic [NUM_WR-1:0] dsend_take_vec;
  logic [NUM_WR-1:0] delivered_vec;
  logic              ack_take;
  logic [WR_IDX_W-1:0] req_idx;

  assign req_idx = o_req.txn_id[WR_IDX_W-1:0];
  assign ack_take = o_ack_valid && i_ack_ready;

  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      alloc_vec[t]      = i_alloc_wr && (o_free_idx == WR_IDX_W'(t));
      chk_vec[t]        = i_chk_valid && (i_chk_idx == WR_IDX_W'(t));
      wdata_vec[t]      = i_wdata_valid && (i_wdata_idx == WR_IDX_W'(t));
      req_vec[t]        = o_req_valid && (req_idx == WR_IDX_W'(t));
      req_take_vec[t]   = req_vec[t] && i_req_ready;
      dsend_vec[t]      = o_dsend_valid && (o_dsend_idx == WR_IDX_W'(t));
      dsend_take_vec[t] = dsend_vec[t] && i_dsend_ready;
      delivered_vec[t]  = i_wline_delivered_valid && (i_wline_delivered_idx == WR_IDX_W'(t));
    end
  end

  // Shadow of each tracker, built from port events only
  logic [NUM_WR-1:0]             busy_r;
  logic [NUM_WR-1:0]             id_r;
  logic [NUM_WR-1:0][NUM_WR-1:0] elders_r;
  logic [NUM_WR-1:0]             had_elders_r;
  logic [NUM_WR-1:0]             checked_r;
  logic [NUM_WR-1:0]             failed_r;
  logic [NUM_WR-1:0]             data_r;
  logic [NUM_WR-1:0]             geq_r;
  logic [NUM_WR-1:0][2:0]        home_r;
  logic [NUM_WR-1:0]             allow_r;
  logic [NUM_WR-1:0]             sent_data_r;
  logic [NUM_WR-1:0]             delivered_r;
  logic [NUM_WR-1:0][DBID_W-1:0] dbid_r;
  logic [NUM_WR-1:0][BT_IDX_W-1:0] bt_idx_r;
  logic [NUM_WR-1:0]             last_r;
  logic [NUM_WR-1:0]             comp_err_r;
  logic                          strong_r;
  logic [NUM_WR-1:0]             chain_now;

  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      chain_now[t] = busy_r[t] && !o_done_vec[t] && (i_strong || (id_r[t] == i_alloc_desc.id[0]));
    end
  end

  // Judge each response against the shadow of its tracker. A lane 1 response is taken only when
  // lane 0 takes none for the same tracker.
  logic [RSP_LANES-1:0][WR_IDX_W-1:0] lane_idx;
  logic [RSP_LANES-1:0]               lane_fit;
  logic [RSP_LANES-1:0]               lane_take;

  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      lane_idx[l] = i_rsp[l].txn_id[WR_IDX_W-1:0];
      lane_fit[l] = i_rsp_valid[l] && busy_r[lane_idx[l]] &&
                    (((i_rsp[l].kind == RSP_WRITE_GRANT) && (home_r[lane_idx[l]] == H_REQ))
                     || ((i_rsp[l].kind == RSP_RETRY) && (home_r[lane_idx[l]] == H_REQ) && allow_r[lane_idx[l]])
                     || ((i_rsp[l].kind == RSP_COMP) && (home_r[lane_idx[l]] == H_GRANTED)
                         && delivered_r[lane_idx[l]]));
    end
    lane_take[0] = lane_fit[0];
    lane_take[1] = lane_fit[1] && !(lane_take[0] && (lane_idx[0] == lane_idx[1]));
  end

  // Decode the responses taken
  logic [RSP_LANES-1:0][NUM_WR-1:0] lane_vec;
  logic [NUM_WR-1:0]                grant_vec;
  logic [NUM_WR-1:0]                retry_vec;
  logic [NUM_WR-1:0]                comp_vec;
  logic [NUM_WR-1:0]                comp_err_now;

  always_comb begin
    grant_vec = '0;
    retry_vec = '0;
    comp_vec  = '0;
    comp_err_now = '0;
    for (int l = 0; l < RSP_LANES; l++) begin
      lane_vec[l] = '0;
      lane_vec[l][lane_idx[l]] = lane_take[l];
      if (i_rsp[l].kind == RSP_WRITE_GRANT) grant_vec = grant_vec | lane_vec[l];
      if (i_rsp[l].kind == RSP_RETRY) retry_vec = retry_vec | lane_vec[l];
      if (i_rsp[l].kind == RSP_COMP) comp_vec = comp_vec | lane_vec[l];
      if ((i_rsp[l].kind == RSP_COMP) && i_rsp[l].err) comp_err_now = comp_err_now | lane_vec[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      checked_r   <= '0;
      failed_r    <= '0;
      data_r      <= '0;
      geq_r       <= '0;
      home_r      <= '0;
      sent_data_r <= '0;
      delivered_r <= '0;
      elders_r    <= '0;
      strong_r    <= i_strong;
    end else begin
      strong_r <= i_strong;
      for (int t = 0; t < NUM_WR; t++) begin
        for (int e = 0; e < NUM_WR; e++) begin
          if (o_done_vec[e]) elders_r[t][e] <= 1'b0;
        end
        if (alloc_vec[t]) begin
          busy_r[t]       <= 1'b1;
          id_r[t]         <= i_alloc_desc.id[0];
          bt_idx_r[t]     <= i_alloc_desc.bt_idx;
          last_r[t]       <= i_alloc_desc.last;
          comp_err_r[t]   <= 1'b0;
          elders_r[t]     <= chain_now;
          had_elders_r[t] <= (chain_now != '0);
          checked_r[t]    <= 1'b0;
          failed_r[t]     <= 1'b0;
          data_r[t]       <= wdata_vec[t];
          geq_r[t]        <= 1'b0;
          home_r[t]       <= H_IDLE;
          sent_data_r[t]  <= 1'b0;
          delivered_r[t]  <= 1'b0;
        end else begin
          if (chk_vec[t]) begin
            checked_r[t] <= 1'b1;
            failed_r[t]  <= !i_chk_pass;
          end
          if (wdata_vec[t]) data_r[t] <= 1'b1;
          if (o_geq_vec[t]) geq_r[t] <= 1'b1;
          if (req_take_vec[t]) begin
            home_r[t]  <= H_REQ;
            allow_r[t] <= o_req.allow_retry;
          end
          if (retry_vec[t]) home_r[t] <= H_RETRIED;
          if (grant_vec[t]) home_r[t] <= H_GRANTED;
          if (comp_vec[t]) home_r[t] <= H_COMPED;
          if (dsend_take_vec[t]) sent_data_r[t] <= 1'b1;
          if (delivered_vec[t]) delivered_r[t] <= 1'b1;
          if (o_done_vec[t]) begin
            busy_r[t] <= 1'b0;
            home_r[t] <= H_IDLE;
          end
        end
        for (int l = 0; l < RSP_LANES; l++) begin
          if (lane_vec[l][t] && (i_rsp[l].kind == RSP_WRITE_GRANT)) dbid_r[t] <= i_rsp[l].dbid;
          if (lane_vec[l][t] && (i_rsp[l].kind == RSP_COMP)) comp_err_r[t] <= i_rsp[l].err;
        end
      end
    end
  end

  // Neighbour behaviour: allocation, same-line holds, check results and line data
  always_comb begin
    if (!i_rst_n) begin
      assume (!i_alloc_wr && !i_chk_valid && !i_wdata_valid && (i_rsp_valid == '0) && !i_wline_delivered_valid);
    end
    if (i_rst_n && (busy_r != '0)) assume (i_strong == strong_r);
    if (i_alloc_wr) begin
      assume (o_free_valid);
      assume (32'(i_alloc_desc.id) < NUM_IDS);
    end
`ifdef CLB_PROOF_WR_FAIR
    if (i_alloc_wr && i_hold_valid) begin
      assume (busy_r[i_hold_idx] && !geq_r[i_hold_idx] && !o_geq_vec[i_hold_idx] && !o_done_vec[i_hold_idx]);
    end
`endif
    if (i_chk_valid) assume (busy_r[i_chk_idx] && !checked_r[i_chk_idx]);
    if (i_wdata_valid) assume ((busy_r[i_wdata_idx] && !data_r[i_wdata_idx]) || alloc_vec[i_wdata_idx]);
  end

  // Link behaviour: the last flit of a line is delivered once, some cycles after its data send
  always_comb begin
    if (i_wline_delivered_valid) begin
      assume (busy_r[i_wline_delivered_idx] && (home_r[i_wline_delivered_idx] == H_GRANTED));
      assume (sent_data_r[i_wline_delivered_idx] && !delivered_r[i_wline_delivered_idx]);
    end
  end

  // Home behaviour: a legal response for the state of each tracker
  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      if (i_rsp_valid[l]) begin
        assume (i_rsp[l].txn_id[TXN_ID_W-1] && (32'(i_rsp[l].txn_id[TXN_IDX_W-1:0]) < NUM_WR));
        assume (i_rsp[l].kind != RSP_CREDIT_GRANT);
        assume (i_rsp[l].cls == CLASS_WRITE);
      end
    end
`ifndef CLB_PROOF_WR_LANE
    if (i_rsp_valid == 2'b11) assume (i_rsp[0].txn_id != i_rsp[1].txn_id);
    assume (lane_fit == i_rsp_valid);
`endif
  end

  // Acknowledge time: a line that has its Comp and whose elders are all done is done within
  // ACK_BOUND cycles, while the link never refuses a CompAck for more than ACK_GAP cycles in a row
  logic [3:0]            ack_gap_r;
  logic [NUM_WR-1:0]     ack_due;
  logic [NUM_WR-1:0][3:0] ack_wait_r;

  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      ack_due[t] = busy_r[t] && (home_r[t] == H_COMPED) && (elders_r[t] == '0);
    end
  end

  logic [1:0]                alloc_d_r;
  logic [1:0][WR_IDX_W-1:0]  alloc_idx_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_d_r <= '0;
    end else begin
      alloc_d_r <= {alloc_d_r[0], i_alloc_wr};
    end
    alloc_idx_d_r <= {alloc_idx_d_r[0], o_free_idx};
  end

  logic [NUM_WR-1:0] ack_at_bound;

  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      ack_at_bound[t] = (32'(ack_wait_r[t]) == ACK_BOUND - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_gap_r        <= '0;
      ack_wait_r       <= '0;
    end else begin
      ack_gap_r        <= i_ack_ready ? '0 : ack_gap_r + 1'b1;
      for (int t = 0; t < NUM_WR; t++) begin
        ack_wait_r[t] <= (ack_due[t] && !o_done_vec[t]) ? ack_wait_r[t] + 1'b1 : '0;
      end
    end
  end

  // Failing line time: a failing line whose data is complete, whose elders are all done and whose
  // hold is clear is done within FAIL_BOUND cycles under the same link. The witness reaches a wait
  // of FAIL_REACH cycles.
  logic [NUM_WR-1:0]      fail_due;
  logic [NUM_WR-1:0][4:0] fail_wait_r;
  logic [NUM_WR-1:0]      fail_at_reach;

  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      fail_due[t]      = busy_r[t] && checked_r[t] && failed_r[t] && data_r[t] && (elders_r[t] == '0) && geq_r[t];
      fail_at_reach[t] = (32'(fail_wait_r[t]) == FAIL_REACH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_wait_r <= '0;
    end else begin
      for (int t = 0; t < NUM_WR; t++) begin
        fail_wait_r[t] <= (fail_due[t] && !o_done_vec[t]) ? fail_wait_r[t] + 1'b1 : '0;
      end
    end
  end

  // Stages of the progress proof: a granted line's data send is taken within DSEND_BOUND cycles,
  // and a line that may send its first request, or that was retried, has its request taken within
  // REQ_BOUND cycles
  logic [NUM_WR-1:0]      req_due;
  logic [NUM_WR-1:0]      dsend_due;
  logic [NUM_WR-1:0][4:0] dsend_time_r;
  logic [NUM_WR-1:0][4:0] req_time_r;
  logic [NUM_WR-1:0]      dsend_at_bound;
  logic [NUM_WR-1:0]      req_at_bound;

  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      req_due[t]        = u_dut.new_elig[t] || (busy_r[t] && (home_r[t] == H_RETRIED));
      dsend_due[t]      = busy_r[t] && (home_r[t] == H_GRANTED) && !sent_data_r[t];
      dsend_at_bound[t] = (32'(dsend_time_r[t]) == DSEND_BOUND - 1);
      req_at_bound[t]   = (32'(req_time_r[t]) == REQ_BOUND - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dsend_time_r <= '0;
      req_time_r   <= '0;
    end else begin
      for (int t = 0; t < NUM_WR; t++) begin
        dsend_time_r[t] <= (dsend_due[t] && !dsend_take_vec[t]) ? dsend_time_r[t] + 1'b1 : '0;
        req_time_r[t]   <= (req_due[t] && !req_take_vec[t]) ? req_time_r[t] + 1'b1 : '0;
      end
    end
  end

`ifdef CLB_PROOF_WR_FAILTIME
  always_comb begin
    if (32'(ack_gap_r) >= ACK_GAP) assume (i_ack_ready);
  end
`endif

`ifdef CLB_PROOF_WR_ACKTIME
  always_comb begin
    if (32'(ack_gap_r) >= ACK_GAP) assume (i_ack_ready);
`ifdef CLB_PROOF_WR_ACK_CHK2
    // The checker answers exactly two cycles after the allocation (wr_chk)
    assume (i_chk_valid == alloc_d_r[1]);
    if (i_chk_valid) assume (i_chk_idx == alloc_idx_d_r[1]);
`elsif CLB_PROOF_WR_ACK_FAILING
`else
    // Allow passing lines only
    if (i_chk_valid) assume (i_chk_pass);
`endif
  end
`endif

  // Progress: under a fair neighbourhood every line is done within DONE_BOUND cycles of its
  // allocation. Each neighbour answers within its bound: the checker and the W data within
  // CHK_BOUND and DATA_BOUND cycles of allocation, the home within HOME_BOUND cycles of a request,
  // of its data or of a retry (the credit grant), and the link takes an offer within READY_BOUND.
  // The link delivers a line's last flit at least once a cycle while a data send is older than
  // HOME_BOUND cycles, as it delivers one line at a time.
  logic [NUM_WR-1:0][CNT_W-1:0] age_r;
  logic [NUM_WR-1:0][CNT_W-1:0] home_wait_r;
  logic [CNT_W-1:0]             req_stall_r;
  logic [CNT_W-1:0]             dsend_stall_r;
  logic [CNT_W-1:0]             ack_stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r         <= '0;
      home_wait_r   <= '0;
      req_stall_r   <= '0;
      dsend_stall_r <= '0;
      ack_stall_r   <= '0;
    end else begin
      req_stall_r   <= (o_req_valid && !i_req_ready) ? req_stall_r + 1'b1 : '0;
      dsend_stall_r <= (o_dsend_valid && !i_dsend_ready) ? dsend_stall_r + 1'b1 : '0;
      ack_stall_r   <= (o_ack_valid && !i_ack_ready) ? ack_stall_r + 1'b1 : '0;
      for (int t = 0; t < NUM_WR; t++) begin
        age_r[t] <= (busy_r[t] && !o_done_vec[t]) ? age_r[t] + 1'b1 : '0;
        if (alloc_vec[t] || req_take_vec[t] || grant_vec[t] || retry_vec[t] || comp_vec[t] || dsend_take_vec[t]
            || delivered_vec[t] || o_done_vec[t]) begin
          home_wait_r[t] <= '0;
        end else if (busy_r[t] && ((home_r[t] == H_REQ) || (home_r[t] == H_RETRIED)
                                   || ((home_r[t] == H_GRANTED) && sent_data_r[t]))) begin
          home_wait_r[t] <= home_wait_r[t] + 1'b1;
        end
      end
    end
  end

`ifdef CLB_PROOF_WR_FAIR
  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      if (busy_r[t] && !checked_r[t] && (32'(age_r[t]) >= CHK_BOUND)) assume (chk_vec[t]);
      if (busy_r[t] && !data_r[t] && (32'(age_r[t]) >= DATA_BOUND)) assume (wdata_vec[t]);
      if (busy_r[t] && (home_r[t] == H_REQ) && (32'(home_wait_r[t]) >= HOME_BOUND)) assume (grant_vec[t] || retry_vec[t]);
      if (busy_r[t] && (home_r[t] == H_GRANTED) && sent_data_r[t] && !delivered_r[t]
          && (32'(home_wait_r[t]) >= HOME_BOUND)) begin
        assume (i_wline_delivered_valid);
      end
      if (busy_r[t] && (home_r[t] == H_GRANTED) && delivered_r[t] && (32'(home_wait_r[t]) >= HOME_BOUND)) begin
        assume (comp_vec[t]);
      end
      if (busy_r[t] && (home_r[t] == H_RETRIED) && (32'(home_wait_r[t]) >= HOME_BOUND)) assume (i_credit_avail);
    end
    if (32'(req_stall_r) >= READY_BOUND) assume (i_req_ready);
    if (32'(dsend_stall_r) >= READY_BOUND) assume (i_dsend_ready);
    if (32'(ack_stall_r) >= READY_BOUND) assume (i_ack_ready);
  end
`endif

  // Offers not taken, as the link and the write buffer see them
  logic                req_wait_r;
  txreq_t              req_last_r;
  logic                req_resend_last_r;
  logic                dsend_wait_r;
  logic [WR_IDX_W-1:0] dsend_idx_last_r;
  logic [DBID_W-1:0]   dsend_dbid_last_r;
  logic                ack_hold_r;
  txrsp_t              ack_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_wait_r   <= 1'b0;
      dsend_wait_r <= 1'b0;
      ack_hold_r   <= 1'b0;
    end else begin
      req_wait_r   <= o_req_valid && !i_req_ready;
      dsend_wait_r <= o_dsend_valid && !i_dsend_ready;
      ack_hold_r   <= o_ack_valid && !i_ack_ready;
    end
    req_last_r        <= o_req;
    req_resend_last_r <= o_req_resend;
    dsend_idx_last_r  <= o_dsend_idx;
    dsend_dbid_last_r <= o_dsend_dbid;
    ack_last_r        <= o_ack;
  end

  // Responses dropped at the last edge
  logic rsp_dropped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_dropped_r <= 1'b0;
    else rsp_dropped_r <= (i_rsp_valid & ~lane_take) != '0;
  end

  // Chain order: a line is done only after every elder in its chain, and a CompAck names it
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_WR_ORDER
      for (int t = 0; t < NUM_WR; t++) begin
        if (o_done_vec[t]) begin
          assert (busy_r[t] && data_r[t]);
          assert (elders_r[t] == '0);
          assert (ack_take ? (home_r[t] == H_COMPED || comp_vec[t]) : failed_r[t]);
        end
      end
      if (ack_take) assert (o_done_vec != '0);
      assert (o_wdone_valid == (o_done_vec != '0));
      for (int t = 0; t < NUM_WR; t++) begin
        if (o_done_vec[t]) begin
          assert (o_wdone_bt_idx == bt_idx_r[t]);
          assert (o_wdone_last == last_r[t]);
          assert (o_wdone_err == (failed_r[t] || ((home_r[t] == H_COMPED) ? comp_err_r[t] : comp_err_now[t])));
        end
      end
`ifndef CLB_PROOF_NO_DBID
      for (int t = 0; t < NUM_WR; t++) begin
        if (ack_take && o_done_vec[t]) assert (o_ack.dbid == dbid_r[t]);
      end
`endif
      assert ((o_done_vec & (o_done_vec - 1'b1)) == '0);
`endif
`ifdef CLB_PROOF_WR_ACKTIME
      for (int t = 0; t < NUM_WR; t++) begin
        assert (32'(ack_wait_r[t]) < ACK_BOUND);
        if (!ack_due[t]) assert (ack_wait_r[t] == '0);
      end
`ifndef CLB_PROOF_WR_ACK_CHK2
`ifndef CLB_PROOF_WR_ACK_FAILING
      // Keep failing lines out of the induction start, as the checker passes every line
      assert ((busy_r & checked_r & failed_r) == '0);
`endif
`endif
`endif
`ifdef CLB_PROOF_WR_DONE
      for (int t = 0; t < NUM_WR; t++) begin
        assert (32'(age_r[t]) < DONE_BOUND);
      end
`endif
`ifdef CLB_PROOF_WR_DSTIME
      for (int t = 0; t < NUM_WR; t++) begin
        assert (32'(dsend_time_r[t]) < DSEND_BOUND);
        if (!dsend_due[t]) assert (dsend_time_r[t] == '0);
      end
`endif
`ifdef CLB_PROOF_WR_REQTIME
      for (int t = 0; t < NUM_WR; t++) begin
        assert (32'(req_time_r[t]) < REQ_BOUND);
        if (!req_due[t]) assert (req_time_r[t] == '0);
      end
`endif
`ifdef CLB_PROOF_WR_FAILTIME
      for (int t = 0; t < NUM_WR; t++) begin
        assert (32'(fail_wait_r[t]) < FAIL_BOUND);
        if (!fail_due[t]) assert (fail_wait_r[t] == '0);
        if (fail_due[t]) assert (u_dut.fail_req[t]);
      end
      if (u_dut.u_ack.fail_turn_r) assert (u_dut.fail_req != '0);
`endif
`ifdef CLB_PROOF_WR_LANE
      // Exactly the responses that the shadow takes are taken, and every other one is flagged
      assert (u_dut.grant_vec == grant_vec);
      assert (u_dut.retry_vec == retry_vec);
      assert (u_dut.comp_vec == comp_vec);
      for (int l = 0; l < RSP_LANES; l++) begin
        assert (o_retry_ok[l] == (lane_take[l] && (i_rsp[l].kind == RSP_RETRY)));
      end
      assert (o_unexpected == rsp_dropped_r);

      // A lane 1 response in the right state beside a dropped lane 0 response for its tracker
      if (i_rsp_valid[0] && !lane_fit[0] && lane_fit[1] && (lane_idx[0] == lane_idx[1])) begin
        assert ((u_dut.grant_vec | u_dut.retry_vec | u_dut.comp_vec) == (NUM_WR'(1) << lane_idx[1]));
      end
`endif
`ifdef CLB_PROOF_WR_FAIL
      // An offer not taken stays, unchanged, unless a resend takes the place of a new request, and
      // a resend never allows a retry
      if (req_wait_r) assert (o_req_valid && (((o_req == req_last_r) && (o_req_resend == req_resend_last_r))
                                              || (o_req_resend && !req_resend_last_r)));
      if (dsend_wait_r) assert (o_dsend_valid && (o_dsend_idx == dsend_idx_last_r) && (o_dsend_dbid == dsend_dbid_last_r));
      if (ack_hold_r) assert (o_ack_valid && (o_ack == ack_last_r));
      if (o_req_valid && o_req_resend) assert (!o_req.allow_retry);
      for (int t = 0; t < NUM_WR; t++) begin
        if (req_vec[t]) assert (busy_r[t] && ((checked_r[t] && !failed_r[t]) || (chk_vec[t] && i_chk_pass)));
        if (dsend_vec[t]) begin
          assert (busy_r[t] && !failed_r[t] && (home_r[t] == H_GRANTED) && !sent_data_r[t]);
          assert (o_dsend_dbid == dbid_r[t]);
        end
      end
`endif
    end
  end

  // Invariants that make the chain and response proofs inductive. They tie the shadow to the
  // tracker's own state, so they name its registers and move with them.
  logic [NUM_WR-1:0] same_chain [NUM_WR];

  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      for (int u = 0; u < NUM_WR; u++) begin
        same_chain[t][u] = busy_r[u] && (strong_r || (id_r[u] == id_r[t]));
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_WR_INV
      assert (u_dut.valid_r == busy_r);
      assert ((u_dut.tail_r & ~busy_r) == '0);
      for (int t = 0; t < NUM_WR; t++) begin
        if (busy_r[t]) begin
          assert (u_dut.id_r[t] == ID_W'(id_r[t]));
          assert (u_dut.bt_idx_r[t] == bt_idx_r[t]);
          assert (u_dut.last_r[t] == last_r[t]);
          assert (u_dut.comp_err_r[t] == ((home_r[t] == H_COMPED) && comp_err_r[t]));
          assert ((elders_r[t] & ~same_chain[t]) == '0);
          assert (!elders_r[t][t]);
          assert (u_dut.elder_done_r[t] == (elders_r[t] == '0));
          if (!u_dut.elder_done_r[t]) begin
            assert (busy_r[u_dut.elder_idx_r[t]]);
            assert (elders_r[t] == (elders_r[u_dut.elder_idx_r[t]] | (NUM_WR'(1) << u_dut.elder_idx_r[t])));
          end
          if (u_dut.tail_r[t]) begin
            assert ((same_chain[t] & ~elders_r[t]) == (NUM_WR'(1) << t));
          end else begin
            assert ((u_dut.tail_r & same_chain[t]) != '0);
          end
          for (int u = 0; u < NUM_WR; u++) begin
            if (u_dut.tail_r[t] && u_dut.tail_r[u] && same_chain[t][u]) assert (t == u);
            if (u_dut.tail_r[u] && same_chain[t][u] && (t != u)) assert (elders_r[u][t]);
          end
          assert (u_dut.checked_r[t] == checked_r[t]);
          if (checked_r[t]) assert (u_dut.pass_r[t] == !failed_r[t]);
          assert (u_dut.data_r[t] == data_r[t]);
          assert (u_dut.geq_r[t] == geq_r[t]);
          assert (u_dut.outstanding_r[t] == (home_r[t] == H_REQ));
          assert (u_dut.retried_r[t] == (home_r[t] == H_RETRIED));
          assert (u_dut.granted_r[t] == ((home_r[t] == H_GRANTED) || (home_r[t] == H_COMPED)));
          assert (u_dut.comp_r[t] == (home_r[t] == H_COMPED));
          if (home_r[t] == H_REQ) assert (u_dut.allow_retry_r[t] == allow_r[t]);
          if (u_dut.granted_r[t]) assert (u_dut.dbid_r[t] == dbid_r[t]);
          assert (u_dut.dsend_r[t] == ((home_r[t] == H_GRANTED) && !sent_data_r[t]));
          if (home_r[t] == H_COMPED) assert (sent_data_r[t] && delivered_r[t]);
          if (delivered_r[t]) assert (sent_data_r[t]);
          assert (u_dut.delivered_r[t] == delivered_r[t]);
          if (sent_data_r[t]) assert ((home_r[t] == H_GRANTED) || (home_r[t] == H_COMPED));
          assert (u_dut.sent_r[t] == (home_r[t] != H_IDLE));
          if (home_r[t] != H_IDLE) assert (data_r[t]);
          if (u_dut.sent_r[t] || (home_r[t] != H_IDLE)) assert (checked_r[t] && !failed_r[t]);
        end else begin
          assert (home_r[t] == H_IDLE);
          assert (elders_r[t] == '0);
          assert (!u_dut.dsend_r[t] && !u_dut.retried_r[t] && !u_dut.outstanding_r[t]);
        end
      end
      for (int i = 0; i < NUM_WR; i++) begin
        for (int j = 0; j < NUM_WR; j++) begin
          for (int k = 0; k < NUM_WR; k++) begin
            if (u_dut.u_age.older_than[i][j] && u_dut.u_age.older_than[j][k]) assert (u_dut.u_age.older_than[i][k]);
          end
        end
      end
      if (u_dut.u_ack.u_ack_rr.held_r) assert (u_dut.ack_req[u_dut.u_ack.u_ack_rr.held_idx_r]);
      if (u_dut.u_req.req_held_r) begin
        assert (busy_r[u_dut.u_req.req_held_idx_r] && checked_r[u_dut.u_req.req_held_idx_r] && !failed_r[u_dut.u_req.req_held_idx_r]);
        assert (home_r[u_dut.u_req.req_held_idx_r] == (u_dut.u_req.req_held_resend_r ? H_RETRIED : H_IDLE));
        assert (data_r[u_dut.u_req.req_held_idx_r]);
      end
      if (u_dut.u_dsend.held_r) assert (u_dut.dsend_r[u_dut.u_dsend.held_idx_r]);
`endif
    end
  end

  // Witnesses
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_WR_ORDER
      cover (ack_take && ((o_done_vec & had_elders_r) != '0) && !i_strong);
      cover (ack_take && ((o_done_vec & had_elders_r) != '0) && i_strong);
`endif
`ifdef CLB_PROOF_WR_ACKTIME
      cover ((ack_wait_r != '0) && (o_done_vec != '0) && ack_take && ((o_done_vec & had_elders_r) != '0));
      cover ((o_done_vec & ack_at_bound) != '0);
`endif
`ifdef CLB_PROOF_WR_DSTIME
      cover ((dsend_take_vec & dsend_at_bound) != '0);
`endif
`ifdef CLB_PROOF_WR_REQTIME
      cover ((req_take_vec & req_at_bound) != '0);
`endif
`ifdef CLB_PROOF_WR_FAILTIME
      cover (u_dut.u_ack.fail_turn_r && ((o_done_vec & fail_due & had_elders_r) != '0));
      cover ((o_done_vec & fail_at_reach) != '0);
`endif
`ifdef CLB_PROOF_WR_LANE
      for (int k = 0; k < 3; k++) begin
        cover (i_rsp_valid[0] && !lane_fit[0] && lane_take[1] && (lane_idx[0] == lane_idx[1])
               && (i_rsp[1].kind == ((k == 0) ? RSP_WRITE_GRANT : ((k == 1) ? RSP_RETRY : RSP_COMP))));
      end
      cover (lane_take[0] && lane_fit[1] && (lane_idx[0] == lane_idx[1]));
`endif
`ifdef CLB_PROOF_WR_FAIL
      cover (o_req_valid && i_req_ready && (failed_r != '0) && !o_req_resend);
      cover (o_dsend_valid && i_dsend_ready && (failed_r != '0));
`endif
    end
  end

endmodule

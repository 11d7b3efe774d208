// Write tracker unit testbench

module clb_wr_trk_tb;
  import clb_pkg::*;
  import clb_link_pkg::*;

`ifdef CLB_SMALL
  localparam int NUM_WR = 32;
`else
  localparam int NUM_WR = 64;
`endif
  localparam int WR_IDX_W = $clog2(NUM_WR);

  localparam int HOME_MAX = 32;
  localparam int NUM_IDS = 4;
  localparam int STRONG_CHAIN = NUM_IDS;
  localparam int NUM_CHAINS = NUM_IDS + 1;
  localparam int NUM_LINES = 6;
  localparam int MAX_CYCLES = 400000;
  localparam int STALL_LIMIT = 4000;

  typedef enum int {
    HOME_FREE,
    HOME_RESERVED,
    HOME_WAIT,
    HOME_GRANTED
  } home_state_e;

  typedef struct {
    int        due;
    rsp_kind_e kind;
    int        idx;
    int        dbid;
    bit        err;
  } rsp_item_t;

  typedef struct {
    int due;
    int idx;
  } due_item_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT connections
  logic                   strong_mode;
  logic                   free_valid;
  logic [WR_IDX_W-1:0]    free_idx;
  logic                   alloc_wr;
  logic [WR_IDX_W-1:0]    alloc_wr_idx;
  line_desc_t             alloc_desc;
  logic                   hold_valid;
  logic [WR_IDX_W-1:0]    hold_idx;
  logic                   chk_valid;
  logic [WR_IDX_W-1:0]    chk_idx;
  logic                   chk_pass;
  logic                   chk_snoop;
  logic                   wdata_valid;
  logic [WR_IDX_W-1:0]    wdata_idx;
  logic                   wdata_full;
  logic                   req_valid;
  logic                   req_ready;
  txreq_t                 req;
  logic                   req_resend;
  logic                   credit_avail;
  logic [RSP_LANES-1:0]   rsp_valid;
  rxrsp_t [RSP_LANES-1:0] rsp;
  logic                   dsend_valid;
  logic                   dsend_ready;
  logic [WR_IDX_W-1:0]    dsend_idx;
  logic [DBID_W-1:0]      dsend_dbid;
  logic                   delivered_valid;
  logic [WR_IDX_W-1:0]    delivered_idx;
  logic                   ack_valid;
  logic                   ack_ready;
  txrsp_t                 ack;
  logic                   wdone_valid;
  logic [BT_IDX_W-1:0]    wdone_bt_idx;
  logic                   wdone_err;
  logic                   wdone_last;
  logic [NUM_WR-1:0]      geq_vec;
  logic [NUM_WR-1:0]      done_vec;
  logic                   wait_data;
  logic                   unaccepted;
  logic                   busy;
  logic                   unexpected;
  logic [RSP_LANES-1:0]   retry_ok;

  clb_wr_trk #(
    .NUM_WR(NUM_WR)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_strong      (strong_mode),
    .o_free_valid  (free_valid),
    .o_free_idx    (free_idx),
    .i_alloc_wr    (alloc_wr),
    .i_alloc_wr_idx(alloc_wr_idx),
    .i_alloc_desc  (alloc_desc),
    .i_hold_valid  (hold_valid),
    .i_hold_idx    (hold_idx),
    .i_chk_valid   (chk_valid),
    .i_chk_idx     (chk_idx),
    .i_chk_pass    (chk_pass),
    .i_chk_snoop   (chk_snoop),
    .i_wdata_valid (wdata_valid),
    .i_wdata_idx   (wdata_idx),
    .i_wdata_full  (wdata_full),
    .o_req_valid   (req_valid),
    .i_req_ready   (req_ready),
    .o_req         (req),
    .o_req_resend  (req_resend),
    .i_credit_avail(credit_avail),
    .i_rsp_valid   (rsp_valid),
    .i_rsp         (rsp),
    .o_retry_ok    (retry_ok),
    .o_dsend_valid (dsend_valid),
    .i_dsend_ready (dsend_ready),
    .o_dsend_idx   (dsend_idx),
    .o_dsend_dbid  (dsend_dbid),
    .i_wline_delivered_valid(delivered_valid),
    .i_wline_delivered_idx  (delivered_idx),
    .o_ack_valid   (ack_valid),
    .i_ack_ready   (ack_ready),
    .o_ack         (ack),
    .o_wdone_valid (wdone_valid),
    .o_wdone_bt_idx(wdone_bt_idx),
    .o_wdone_err   (wdone_err),
    .o_wdone_last  (wdone_last),
    .o_geq_vec     (geq_vec),
    .o_done_vec    (done_vec),
    .o_wait_data   (wait_data),
    .o_unaccepted  (unaccepted),
    .o_busy        (busy),
    .o_unexpected  (unexpected)
  );

  // Phase settings
  int alloc_target;
  int alloc_pct;
  int pass_pct;
  int retry_pct;
  int ready_pct;
  int bogus_pct;
  int grant_max;
  int data_max;
  int home_num;
  int pool_pct;
  bit alloc_on;
  bit hold_acks;
  bit one_id;

  // Write model, one slot per tracker
  bit                     m_valid [NUM_WR];
  int                     m_seq [NUM_WR];
  int                     m_serial [NUM_WR];
  int                     m_chain [NUM_WR];
  logic [LINE_ADDR_W-1:0] m_line [NUM_WR];
  logic [TAG_W-1:0]       m_tag [NUM_WR];
  logic [MASTER_W-1:0]    m_master [NUM_WR];
  bit                     m_ns [NUM_WR];
  bit                     m_last [NUM_WR];
  int                     m_bt [NUM_WR];
  bit                     m_checked [NUM_WR];
  bit                     m_pass [NUM_WR];
  bit                     m_snoop [NUM_WR];
  bit                     m_data [NUM_WR];
  bit                     m_full [NUM_WR];
  bit                     m_hold [NUM_WR];
  int                     m_hold_idx [NUM_WR];
  bit                     m_geq [NUM_WR];
  bit                     m_sent [NUM_WR];
  bit                     m_out [NUM_WR];
  bit                     m_out_retry [NUM_WR];
  bit                     m_retried [NUM_WR];
  bit                     m_granted [NUM_WR];
  bit                     m_dsent [NUM_WR];
  bit                     m_delivered [NUM_WR];
  bit                     m_comp [NUM_WR];
  bit                     m_comp_err [NUM_WR];
  int                     m_dbid [NUM_WR];
  int                     chain_q [NUM_CHAINS][$];
  bit                     done_seen [$];

  // Home model
  home_state_e            h_state [HOME_MAX];
  int                     h_idx [HOME_MAX];
  logic [LINE_ADDR_W-1:0] h_line [HOME_MAX];
  int                     h_due [HOME_MAX];
  int                     owed_q [$];
  int                     credit_due_q [$];
  int                     credit_cnt;
  int                     last_retry_due;
  int                     last_credit_due;
  rsp_item_t              rsp_q [$];
  due_item_t              data_q [$];
  due_item_t              chk_q [$];
  due_item_t              delivered_q [$];
  int                     last_delivered_due;

  // Bench state
  int cycle;
  int errors;
  int seq_next;
  int allocs;
  int dones;
  int acks;
  int fails;
  int retries;
  int resends;
  int bogus_sent;
  int beside_sent;
  int holds;
  int last_done_cycle;
  bit bogus_now;
  bit bogus_prev;
  bit req_hold_prev;
  txreq_t req_prev;
  bit req_resend_prev;
  bit replaced;
  bit dsend_hold_prev;
  int dsend_idx_prev;
  int dsend_dbid_prev;
  int ack_streak;
  int ack_streak_max;
  bit [RSP_LANES-1:0] lane_legit;
  rsp_item_t lane_item [RSP_LANES];
  logic [LINE_ADDR_W-1:0] line_pool [NUM_LINES];
  logic [ID_W-1:0] id_pool [NUM_IDS];

  // Report a mismatch
  task automatic fail_check(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic int id_key(input logic [ID_W-1:0] id);
    for (int k = 0; k < NUM_IDS; k++) begin
      if (id_pool[k] == id) begin
        return k;
      end
    end
    return 0;
  endfunction

  // Every older write of the chain counts as sent; a failing one needs its hold clear
  function automatic bit chain_elders_sent(input int idx);
    int key;
    int elder;
    key = m_chain[idx];
    for (int p = 0; p < chain_q[key].size(); p++) begin
      elder = chain_q[key][p];
      if (elder == idx) begin
        return 1'b1;
      end
      if (!m_sent[elder] && !(m_checked[elder] && !m_pass[elder] && !m_hold[elder])) begin
        return 1'b0;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_busy();
    for (int i = 0; i < NUM_WR; i++) begin
      if (m_valid[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Drive the inputs of one cycle
  task automatic drive_inputs();
    int pick;
    alloc_wr     = 1'b0;
    alloc_wr_idx = '0;
    alloc_desc   = '0;
    chk_valid    = 1'b0;
    chk_idx      = '0;
    chk_pass     = 1'b0;
    chk_snoop    = 1'b0;
    wdata_valid  = 1'b0;
    wdata_idx    = '0;
    wdata_full   = 1'b0;
    rsp_valid    = '0;
    rsp          = '0;
    delivered_valid = 1'b0;
    delivered_idx   = '0;
    lane_legit   = '0;
    bogus_now    = 1'b0;

    // Allocate a line
    if (alloc_on && free_valid && (allocs < alloc_target) && chance(alloc_pct)) begin
      alloc_wr             = 1'b1;
      alloc_wr_idx         = free_idx;
      alloc_desc.line      = chance(pool_pct) ? line_pool[$urandom_range(NUM_LINES - 1)] : LINE_ADDR_W'($urandom());
      alloc_desc.id        = one_id ? id_pool[0] : id_pool[$urandom_range(NUM_IDS - 1)];
      alloc_desc.tag       = TAG_W'($urandom());
      alloc_desc.master    = MASTER_W'($urandom());
      alloc_desc.prot      = PROT_W'($urandom());
      alloc_desc.last      = chance(50);
      alloc_desc.bt_idx    = BT_IDX_W'($urandom());
      alloc_desc.aw_seq    = AW_SEQ_W'(allocs);
    end

    // Return the check result two cycles after allocation
    if ((chk_q.size() > 0) && (chk_q[0].due == cycle)) begin
      chk_valid = 1'b1;
      chk_idx   = WR_IDX_W'(chk_q[0].idx);
      chk_pass  = chance(pass_pct);
      chk_snoop = chance(60);
    end

    // Complete one line of data
    pick = -1;
    foreach (data_q[p]) begin
      if ((data_q[p].due <= cycle) && (pick < 0)) begin
        pick = p;
      end
    end
    if (pick >= 0) begin
      wdata_valid = 1'b1;
      wdata_idx   = WR_IDX_W'(data_q[pick].idx);
      wdata_full  = chance(50);
      data_q.delete(pick);
    end

    // Report the last flit of the oldest line sent, as the link does after the home sampled it
    if ((delivered_q.size() > 0) && (delivered_q[0].due <= cycle)) begin
      delivered_valid = 1'b1;
      delivered_idx   = WR_IDX_W'(delivered_q[0].idx);
    end

    // Send up to two home responses
    for (int l = 0; l < RSP_LANES; l++) begin
      pick = -1;
      foreach (rsp_q[p]) begin
        if ((rsp_q[p].due <= cycle) && (pick < 0)) begin
          pick = p;
        end
      end
      if ((pick >= 0) && chance(85)) begin
        lane_legit[l]    = 1'b1;
        lane_item[l]     = rsp_q[pick];
        rsp_valid[l]     = 1'b1;
        rsp[l].kind      = rsp_q[pick].kind;
        rsp[l].cls       = CLASS_WRITE;
        rsp[l].txn_id    = {1'b1, TXN_IDX_W'(rsp_q[pick].idx)};
        rsp[l].dbid      = DBID_W'(rsp_q[pick].dbid);
        rsp[l].err       = rsp_q[pick].err;
        rsp_q.delete(pick);
      end
    end

    // Inject a response for a tracker in the wrong state, at times beside a right one for the
    // same tracker on the other lane
    if ((lane_legit != '0) && (lane_legit != '1) && chance(bogus_pct) && chance(50)) begin
      inject_beside();
    end else if (!lane_legit[1] && chance(bogus_pct)) begin
      inject_bogus();
    end

    req_ready    = chance(ready_pct);
    dsend_ready  = chance(ready_pct);
    ack_ready    = !hold_acks && chance(ready_pct);
    credit_avail = (credit_cnt > 0);
  endtask

  // Pick a tracker whose state makes a response unexpected
  task automatic inject_bogus();
    int        idx;
    rsp_kind_e kind;
    bit        found;
    found = 1'b0;
    for (int tries = 0; (tries < 8) && !found; tries++) begin
      idx = int'($urandom_range(NUM_WR - 1));
      if (lane_legit[0] && (lane_item[0].idx == idx)) begin
        continue;
      end
      if (!m_valid[idx]) begin
        kind  = rsp_kind_e'(chance(50) ? RSP_COMP : (chance(50) ? RSP_WRITE_GRANT : RSP_RETRY));
        found = 1'b1;
      end else if (!m_granted[idx] && !m_out[idx]) begin
        kind  = chance(50) ? RSP_COMP : RSP_WRITE_GRANT;
        found = 1'b1;
      end else if (m_granted[idx] && !m_delivered[idx] && chance(50)) begin
        kind  = RSP_COMP;
        found = 1'b1;
      end else if (m_granted[idx]) begin
        kind  = chance(50) ? RSP_WRITE_GRANT : RSP_RETRY;
        found = 1'b1;
      end else if (m_out[idx] && !m_out_retry[idx]) begin
        kind  = RSP_RETRY;
        found = 1'b1;
      end
    end
    if (found) begin
      rsp_valid[1]     = 1'b1;
      rsp[1].kind      = kind;
      rsp[1].cls       = CLASS_WRITE;
      rsp[1].txn_id    = {1'b1, TXN_IDX_W'(idx)};
      rsp[1].dbid      = DBID_W'($urandom());
      rsp[1].err       = 1'b0;
      bogus_now        = 1'b1;
      bogus_sent++;
    end
  endtask

  // Put a wrong-state response on lane 0 beside the right one on lane 1, or any response on lane 1
  // beside the right one on lane 0. Only the right one may be taken.
  task automatic inject_beside();
    int        lane;
    int        idx;
    rsp_kind_e kind;
    if (lane_legit[1]) begin
      lane = 0;
      idx  = lane_item[1].idx;
      if (lane_item[1].kind == RSP_COMP) begin
        kind = chance(50) ? RSP_WRITE_GRANT : RSP_RETRY;
      end else if (!m_out_retry[idx] && chance(50)) begin
        kind = RSP_RETRY;
      end else begin
        kind = RSP_COMP;
      end
    end else begin
      lane = 1;
      idx  = lane_item[0].idx;
      kind = rsp_kind_e'(chance(50) ? RSP_COMP : (chance(50) ? RSP_WRITE_GRANT : RSP_RETRY));
    end
    rsp_valid[lane]  = 1'b1;
    rsp[lane].kind   = kind;
    rsp[lane].cls    = CLASS_WRITE;
    rsp[lane].txn_id = {1'b1, TXN_IDX_W'(idx)};
    rsp[lane].dbid   = DBID_W'($urandom());
    rsp[lane].err    = 1'b0;
    bogus_now        = 1'b1;
    bogus_sent++;
    beside_sent++;
  endtask

  // Model the hazard CAM lookup in the allocation cycle
  task automatic drive_hold();
    int best;
    hold_valid = 1'b0;
    hold_idx   = '0;
    if (alloc_wr) begin
      best = -1;
      for (int j = 0; j < NUM_WR; j++) begin
        if (m_valid[j] && (m_line[j] == alloc_desc.line) && !m_geq[j] && !geq_vec[j]) begin
          if ((best < 0) || (m_seq[j] > m_seq[best])) begin
            best = j;
          end
        end
      end
      if (best >= 0) begin
        hold_valid = 1'b1;
        hold_idx   = WR_IDX_W'(best);
      end
    end
  endtask

  // Queue a response behind the lane limit
  task automatic push_rsp(input int due, input rsp_kind_e kind, input int idx, input int dbid, input bit err);
    rsp_item_t item;
    item.due  = due;
    item.kind = kind;
    item.idx  = idx;
    item.dbid = dbid;
    item.err  = err;
    rsp_q.push_back(item);
  endtask

  // Home takes a new request or retries it
  task automatic home_request(input int idx, input bit allow_retry);
    int slot;
    slot = -1;
    if (!allow_retry) begin
      for (int h = 0; h < home_num; h++) begin
        if ((h_state[h] == HOME_RESERVED) && (slot < 0)) begin
          slot = h;
        end
      end
      if (slot < 0) begin
        fail_check("resend with no reserved home tracker");
        return;
      end
      credit_cnt--;
    end else if ((owed_q.size() == 0) && !chance(retry_pct)) begin
      for (int h = 0; h < home_num; h++) begin
        if ((h_state[h] == HOME_FREE) && (slot < 0)) begin
          slot = h;
        end
      end
    end
    if (slot < 0) begin
      last_retry_due = (last_retry_due > cycle + 4) ? last_retry_due : cycle + rand_range(4, 12);
      push_rsp(last_retry_due, RSP_RETRY, idx, 0, 1'b0);
      owed_q.push_back(last_retry_due);
      return;
    end
    h_state[slot] = HOME_WAIT;
    h_idx[slot]   = idx;
    h_line[slot]  = m_line[idx];
    h_due[slot]   = cycle + rand_range(2, grant_max);
  endtask

  // Home grants, reserves trackers for owed credits, and delivers credits
  task automatic home_step();
    bit line_busy;
    for (int h = 0; h < home_num; h++) begin
      if ((h_state[h] == HOME_WAIT) && (h_due[h] <= cycle)) begin
        line_busy = 1'b0;
        for (int g = 0; g < home_num; g++) begin
          if ((h_state[g] == HOME_GRANTED) && (h_line[g] == h_line[h])) begin
            line_busy = 1'b1;
          end
        end
        if (!line_busy) begin
          h_state[h] = HOME_GRANTED;
          push_rsp(cycle + 1, RSP_WRITE_GRANT, h_idx[h], h, 1'b0);
        end
      end
    end
    for (int h = 0; h < home_num; h++) begin
      if ((h_state[h] == HOME_FREE) && (owed_q.size() > 0)) begin
        h_state[h] = HOME_RESERVED;
        last_credit_due = (last_credit_due > owed_q[0] + 8) ? last_credit_due : owed_q[0] + rand_range(8, 24);
        if (last_credit_due <= cycle) begin
          last_credit_due = cycle + 1;
        end
        credit_due_q.push_back(last_credit_due);
        void'(owed_q.pop_front());
      end
    end
    while ((credit_due_q.size() > 0) && (credit_due_q[0] <= cycle)) begin
      credit_cnt++;
      void'(credit_due_q.pop_front());
    end
  endtask

  // Check outputs and advance the models at the clock edge
  task automatic sample_and_check();
    int                idx;
    int                key;
    int                done_idx;
    int                done_count;
    bit                any_wait;
    bit                any_unacc;
    logic [NUM_WR-1:0] exp_geq;
    req_op_e           exp_op;
    int                oldest;
    bit                comp_seen;
    bit                comp_err;

    // Status from registered state
    any_wait  = 1'b0;
    any_unacc = 1'b0;
    for (int i = 0; i < NUM_WR; i++) begin
      any_wait  |= m_valid[i] && !m_data[i];
      any_unacc |= m_valid[i] && m_checked[i] && m_pass[i] && !m_granted[i];
    end
    if (busy !== model_busy()) fail_check($sformatf("o_busy %0b, model %0b", busy, model_busy()));
    if (wait_data !== any_wait) fail_check($sformatf("o_wait_data %0b, model %0b", wait_data, any_wait));
    if (unaccepted !== any_unacc) fail_check($sformatf("o_unaccepted %0b, model %0b", unaccepted, any_unacc));
    if (unexpected !== bogus_prev) fail_check($sformatf("o_unexpected %0b, expected %0b", unexpected, bogus_prev));
    bogus_prev = bogus_now;

    // Grant-equivalent events
    exp_geq = '0;
    for (int l = 0; l < RSP_LANES; l++) begin
      if (lane_legit[l] && (lane_item[l].kind == RSP_WRITE_GRANT)) begin
        exp_geq[lane_item[l].idx] = 1'b1;
      end
    end
    for (int i = 0; i < NUM_WR; i++) begin
      if (m_valid[i] && !m_geq[i] && !m_hold[i] &&
          ((m_checked[i] && !m_pass[i]) || (chk_valid && (int'(chk_idx) == i) && !chk_pass))) begin
        exp_geq[i] = 1'b1;
      end
    end
    if (geq_vec !== exp_geq) fail_check($sformatf("o_geq_vec %h, expected %h", geq_vec, exp_geq));

    // Request channel. A held resend stays until taken, and a held new request gives way only to a
    // resend.
    replaced = req_hold_prev && !req_resend_prev && req_valid && req_resend;
    if (req_hold_prev && !replaced && (!req_valid || (req !== req_prev) || (req_resend !== req_resend_prev))) begin
      fail_check("request changed before it was accepted");
    end
    if (req_valid) begin
      idx = int'(req.txn_id[TXN_IDX_W-1:0]);
      if (!req.txn_id[TXN_ID_W-1] || (idx >= NUM_WR) || !m_valid[idx]) begin
        fail_check($sformatf("request for a free tracker, txn %h", req.txn_id));
      end else begin
        if ((req.line !== m_line[idx]) || (req.tag !== m_tag[idx]) || (req.master !== m_master[idx]) ||
            (req.non_secure !== m_ns[idx])) begin
          fail_check($sformatf("request fields wrong for tracker %0d", idx));
        end
        if (req_resend) begin
          if (!m_retried[idx]) fail_check($sformatf("resend of tracker %0d, not retried", idx));
          if (req.allow_retry) fail_check("resend with allow_retry set");
          if (!credit_avail) fail_check("resend without a credit");
          if (!(req_hold_prev && req_resend_prev)) begin
            oldest = -1;
            for (int i = 0; i < NUM_WR; i++) begin
              if (m_valid[i] && m_retried[i] && ((oldest < 0) || (m_seq[i] < m_seq[oldest]))) begin
                oldest = i;
              end
            end
            if (oldest != idx) fail_check($sformatf("credit to tracker %0d, oldest retried is %0d", idx, oldest));
          end
        end else begin
          if (m_sent[idx]) fail_check($sformatf("second first request for tracker %0d", idx));
          if (!req.allow_retry) fail_check("new request without allow_retry");
          if (!(m_checked[idx] && m_pass[idx]) && !(chk_valid && (int'(chk_idx) == idx) && chk_pass)) begin
            fail_check($sformatf("request for tracker %0d that has not passed", idx));
          end
          if (!m_data[idx] && !(wdata_valid && (int'(wdata_idx) == idx))) begin
            fail_check($sformatf("request for tracker %0d before its data", idx));
          end
          if (m_hold[idx]) fail_check($sformatf("request for tracker %0d under a same-line hold", idx));
          if (!chain_elders_sent(idx)) fail_check($sformatf("request for tracker %0d ahead of its chain", idx));
          if (chk_valid && (int'(chk_idx) == idx)) begin
            m_snoop[idx] = chk_snoop;
          end
          if (wdata_valid && (int'(wdata_idx) == idx)) begin
            m_full[idx] = wdata_full;
          end
          exp_op = !m_snoop[idx] ? OP_WRITE_NO_SNOOP : (m_full[idx] ? OP_WRITE_UNIQUE_FULL : OP_WRITE_UNIQUE_PTL);
          if (req.op !== exp_op) fail_check($sformatf("opcode %0d, expected %0d", req.op, exp_op));
        end
      end
    end
    req_hold_prev   = req_valid && !req_ready;
    req_prev        = req;
    req_resend_prev = req_resend;

    // Data send commands
    if (dsend_hold_prev && (!dsend_valid || (int'(dsend_idx) != dsend_idx_prev) || (int'(dsend_dbid) != dsend_dbid_prev))) begin
      fail_check("data send changed before it was accepted");
    end
    // A new offer goes to the oldest granted line whose data is not sent yet
    if (dsend_valid && !dsend_hold_prev) begin
      oldest = -1;
      for (int i = 0; i < NUM_WR; i++) begin
        if (m_valid[i] && m_granted[i] && !m_dsent[i] && ((oldest < 0) || (m_seq[i] < m_seq[oldest]))) begin
          oldest = i;
        end
      end
      if (oldest != int'(dsend_idx)) fail_check($sformatf("data send for tracker %0d, oldest granted is %0d", dsend_idx, oldest));
    end
    if (dsend_valid && dsend_ready) begin
      idx = int'(dsend_idx);
      if (!m_valid[idx] || !m_granted[idx] || m_dsent[idx]) fail_check($sformatf("data send for tracker %0d", idx));
      if (int'(dsend_dbid) != m_dbid[idx]) fail_check($sformatf("data send dbid %0d, expected %0d", dsend_dbid, m_dbid[idx]));
      m_dsent[idx] = 1'b1;
      last_delivered_due = (last_delivered_due >= cycle + 4) ? last_delivered_due + 1 : cycle + rand_range(4, data_max);
      delivered_q.push_back('{due: last_delivered_due, idx: idx});
    end
    dsend_hold_prev = dsend_valid && !dsend_ready;
    dsend_idx_prev  = int'(dsend_idx);
    dsend_dbid_prev = int'(dsend_dbid);

    // The home sends Comp only once it has the line's last flit
    if (delivered_valid) begin
      idx = int'(delivered_idx);
      m_delivered[idx] = 1'b1;
      void'(delivered_q.pop_front());
      push_rsp(cycle + rand_range(1, data_max), RSP_COMP, idx, m_dbid[idx], chance(5));
    end

    // Done events, in chain order
    done_count = 0;
    done_idx   = -1;
    for (int i = 0; i < NUM_WR; i++) begin
      if (done_vec[i]) begin
        done_count++;
        done_idx = i;
      end
    end
    if (done_count > 1) fail_check("o_done_vec not one-hot");
    if (wdone_valid !== (done_count != 0)) fail_check("o_wdone_valid disagrees with o_done_vec");
    if (ack_valid && ack_ready && (done_idx < 0)) fail_check("CompAck accepted with no done event");
    if (done_idx >= 0) begin
      idx = done_idx;
      key = m_chain[idx];
      if (!m_valid[idx]) begin
        fail_check($sformatf("done for free tracker %0d", idx));
      end else begin
        if ((chain_q[key].size() == 0) || (chain_q[key][0] != idx)) fail_check($sformatf("done for tracker %0d out of chain order", idx));
        if (!m_geq[idx]) fail_check($sformatf("done for tracker %0d before grant-equivalent", idx));
        if (int'(wdone_bt_idx) != m_bt[idx]) fail_check("done B table index wrong");
        if (wdone_last !== m_last[idx]) fail_check("done last flag wrong");
        if (m_checked[idx] && !m_pass[idx]) begin
          if (ack_valid && ack_ready) fail_check("CompAck taken in the cycle of a failing done");
          if (!m_data[idx]) fail_check($sformatf("failing tracker %0d done before its data", idx));
          if (wdone_err !== 1'b1) fail_check("failing line done without error");
          fails++;
        end else begin
          if (!(ack_valid && ack_ready)) fail_check($sformatf("tracker %0d done without CompAck", idx));
          // A Comp may be acknowledged in the cycle it reaches the tracker
          comp_seen = m_comp[idx];
          comp_err  = m_comp_err[idx];
          for (int l = 0; l < RSP_LANES; l++) begin
            if (lane_legit[l] && (lane_item[l].kind == RSP_COMP) && (lane_item[l].idx == idx)) begin
              comp_seen = 1'b1;
              comp_err  = lane_item[l].err;
            end
          end
          if (!comp_seen) fail_check($sformatf("CompAck for tracker %0d before Comp", idx));
          if (!m_delivered[idx]) fail_check($sformatf("CompAck for tracker %0d before its last flit", idx));
          if (int'(ack.dbid) != m_dbid[idx]) fail_check("CompAck dbid wrong");
          if (wdone_err !== comp_err) fail_check("done error flag wrong");
          h_state[m_dbid[idx]] = HOME_FREE;
          acks++;
        end
        if (done_seen[m_serial[idx]]) fail_check("write done twice");
        done_seen[m_serial[idx]] = 1'b1;
        void'(chain_q[key].pop_front());
        m_valid[idx] = 1'b0;
        dones++;
        last_done_cycle = cycle;
      end
    end
    if (ack_valid && ack_ready) begin
      ack_streak++;
      if (ack_streak > ack_streak_max) ack_streak_max = ack_streak;
    end else begin
      ack_streak = 0;
    end

    // Request handshake and the home's answer
    if (req_valid && req_ready && m_valid[int'(req.txn_id[TXN_IDX_W-1:0])]) begin
      idx = int'(req.txn_id[TXN_IDX_W-1:0]);
      if (req_resend) begin
        m_retried[idx] = 1'b0;
        resends++;
      end
      m_sent[idx]      = 1'b1;
      m_out[idx]       = 1'b1;
      m_out_retry[idx] = req.allow_retry;
      home_request(idx, req.allow_retry);
    end

    // Responses taken this cycle
    for (int l = 0; l < RSP_LANES; l++) begin
      if (lane_legit[l]) begin
        idx = lane_item[l].idx;
        unique case (lane_item[l].kind)
          RSP_WRITE_GRANT: begin
            m_granted[idx] = 1'b1;
            m_out[idx]     = 1'b0;
            m_dbid[idx]    = lane_item[l].dbid;
          end
          RSP_RETRY: begin
            m_retried[idx] = 1'b1;
            m_out[idx]     = 1'b0;
            retries++;
          end
          RSP_COMP: begin
            m_comp[idx]     = 1'b1;
            m_comp_err[idx] = lane_item[l].err;
          end
          default: ;
        endcase
      end
    end

    // Check and data events
    if (chk_valid) begin
      idx = int'(chk_idx);
      m_checked[idx] = 1'b1;
      m_pass[idx]    = chk_pass;
      m_snoop[idx]   = chk_snoop;
      void'(chk_q.pop_front());
    end
    if (wdata_valid) begin
      m_data[int'(wdata_idx)] = 1'b1;
      m_full[int'(wdata_idx)] = wdata_full;
    end

    // Grant-equivalent clears holds from the next cycle
    for (int j = 0; j < NUM_WR; j++) begin
      if (geq_vec[j]) begin
        m_geq[j] = 1'b1;
        for (int i = 0; i < NUM_WR; i++) begin
          if (m_valid[i] && m_hold[i] && (m_hold_idx[i] == j)) begin
            m_hold[i] = 1'b0;
          end
        end
      end
    end

    // Allocation
    if (alloc_wr) begin
      idx = int'(alloc_wr_idx);
      if (m_valid[idx]) fail_check($sformatf("allocation of busy tracker %0d", idx));
      key = strong_mode ? STRONG_CHAIN : id_key(alloc_desc.id);
      m_valid[idx]     = 1'b1;
      m_seq[idx]       = seq_next++;
      m_serial[idx]    = done_seen.size();
      m_chain[idx]     = key;
      m_line[idx]      = alloc_desc.line;
      m_tag[idx]       = alloc_desc.tag;
      m_master[idx]    = alloc_desc.master;
      m_ns[idx]        = alloc_desc.prot[1];
      m_last[idx]      = alloc_desc.last;
      m_bt[idx]        = int'(alloc_desc.bt_idx);
      m_checked[idx]   = 1'b0;
      m_pass[idx]      = 1'b0;
      m_data[idx]      = 1'b0;
      m_hold[idx]      = hold_valid;
      holds += int'(hold_valid);
      m_hold_idx[idx]  = int'(hold_idx);
      m_geq[idx]       = 1'b0;
      m_sent[idx]      = 1'b0;
      m_out[idx]       = 1'b0;
      m_out_retry[idx] = 1'b0;
      m_retried[idx]   = 1'b0;
      m_granted[idx]   = 1'b0;
      m_dsent[idx]     = 1'b0;
      m_delivered[idx] = 1'b0;
      m_comp[idx]      = 1'b0;
      m_comp_err[idx]  = 1'b0;
      done_seen.push_back(1'b0);
      chain_q[key].push_back(idx);
      chk_q.push_back('{due: cycle + 2, idx: idx});
      data_q.push_back('{due: cycle + rand_range(1, data_max), idx: idx});
      allocs++;
    end

    home_step();
  endtask

  // Print the model state after a stall
  task automatic dump_state();
    for (int i = 0; i < NUM_WR; i++) begin
      if (m_valid[i]) begin
        $display("  trk %0d seq %0d chain %0d line %h chk %0b pass %0b data %0b hold %0b->%0d geq %0b sent %0b out %0b retried %0b gnt %0b dsent %0b dlv %0b comp %0b",
                 i, m_seq[i], m_chain[i], m_line[i], m_checked[i], m_pass[i], m_data[i], m_hold[i], m_hold_idx[i],
                 m_geq[i], m_sent[i], m_out[i], m_retried[i], m_granted[i], m_dsent[i], m_delivered[i], m_comp[i]);
      end
    end
    for (int h = 0; h < home_num; h++) begin
      $display("  home %0d state %0d trk %0d line %h", h, h_state[h], h_idx[h], h_line[h]);
    end
    $display("  owed %0d, credits due %0d, credits %0d, responses queued %0d", owed_q.size(), credit_due_q.size(), credit_cnt, rsp_q.size());
  endtask

  // Run the cycle loop until the phase has drained
  task automatic run_phase(input string name);
    int start_allocs;
    int start_cycle;
    start_allocs    = allocs;
    start_cycle     = cycle;
    alloc_target    = allocs + alloc_target;
    alloc_on        = 1'b1;
    last_done_cycle = cycle;
    $display("[%0d] phase %s: %0d writes, strong %0b", cycle, name, alloc_target - start_allocs, strong_mode);
    while ((allocs < alloc_target) || model_busy() || (rsp_q.size() > 0) || (delivered_q.size() > 0)) begin
      @(posedge clk);
      cycle++;
      #1;
      drive_inputs();
      #1;
      drive_hold();
      #1;
      sample_and_check();
      if (model_busy() && (cycle - last_done_cycle > STALL_LIMIT)) begin
        dump_state();
        $fatal(1, "cycle %0d: no write done for %0d cycles, %0d writes allocated", cycle, STALL_LIMIT, allocs - dones);
      end
      if (cycle > MAX_CYCLES) begin
        $fatal(1, "cycle %0d: watchdog expired", cycle);
      end
      if ((cycle % 5000) == 0) begin
        $display("[%0d] %0d allocated, %0d done, %0d acks, %0d failing, %0d retries", cycle, allocs, dones, acks, fails, retries);
      end
    end
    alloc_on = 1'b0;
    $display("[%0d] phase %s done in %0d cycles", cycle, name, cycle - start_cycle);
  endtask

  // Step idle cycles with all inputs quiet
  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
      #1;
      drive_inputs();
      #1;
      drive_hold();
      #1;
      sample_and_check();
    end
  endtask

  // Hold CompAcks until every Comp is in, then release them together
  task automatic run_ack_rate(input int count);
    int   start_acks;
    bit   all_comp;
    alloc_target = allocs + count;
    alloc_on     = 1'b1;
    hold_acks    = 1'b1;
    start_acks   = acks;
    $display("[%0d] phase ack rate: %0d writes, strong %0b", cycle, count, strong_mode);
    while (1) begin
      @(posedge clk);
      cycle++;
      #1;
      drive_inputs();
      #1;
      drive_hold();
      #1;
      sample_and_check();
      all_comp = (allocs == alloc_target);
      for (int i = 0; i < NUM_WR; i++) begin
        all_comp &= !m_valid[i] || m_comp[i];
      end
      if (all_comp) begin
        break;
      end
      if (cycle > MAX_CYCLES) begin
        $fatal(1, "cycle %0d: watchdog expired in ack rate phase", cycle);
      end
    end
    hold_acks      = 1'b0;
    ready_pct      = 100;
    ack_streak_max = 0;
    while (model_busy()) begin
      @(posedge clk);
      cycle++;
      #1;
      drive_inputs();
      #1;
      drive_hold();
      #1;
      sample_and_check();
      if (cycle > MAX_CYCLES) begin
        $fatal(1, "cycle %0d: watchdog expired in ack rate phase", cycle);
      end
    end
    alloc_on = 1'b0;
    $display("[%0d] ack rate: %0d CompAcks, longest run of back-to-back CompAcks %0d", cycle, acks - start_acks, ack_streak_max);
    if (ack_streak_max != count) begin
      fail_check($sformatf("CompAcks not one a cycle along the chain: run %0d of %0d", ack_streak_max, count));
    end
  endtask

  // Set the phase knobs
  task automatic setup(input int n, input int a_pct, input int p_pct, input int r_pct, input int rdy_pct,
                       input int b_pct, input int homes, input bit mode, input bit single_id);
    alloc_target = n;
    alloc_pct    = a_pct;
    pass_pct     = p_pct;
    retry_pct    = r_pct;
    ready_pct    = rdy_pct;
    bogus_pct    = b_pct;
    home_num     = homes;
    strong_mode       = mode;
    one_id       = single_id;
    pool_pct     = (homes == HOME_MAX) ? 0 : 70;
  endtask

  initial begin
    errors          = 0;
    cycle           = 0;
    seq_next        = 0;
    allocs          = 0;
    dones           = 0;
    acks            = 0;
    fails           = 0;
    retries         = 0;
    resends         = 0;
    bogus_sent      = 0;
    beside_sent     = 0;
    holds           = 0;
    credit_cnt      = 0;
    last_retry_due  = 0;
    last_credit_due = 0;
    last_delivered_due = 0;
    bogus_prev      = 1'b0;
    req_hold_prev   = 1'b0;
    dsend_hold_prev = 1'b0;
    ack_streak      = 0;
    ack_streak_max  = 0;
    alloc_on        = 1'b0;
    hold_acks       = 1'b0;
    grant_max       = 20;
    data_max        = 12;
    for (int i = 0; i < NUM_WR; i++) begin
      m_valid[i] = 1'b0;
    end
    for (int h = 0; h < HOME_MAX; h++) begin
      h_state[h] = HOME_FREE;
    end
    for (int k = 0; k < NUM_LINES; k++) begin
      line_pool[k] = LINE_ADDR_W'(34'h1_0000 + k);
    end
    id_pool[0] = 8'h00;
    id_pool[1] = 8'h5a;
    id_pool[2] = 8'ha3;
    id_pool[3] = 8'hff;
    setup(0, 0, 100, 0, 100, 0, 8, 1'b0, 1'b0);

    // Reset
    alloc_wr    = 1'b0;
    chk_valid   = 1'b0;
    wdata_valid = 1'b0;
    rsp_valid   = '0;
    delivered_valid = 1'b0;
    delivered_idx   = '0;
    req_ready   = 1'b0;
    dsend_ready = 1'b0;
    ack_ready   = 1'b0;
    hold_valid  = 1'b0;
    credit_avail = 1'b0;
    alloc_desc  = '0;
    rsp         = '0;
    repeat (4) @(posedge clk);
    if (req_valid || dsend_valid || ack_valid || wdone_valid || free_valid) begin
      fail_check("valid output high in reset");
    end
    #1 rst_n = 1'b1;
    idle(3);

    // Weak mode, several IDs, retries from a small home
    setup(2500, 60, 85, 15, 80, 3, 8, 1'b0, 1'b0);
    run_phase("weak");

    // Strong mode, one chain for the port
    setup(2000, 60, 85, 15, 80, 3, 8, 1'b1, 1'b0);
    run_phase("strong");

    // Tiny home, heavy retry pressure
    setup(1000, 80, 90, 40, 60, 0, 4, 1'b0, 1'b0);
    run_phase("weak, four home trackers");
    setup(1000, 80, 90, 40, 60, 0, 4, 1'b1, 1'b0);
    run_phase("strong, four home trackers");

    // Many failing lines
    setup(800, 70, 40, 10, 80, 2, 8, 1'b0, 1'b0);
    run_phase("weak, failing lines");

    // Short chains, so tails finish in the cycle a younger line joins
    grant_max = 4;
    data_max  = 4;
    setup(1500, 10, 85, 5, 100, 0, 8, 1'b0, 1'b0);
    run_phase("weak, sparse");
    setup(1500, 15, 85, 5, 100, 0, 8, 1'b1, 1'b0);
    run_phase("strong, sparse");
    grant_max = 20;
    data_max  = 12;

    // Back-to-back CompAcks along one chain
    setup(0, 100, 100, 0, 100, 0, HOME_MAX, 1'b1, 1'b0);
    run_ack_rate(NUM_WR / 2);
    setup(0, 100, 100, 0, 100, 0, HOME_MAX, 1'b0, 1'b1);
    run_ack_rate(NUM_WR / 2);
    idle(5);

    foreach (done_seen[s]) begin
      if (!done_seen[s]) fail_check($sformatf("write %0d never done", s));
    end
    $display("[%0d] totals: %0d writes, %0d done, %0d CompAcks, %0d failing, %0d retries, %0d resends, %0d holds, %0d bad responses (%0d beside a right one)",
             cycle, allocs, dones, acks, fails, retries, resends, holds, bogus_sent, beside_sent);
    if ((errors == 0) && (dones == allocs)) begin
      $display("PASS clb_wr_trk_tb NUM_WR=%0d", NUM_WR);
      $finish;
    end else begin
      $fatal(1, "FAIL clb_wr_trk_tb NUM_WR=%0d: %0d errors", NUM_WR, errors);
    end
  end

endmodule

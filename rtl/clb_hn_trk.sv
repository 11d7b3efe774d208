// Home trackers

module clb_hn_trk
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_onehot_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int NUM_IO = 2,
  parameter int NUM_CPU = 4,
  parameter int NUM_HT = 128,
  parameter int SF_SETS = 2048,
  parameter int SF_WAYS = 8,
  localparam int NUM_PORT = NUM_IO + NUM_CPU,
  localparam int NUM_BUF = NUM_PORT + 1,
  localparam int SET_W = $clog2(SF_SETS),
  localparam int UPPER_W = LINE_ADDR_W - SET_W
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,

  // Allocations from the decision stage
  input  logic                                      i_alloc_valid,
  input  hn_trk_alloc_t                             i_alloc,
  input  logic                                      i_evict_valid,
  input  hn_trk_alloc_t                             i_evict,

  // Line CAM, searched in the tag compare stage
  input  logic                                      i_cam_valid,
  input  logic        [LINE_ADDR_W-1:0]             i_cam_line,
  input  logic        [SF_WAYS-1:0][UPPER_W-1:0]    i_cam_way_upper,
  output hn_link_t                                  o_cam_pred,
  output hn_link_t    [SF_WAYS-1:0]                 o_cam_way_pred,
  output logic        [SF_WAYS-1:0]                 o_cam_rec_ways,

  // Data buffer
  input  logic        [NUM_BUF-1:0]                 i_done_valid,
  input  hn_beat_t    [NUM_BUF-1:0]                 i_done,
  output logic        [NUM_HT-1:0]                  o_buf_clear,
  output logic        [NUM_PORT-1:0][NUM_HT-1:0]    o_wdat_open,

  // CompAcks
  input  logic        [NUM_PORT-1:0]                i_ack_valid,
  input  logic        [NUM_PORT-1:0][HT_IDX_W-1:0]  i_ack_htid,

  // Memory
  output logic                                      o_mrd_valid,
  input  logic                                      i_mrd_ready,
  output hn_mem_req_t                               o_mrd,
  output logic                                      o_mwr_valid,
  input  logic                                      i_mwr_ready,
  output hn_mem_req_t                               o_mwr,
  input  logic                                      i_bresp_valid,
  input  logic        [HT_IDX_W-1:0]                i_bresp_htid,
  input  logic                                      i_bresp_err,

  // Snoops
  output logic                                      o_snp_req_valid,
  input  logic                                      i_snp_req_ready,
  output hn_snp_req_t                               o_snp_req,
  input  logic        [NUM_HT-1:0]                  i_snp_done,
  input  logic        [NUM_HT-1:0]                  i_snp_data,
  input  logic        [NUM_HT-1:0]                  i_snp_dirty,

  // Responses without and with data
  output logic        [NUM_PORT-1:0]                o_nrsp_valid,
  input  logic        [NUM_PORT-1:0]                i_nrsp_ready,
  output hn_rsp_req_t [NUM_PORT-1:0]                o_nrsp,
  output logic        [NUM_PORT-1:0]                o_drsp_valid,
  input  logic        [NUM_PORT-1:0]                i_drsp_ready,
  output hn_rsp_req_t [NUM_PORT-1:0]                o_drsp,
  input  logic        [NUM_PORT-1:0]                i_drsp_done_valid,
  input  logic        [NUM_PORT-1:0][HT_IDX_W-1:0]  i_drsp_done_htid,

  output logic        [NUM_HT-1:0]                  o_end,
  output hn_err_t                                   o_err
);

  localparam int MEM_BUF = NUM_PORT;
  localparam int WAY_W = (SF_WAYS > 1) ? $clog2(SF_WAYS) : 1;

  // Picks: snoop, memory read, memory write, then responses without and with data per port
  localparam int PICK_SNP = 0;
  localparam int PICK_MRD = 1;
  localparam int PICK_MWR = 2;
  localparam int PICK_NRSP = 3;
  localparam int PICK_DRSP = PICK_NRSP + NUM_PORT;
  localparam int NUM_PICK = PICK_DRSP + NUM_PORT;

  // Tracker table
  logic          [NUM_HT-1:0]                  live_r;
  logic          [NUM_HT-1:0]                  tail_r;
  logic          [NUM_HT-1:0]                  rec_r;
  logic          [NUM_HT-1:0]                  pred_valid_r;
  hn_req_t       [NUM_HT-1:0]                  req_r;
  hn_plan_t      [NUM_HT-1:0]                  plan_r;
  logic          [NUM_HT-1:0][HT_IDX_W-1:0]    pred_r;
  logic          [NUM_HT-1:0][WAY_W-1:0]       way_r;
  logic          [NUM_HT-1:0][LINE_ADDR_W-1:0] line;

  // Progress: a request to make, or an answer to wait for
  logic          [NUM_HT-1:0]                  snp_pend_r;
  logic          [NUM_HT-1:0]                  snp_wait_r;
  logic          [NUM_HT-1:0]                  grant_pend_r;
  logic          [NUM_HT-1:0]                  wdat_wait_r;
  logic          [NUM_HT-1:0]                  mrd_pend_r;
  logic          [NUM_HT-1:0]                  mrd_wait_r;
  logic          [NUM_HT-1:0]                  mwr_pend_r;
  logic          [NUM_HT-1:0]                  bresp_wait_r;
  logic          [NUM_HT-1:0]                  rsp_pend_r;
  logic          [NUM_HT-1:0]                  drsp_wait_r;
  logic          [NUM_HT-1:0]                  ack_wait_r;
  logic          [NUM_HT-1:0]                  snp_dirty_r;
  logic          [NUM_HT-1:0]                  mem_err_r;

  logic          [NUM_HT-1:0]                  live_nxt;
  logic          [NUM_HT-1:0]                  tail_nxt;
  logic          [NUM_HT-1:0]                  rec_nxt;
  logic          [NUM_HT-1:0]                  pred_valid_nxt;
  logic          [NUM_HT-1:0]                  snp_pend_nxt;
  logic          [NUM_HT-1:0]                  snp_wait_nxt;
  logic          [NUM_HT-1:0]                  grant_pend_nxt;
  logic          [NUM_HT-1:0]                  wdat_wait_nxt;
  logic          [NUM_HT-1:0]                  mrd_pend_nxt;
  logic          [NUM_HT-1:0]                  mrd_wait_nxt;
  logic          [NUM_HT-1:0]                  mwr_pend_nxt;
  logic          [NUM_HT-1:0]                  bresp_wait_nxt;
  logic          [NUM_HT-1:0]                  rsp_pend_nxt;
  logic          [NUM_HT-1:0]                  drsp_wait_nxt;
  logic          [NUM_HT-1:0]                  ack_wait_nxt;
  logic          [NUM_HT-1:0]                  snp_dirty_nxt;
  logic          [NUM_HT-1:0]                  mem_err_nxt;

  // Allocation and chain state
  logic          [NUM_HT-1:0]                  alloc_req;
  logic          [NUM_HT-1:0]                  alloc_evt;
  logic          [NUM_HT-1:0]                  succ_link;
  logic          [NUM_HT-1:0]                  head;
  logic          [NUM_HT-1:0]                  busy;
  logic          [NUM_HT-1:0]                  ends;
  logic          [NUM_HT-1:0]                  pred_end;
  logic          [NUM_HT-1:0][NUM_PORT-1:0]    port_of;
  logic          [NUM_PORT-1:0][NUM_HT-1:0]    port_trk;

  // Events per tracker
  logic          [NUM_HT-1:0]                  own_done;
  logic          [NUM_HT-1:0]                  own_cancel;
  logic          [NUM_HT-1:0]                  mem_done;
  logic          [NUM_HT-1:0]                  ack_hit;
  logic          [NUM_HT-1:0]                  drsp_done;
  logic          [NUM_HT-1:0]                  bresp_hit;
  logic          [NUM_PORT-1:0]                ack_known;

  // Requests and picks
  logic          [NUM_HT-1:0]                  data_in;
  logic          [NUM_HT-1:0]                  rsp_data;
  logic          [NUM_HT-1:0]                  want_rsp;
  logic          [NUM_HT-1:0]                  want_nrsp;
  logic          [NUM_HT-1:0]                  want_drsp;
  logic          [NUM_PICK-1:0][NUM_HT-1:0]    want;
  logic          [NUM_PICK-1:0][NUM_HT-1:0]    oldest;
  logic          [NUM_PICK-1:0][NUM_HT-1:0]    pick;
  logic          [NUM_PICK-1:0]                pick_valid;
  logic          [NUM_PICK-1:0]                pick_ready;
  logic          [NUM_PICK-1:0][NUM_HT-1:0]    hold_r;
  logic          [NUM_PICK-1:0]                hold_valid_r;
  logic          [NUM_HT-1:0]                  snp_take;
  logic          [NUM_HT-1:0]                  mrd_take;
  logic          [NUM_HT-1:0]                  mwr_take;
  logic          [NUM_HT-1:0]                  nrsp_take;
  logic          [NUM_HT-1:0]                  drsp_take;

  // Payloads
  hn_snp_req_t   [NUM_HT-1:0]                  snp_payload;
  hn_mem_req_t   [NUM_HT-1:0]                  mem_payload;
  hn_rsp_req_t   [NUM_HT-1:0]                  rsp_payload;

  hn_plan_t      [NUM_HT-1:0]                  alloc_plan;
  logic          [NUM_HT-1:0]                  ack_waiting;
  hn_err_t                                     err_r;
  hn_err_t                                     err_nxt;

  // Beat fields the trackers do not look at
  hn_beat_t      [NUM_BUF-1:0]                 unused_done;
  assign unused_done = i_done;

  // Decode the allocations and the links they make
  always_comb begin
    alloc_req = NUM_HT'(onehot_decode(i_alloc_valid, onehot_idx_t'(i_alloc.htid)));
    alloc_evt = NUM_HT'(onehot_decode(i_evict_valid, onehot_idx_t'(i_evict.htid)));
    succ_link = NUM_HT'(onehot_decode(i_alloc_valid && i_alloc.pred.valid, onehot_idx_t'(i_alloc.pred.htid))) |
                NUM_HT'(onehot_decode(i_evict_valid && i_evict.pred.valid, onehot_idx_t'(i_evict.pred.htid)));
    for (int h = 0; h < NUM_HT; h++) begin
      alloc_plan[h] = alloc_req[h] ? i_alloc.plan : i_evict.plan;
    end
  end

  // Map each tracker to its requester's port
  always_comb begin
    for (int h = 0; h < NUM_HT; h++) begin
      line[h] = req_r[h].line;
      for (int p = 0; p < NUM_PORT; p++) begin
        if (p < NUM_IO) begin
          port_of[h][p] = !req_r[h].port.cpu && (req_r[h].port.idx == PORT_IDX_W'(p));
        end else begin
          port_of[h][p] = req_r[h].port.cpu && (req_r[h].port.idx == PORT_IDX_W'(p - NUM_IO));
        end
        port_trk[p][h] = port_of[h][p];
      end
    end
  end

  // Heads act; a head with nothing left to do ends
  always_comb begin
    head = live_r & ~pred_valid_r;
    busy = snp_pend_r | snp_wait_r | grant_pend_r | wdat_wait_r | mrd_pend_r | mrd_wait_r | mwr_pend_r |
           bresp_wait_r | rsp_pend_r | drsp_wait_r | ack_wait_r;
    ends = head & ~busy;
    for (int h = 0; h < NUM_HT; h++) begin
      pred_end[h] = pred_valid_r[h] && onehot_bit(onehot_vec_t'(ends), onehot_idx_t'(pred_r[h]));
    end
  end

  assign o_end = ends;

  // Match buffer completions, CompAcks, data flit ends and B to the trackers
  always_comb begin
    for (int h = 0; h < NUM_HT; h++) begin
      own_done[h]   = 1'b0;
      own_cancel[h] = 1'b0;
      ack_hit[h]    = 1'b0;
      drsp_done[h]  = 1'b0;
      for (int p = 0; p < NUM_PORT; p++) begin
        if (i_done_valid[p] && i_done[p].own && (i_done[p].htid == HT_IDX_W'(h)) && port_of[h][p]) begin
          own_done[h]   = 1'b1;
          own_cancel[h] = i_done[p].cancel;
        end
        if (i_ack_valid[p] && (i_ack_htid[p] == HT_IDX_W'(h)) && port_of[h][p]) begin
          ack_hit[h] = 1'b1;
        end
        if (i_drsp_done_valid[p] && (i_drsp_done_htid[p] == HT_IDX_W'(h))) begin
          drsp_done[h] = 1'b1;
        end
      end
      mem_done[h]  = i_done_valid[MEM_BUF] && (i_done[MEM_BUF].htid == HT_IDX_W'(h));
      bresp_hit[h] = i_bresp_valid && (i_bresp_htid == HT_IDX_W'(h));
    end
    for (int p = 0; p < NUM_PORT; p++) begin
      ack_waiting  = ack_wait_r & port_trk[p];
      ack_known[p] = onehot_bit(onehot_vec_t'(ack_waiting), onehot_idx_t'(i_ack_htid[p]));
    end
  end

  // Form the requests of the heads
  always_comb begin
    for (int h = 0; h < NUM_HT; h++) begin
      rsp_data[h] = plan_r[h].rsp == PRSP_COMP_DATA;
    end
    data_in   = ~snp_pend_r & ~snp_wait_r & ~grant_pend_r & ~wdat_wait_r;
    want_rsp  = head & rsp_pend_r & data_in & ~mrd_pend_r & ~mrd_wait_r;
    want_nrsp = (head & grant_pend_r) | (want_rsp & ~rsp_data);
    want_drsp = want_rsp & rsp_data;

    want[PICK_SNP] = head & snp_pend_r;
    want[PICK_MRD] = head & mrd_pend_r;
    want[PICK_MWR] = head & mwr_pend_r & data_in;
    for (int p = 0; p < NUM_PORT; p++) begin
      want[PICK_NRSP+p] = want_nrsp & port_trk[p];
      want[PICK_DRSP+p] = want_drsp & port_trk[p];
    end
  end

  clb_hn_trk_age #(
    .NUM_HT  (NUM_HT),
    .NUM_PICK(NUM_PICK)
  ) u_age (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc_first (alloc_req),
    .i_alloc_second(alloc_evt),
    .i_req         (want),
    .o_oldest      (oldest)
  );

  // Keep an offer that was not taken, because the units behind hold their inputs stable
  always_comb begin
    pick_ready[PICK_SNP] = i_snp_req_ready;
    pick_ready[PICK_MRD] = i_mrd_ready;
    pick_ready[PICK_MWR] = i_mwr_ready;
    for (int p = 0; p < NUM_PORT; p++) begin
      pick_ready[PICK_NRSP+p] = i_nrsp_ready[p];
      pick_ready[PICK_DRSP+p] = i_drsp_ready[p];
    end
    for (int k = 0; k < NUM_PICK; k++) begin
      pick[k]       = hold_valid_r[k] ? hold_r[k] : oldest[k];
      pick_valid[k] = |pick[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      hold_valid_r <= pick_valid & ~pick_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r <= pick;
  end

  // Record the offers taken
  always_comb begin
    snp_take  = pick[PICK_SNP] & {NUM_HT{i_snp_req_ready}};
    mrd_take  = pick[PICK_MRD] & {NUM_HT{i_mrd_ready}};
    mwr_take  = pick[PICK_MWR] & {NUM_HT{i_mwr_ready}};
    nrsp_take = '0;
    drsp_take = '0;
    for (int p = 0; p < NUM_PORT; p++) begin
      nrsp_take = nrsp_take | (pick[PICK_NRSP+p] & {NUM_HT{i_nrsp_ready[p]}});
      drsp_take = drsp_take | (pick[PICK_DRSP+p] & {NUM_HT{i_drsp_ready[p]}});
    end
  end

  // Build each tracker's offers
  always_comb begin
    for (int h = 0; h < NUM_HT; h++) begin
      snp_payload[h].htid    = HT_IDX_W'(h);
      snp_payload[h].op      = plan_r[h].snp_op;
      snp_payload[h].line    = req_r[h].line;
      snp_payload[h].targets = plan_r[h].snp_targets;

      mem_payload[h].htid       = HT_IDX_W'(h);
      mem_payload[h].line       = req_r[h].line;
      mem_payload[h].user       = {req_r[h].port.cpu, req_r[h].master, req_r[h].tag};
      mem_payload[h].non_secure = req_r[h].non_secure;

      rsp_payload[h].htid   = HT_IDX_W'(h);
      rsp_payload[h].txn_id = req_r[h].txn_id;
      rsp_payload[h].cls    = hop_is_write(req_r[h].op) ? CLASS_WRITE : CLASS_READ;
      if (grant_pend_r[h]) begin
        rsp_payload[h].kind  = RK_WRITE_GRANT;
        rsp_payload[h].state = CS_I;
        rsp_payload[h].err   = 1'b0;
      end else if (rsp_data[h]) begin
        rsp_payload[h].kind  = RK_COMP_DATA;
        rsp_payload[h].state = (plan_r[h].dirty_unique && snp_dirty_r[h]) ? CS_UD : plan_r[h].state;
        rsp_payload[h].err   = mem_err_r[h];
      end else begin
        rsp_payload[h].kind  = RK_COMP;
        rsp_payload[h].state = plan_r[h].state;
        rsp_payload[h].err   = 1'b0;
      end
    end
  end

  // Select the picked offers
  always_comb begin
    o_snp_req = '0;
    o_mrd     = '0;
    o_mwr     = '0;
    o_nrsp    = '0;
    o_drsp    = '0;
    for (int h = 0; h < NUM_HT; h++) begin
      o_snp_req = o_snp_req | (snp_payload[h] & {$bits(hn_snp_req_t){pick[PICK_SNP][h]}});
      o_mrd     = o_mrd | (mem_payload[h] & {$bits(hn_mem_req_t){pick[PICK_MRD][h]}});
      o_mwr     = o_mwr | (mem_payload[h] & {$bits(hn_mem_req_t){pick[PICK_MWR][h]}});
      for (int p = 0; p < NUM_PORT; p++) begin
        o_nrsp[p] = o_nrsp[p] | (rsp_payload[h] & {$bits(hn_rsp_req_t){pick[PICK_NRSP+p][h]}});
        o_drsp[p] = o_drsp[p] | (rsp_payload[h] & {$bits(hn_rsp_req_t){pick[PICK_DRSP+p][h]}});
      end
    end
  end

  assign o_snp_req_valid = pick_valid[PICK_SNP];
  assign o_mrd_valid     = pick_valid[PICK_MRD];
  assign o_mwr_valid     = pick_valid[PICK_MWR];
  assign o_nrsp_valid    = pick_valid[PICK_NRSP+:NUM_PORT];
  assign o_drsp_valid    = pick_valid[PICK_DRSP+:NUM_PORT];

  // Advance each tracker
  always_comb begin
    live_nxt       = live_r;
    tail_nxt       = tail_r;
    rec_nxt        = rec_r;
    pred_valid_nxt = pred_valid_r;
    snp_pend_nxt   = snp_pend_r;
    snp_wait_nxt   = snp_wait_r;
    grant_pend_nxt = grant_pend_r;
    wdat_wait_nxt  = wdat_wait_r;
    mrd_pend_nxt   = mrd_pend_r;
    mrd_wait_nxt   = mrd_wait_r;
    mwr_pend_nxt   = mwr_pend_r;
    bresp_wait_nxt = bresp_wait_r;
    rsp_pend_nxt   = rsp_pend_r;
    drsp_wait_nxt  = drsp_wait_r;
    ack_wait_nxt   = ack_wait_r;
    snp_dirty_nxt  = snp_dirty_r;
    mem_err_nxt    = mem_err_r;
    for (int h = 0; h < NUM_HT; h++) begin
      if (alloc_req[h] || alloc_evt[h]) begin
        live_nxt[h]       = 1'b1;
        tail_nxt[h]       = 1'b1;
        rec_nxt[h]        = alloc_req[h] ? i_alloc.rec : i_evict.rec;
        pred_valid_nxt[h] = alloc_req[h] ? i_alloc.pred.valid : i_evict.pred.valid;
        snp_pend_nxt[h]   = alloc_plan[h].snp_targets != '0;
        snp_wait_nxt[h]   = 1'b0;
        grant_pend_nxt[h] = alloc_plan[h].grant;
        wdat_wait_nxt[h]  = 1'b0;
        mrd_pend_nxt[h]   = alloc_plan[h].mrd == MRD_NOW;
        mrd_wait_nxt[h]   = 1'b0;
        mwr_pend_nxt[h]   = alloc_plan[h].mwr == MWR_DATA;
        bresp_wait_nxt[h] = 1'b0;
        rsp_pend_nxt[h]   = alloc_plan[h].rsp != PRSP_NONE;
        drsp_wait_nxt[h]  = 1'b0;
        ack_wait_nxt[h]   = 1'b0;
        snp_dirty_nxt[h]  = 1'b0;
        mem_err_nxt[h]    = 1'b0;
      end else if (ends[h]) begin
        live_nxt[h]       = 1'b0;
        tail_nxt[h]       = 1'b0;
        rec_nxt[h]        = 1'b0;
        pred_valid_nxt[h] = 1'b0;
      end else begin
        // Chain
        if (succ_link[h]) begin
          tail_nxt[h] = 1'b0;
        end
        if (pred_end[h]) begin
          pred_valid_nxt[h] = 1'b0;
        end

        // Snoops
        if (snp_take[h]) begin
          snp_pend_nxt[h] = 1'b0;
          snp_wait_nxt[h] = 1'b1;
        end
        if (i_snp_done[h] && snp_wait_r[h]) begin
          snp_wait_nxt[h]  = 1'b0;
          snp_dirty_nxt[h] = i_snp_dirty[h];
          if ((plan_r[h].mrd == MRD_NO_SNOOP_DATA) && !i_snp_data[h]) begin
            mrd_pend_nxt[h] = 1'b1;
          end
          if ((plan_r[h].mwr == MWR_DIRTY) && i_snp_dirty[h]) begin
            mwr_pend_nxt[h] = 1'b1;
          end
        end

        // Write grant and the requester's data
        if (nrsp_take[h] && grant_pend_r[h]) begin
          grant_pend_nxt[h] = 1'b0;
          wdat_wait_nxt[h]  = 1'b1;
        end
        if (own_done[h] && wdat_wait_r[h]) begin
          wdat_wait_nxt[h] = 1'b0;
          if (own_cancel[h]) begin
            mwr_pend_nxt[h] = 1'b0;
          end
        end

        // Memory
        if (mrd_take[h]) begin
          mrd_pend_nxt[h] = 1'b0;
          mrd_wait_nxt[h] = 1'b1;
        end
        if (mem_done[h] && mrd_wait_r[h]) begin
          mrd_wait_nxt[h] = 1'b0;
          mem_err_nxt[h]  = i_done[MEM_BUF].err;
        end
        if (mwr_take[h]) begin
          mwr_pend_nxt[h]   = 1'b0;
          bresp_wait_nxt[h] = 1'b1;
        end
        if (bresp_hit[h] && bresp_wait_r[h]) begin
          bresp_wait_nxt[h] = 1'b0;
        end

        // Completion and CompAck
        if ((nrsp_take[h] && !grant_pend_r[h]) || drsp_take[h]) begin
          rsp_pend_nxt[h]  = 1'b0;
          drsp_wait_nxt[h] = drsp_take[h];
          ack_wait_nxt[h]  = plan_r[h].ack;
        end
        if (drsp_done[h] && drsp_wait_r[h]) begin
          drsp_wait_nxt[h] = 1'b0;
        end
        if (ack_hit[h] && ack_wait_r[h]) begin
          ack_wait_nxt[h] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= '0;
      tail_r       <= '0;
      rec_r        <= '0;
      pred_valid_r <= '0;
      snp_pend_r   <= '0;
      snp_wait_r   <= '0;
      grant_pend_r <= '0;
      wdat_wait_r  <= '0;
      mrd_pend_r   <= '0;
      mrd_wait_r   <= '0;
      mwr_pend_r   <= '0;
      bresp_wait_r <= '0;
      rsp_pend_r   <= '0;
      drsp_wait_r  <= '0;
      ack_wait_r   <= '0;
      snp_dirty_r  <= '0;
      mem_err_r    <= '0;
    end else begin
      live_r       <= live_nxt;
      tail_r       <= tail_nxt;
      rec_r        <= rec_nxt;
      pred_valid_r <= pred_valid_nxt;
      snp_pend_r   <= snp_pend_nxt;
      snp_wait_r   <= snp_wait_nxt;
      grant_pend_r <= grant_pend_nxt;
      wdat_wait_r  <= wdat_wait_nxt;
      mrd_pend_r   <= mrd_pend_nxt;
      mrd_wait_r   <= mrd_wait_nxt;
      mwr_pend_r   <= mwr_pend_nxt;
      bresp_wait_r <= bresp_wait_nxt;
      rsp_pend_r   <= rsp_pend_nxt;
      drsp_wait_r  <= drsp_wait_nxt;
      ack_wait_r   <= ack_wait_nxt;
      snp_dirty_r  <= snp_dirty_nxt;
      mem_err_r    <= mem_err_nxt;
    end
  end

  // Store the request, plan, link and way of a new tracker
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < NUM_HT; h++) begin
      if (alloc_req[h] || alloc_evt[h]) begin
        req_r[h]  <= alloc_req[h] ? i_alloc.req : i_evict.req;
        plan_r[h] <= alloc_plan[h];
        pred_r[h] <= alloc_req[h] ? i_alloc.pred.htid : i_evict.pred.htid;
        way_r[h]  <= WAY_W'(alloc_req[h] ? i_alloc.way : i_evict.way);
      end
    end
  end

  assign o_buf_clear = alloc_req | alloc_evt;

  always_comb begin
    for (int p = 0; p < NUM_PORT; p++) begin
      o_wdat_open[p] = wdat_wait_r & port_trk[p];
    end
  end

  // Search the chains and the kept ways for the tag compare stage, leaving out trackers that end now
  clb_hn_trk_cam #(
    .NUM_HT (NUM_HT),
    .SF_SETS(SF_SETS),
    .SF_WAYS(SF_WAYS)
  ) u_cam (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_live         (live_r & ~ends),
    .i_tail         (tail_r),
    .i_rec          (rec_r),
    .i_line         (line),
    .i_way          (way_r),
    .i_key_valid    (i_cam_valid),
    .i_key_line     (i_cam_line),
    .i_key_way_upper(i_cam_way_upper),
    .o_pred         (o_cam_pred),
    .o_way_pred     (o_cam_way_pred),
    .o_rec_ways     (o_cam_rec_ways)
  );

  // Report a failed memory write first, else the lowest port's CompAck that nobody waits for
  always_comb begin
    err_nxt      = '0;
    err_nxt.kind = ERR_NONE;
    for (int p = NUM_PORT - 1; p >= 0; p--) begin
      if (i_ack_valid[p] && !ack_known[p]) begin
        err_nxt.kind = ERR_NO_WAITER;
        err_nxt.port = (p < NUM_IO) ? io_port(p) : cpu_port(p - NUM_IO);
        err_nxt.chan = CH_TXRSP;
        err_nxt.id   = TXN_ID_W'(i_ack_htid[p]);
      end
    end
    if (i_bresp_valid && i_bresp_err) begin
      err_nxt      = '0;
      err_nxt.kind = ERR_MEM_WRITE;
      err_nxt.chan = CH_MEM_B;
      err_nxt.id   = TXN_ID_W'(i_bresp_htid);
      for (int h = 0; h < NUM_HT; h++) begin
        if (bresp_hit[h]) begin
          err_nxt.port = req_r[h].port;
          err_nxt.line = req_r[h].line;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= err_nxt;
    end
  end

  assign o_err = err_r;

`ifndef SYNTHESIS
  logic [NUM_HT-1:0] new_line_live;
  logic [NUM_HT-1:0] evict_way_kept;
  logic [NUM_HT-1:0] link_target;

  assign link_target = live_r & tail_r & ~ends;

  // Live trackers of the line of a new head, and live trackers that keep the victim's way
  always_comb begin
    for (int h = 0; h < NUM_HT; h++) begin
      new_line_live[h]  = live_r[h] && !ends[h] && (req_r[h].line == i_alloc.req.line);
      evict_way_kept[h] = live_r[h] && rec_r[h] && (req_r[h].line[SET_W-1:0] == i_evict.req.line[SET_W-1:0]) &&
        (way_r[h] == WAY_W'(i_evict.way));
    end
  end

  alloc_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((alloc_req | alloc_evt) & live_r) == '0);
  one_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc_valid && !i_alloc.pred.valid) |-> (new_line_live == '0));
  link_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc_valid && i_alloc.pred.valid) |-> (onehot_bit(
    onehot_vec_t'(link_target), onehot_idx_t'(i_alloc.pred.htid)
  ) && (req_r[i_alloc.pred.htid].line == i_alloc.req.line)));
  evict_link_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_evict_valid && i_evict.pred.valid) |-> (onehot_bit(
    onehot_vec_t'(link_target), onehot_idx_t'(i_evict.pred.htid)
  ) && (req_r[i_evict.pred.htid].line == i_evict.req.line)));
  victim_not_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evict_valid |-> (evict_way_kept == '0));
  snp_done_waiting_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_snp_done & ~snp_wait_r) == '0);
  own_done_waiting_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (own_done & ~wdat_wait_r) == '0);
  mem_done_waiting_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mem_done & ~mrd_wait_r) == '0);
  bresp_waiting_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bresp_hit & ~bresp_wait_r) == '0);
  drsp_done_waiting_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drsp_done & ~drsp_wait_r) == '0);
  state_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((busy | tail_r | rec_r | pred_valid_r) & ~live_r) == '0);
  for (genvar h = 0; h < NUM_HT; h++) begin : g_trk_check
    pred_live_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pred_valid_r[h] |-> onehot_bit(
      onehot_vec_t'(live_r), onehot_idx_t'(pred_r[h])
    ));
  end
  for (genvar k = 0; k < NUM_PICK; k++) begin : g_pick_check
    pick_onehot_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick[k]));
    hold_wanted_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r[k] |-> ((hold_r[k] & ~want[k]) == '0));
  end
`endif

endmodule

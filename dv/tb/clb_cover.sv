// Test plan cover points

module clb_cover
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  parameter int NUM_REGIONS = 32,
  localparam int WR_IDX_W = $clog2(NUM_WR),
  localparam int REGION_W = $clog2(NUM_REGIONS)
) (
  input logic i_clk,
  input logic i_rst_n
);

  localparam int REGION_BASE_ADDR = 'h400;
  localparam int REGION_STRIDE_W = 5;
  localparam int NONSECURE_BIT = 1;
  localparam int YOUNGER_GRANTED = 3;

  // Commit states of the region checker
  localparam int COMMIT_WAIT_DATA = 1;
  localparam int COMMIT_DRAIN = 2;

  // Ports of the bridge
  logic                   txreq_valid;
  txreq_t                 txreq;
  logic [RSP_LANES-1:0]   rxrsp_valid;
  rxrsp_t [RSP_LANES-1:0] rxrsp;
  logic                   txrsp_valid;
  txrsp_t                 txrsp;
  logic                   wvalid;
  logic                   wready;
  logic [DATA_W/8-1:0]    wstrb;
  logic                   bvalid;
  logic                   bready;
  logic                   rvalid;
  logic                   rready;
  logic                   apb_done;
  logic                   pwrite;
  logic [APB_ADDR_W-1:0]  paddr;
  logic [PROT_W-1:0]      pprot;
  logic                   pslverr;

  assign txreq_valid = clb_tb.txreq_valid;
  assign txreq       = clb_tb.txreq;
  assign rxrsp_valid = clb_tb.rxrsp_valid;
  assign rxrsp       = clb_tb.rxrsp;
  assign txrsp_valid = clb_tb.txrsp_valid;
  assign txrsp       = clb_tb.txrsp;
  assign wvalid      = clb_tb.wvalid;
  assign wready      = clb_tb.wready;
  assign wstrb       = clb_tb.wstrb;
  assign bvalid      = clb_tb.bvalid;
  assign bready      = clb_tb.bready;
  assign rvalid      = clb_tb.rvalid;
  assign rready      = clb_tb.rready;
  assign apb_done    = clb_tb.psel && clb_tb.penable && clb_tb.pready;
  assign pwrite      = clb_tb.pwrite;
  assign paddr       = clb_tb.paddr;
  assign pprot       = clb_tb.pprot;
  assign pslverr     = clb_tb.pslverr;

  // Internal state
  logic [NUM_WR-1:0]              wr_valid;
  logic [NUM_WR-1:0]              wr_checked;
  logic [NUM_WR-1:0]              wr_pass;
  logic [NUM_WR-1:0]              wr_elder_done;
  logic [NUM_WR-1:0][WR_IDX_W-1:0] wr_elder_idx;
  logic [NUM_RD-1:0]              rd_busy;
  logic                           rd_line_valid;
  logic                           rd_pend;
  logic [1:0]                     commit_state;
  logic                           commit_settled;
  logic                           commit_wait_data;
  logic                           commit_pipe_busy;
  logic                           commit_unaccepted;
  logic                           commit_apply;
  logic                           mode_change;
  logic                           strong_active;
  logic [1:0][7:0]                retry_count;
  logic [RSP_LANES-1:0]           grant_ok;
  logic                           txreq_waiting;
  logic                           txreq_credit;
  logic                           txdat_waiting;
  logic                           txdat_credit;
  logic                           txrsp_waiting;
  logic                           txrsp_credit;
  logic                           alloc_rd;
  logic                           alloc_wr;
  line_desc_t                     alloc_desc;
  logic [NUM_REGIONS-1:0]         alloc_hit;
  logic                           s1_wr;
  logic [NUM_REGIONS-1:0]         s1_hit;

  assign wr_valid          = clb_tb.u_dut.u_wr_trk.valid_r;
  assign wr_checked        = clb_tb.u_dut.u_wr_trk.checked_r;
  assign wr_pass           = clb_tb.u_dut.u_wr_trk.pass_r;
  assign wr_elder_done     = clb_tb.u_dut.u_wr_trk.elder_done_r;
  assign rd_busy           = clb_tb.u_dut.u_rd_trk.busy_r;
  assign rd_line_valid     = clb_tb.u_dut.u_axi_in.u_req.rd_line_valid;
  assign rd_pend           = clb_tb.u_dut.u_axi_in.u_req.o_alloc_rd && clb_tb.u_dut.u_axi_in.u_req.o_alloc_rd_pend;
  assign commit_state      = clb_tb.u_dut.u_check.u_commit.state_r;
  assign commit_settled    = clb_tb.u_dut.u_check.u_commit.settled;
  assign commit_wait_data  = clb_tb.u_dut.u_check.u_commit.i_wr_wait_data;
  assign commit_pipe_busy  = clb_tb.u_dut.u_check.u_commit.i_pipe_busy;
  assign commit_unaccepted = clb_tb.u_dut.u_check.u_commit.i_rd_unaccepted
                             || clb_tb.u_dut.u_check.u_commit.i_wr_unaccepted;
  assign commit_apply      = clb_tb.u_dut.u_check.u_commit.o_apply;
  assign mode_change       = clb_tb.u_dut.u_check.u_commit.i_mode_change;
  assign strong_active     = clb_tb.u_dut.strong_mode;
  assign retry_count[0]    = 8'(clb_tb.u_dut.u_link.u_rsp.retry_cnt_r[CLASS_READ]);
  assign retry_count[1]    = 8'(clb_tb.u_dut.u_link.u_rsp.retry_cnt_r[CLASS_WRITE]);
  assign grant_ok          = clb_tb.u_dut.u_link.u_rsp.lane_grant_ok;
  assign txreq_waiting     = clb_tb.u_dut.u_link.i_rd_req_valid || clb_tb.u_dut.u_link.i_wr_req_valid;
  assign txreq_credit      = clb_tb.u_dut.u_link.txreq_avail;
  assign txdat_waiting     = clb_tb.u_dut.u_link.line_valid_r;
  assign txdat_credit      = clb_tb.u_dut.u_link.txdat_avail;
  assign txrsp_waiting     = clb_tb.u_dut.u_link.i_ack_valid;
  assign txrsp_credit      = clb_tb.u_dut.u_link.txrsp_avail;
  assign alloc_rd          = clb_tb.u_dut.u_check.u_match.i_alloc_rd;
  assign alloc_wr          = clb_tb.u_dut.u_check.u_match.i_alloc_wr;
  assign alloc_desc        = clb_tb.u_dut.u_check.u_match.i_alloc_desc;
  assign alloc_hit         = clb_tb.u_dut.u_check.u_match.hit;
  assign s1_wr             = clb_tb.u_dut.u_check.u_match.s1_wr_r;
  assign s1_hit            = clb_tb.u_dut.u_check.u_match.s1_hit_r;

  for (genvar i = 0; i < NUM_WR; i++) begin : g_elder
    assign wr_elder_idx[i] = clb_tb.u_dut.u_wr_trk.elder_idx_r[i];
  end

  // Find a failing write with a passing elder and a passing younger in its chain
  logic [NUM_WR-1:0] wr_failed;
  logic [NUM_WR-1:0] wr_passed;
  logic [NUM_WR-1:0] passing_younger;
  logic              fail_between;

  always_comb begin
    wr_failed = wr_valid & wr_checked & ~wr_pass;
    wr_passed = wr_valid & wr_checked & wr_pass;
    passing_younger = '0;
    for (int j = 0; j < NUM_WR; j++) begin
      if (wr_passed[j] && !wr_elder_done[j]) begin
        passing_younger[wr_elder_idx[j]] = 1'b1;
      end
    end
    fail_between = 1'b0;
    for (int i = 0; i < NUM_WR; i++) begin
      if (wr_failed[i] && !wr_elder_done[i] && wr_passed[wr_elder_idx[i]] && passing_younger[i]) begin
        fail_between = 1'b1;
      end
    end
  end

  // Stamp write requests at the port and count granted younger writes at each retry
  int unsigned         req_stamp;
  int unsigned         stamp_r [NUM_WR];
  logic [NUM_WR-1:0]   live_r;
  logic [NUM_WR-1:0]   granted_r;
  logic [WR_IDX_W-1:0] dbid_owner_r [256];
  logic [RSP_LANES-1:0] oldest_retried;
  logic                oldest_retried_r;

  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      int unsigned target;
      int younger;
      logic oldest;
      target = 32'(rxrsp[l].txn_id[WR_IDX_W-1:0]);
      younger = 0;
      oldest = live_r[target];
      for (int j = 0; j < NUM_WR; j++) begin
        if (live_r[j] && (j != target)) begin
          if (stamp_r[j] < stamp_r[target]) begin
            oldest = 1'b0;
          end else if (granted_r[j]) begin
            younger++;
          end
        end
      end
      oldest_retried[l] = rxrsp_valid[l] && rxrsp[l].txn_id[TXN_ID_W-1] && (rxrsp[l].kind == RSP_RETRY)
                          && (rxrsp[l].cls == CLASS_WRITE) && oldest && (younger >= YOUNGER_GRANTED);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_stamp        <= 0;
      live_r           <= '0;
      granted_r        <= '0;
      oldest_retried_r <= 1'b0;
    end else begin
      oldest_retried_r <= |oldest_retried;
      if (txreq_valid && op_is_write(txreq.op) && txreq.allow_retry) begin
        stamp_r[txreq.txn_id[WR_IDX_W-1:0]]   <= req_stamp;
        live_r[txreq.txn_id[WR_IDX_W-1:0]]    <= 1'b1;
        granted_r[txreq.txn_id[WR_IDX_W-1:0]] <= 1'b0;
        req_stamp <= req_stamp + 1;
      end
      for (int l = 0; l < RSP_LANES; l++) begin
        if (rxrsp_valid[l] && rxrsp[l].txn_id[TXN_ID_W-1] && (rxrsp[l].kind == RSP_WRITE_GRANT)) begin
          granted_r[rxrsp[l].txn_id[WR_IDX_W-1:0]] <= 1'b1;
          dbid_owner_r[rxrsp[l].dbid] <= rxrsp[l].txn_id[WR_IDX_W-1:0];
        end
      end
      if (txrsp_valid) begin
        live_r[dbid_owner_r[txrsp.dbid]] <= 1'b0;
      end
    end
  end

  // Follow WRAP bursts through the region match
  logic [1:0]                  wrap_open_r;
  logic [1:0][NUM_REGIONS-1:0] wrap_hit_r;
  logic                        wrap_two_regions;
  logic                        alloc_dir;

  assign alloc_dir        = alloc_wr;
  assign wrap_two_regions = (alloc_rd || alloc_wr) && (alloc_desc.burst == BURST_WRAP)
                            && wrap_open_r[alloc_dir] && (alloc_hit != '0)
                            && (wrap_hit_r[alloc_dir] != '0) && (alloc_hit != wrap_hit_r[alloc_dir]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrap_open_r <= '0;
    end else if (alloc_rd || alloc_wr) begin
      wrap_open_r[alloc_dir] <= (alloc_desc.burst == BURST_WRAP) && !alloc_desc.last;
      if (!wrap_open_r[alloc_dir]) begin
        wrap_hit_r[alloc_dir] <= alloc_hit;
      end
    end
  end

  // Region registers written while a write line to that region is in the match pipeline
  logic                region_write;
  logic [REGION_W-1:0] region_index;
  logic                reprogram_busy_region;

  assign region_write = apb_done && pwrite && !pslverr && (paddr >= APB_ADDR_W'(REGION_BASE_ADDR))
                        && ((paddr - APB_ADDR_W'(REGION_BASE_ADDR)) >> REGION_STRIDE_W) < NUM_REGIONS;
  assign region_index = REGION_W'((paddr - APB_ADDR_W'(REGION_BASE_ADDR)) >> REGION_STRIDE_W);
  assign reprogram_busy_region = region_write
                                 && ((alloc_wr && alloc_hit[region_index]) || (s1_wr && s1_hit[region_index]));

  // Traffic in flight, for the reset point
  logic traffic_r;

  always_ff @(posedge i_clk) begin
    traffic_r <= i_rst_n && ((wr_valid != '0) || (rd_busy != '0));
  end

  // Request opcodes
  covergroup txreq_cg @(posedge i_clk);
    op_cp: coverpoint txreq.op iff (i_rst_n && txreq_valid) {
      bins read_once = {OP_READ_ONCE};
      bins read_no_snoop = {OP_READ_NO_SNOOP};
      bins write_unique_full = {OP_WRITE_UNIQUE_FULL};
      bins write_unique_ptl = {OP_WRITE_UNIQUE_PTL};
      bins write_no_snoop = {OP_WRITE_NO_SNOOP};
    }
  endgroup

  txreq_cg txreq_cov = new();

  // Response kinds on each lane
  lane0_retry_c : cover property (@(posedge i_clk) i_rst_n && rxrsp_valid[0] && rxrsp[0].kind == RSP_RETRY);
  lane0_credit_grant_c : cover property (@(posedge i_clk)
    i_rst_n && rxrsp_valid[0] && rxrsp[0].kind == RSP_CREDIT_GRANT);
  lane0_write_grant_c : cover property (@(posedge i_clk)
    i_rst_n && rxrsp_valid[0] && rxrsp[0].kind == RSP_WRITE_GRANT);
  lane0_comp_c : cover property (@(posedge i_clk) i_rst_n && rxrsp_valid[0] && rxrsp[0].kind == RSP_COMP);
  lane1_retry_c : cover property (@(posedge i_clk) i_rst_n && rxrsp_valid[1] && rxrsp[1].kind == RSP_RETRY);
  lane1_credit_grant_c : cover property (@(posedge i_clk)
    i_rst_n && rxrsp_valid[1] && rxrsp[1].kind == RSP_CREDIT_GRANT);
  lane1_write_grant_c : cover property (@(posedge i_clk)
    i_rst_n && rxrsp_valid[1] && rxrsp[1].kind == RSP_WRITE_GRANT);
  lane1_comp_c : cover property (@(posedge i_clk) i_rst_n && rxrsp_valid[1] && rxrsp[1].kind == RSP_COMP);
  two_responses_c : cover property (@(posedge i_clk) i_rst_n && (rxrsp_valid == '1));

  // Retries and credit grants per class
  read_retry_c : cover property (@(posedge i_clk) i_rst_n && (
    (rxrsp_valid[0] && rxrsp[0].kind == RSP_RETRY && rxrsp[0].cls == CLASS_READ)
    || (rxrsp_valid[1] && rxrsp[1].kind == RSP_RETRY && rxrsp[1].cls == CLASS_READ)));
  write_retry_c : cover property (@(posedge i_clk) i_rst_n && (
    (rxrsp_valid[0] && rxrsp[0].kind == RSP_RETRY && rxrsp[0].cls == CLASS_WRITE)
    || (rxrsp_valid[1] && rxrsp[1].kind == RSP_RETRY && rxrsp[1].cls == CLASS_WRITE)));
  read_grant_taken_c : cover property (@(posedge i_clk) i_rst_n && (
    (grant_ok[0] && clb_tb.u_dut.u_link.u_rsp.grant_cls_r[0] == CLASS_READ)
    || (grant_ok[1] && clb_tb.u_dut.u_link.u_rsp.grant_cls_r[1] == CLASS_READ)));
  write_grant_taken_c : cover property (@(posedge i_clk) i_rst_n && (
    (grant_ok[0] && clb_tb.u_dut.u_link.u_rsp.grant_cls_r[0] == CLASS_WRITE)
    || (grant_ok[1] && clb_tb.u_dut.u_link.u_rsp.grant_cls_r[1] == CLASS_WRITE)));
  read_resend_c : cover property (@(posedge i_clk)
    i_rst_n && txreq_valid && !op_is_write(txreq.op) && txreq.op != OP_NONE && !txreq.allow_retry);
  write_resend_c : cover property (@(posedge i_clk)
    i_rst_n && txreq_valid && op_is_write(txreq.op) && !txreq.allow_retry);

  // Write chains
  oldest_retried_c : cover property (@(posedge i_clk) i_rst_n && oldest_retried_r);
  fail_between_c : cover property (@(posedge i_clk) i_rst_n && fail_between);

  // Bursts and strobes
  wrap_two_regions_c : cover property (@(posedge i_clk) i_rst_n && wrap_two_regions);
  zero_strobe_beat_c : cover property (@(posedge i_clk) i_rst_n && wvalid && wready && (wstrb == '0));

  // Region table and commit
  reprogram_busy_region_c : cover property (@(posedge i_clk) i_rst_n && reprogram_busy_region);
  commit_wait_data_c : cover property (@(posedge i_clk)
    i_rst_n && commit_state == 2'(COMMIT_WAIT_DATA) && commit_settled && commit_wait_data);
  commit_wait_credit_c : cover property (@(posedge i_clk)
    i_rst_n && commit_state == 2'(COMMIT_DRAIN) && commit_settled && !commit_pipe_busy && commit_unaccepted
    && (retry_count != '0));
  mode_to_strong_c : cover property (@(posedge i_clk) i_rst_n && commit_apply && mode_change && !strong_active);
  mode_to_weak_c : cover property (@(posedge i_clk) i_rst_n && commit_apply && mode_change && strong_active);

  // Trackers full
  write_trackers_full_c : cover property (@(posedge i_clk) i_rst_n && (wr_valid == '1));
  read_trackers_full_c : cover property (@(posedge i_clk) i_rst_n && (rd_busy == '1));

  // Strong-mode read allocated as pending
  pending_read_c : cover property (@(posedge i_clk) i_rst_n && rd_pend);

  // Link credits exhausted with a flit waiting
  txreq_no_credit_c : cover property (@(posedge i_clk) i_rst_n && txreq_waiting && !txreq_credit);
  txdat_no_credit_c : cover property (@(posedge i_clk) i_rst_n && txdat_waiting && !txdat_credit);
  txrsp_no_credit_c : cover property (@(posedge i_clk) i_rst_n && txrsp_waiting && !txrsp_credit);

  // AXI responses held back
  bready_low_c : cover property (@(posedge i_clk) i_rst_n && bvalid && !bready);
  rready_low_c : cover property (@(posedge i_clk) i_rst_n && rvalid && !rready);

  // PSLVERR causes
  pslverr_nonsecure_c : cover property (@(posedge i_clk) i_rst_n && apb_done && pslverr && pprot[NONSECURE_BIT]);
  pslverr_commit_ctrl_c : cover property (@(posedge i_clk)
    i_rst_n && apb_done && pslverr && !pprot[NONSECURE_BIT] && pwrite && paddr == APB_ADDR_W'('h008));
  pslverr_commit_region_c : cover property (@(posedge i_clk)
    i_rst_n && apb_done && pslverr && !pprot[NONSECURE_BIT] && pwrite && paddr >= APB_ADDR_W'(REGION_BASE_ADDR));

  // Reset with traffic in flight
  reset_in_traffic_c : cover property (@(posedge i_clk) !i_rst_n && traffic_r);

endmodule

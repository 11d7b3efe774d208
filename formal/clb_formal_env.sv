// Formal environment: AXI master, APB master and home node constraints

module clb_formal_env
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  parameter int NUM_IDS = 2,
  parameter int MAX_BEATS = 4,
  parameter int NUM_DBIDS = 8,
  parameter bit BOUNDED = 1'b0,
  parameter bit DATA_TAGS = 1'b0,
  parameter bit HOLD_WDATA = 1'b0,
  parameter bit READS = 1'b1,
  parameter bit WRITES = 1'b1,
  localparam int STRB_W = DATA_W / 8,
  localparam int BEATS_PER_LINE = 512 / DATA_W,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR),
  localparam int FULL_SIZE = $clog2(DATA_W / 8),
  localparam int LINE_SEL_W = 2,
  localparam int OUT_W = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // AXI master
  input logic                  i_awvalid,
  input logic                  o_awready,
  input logic [      ID_W-1:0] i_awid,
  input logic [    ADDR_W-1:0] i_awaddr,
  input logic [     LEN_W-1:0] i_awlen,
  input logic [    SIZE_W-1:0] i_awsize,
  input logic [   BURST_W-1:0] i_awburst,
  input logic [    PROT_W-1:0] i_awprot,
  input logic [    USER_W-1:0] i_awuser,
  input logic                  i_wvalid,
  input logic                  o_wready,
  input logic [    DATA_W-1:0] i_wdata,
  input logic [    STRB_W-1:0] i_wstrb,
  input logic                  i_wlast,
  input logic                  o_bvalid,
  input logic                  i_bready,
  input logic [      ID_W-1:0] o_bid,
  input logic                  i_arvalid,
  input logic                  o_arready,
  input logic [      ID_W-1:0] i_arid,
  input logic [    ADDR_W-1:0] i_araddr,
  input logic [     LEN_W-1:0] i_arlen,
  input logic [    SIZE_W-1:0] i_arsize,
  input logic [   BURST_W-1:0] i_arburst,
  input logic [    PROT_W-1:0] i_arprot,
  input logic [    USER_W-1:0] i_aruser,
  input logic                  o_rvalid,
  input logic                  i_rready,
  input logic [      ID_W-1:0] o_rid,
  input logic                  o_rlast,

  // APB master
  input logic                  i_psel,
  input logic                  i_penable,
  input logic                  i_pwrite,
  input logic [APB_ADDR_W-1:0] i_paddr,
  input logic [APB_DATA_W-1:0] i_pwdata,
  input logic [           3:0] i_pstrb,
  input logic [    PROT_W-1:0] i_pprot,
  input logic                  o_pready,

  // Link
  input logic                          o_txreq_valid,
  input txreq_t                        o_txreq,
  input logic                          i_txreq_lcrd,
  input logic                          o_txdat_valid,
  input txdat_t                        o_txdat,
  input logic                          i_txdat_lcrd,
  input logic                          o_txrsp_valid,
  input txrsp_t                        o_txrsp,
  input logic                          i_txrsp_lcrd,
  input logic   [       RSP_LANES-1:0] i_rxrsp_valid,
  input rxrsp_t [       RSP_LANES-1:0] i_rxrsp,
  input logic   [       RSP_LANES-1:0] o_rxrsp_lcrd,
  input logic                          i_rxdat_valid,
  input rxdat_t                        i_rxdat,
  input logic   [          DATA_W-1:0] i_rxdat_data,
  input logic                          o_rxdat_lcrd,

  // Home state seen by the monitors
  output logic [NUM_WR-1:0][2:0] o_wr_state,
  output logic [NUM_WR-1:0][DBID_W-1:0] o_wr_dbid,
  output logic [NUM_WR-1:0] o_dat_event,
  output logic [NUM_WR-1:0] o_ack_event,
  output logic [NUM_IDS-1:0][OUT_W-1:0] o_ar_out,
  output logic [LCRD_W-1:0] o_txrsp_credits
);

  // Home write tracker states
  localparam logic [2:0] W_IDLE = 3'd0;
  localparam logic [2:0] W_REQ = 3'd1;
  localparam logic [2:0] W_RETRIED = 3'd2;
  localparam logic [2:0] W_GRANTED = 3'd3;
  localparam logic [2:0] W_COMPED = 3'd4;

  // Home read tracker states
  localparam logic [1:0] R_IDLE = 2'd0;
  localparam logic [1:0] R_REQ = 2'd1;
  localparam logic [1:0] R_RETRIED = 2'd2;

  localparam int OWED_W = 4;

  logic started_r = 1'b0;

  // Reset in the first cycle only
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Burst legality at the formal size
  function automatic logic burst_ok(input logic [ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                                    input logic [LEN_W-1:0] len, input logic [SIZE_W-1:0] size,
                                    input logic [BURST_W-1:0] burst);
    logic ok;
    logic [ADDR_W-1:0] size_mask;
    size_mask = (ADDR_W'(1) << size) - ADDR_W'(1);
    ok = (32'(id) < NUM_IDS) && (32'(size) <= FULL_SIZE) && (32'(len) < MAX_BEATS);
    ok = ok && (addr[ADDR_W-1:LINE_OFS_W+LINE_SEL_W] == '0);
    case (burst)
      BURST_FIXED: ok = ok;
      BURST_INCR:  ok = ok;
      BURST_WRAP:  ok = ok && ((len == 8'd1) || (len == 8'd3)) && ((addr & size_mask) == '0);
      default:     ok = 1'b0;
    endcase
    return ok;
  endfunction

  // AW, AR and W hold their payload until accepted. W data may be left free where no check
  // reads it, because a master that breaks only that rule adds behaviour and removes none.
  logic aw_wait_r;
  logic ar_wait_r;
  logic w_wait_r;
  logic [ID_W+ADDR_W+LEN_W+SIZE_W+BURST_W+PROT_W+USER_W-1:0] aw_payload_r;
  logic [ID_W+ADDR_W+LEN_W+SIZE_W+BURST_W+PROT_W+USER_W-1:0] ar_payload_r;
  logic [DATA_W+STRB_W:0] w_payload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r <= 1'b0;
      ar_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
    end else begin
      aw_wait_r <= i_awvalid && !o_awready;
      ar_wait_r <= i_arvalid && !o_arready;
      w_wait_r  <= i_wvalid && !o_wready;
    end
    aw_payload_r <= {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awprot, i_awuser};
    ar_payload_r <= {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arprot, i_aruser};
    w_payload_r  <= {i_wdata, i_wstrb, i_wlast};
  end

  always_comb begin
    if (!i_rst_n) begin
      assume (!i_awvalid);
      assume (!i_arvalid);
      assume (!i_wvalid);
      assume (!i_psel);
    end
    if (aw_wait_r) begin
      assume (i_awvalid);
      assume ({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awprot, i_awuser} == aw_payload_r);
    end
    if (ar_wait_r) begin
      assume (i_arvalid);
      assume ({i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arprot, i_aruser} == ar_payload_r);
    end
    if (w_wait_r) begin
      assume (i_wvalid);
      assume ({i_wstrb, i_wlast} == w_payload_r[STRB_W:0]);
      if (HOLD_WDATA) assume (i_wdata == w_payload_r[DATA_W+STRB_W:STRB_W+1]);
    end
    if (!READS) assume (!i_arvalid);
    if (!WRITES) assume (!i_awvalid);
    if (i_awvalid) assume (burst_ok(i_awid, i_awaddr, i_awlen, i_awsize, i_awburst));
    if (i_arvalid) assume (burst_ok(i_arid, i_araddr, i_arlen, i_arsize, i_arburst));
  end

  // W beats follow their AW, so WLAST is known
  logic [NUM_WR-1:0][LEN_W-1:0] wlen_q;
  logic [WR_IDX_W:0]            wlen_count_r;
  logic [WR_IDX_W-1:0]          wlen_head_r;
  logic [WR_IDX_W-1:0]          wlen_tail_r;
  logic [LEN_W-1:0]             wbeat_r;
  logic                         aw_fire;
  logic                         w_fire;
  logic                         w_burst_end;

  assign aw_fire     = i_awvalid && o_awready;
  assign w_fire      = i_wvalid && o_wready;
  assign w_burst_end = w_fire && i_wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wlen_count_r <= '0;
      wlen_head_r  <= '0;
      wlen_tail_r  <= '0;
      wbeat_r      <= '0;
    end else begin
      wlen_count_r <= wlen_count_r + (WR_IDX_W + 1)'(aw_fire) - (WR_IDX_W + 1)'(w_burst_end);
      if (aw_fire) wlen_tail_r <= wlen_tail_r + 1'b1;
      if (w_burst_end) wlen_head_r <= wlen_head_r + 1'b1;
      if (w_burst_end) wbeat_r <= '0;
      else if (w_fire) wbeat_r <= wbeat_r + 1'b1;
    end
    if (aw_fire) wlen_q[wlen_tail_r] <= i_awlen;
  end

  always_comb begin
    if (i_awvalid) assume (32'(wlen_count_r) < NUM_WR);
    if (i_wvalid) begin
      assume (wlen_count_r != '0);
      assume (i_wlast == (wbeat_r == wlen_q[wlen_head_r]));
    end
  end

  // Outstanding reads per ID
  logic [NUM_IDS-1:0][OUT_W-1:0] ar_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_out_r <= '0;
    end else begin
      for (int n = 0; n < NUM_IDS; n++) begin
        ar_out_r[n] <= ar_out_r[n]
                     + OUT_W'(i_arvalid && o_arready && (32'(i_arid) == n))
                     - OUT_W'(o_rvalid && i_rready && o_rlast && (32'(o_rid) == n));
      end
    end
  end

  always_comb begin
    if (i_arvalid && (32'(i_arid) < NUM_IDS)) assume (ar_out_r[i_arid[0]] < OUT_W'(8));
  end

  assign o_ar_out = ar_out_r;

  // APB setup and access phases
  logic apb_setup_r;
  logic apb_access_r;
  logic [APB_ADDR_W+APB_DATA_W+4+PROT_W:0] apb_payload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_setup_r  <= 1'b0;
      apb_access_r <= 1'b0;
    end else begin
      apb_setup_r  <= i_psel && !i_penable;
      apb_access_r <= i_psel && i_penable && !o_pready;
    end
    apb_payload_r <= {i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot};
  end

  always_comb begin
    if (apb_setup_r || apb_access_r) begin
      assume (i_psel && i_penable);
      assume ({i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot} == apb_payload_r);
    end else begin
      assume (!i_penable);
    end
  end

  // Link credits held by the bridge
  logic [LCRD_W-1:0] txreq_credits_r;
  logic [LCRD_W-1:0] txdat_credits_r;
  logic [LCRD_W-1:0] txrsp_credits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txreq_credits_r <= '0;
      txdat_credits_r <= '0;
      txrsp_credits_r <= '0;
    end else begin
      txreq_credits_r <= txreq_credits_r + LCRD_W'(i_txreq_lcrd) - LCRD_W'(o_txreq_valid);
      txdat_credits_r <= txdat_credits_r + LCRD_W'(i_txdat_lcrd) - LCRD_W'(o_txdat_valid);
      txrsp_credits_r <= txrsp_credits_r + LCRD_W'(i_txrsp_lcrd) - LCRD_W'(o_txrsp_valid);
    end
  end

  always_comb begin
    if (!i_rst_n) begin
      assume (!i_txreq_lcrd && !i_txdat_lcrd && !i_txrsp_lcrd);
      assume (i_rxrsp_valid == '0);
      assume (!i_rxdat_valid);
    end
    if (i_txreq_lcrd) assume (txreq_credits_r - LCRD_W'(o_txreq_valid) != LCRD_W'(LCRD_MAX));
    if (i_txdat_lcrd) assume (txdat_credits_r - LCRD_W'(o_txdat_valid) != LCRD_W'(LCRD_MAX));
    if (i_txrsp_lcrd) assume (txrsp_credits_r - LCRD_W'(o_txrsp_valid) != LCRD_W'(LCRD_MAX));
  end

  assign o_txrsp_credits = txrsp_credits_r;

  // Receive credits held by the home
  logic [RSP_LANES-1:0][2:0] rxrsp_credits_r;
  logic [3:0]                rxdat_credits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxrsp_credits_r <= '0;
      rxdat_credits_r <= '0;
    end else begin
      for (int l = 0; l < RSP_LANES; l++) begin
        rxrsp_credits_r[l] <= rxrsp_credits_r[l] + 3'(o_rxrsp_lcrd[l]) - 3'(i_rxrsp_valid[l]);
      end
      rxdat_credits_r <= rxdat_credits_r + 4'(o_rxdat_lcrd) - 4'(i_rxdat_valid);
    end
  end

  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      if (i_rxrsp_valid[l]) assume (rxrsp_credits_r[l] != '0);
    end
    if (i_rxdat_valid) assume (rxdat_credits_r != '0);
  end

  // Home trackers
  logic [NUM_WR-1:0][2:0]             wr_state_r;
  logic [NUM_WR-1:0]                  wr_allow_r;
  logic [NUM_WR-1:0]                  wr_noretry_r;
  logic [NUM_WR-1:0][NUM_WR-1:0]      wr_older_r;
  logic [NUM_WR-1:0][LINE_ADDR_W-1:0] wr_line_r;
  logic [NUM_WR-1:0][DBID_W-1:0]      wr_dbid_r;
  logic [NUM_WR-1:0][2:0]             wr_beats_r;
  logic [NUM_RD-1:0][1:0]             rd_state_r;
  logic [NUM_RD-1:0]                  rd_allow_r;
  logic [NUM_RD-1:0]                  rd_noretry_r;
  logic [NUM_RD-1:0][NUM_RD-1:0]      rd_older_r;
  logic [NUM_RD-1:0][LINE_ADDR_W-1:0] rd_line_r;
  logic                               rd_cur_valid_r;
  logic [RD_IDX_W-1:0]                rd_cur_idx_r;
  logic [BEAT_NUM_W-1:0]              rd_beat_r;
  logic [1:0][OWED_W-1:0]             owed_r;

  // Decode the bridge flits
  logic                  req_wr;
  logic                  req_rd;
  logic [WR_IDX_W-1:0]   req_wr_idx;
  logic [RD_IDX_W-1:0]   req_rd_idx;
  logic [NUM_WR-1:0]     dat_hit;
  logic [NUM_WR-1:0]     ack_hit;

  assign req_wr     = o_txreq_valid && o_txreq.txn_id[TXN_IDX_W];
  assign req_rd     = o_txreq_valid && !o_txreq.txn_id[TXN_IDX_W];
  assign req_wr_idx = o_txreq.txn_id[WR_IDX_W-1:0];
  assign req_rd_idx = o_txreq.txn_id[RD_IDX_W-1:0];

  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      dat_hit[t] = o_txdat_valid && (wr_state_r[t] == W_GRANTED) && (wr_dbid_r[t] == o_txdat.dbid);
      ack_hit[t] = o_txrsp_valid && (wr_state_r[t] == W_COMPED) && (wr_dbid_r[t] == o_txrsp.dbid);
    end
  end

  // Decode the home responses
  logic [RSP_LANES-1:0] lane_retry;
  logic [RSP_LANES-1:0] lane_credit;
  logic [RSP_LANES-1:0] lane_grant;
  logic [RSP_LANES-1:0] lane_comp;
  logic [RSP_LANES-1:0] lane_wr;
  logic [RSP_LANES-1:0][WR_IDX_W-1:0] lane_wr_idx;
  logic [RSP_LANES-1:0][RD_IDX_W-1:0] lane_rd_idx;

  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      lane_retry[l]  = i_rxrsp_valid[l] && (i_rxrsp[l].kind == RSP_RETRY);
      lane_credit[l] = i_rxrsp_valid[l] && (i_rxrsp[l].kind == RSP_CREDIT_GRANT);
      lane_grant[l]  = i_rxrsp_valid[l] && (i_rxrsp[l].kind == RSP_WRITE_GRANT);
      lane_comp[l]   = i_rxrsp_valid[l] && (i_rxrsp[l].kind == RSP_COMP);
      lane_wr[l]     = i_rxrsp[l].txn_id[TXN_IDX_W];
      lane_wr_idx[l] = i_rxrsp[l].txn_id[WR_IDX_W-1:0];
      lane_rd_idx[l] = i_rxrsp[l].txn_id[RD_IDX_W-1:0];
    end
  end

  // Responses that a home keeping the link rules can send
  always_comb begin
    for (int l = 0; l < RSP_LANES; l++) begin
      if (i_rxrsp_valid[l] && !lane_credit[l]) begin
        assume (i_rxrsp[l].txn_id[TXN_IDX_W-1:0] < (lane_wr[l] ? NUM_WR : NUM_RD));
        assume (i_rxrsp[l].cls == (lane_wr[l] ? CLASS_WRITE : CLASS_READ));
      end
      if (lane_retry[l] && lane_wr[l]) begin
        assume ((wr_state_r[lane_wr_idx[l]] == W_REQ) && wr_allow_r[lane_wr_idx[l]]);
        assume (!wr_noretry_r[lane_wr_idx[l]]);
      end
      if (lane_retry[l] && !lane_wr[l]) begin
        assume ((rd_state_r[lane_rd_idx[l]] == R_REQ) && rd_allow_r[lane_rd_idx[l]]);
        assume (!rd_noretry_r[lane_rd_idx[l]]);
        assume (!(rd_cur_valid_r && (rd_cur_idx_r == lane_rd_idx[l])));
      end
      if (lane_grant[l]) begin
        assume (lane_wr[l] && (wr_state_r[lane_wr_idx[l]] == W_REQ));
        assume (32'(i_rxrsp[l].dbid) < NUM_DBIDS);
        for (int t = 0; t < NUM_WR; t++) begin
          if ((wr_state_r[t] == W_GRANTED) || (wr_state_r[t] == W_COMPED)) begin
            assume (wr_dbid_r[t] != i_rxrsp[l].dbid);
            assume (wr_line_r[t] != wr_line_r[lane_wr_idx[l]]);
          end
        end
      end
      if (lane_comp[l]) begin
        assume (lane_wr[l] && (wr_state_r[lane_wr_idx[l]] == W_GRANTED));
        assume (32'(wr_beats_r[lane_wr_idx[l]]) == BEATS_PER_LINE);
      end
    end

    // Two responses in one cycle are for different transactions
    if ((i_rxrsp_valid == 2'b11) && !lane_credit[0] && !lane_credit[1]) begin
      assume (i_rxrsp[0].txn_id != i_rxrsp[1].txn_id);
    end
    if (lane_grant == 2'b11) begin
      assume (i_rxrsp[0].dbid != i_rxrsp[1].dbid);
      assume (wr_line_r[lane_wr_idx[0]] != wr_line_r[lane_wr_idx[1]]);
    end

    // Retries of one class leave in request order, lane 0 first
    if (lane_retry[0] && lane_retry[1] && (lane_wr[0] == lane_wr[1])) begin
      if (lane_wr[0]) assume (!wr_older_r[lane_wr_idx[1]][lane_wr_idx[0]]);
      else assume (!rd_older_r[lane_rd_idx[1]][lane_rd_idx[0]]);
    end

    // A credit grant answers an earlier or a same-cycle retry
    for (int c = 0; c < 2; c++) begin
      assume ((32'(lane_credit[0] && (i_rxrsp[0].cls == c)) + 32'(lane_credit[1] && (i_rxrsp[1].cls == c)))
           <= (32'(owed_r[c]) + 32'(lane_retry[0] && lane_wr[0] == c) + 32'(lane_retry[1] && lane_wr[1] == c)));
    end
  end

  // Read data: one line at a time, beats in order
  logic [RD_IDX_W-1:0] dat_idx;

  assign dat_idx = i_rxdat.txn_id[RD_IDX_W-1:0];

  always_comb begin
    if (i_rxdat_valid) begin
      assume (!i_rxdat.txn_id[TXN_IDX_W] && (32'(i_rxdat.txn_id[TXN_IDX_W-1:0]) < NUM_RD));
      if (rd_cur_valid_r) begin
        assume (dat_idx == rd_cur_idx_r);
      end else begin
        assume (rd_state_r[dat_idx] == R_REQ);
        for (int l = 0; l < RSP_LANES; l++) begin
          assume (!(lane_retry[l] && !lane_wr[l] && (lane_rd_idx[l] == dat_idx)));
        end
      end
      assume (i_rxdat.beat == rd_beat_r);
      assume (i_rxdat.last == (32'(rd_beat_r) == BEATS_PER_LINE - 1));

      // Tag each beat with its line and beat number where read data is checked. Bursts stay in
      // the lowest lines, so the line select bits name the line.
      if (DATA_TAGS) begin
        assume (i_rxdat_data[LINE_SEL_W-1:0] == rd_line_r[dat_idx][LINE_SEL_W-1:0]);
        assume (i_rxdat_data[LINE_SEL_W+BEAT_NUM_W-1:LINE_SEL_W] == i_rxdat.beat);
      end
    end
  end

  // Home tracker updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r     <= '0;
      rd_state_r     <= '0;
      wr_noretry_r   <= '0;
      rd_noretry_r   <= '0;
      wr_older_r     <= '0;
      rd_older_r     <= '0;
      rd_cur_valid_r <= 1'b0;
      rd_beat_r      <= '0;
      owed_r         <= '0;
    end else begin
      // Requests
      if (req_wr) begin
        wr_state_r[req_wr_idx]   <= W_REQ;
        wr_allow_r[req_wr_idx]   <= o_txreq.allow_retry;
        wr_noretry_r[req_wr_idx] <= 1'b0;
        wr_line_r[req_wr_idx]    <= o_txreq.line;
        for (int t = 0; t < NUM_WR; t++) begin
          wr_older_r[t][req_wr_idx] <= (wr_state_r[t] == W_REQ) && wr_allow_r[t];
          wr_older_r[req_wr_idx][t] <= 1'b0;
        end
      end
      if (req_rd) begin
        rd_state_r[req_rd_idx]   <= R_REQ;
        rd_allow_r[req_rd_idx]   <= o_txreq.allow_retry;
        rd_noretry_r[req_rd_idx] <= 1'b0;
        rd_line_r[req_rd_idx]    <= o_txreq.line;
        for (int t = 0; t < NUM_RD; t++) begin
          rd_older_r[t][req_rd_idx] <= (rd_state_r[t] == R_REQ) && rd_allow_r[t];
          rd_older_r[req_rd_idx][t] <= 1'b0;
        end
      end

      // Responses
      for (int l = 0; l < RSP_LANES; l++) begin
        if (lane_retry[l] && lane_wr[l]) begin
          wr_state_r[lane_wr_idx[l]] <= W_RETRIED;
          for (int t = 0; t < NUM_WR; t++) begin
            if (wr_older_r[t][lane_wr_idx[l]]) wr_noretry_r[t] <= 1'b1;
          end
        end
        if (lane_retry[l] && !lane_wr[l]) begin
          rd_state_r[lane_rd_idx[l]] <= R_RETRIED;
          for (int t = 0; t < NUM_RD; t++) begin
            if (rd_older_r[t][lane_rd_idx[l]]) rd_noretry_r[t] <= 1'b1;
          end
        end
        if (lane_grant[l]) begin
          wr_state_r[lane_wr_idx[l]] <= W_GRANTED;
          wr_dbid_r[lane_wr_idx[l]]  <= i_rxrsp[l].dbid;
          wr_beats_r[lane_wr_idx[l]] <= '0;
        end
        if (lane_comp[l]) wr_state_r[lane_wr_idx[l]] <= W_COMPED;
      end
      for (int c = 0; c < 2; c++) begin
        owed_r[c] <= owed_r[c]
                   + OWED_W'(lane_retry[0] && (lane_wr[0] == c)) + OWED_W'(lane_retry[1] && (lane_wr[1] == c))
                   - OWED_W'(lane_credit[0] && (i_rxrsp[0].cls == c)) - OWED_W'(lane_credit[1] && (i_rxrsp[1].cls == c));
      end

      // Write data and CompAck
      for (int t = 0; t < NUM_WR; t++) begin
        if (dat_hit[t]) wr_beats_r[t] <= wr_beats_r[t] + 1'b1;
        if (ack_hit[t]) wr_state_r[t] <= W_IDLE;
      end

      // Read data
      if (i_rxdat_valid) begin
        if (i_rxdat.last) begin
          rd_cur_valid_r         <= 1'b0;
          rd_beat_r              <= '0;
          rd_state_r[dat_idx]    <= R_IDLE;
        end else begin
          rd_cur_valid_r <= 1'b1;
          rd_cur_idx_r   <= dat_idx;
          rd_beat_r      <= rd_beat_r + 1'b1;
        end
      end
    end
  end

  assign o_wr_state = wr_state_r;
  assign o_wr_dbid  = wr_dbid_r;

  assign o_dat_event = dat_hit;
  assign o_ack_event = ack_hit;

  // Home bounds for the response-time properties
  always_comb begin
    if (BOUNDED) begin
      if (txrsp_credits_r == '0) assume (i_txrsp_lcrd);
    end
  end

endmodule

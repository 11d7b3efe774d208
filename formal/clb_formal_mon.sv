// Formal monitors for the six top-level properties

module clb_formal_mon
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  parameter int NUM_REGIONS = 2,
  parameter int NUM_IDS = 2,
  parameter int ACK_BOUND = 8,
  localparam int BEATS_PER_LINE = 512 / DATA_W,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR),
  localparam int FULL_SIZE = $clog2(DATA_W / 8),
  localparam int LIMIT_W = LINE_ADDR_W + 1,
  localparam int LINE_SEL_W = 2,
  localparam int OUT_W = 4,
  localparam int WAIT_W = 6
) (
  input logic i_clk,
  input logic i_rst_n,

  // Symbolic choice of the tracked write line and read burst
  input logic i_pick_wr,
  input logic i_pick_ar,

  // AXI ports
  input logic                i_awvalid,
  input logic                o_awready,
  input logic [    ID_W-1:0] i_awid,
  input logic                o_bvalid,
  input logic                i_bready,
  input logic [    ID_W-1:0] o_bid,
  input logic                i_arvalid,
  input logic                o_arready,
  input logic [    ID_W-1:0] i_arid,
  input logic [  ADDR_W-1:0] i_araddr,
  input logic [   LEN_W-1:0] i_arlen,
  input logic [  SIZE_W-1:0] i_arsize,
  input logic [ BURST_W-1:0] i_arburst,
  input logic                o_rvalid,
  input logic                i_rready,
  input logic [    ID_W-1:0] o_rid,
  input logic [  DATA_W-1:0] o_rdata,
  input logic [  RESP_W-1:0] o_rresp,
  input logic                o_rlast,

  // Link ports
  input logic   o_txreq_valid,
  input txreq_t o_txreq,
  input logic   o_txdat_valid,
  input txdat_t o_txdat,
  input logic   o_txrsp_valid,
  input txrsp_t o_txrsp,

  // Allocation bus and active table inside the bridge
  input logic                                    i_alloc_rd,
  input logic                                    i_alloc_wr,
  input logic [                    RD_IDX_W-1:0] i_alloc_rd_idx,
  input logic [                    WR_IDX_W-1:0] i_alloc_wr_idx,
  input line_desc_t                              i_alloc_desc,
  input logic                                    i_strong,
  input logic [NUM_REGIONS-1:0]                  i_region_enable,
  input logic [NUM_REGIONS-1:0]                  i_region_secure,
  input logic [NUM_REGIONS-1:0][      TAG_W-1:0] i_region_tag,
  input logic [NUM_REGIONS-1:0][NUM_MASTERS-1:0] i_region_mask,
  input logic [NUM_REGIONS-1:0][LINE_ADDR_W-1:0] i_region_base,
  input logic [NUM_REGIONS-1:0][    LIMIT_W-1:0] i_region_limit,

  // Home state
  input logic [NUM_WR-1:0][2:0]        i_wr_state,
  input logic [NUM_WR-1:0]             i_dat_event,
  input logic [NUM_WR-1:0]             i_ack_event,
  input logic [NUM_IDS-1:0][OUT_W-1:0] i_ar_out
);

  localparam logic [2:0] W_GRANTED = 3'd3;
  localparam logic [2:0] W_COMPED = 3'd4;

  // Region rules of the specification
  function automatic logic line_pass(input logic [LINE_ADDR_W-1:0] line, input logic [MASTER_W-1:0] master,
                                     input logic [TAG_W-1:0] tag, input logic nonsecure, input logic write);
    logic any_hit;
    logic any_fail;
    logic hit;
    any_hit  = 1'b0;
    any_fail = 1'b0;
    for (int n = 0; n < NUM_REGIONS; n++) begin
      hit = i_region_enable[n] && (line >= i_region_base[n]) && ({1'b0, line} < i_region_limit[n]);
      if (hit) begin
        any_hit = 1'b1;
        if (i_region_secure[n] && nonsecure) any_fail = 1'b1;
        if (!i_region_mask[n][master]) any_fail = 1'b1;
        if (write && (i_region_tag[n] < tag)) any_fail = 1'b1;
        if (!write && (tag < i_region_tag[n])) any_fail = 1'b1;
      end
    end
    return any_hit ? !any_fail : (!write || (tag == '0));
  endfunction

  logic alloc_pass;
  logic alloc_id;

  assign alloc_pass = line_pass(i_alloc_desc.line, i_alloc_desc.master, i_alloc_desc.tag, i_alloc_desc.prot[1],
                                i_alloc_wr);
  assign alloc_id   = i_alloc_desc.id[0];

  // Port events
  logic                req_wr;
  logic                req_rd;
  logic [WR_IDX_W-1:0] req_wr_idx;
  logic [RD_IDX_W-1:0] req_rd_idx;
  logic                aw_fire;
  logic                b_fire;
  logic                ar_fire;
  logic                r_fire;

  assign req_wr     = o_txreq_valid && o_txreq.txn_id[TXN_IDX_W];
  assign req_rd     = o_txreq_valid && !o_txreq.txn_id[TXN_IDX_W];
  assign req_wr_idx = o_txreq.txn_id[WR_IDX_W-1:0];
  assign req_rd_idx = o_txreq.txn_id[RD_IDX_W-1:0];
  assign aw_fire    = i_awvalid && o_awready;
  assign b_fire     = o_bvalid && i_bready;
  assign ar_fire    = i_arvalid && o_arready;
  assign r_fire     = o_rvalid && i_rready;

  // Lines in the trackers, as the checker saw them
  logic [NUM_WR-1:0]                  wr_busy_r;
  logic [NUM_WR-1:0]                  wr_id_r;
  logic [NUM_WR-1:0]                  wr_fail_r;
  logic [NUM_WR-1:0][LINE_ADDR_W-1:0] wr_line_r;
  logic [NUM_WR-1:0][TAG_W-1:0]       wr_tag_r;
  logic [NUM_WR-1:0][MASTER_W-1:0]    wr_master_r;
  logic [NUM_WR-1:0]                  wr_nonsecure_r;
  logic [NUM_RD-1:0][LINE_ADDR_W-1:0] rd_line_r;
  logic [NUM_RD-1:0][TAG_W-1:0]       rd_tag_r;
  logic [NUM_RD-1:0][MASTER_W-1:0]    rd_master_r;
  logic [NUM_RD-1:0]                  rd_nonsecure_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r <= '0;
      wr_fail_r <= '0;
    end else begin
      for (int t = 0; t < NUM_WR; t++) begin
        if (i_ack_event[t]) wr_busy_r[t] <= 1'b0;
      end
      if (i_alloc_wr) begin
        wr_busy_r[i_alloc_wr_idx] <= alloc_pass;
        wr_fail_r[i_alloc_wr_idx] <= !alloc_pass;
      end
    end
    if (i_alloc_wr) begin
      wr_id_r[i_alloc_wr_idx]        <= alloc_id;
      wr_line_r[i_alloc_wr_idx]      <= i_alloc_desc.line;
      wr_tag_r[i_alloc_wr_idx]       <= i_alloc_desc.tag;
      wr_master_r[i_alloc_wr_idx]    <= i_alloc_desc.master;
      wr_nonsecure_r[i_alloc_wr_idx] <= i_alloc_desc.prot[1];
    end
    if (i_alloc_rd) begin
      rd_line_r[i_alloc_rd_idx]      <= i_alloc_desc.line;
      rd_tag_r[i_alloc_rd_idx]       <= i_alloc_desc.tag;
      rd_master_r[i_alloc_rd_idx]    <= i_alloc_desc.master;
      rd_nonsecure_r[i_alloc_rd_idx] <= i_alloc_desc.prot[1];
    end
  end

  // Tracked write line and its chain elders
  logic              track_used_r;
  logic              track_valid_r;
  logic [WR_IDX_W-1:0] track_idx_r;
  logic [NUM_WR-1:0] track_elders_r;
  logic              track_strong_r;
  logic              track_had_elders_r;
  logic [WAIT_W-1:0] track_wait_r;
  logic [NUM_WR-1:0] chain_elders;
  logic              track_ack;
  logic              track_ready;

  always_comb begin
    for (int t = 0; t < NUM_WR; t++) begin
      chain_elders[t] = wr_busy_r[t] && (i_strong || (wr_id_r[t] == alloc_id)) && !i_ack_event[t];
    end
  end

  assign track_ack   = track_valid_r && i_ack_event[track_idx_r];
  assign track_ready = track_valid_r && (i_wr_state[track_idx_r] == W_COMPED) && (track_elders_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_used_r  <= 1'b0;
      track_valid_r <= 1'b0;
      track_wait_r  <= '0;
    end else begin
      if (i_alloc_wr && i_pick_wr && !track_used_r) begin
        track_used_r       <= 1'b1;
        track_valid_r      <= alloc_pass;
        track_idx_r        <= i_alloc_wr_idx;
        track_elders_r     <= chain_elders;
        track_strong_r     <= i_strong;
        track_had_elders_r <= (chain_elders != '0);
      end else begin
        track_elders_r <= track_elders_r & ~i_ack_event;
      end
      if (track_ack) track_valid_r <= 1'b0;
      if (track_ready && !track_ack) track_wait_r <= track_wait_r + 1'b1;
    end
  end

  // Outstanding writes per ID
  logic [NUM_IDS-1:0][OUT_W-1:0] aw_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_out_r <= '0;
    end else begin
      for (int n = 0; n < NUM_IDS; n++) begin
        aw_out_r[n] <= aw_out_r[n] + OUT_W'(aw_fire && (32'(i_awid) == n)) - OUT_W'(b_fire && (32'(o_bid) == n));
      end
    end
  end

  // Tracked read burst
  logic                  rtrack_used_r;
  logic                  rtrack_valid_r;
  logic                  rtrack_id_r;
  logic [OUT_W-1:0]      rtrack_before_r;
  logic [LEN_W-1:0]      rtrack_len_r;
  logic [LEN_W-1:0]      rtrack_beat_r;
  logic [ADDR_W-1:0]     rtrack_addr_r;
  logic [BURST_W-1:0]    rtrack_burst_r;
  logic                  rtrack_r_hit;
  logic                  rtrack_r_own;
  logic [ADDR_W-1:0]     rtrack_next_addr;

  assign rtrack_r_hit = rtrack_valid_r && r_fire && (o_rid[0] == rtrack_id_r) && (32'(o_rid) < NUM_IDS);
  assign rtrack_r_own = rtrack_r_hit && (rtrack_before_r == '0);
  assign rtrack_next_addr = {rtrack_addr_r[ADDR_W-1:PAGE_OFS_W],
                             next_beat_addr(rtrack_addr_r[PAGE_OFS_W-1:0], SIZE_W'(FULL_SIZE),
                                            rtrack_len_r[WRAP_LEN_W-1:0], axi_burst_e'(rtrack_burst_r))};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rtrack_used_r  <= 1'b0;
      rtrack_valid_r <= 1'b0;
    end else begin
      if (ar_fire && i_pick_ar && !rtrack_used_r && (32'(i_arsize) == FULL_SIZE)) begin
        rtrack_used_r   <= 1'b1;
        rtrack_valid_r  <= 1'b1;
        rtrack_id_r     <= i_arid[0];
        rtrack_before_r <= i_ar_out[i_arid[0]] - OUT_W'(r_fire && o_rlast && (o_rid == i_arid));
        rtrack_len_r    <= i_arlen;
        rtrack_beat_r   <= '0;
        rtrack_addr_r   <= i_araddr;
        rtrack_burst_r  <= i_arburst;
      end
      if (rtrack_r_hit && !rtrack_r_own && o_rlast) rtrack_before_r <= rtrack_before_r - 1'b1;
      if (rtrack_r_own) begin
        rtrack_beat_r <= rtrack_beat_r + 1'b1;
        rtrack_addr_r <= rtrack_next_addr;
        if (o_rlast) rtrack_valid_r <= 1'b0;
      end
    end
  end

  // Reachability targets
  logic reach_order_weak;
  logic reach_order_strong;
  logic reach_fail;
  logic reach_resp_wr;
  logic reach_resp_rd;
  logic reach_rorder;
  logic reach_rorder_own;
  logic reach_tag_wr;
  logic reach_tag_rd;
  logic reach_ack_time;
  logic rtrack_had_older_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rtrack_had_older_r <= 1'b0;
    else if (ar_fire && i_pick_ar && !rtrack_used_r && (32'(i_arsize) == FULL_SIZE))
      rtrack_had_older_r <= (i_ar_out[i_arid[0]] != '0);
  end

  assign reach_order_weak   = track_valid_r && (i_wr_state[track_idx_r] == W_COMPED) && (track_elders_r != '0)
                           && !track_strong_r;
  assign reach_order_strong = track_valid_r && (i_wr_state[track_idx_r] == W_COMPED) && (track_elders_r != '0)
                           && track_strong_r;
  assign reach_fail         = req_wr && (wr_fail_r != '0) && !wr_fail_r[req_wr_idx];
  assign reach_resp_wr      = b_fire && (aw_out_r[o_bid[0]] == OUT_W'(2));
  assign reach_resp_rd      = r_fire && o_rlast && (i_ar_out[o_rid[0]] == OUT_W'(2));
  assign reach_rorder_own   = rtrack_r_own && o_rlast && (rtrack_len_r != '0) && (o_rresp == RESP_OKAY);
  assign reach_rorder       = rtrack_r_own && o_rlast && rtrack_had_older_r && (o_rresp == RESP_OKAY);
  assign reach_tag_wr       = req_wr && (o_txreq.tag != '0);
  assign reach_tag_rd       = req_rd && (o_txreq.tag != '0);
  assign reach_ack_time     = track_ack && (track_wait_r != '0);

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROP_ORDER
      // CompAcks leave in chain order
      if (o_txrsp_valid) assert (i_ack_event != '0);
      if (track_ack) assert (track_elders_r == '0);
      cover (track_ack && track_had_elders_r && !track_strong_r);
      cover (track_ack && track_had_elders_r && track_strong_r);
`endif

`ifdef CLB_PROP_FAIL
      // A failing write sends nothing downstream
      if (req_wr) assert (!wr_fail_r[req_wr_idx]);
      if (o_txdat_valid) assert (i_dat_event != '0);
      for (int t = 0; t < NUM_WR; t++) begin
        if (i_dat_event[t]) assert (!wr_fail_r[t]);
      end
      cover (i_alloc_wr && !alloc_pass);
      cover (wr_fail_r != '0 && req_wr);
`endif

`ifdef CLB_PROP_RESP
      // Responses only for accepted bursts, at most one each
      if (b_fire) begin
        assert (32'(o_bid) < NUM_IDS);
        assert (aw_out_r[o_bid[0]] != '0);
      end
      if (o_rvalid) begin
        assert (32'(o_rid) < NUM_IDS);
        assert (i_ar_out[o_rid[0]] != '0);
      end
      cover (b_fire && (aw_out_r[o_bid[0]] == OUT_W'(2)));
      cover (r_fire && o_rlast && (i_ar_out[o_rid[0]] == OUT_W'(2)));
`endif

`ifdef CLB_PROP_RORDER
      // Each ID's read data returns in AR order
      if (rtrack_r_own) begin
        assert (o_rlast == (rtrack_beat_r == rtrack_len_r));
        if (o_rresp == RESP_OKAY) begin
          assert (o_rdata[LINE_SEL_W-1:0] == rtrack_addr_r[LINE_OFS_W+LINE_SEL_W-1:LINE_OFS_W]);
          assert (o_rdata[LINE_SEL_W+BEAT_NUM_W-1:LINE_SEL_W] == BEAT_NUM_W'(rtrack_addr_r[LINE_OFS_W-1:FULL_SIZE]));
        end
      end
      cover (rtrack_r_own && o_rlast && (rtrack_len_r != '0) && (o_rresp == RESP_OKAY));
      cover (rtrack_r_hit && !rtrack_r_own && o_rlast);
`endif

`ifdef CLB_PROP_TAG
      // Every request carries the tag its line was checked with
      if (req_wr) begin
        assert (o_txreq.tag == wr_tag_r[req_wr_idx]);
        assert (o_txreq.line == wr_line_r[req_wr_idx]);
        assert (o_txreq.master == wr_master_r[req_wr_idx]);
        assert (o_txreq.non_secure == wr_nonsecure_r[req_wr_idx]);
        assert (op_is_write(o_txreq.op));
      end
      if (req_rd) begin
        assert (o_txreq.tag == rd_tag_r[req_rd_idx]);
        assert (o_txreq.line == rd_line_r[req_rd_idx]);
        assert (o_txreq.master == rd_master_r[req_rd_idx]);
        assert (o_txreq.non_secure == rd_nonsecure_r[req_rd_idx]);
        assert (!op_is_write(o_txreq.op) && (o_txreq.op != OP_NONE));
      end
      cover (req_wr && (o_txreq.tag != '0));
      cover (req_rd && (o_txreq.tag != '0));
`endif

`ifdef CLB_REACH
      // Reachability: each check fails once the environment reaches the state a property is about
      assert (!(`CLB_REACH));
`endif

`ifdef CLB_PROP_ACK_TIME
      // A write whose elders are acknowledged is acknowledged in time
      if (track_ready) assert (32'(track_wait_r) < ACK_BOUND);
      cover (track_ack && track_had_elders_r);
`endif
    end
  end

endmodule

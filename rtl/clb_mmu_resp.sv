// System MMU response path

module clb_mmu_resp
  import clb_mmu_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int ID_W = 8,
  parameter int NUM_ERR = 16
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Downstream B
  input  logic              i_m_bvalid,
  output logic              o_m_bready,
  input  logic [ID_W-1:0]   i_m_bid,
  input  logic [RESP_W-1:0] i_m_bresp,

  // Downstream R
  input  logic              i_m_rvalid,
  output logic              o_m_rready,
  input  logic [ID_W-1:0]   i_m_rid,
  input  logic [DATA_W-1:0] i_m_rdata,
  input  logic [RESP_W-1:0] i_m_rresp,
  input  logic              i_m_rlast,

  // Upstream B
  output logic              o_bvalid,
  input  logic              i_bready,
  output logic [ID_W-1:0]   o_bid,
  output logic [RESP_W-1:0] o_bresp,

  // Upstream R
  output logic              o_rvalid,
  input  logic              i_rready,
  output logic [ID_W-1:0]   o_rid,
  output logic [DATA_W-1:0] o_rdata,
  output logic [RESP_W-1:0] o_rresp,
  output logic              o_rlast,

  // Faulting reads
  input  logic              i_rerr_valid,
  output logic              o_rerr_ready,
  input  logic [ID_W-1:0]   i_rerr_id,
  input  logic [LEN_W-1:0]  i_rerr_len,

  // Faulting writes
  input  logic              i_werr_valid,
  output logic              o_werr_ready,
  input  logic [ID_W-1:0]   i_werr_id,
  input  logic              i_drop_done,

  // Upstream responses sent
  output logic              o_ar_done_valid,
  output logic [ID_W-1:0]   o_ar_done_id,
  output logic              o_aw_done_valid,
  output logic [ID_W-1:0]   o_aw_done_id
);

  localparam int PTR_W = (NUM_ERR > 1) ? $clog2(NUM_ERR) : 1;
  localparam int CNT_W = $clog2(NUM_ERR + 1);

  // Each dropped burst has its write error queued with its drop decision or later, so at most the
  // queue's worth plus the decision FIFO's worth of WLASTs can wait for their errors.
  localparam int DROP_MAX = 2 * NUM_ERR;
  localparam int DROP_CNT_W = $clog2(DROP_MAX + 1);

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [RESP_W-1:0] resp;
  } b_beat_t;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    logic [RESP_W-1:0] resp;
    logic              last;
  } r_beat_t;

  // Read error queue
  logic [NUM_ERR-1:0][ID_W-1:0]  rq_id_r;
  logic [NUM_ERR-1:0][LEN_W-1:0] rq_len_r;
  logic [PTR_W-1:0]              rq_wr_ptr_r;
  logic [PTR_W-1:0]              rq_rd_ptr_r;
  logic [CNT_W-1:0]              rq_count_r;
  logic                          rq_push;
  logic                          rq_pop;
  logic [ID_W-1:0]               rq_head_id;
  logic [LEN_W-1:0]              rq_head_len;
  logic [LEN_W-1:0]              rq_beat_r;

  // Write error queue and dropped WLASTs not yet answered
  logic [NUM_ERR-1:0][ID_W-1:0]  wq_id_r;
  logic [PTR_W-1:0]              wq_wr_ptr_r;
  logic [PTR_W-1:0]              wq_rd_ptr_r;
  logic [CNT_W-1:0]              wq_count_r;
  logic                          wq_push;
  logic                          wq_pop;
  logic [ID_W-1:0]               wq_head_id;
  logic [DROP_CNT_W-1:0]         drop_count_r;

  // R arbitration and output stage
  logic                          local_r_valid;
  logic                          local_r_last;
  logic                          r_prefer_local_r;
  logic                          r_dn_take;
  logic                          r_local_take;
  logic                          r_push;
  logic                          r_slice_ready;
  r_beat_t                       r_in;
  r_beat_t                       r_out;

  // B arbitration and output stage
  logic                          local_b_valid;
  logic                          b_prefer_local_r;
  logic                          b_dn_take;
  logic                          b_local_take;
  logic                          b_push;
  logic                          b_slice_ready;
  b_beat_t                       b_in;
  b_beat_t                       b_out;

  // Advance a queue pointer with wrap
  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(NUM_ERR - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // Queue faulting reads
  assign o_rerr_ready = i_rst_n && (rq_count_r != CNT_W'(NUM_ERR));
  assign rq_push      = i_rerr_valid && o_rerr_ready;
  assign rq_pop       = r_local_take && local_r_last;

  always_comb begin
    rq_head_id  = '0;
    rq_head_len = '0;
    for (int i = 0; i < NUM_ERR; i++) begin
      if (rq_rd_ptr_r == PTR_W'(i)) begin
        rq_head_id  = rq_head_id | rq_id_r[i];
        rq_head_len = rq_head_len | rq_len_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_wr_ptr_r <= '0;
      rq_rd_ptr_r <= '0;
      rq_count_r  <= '0;
      rq_beat_r   <= '0;
    end else begin
      if (rq_push) begin
        rq_wr_ptr_r <= ptr_inc(rq_wr_ptr_r);
      end
      if (rq_pop) begin
        rq_rd_ptr_r <= ptr_inc(rq_rd_ptr_r);
      end
      rq_count_r <= rq_count_r + CNT_W'(rq_push) - CNT_W'(rq_pop);
      if (r_local_take) begin
        rq_beat_r <= local_r_last ? '0 : rq_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_ERR; i++) begin
      if (rq_push && (rq_wr_ptr_r == PTR_W'(i))) begin
        rq_id_r[i]  <= i_rerr_id;
        rq_len_r[i] <= i_rerr_len;
      end
    end
  end

  assign local_r_valid = (rq_count_r != '0);
  assign local_r_last  = (rq_beat_r == rq_head_len);

  // Queue faulting writes and count their dropped WLASTs
  assign o_werr_ready = i_rst_n && (wq_count_r != CNT_W'(NUM_ERR));
  assign wq_push      = i_werr_valid && o_werr_ready;
  assign wq_pop       = b_local_take;

  always_comb begin
    wq_head_id = '0;
    for (int i = 0; i < NUM_ERR; i++) begin
      if (wq_rd_ptr_r == PTR_W'(i)) begin
        wq_head_id = wq_head_id | wq_id_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_wr_ptr_r  <= '0;
      wq_rd_ptr_r  <= '0;
      wq_count_r   <= '0;
      drop_count_r <= '0;
    end else begin
      if (wq_push) begin
        wq_wr_ptr_r <= ptr_inc(wq_wr_ptr_r);
      end
      if (wq_pop) begin
        wq_rd_ptr_r <= ptr_inc(wq_rd_ptr_r);
      end
      wq_count_r   <= wq_count_r + CNT_W'(wq_push) - CNT_W'(wq_pop);
      drop_count_r <= drop_count_r + DROP_CNT_W'(i_drop_done) - DROP_CNT_W'(wq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_ERR; i++) begin
      if (wq_push && (wq_wr_ptr_r == PTR_W'(i))) begin
        wq_id_r[i] <= i_werr_id;
      end
    end
  end

  // The oldest queued write error pairs with the oldest unanswered dropped WLAST
  assign local_b_valid = (wq_count_r != '0) && (drop_count_r != '0);

  // Pick the R source, alternating beats while both have one. The downstream ready depends on
  // registers only, and a local beat goes whenever no downstream beat is offered.
  assign o_m_rready   = r_slice_ready && !(local_r_valid && r_prefer_local_r);
  assign r_dn_take    = i_m_rvalid && o_m_rready;
  assign r_local_take = r_slice_ready && local_r_valid && (r_prefer_local_r || !i_m_rvalid);
  assign r_push       = r_dn_take || r_local_take;

  always_comb begin
    if (r_local_take) begin
      r_in.id   = rq_head_id;
      r_in.data = '0;
      r_in.resp = RESP_SLVERR;
      r_in.last = local_r_last;
    end else begin
      r_in.id   = i_m_rid;
      r_in.data = i_m_rdata;
      r_in.resp = i_m_rresp;
      r_in.last = i_m_rlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_prefer_local_r <= 1'b0;
    end else if (r_local_take) begin
      r_prefer_local_r <= 1'b0;
    end else if (r_dn_take && local_r_valid) begin
      r_prefer_local_r <= 1'b1;
    end
  end

  // Register R upstream
  clb_reg_slice #(
    .WIDTH($bits(r_beat_t))
  ) u_r_slice (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(r_push),
    .o_ready(r_slice_ready),
    .i_data(r_in),
    .o_valid(o_rvalid),
    .i_ready(i_rready),
    .o_data(r_out)
  );

  assign o_rid   = r_out.id;
  assign o_rdata = r_out.data;
  assign o_rresp = r_out.resp;
  assign o_rlast = r_out.last;

  // Pick the B source the same way
  assign o_m_bready   = b_slice_ready && !(local_b_valid && b_prefer_local_r);
  assign b_dn_take    = i_m_bvalid && o_m_bready;
  assign b_local_take = b_slice_ready && local_b_valid && (b_prefer_local_r || !i_m_bvalid);
  assign b_push       = b_dn_take || b_local_take;

  always_comb begin
    if (b_local_take) begin
      b_in.id   = wq_head_id;
      b_in.resp = RESP_SLVERR;
    end else begin
      b_in.id   = i_m_bid;
      b_in.resp = i_m_bresp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_prefer_local_r <= 1'b0;
    end else if (b_local_take) begin
      b_prefer_local_r <= 1'b0;
    end else if (b_dn_take && local_b_valid) begin
      b_prefer_local_r <= 1'b1;
    end
  end

  // Register B upstream
  clb_reg_slice #(
    .WIDTH($bits(b_beat_t))
  ) u_b_slice (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(b_push),
    .o_ready(b_slice_ready),
    .i_data(b_in),
    .o_valid(o_bvalid),
    .i_ready(i_bready),
    .o_data(b_out)
  );

  assign o_bid   = b_out.id;
  assign o_bresp = b_out.resp;

  // Report each burst's last upstream response
  assign o_ar_done_valid = o_rvalid && i_rready && o_rlast;
  assign o_ar_done_id    = o_rid;
  assign o_aw_done_valid = o_bvalid && i_bready;
  assign o_aw_done_id    = o_bid;

  // verilog_format: off
`ifndef SYNTHESIS
  rq_count_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(rq_count_r) <= NUM_ERR);
  wq_count_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(wq_count_r) <= NUM_ERR);
  ptr_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(rq_rd_ptr_r) < NUM_ERR) && (32'(rq_wr_ptr_r) < NUM_ERR)
    && (32'(wq_rd_ptr_r) < NUM_ERR) && (32'(wq_wr_ptr_r) < NUM_ERR));
  drop_count_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(drop_count_r) <= DROP_MAX);
  drop_no_overflow_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drop_done |-> (32'(drop_count_r) < DROP_MAX) || wq_pop);
  local_beat_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    local_r_valid |-> (rq_beat_r <= rq_head_len));
  local_beat_idle_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !local_r_valid |-> (rq_beat_r == '0));
  r_source_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(r_dn_take && r_local_take));
  b_source_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(b_dn_take && b_local_take));
  r_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable({o_rid, o_rdata, o_rresp, o_rlast}));
  b_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable({o_bid, o_bresp}));
  m_r_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_rvalid && !o_m_rready |=> i_m_rvalid && $stable({i_m_rid, i_m_rdata, i_m_rresp, i_m_rlast}));
  m_b_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_bvalid && !o_m_bready |=> i_m_bvalid && $stable({i_m_bid, i_m_bresp}));
  r_local_wait_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    local_r_valid && r_prefer_local_r && r_slice_ready |-> r_local_take);
  b_local_wait_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    local_b_valid && b_prefer_local_r && b_slice_ready |-> b_local_take);
`endif
  // verilog_format: on

endmodule

// Home node memory port

module clb_hn_mem
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_HT = 128,
  localparam int STRB_W = DATA_W / 8
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Memory AW
  output logic                    o_m_awvalid,
  input  logic                    i_m_awready,
  output logic [MEM_ID_W-1:0]     o_m_awid,
  output logic [ADDR_W-1:0]       o_m_awaddr,
  output logic [LEN_W-1:0]        o_m_awlen,
  output logic [SIZE_W-1:0]       o_m_awsize,
  output logic [BURST_W-1:0]      o_m_awburst,
  output logic [PROT_W-1:0]       o_m_awprot,
  output logic [MEM_USER_W-1:0]   o_m_awuser,

  // Memory W
  output logic                    o_m_wvalid,
  input  logic                    i_m_wready,
  output logic [DATA_W-1:0]       o_m_wdata,
  output logic [STRB_W-1:0]       o_m_wstrb,
  output logic                    o_m_wlast,

  // Memory B
  input  logic                    i_m_bvalid,
  output logic                    o_m_bready,
  input  logic [MEM_ID_W-1:0]     i_m_bid,
  input  logic [RESP_W-1:0]       i_m_bresp,

  // Memory AR
  output logic                    o_m_arvalid,
  input  logic                    i_m_arready,
  output logic [MEM_ID_W-1:0]     o_m_arid,
  output logic [ADDR_W-1:0]       o_m_araddr,
  output logic [LEN_W-1:0]        o_m_arlen,
  output logic [SIZE_W-1:0]       o_m_arsize,
  output logic [BURST_W-1:0]      o_m_arburst,
  output logic [PROT_W-1:0]       o_m_arprot,
  output logic [MEM_USER_W-1:0]   o_m_aruser,

  // Memory R
  input  logic                    i_m_rvalid,
  output logic                    o_m_rready,
  input  logic [MEM_ID_W-1:0]     i_m_rid,
  input  logic [DATA_W-1:0]       i_m_rdata,
  input  logic [RESP_W-1:0]       i_m_rresp,
  input  logic                    i_m_rlast,

  // Tracker line reads and writes
  input  logic                    i_rd_valid,
  output logic                    o_rd_ready,
  input  hn_mem_req_t             i_rd,
  input  logic                    i_wr_valid,
  output logic                    o_wr_ready,
  input  hn_mem_req_t             i_wr,

  // Read data into the buffer
  output logic                    o_rdat_valid,
  input  logic                    i_rdat_ready,
  output hn_beat_t                o_rdat,
  output logic [DATA_W-1:0]       o_rdat_data,
  output logic [STRB_W-1:0]       o_rdat_be,

  // Write data from the buffer
  output logic                    o_wbuf_valid,
  input  logic                    i_wbuf_ready,
  output logic [HT_IDX_W-1:0]     o_wbuf_htid,
  input  logic                    i_wdat_valid,
  output logic                    o_wdat_ready,
  input  logic [DATA_W-1:0]       i_wdat_data,
  input  logic [STRB_W-1:0]       i_wdat_be,
  input  logic                    i_wdat_last,

  // Write responses
  output logic                    o_bresp_valid,
  output logic [HT_IDX_W-1:0]     o_bresp_htid,
  output logic                    o_bresp_err
);

  localparam int BEATS = LINE_W / DATA_W;
  localparam int IDX_W = $clog2(NUM_HT);
  localparam int AX_W = MEM_ID_W + LINE_ADDR_W + MEM_USER_W + 1;
  localparam int W_W = DATA_W + STRB_W + 1;
  localparam int WJOB_DEPTH = 4;

  // Address channel fields
  typedef struct packed {
    logic [MEM_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [MEM_USER_W-1:0]  user;
    logic                   non_secure;
  } ax_t;

  ax_t                 ar_in;
  ax_t                 ar_out;
  ax_t                 aw_in;
  ax_t                 aw_out;
  logic                aw_ready;
  logic                aw_push;
  logic                wjob_full;
  logic                wjob_empty;
  logic [MEM_ID_W-1:0] wjob_htid;
  logic                w_valid;
  logic [W_W-1:0]      w_out;
  logic [NUM_HT-1:0][BEAT_NUM_W-1:0] rbeat_r;
  logic [IDX_W-1:0]    rid_idx;
  logic                r_fire;
  logic                bresp_valid_r;
  logic [MEM_ID_W-1:0] bresp_htid_r;
  logic                bresp_err_r;

  // Read addresses
  assign ar_in = '{id: MEM_ID_W'(i_rd.htid), line: i_rd.line, user: i_rd.user, non_secure: i_rd.non_secure};

  clb_reg_slice #(
    .WIDTH(AX_W)
  ) u_ar (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_rd_valid),
    .o_ready(o_rd_ready),
    .i_data (ar_in),
    .o_valid(o_m_arvalid),
    .i_ready(i_m_arready),
    .o_data (ar_out)
  );

  assign o_m_arid    = ar_out.id;
  assign o_m_araddr  = {ar_out.line, LINE_OFS_W'(0)};
  assign o_m_arlen   = LEN_W'(BEATS - 1);
  assign o_m_arsize  = SIZE_W'($clog2(STRB_W));
  assign o_m_arburst = BURST_INCR;
  assign o_m_arprot  = {1'b0, ar_out.non_secure, 1'b0};
  assign o_m_aruser  = ar_out.user;

  // Write addresses, each queued for its data in address order
  assign aw_in = '{
      id: MEM_ID_W'(i_wr.htid),
      line: i_wr.line,
      user: i_wr.user,
      non_secure: i_wr.non_secure
  };
  assign o_wr_ready = aw_ready && !wjob_full;
  assign aw_push    = i_wr_valid && o_wr_ready;

  clb_reg_slice #(
    .WIDTH(AX_W)
  ) u_aw (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_wr_valid && !wjob_full),
    .o_ready(aw_ready),
    .i_data (aw_in),
    .o_valid(o_m_awvalid),
    .i_ready(i_m_awready),
    .o_data (aw_out)
  );

  assign o_m_awid    = aw_out.id;
  assign o_m_awaddr  = {aw_out.line, LINE_OFS_W'(0)};
  assign o_m_awlen   = LEN_W'(BEATS - 1);
  assign o_m_awsize  = SIZE_W'($clog2(STRB_W));
  assign o_m_awburst = BURST_INCR;
  assign o_m_awprot  = {1'b0, aw_out.non_secure, 1'b0};
  assign o_m_awuser  = aw_out.user;

  // Ask the buffer for each written line in address order
  clb_fifo #(
    .WIDTH(MEM_ID_W),
    .DEPTH(WJOB_DEPTH)
  ) u_wjob (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (aw_push),
    .i_data (MEM_ID_W'(i_wr.htid)),
    .o_full (wjob_full),
    .i_pop  (o_wbuf_valid && i_wbuf_ready),
    .o_data (wjob_htid),
    .o_empty(wjob_empty),
    .o_count()
  );

  assign o_wbuf_valid = !wjob_empty;
  assign o_wbuf_htid  = HT_IDX_W'(wjob_htid);

  // Write data, strobes from the byte mask
  clb_reg_slice #(
    .WIDTH(W_W)
  ) u_w (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_wdat_valid),
    .o_ready(o_wdat_ready),
    .i_data ({i_wdat_data, i_wdat_be, i_wdat_last}),
    .o_valid(w_valid),
    .i_ready(i_m_wready),
    .o_data (w_out)
  );

  assign o_m_wvalid = w_valid;
  assign {o_m_wdata, o_m_wstrb, o_m_wlast} = w_out;

  // Read data, numbered per ID because bursts of different IDs may interleave
  assign rid_idx      = i_m_rid[IDX_W-1:0];
  assign o_rdat_valid = i_m_rvalid;
  assign o_m_rready   = i_rdat_ready;
  assign r_fire       = i_m_rvalid && i_rdat_ready;

  always_comb begin
    o_rdat      = '0;
    o_rdat.htid = HT_IDX_W'(i_m_rid);
    o_rdat.beat = rbeat_r[rid_idx];
    o_rdat.last = i_m_rlast;
    o_rdat.err  = (i_m_rresp == RESP_SLVERR) || (i_m_rresp == RESP_DECERR);
  end

  assign o_rdat_data = i_m_rdata;
  assign o_rdat_be   = '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rbeat_r <= '0;
    end else if (r_fire) begin
      rbeat_r[rid_idx] <= i_m_rlast ? '0 : rbeat_r[rid_idx] + 1'b1;
    end
  end

  // Write responses, taken every cycle out of reset
  assign o_m_bready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bresp_valid_r <= 1'b0;
    end else begin
      bresp_valid_r <= i_m_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_bvalid) begin
      bresp_htid_r <= i_m_bid;
      bresp_err_r  <= (i_m_bresp == RESP_SLVERR) || (i_m_bresp == RESP_DECERR);
    end
  end

  assign o_bresp_valid = bresp_valid_r;
  assign o_bresp_htid  = HT_IDX_W'(bresp_htid_r);
  assign o_bresp_err   = bresp_err_r;

  // verilog_format: off
`ifndef SYNTHESIS
  rd_hold_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(i_rd));
  wr_hold_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(i_wr));
  ar_hold_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(o_m_arid) && $stable(o_m_araddr));
  aw_hold_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(o_m_awid) && $stable(o_m_awaddr));
  w_hold_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(o_m_wlast) && $stable(o_m_wstrb) && $stable(o_m_wdata));
  r_id_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_rvalid |-> (32'(i_m_rid) < NUM_HT));
  r_last_beat_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_rvalid |-> (i_m_rlast == (o_rdat.beat == BEAT_NUM_W'(BEATS - 1))));
  b_id_range_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_bvalid |-> (32'(i_m_bid) < NUM_HT));
  reset_idle_a : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_m_bready && !o_m_rready && !o_m_arvalid && !o_m_awvalid && !o_m_wvalid);
  wjob_push_room_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_push |-> !wjob_full);
  logic [BEAT_NUM_W-1:0] w_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (o_m_wvalid && i_m_wready) begin
      w_beat_r <= o_m_wlast ? '0 : w_beat_r + 1'b1;
    end
  end

  w_last_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid |-> (o_m_wlast == (w_beat_r == BEAT_NUM_W'(BEATS - 1))));
`endif
  // verilog_format: on

endmodule

// Calella-IOCB top level

module clb_top
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  parameter int NUM_REGIONS = 32,
  localparam int STRB_W = DATA_W / 8,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // AXI AW
  input  logic                   i_awvalid,
  output logic                   o_awready,
  input  logic [ID_W-1:0]        i_awid,
  input  logic [ADDR_W-1:0]      i_awaddr,
  input  logic [LEN_W-1:0]       i_awlen,
  input  logic [SIZE_W-1:0]      i_awsize,
  input  logic [BURST_W-1:0]     i_awburst,
  input  logic [PROT_W-1:0]      i_awprot,
  input  logic [USER_W-1:0]      i_awuser,

  // AXI W
  input  logic                   i_wvalid,
  output logic                   o_wready,
  input  logic [DATA_W-1:0]      i_wdata,
  input  logic [STRB_W-1:0]      i_wstrb,
  input  logic                   i_wlast,

  // AXI B
  output logic                   o_bvalid,
  input  logic                   i_bready,
  output logic [ID_W-1:0]        o_bid,
  output logic [RESP_W-1:0]      o_bresp,

  // AXI AR
  input  logic                   i_arvalid,
  output logic                   o_arready,
  input  logic [ID_W-1:0]        i_arid,
  input  logic [ADDR_W-1:0]      i_araddr,
  input  logic [LEN_W-1:0]       i_arlen,
  input  logic [SIZE_W-1:0]      i_arsize,
  input  logic [BURST_W-1:0]     i_arburst,
  input  logic [PROT_W-1:0]      i_arprot,
  input  logic [USER_W-1:0]      i_aruser,

  // AXI R
  output logic                   o_rvalid,
  input  logic                   i_rready,
  output logic [ID_W-1:0]        o_rid,
  output logic [DATA_W-1:0]      o_rdata,
  output logic [RESP_W-1:0]      o_rresp,
  output logic                   o_rlast,

  // APB4
  input  logic                   i_psel,
  input  logic                   i_penable,
  input  logic                   i_pwrite,
  input  logic [APB_ADDR_W-1:0]  i_paddr,
  input  logic [APB_DATA_W-1:0]  i_pwdata,
  input  logic [3:0]             i_pstrb,
  input  logic [PROT_W-1:0]      i_pprot,
  output logic                   o_pready,
  output logic [APB_DATA_W-1:0]  o_prdata,
  output logic                   o_pslverr,

  output logic                   o_irq,

  // Link TXREQ
  output logic                   o_txreq_valid,
  output txreq_t                 o_txreq,
  input  logic                   i_txreq_lcrd,

  // Link TXDAT
  output logic                   o_txdat_valid,
  output txdat_t                 o_txdat,
  output logic [DATA_W-1:0]      o_txdat_data,
  output logic [STRB_W-1:0]      o_txdat_be,
  input  logic                   i_txdat_lcrd,

  // Link TXRSP
  output logic                   o_txrsp_valid,
  output txrsp_t                 o_txrsp,
  input  logic                   i_txrsp_lcrd,

  // Link RXRSP
  input  logic [RSP_LANES-1:0]   i_rxrsp_valid,
  input  rxrsp_t [RSP_LANES-1:0] i_rxrsp,
  output logic [RSP_LANES-1:0]   o_rxrsp_lcrd,

  // Link RXDAT
  input  logic                   i_rxdat_valid,
  input  rxdat_t                 i_rxdat,
  input  logic [DATA_W-1:0]      i_rxdat_data,
  output logic                   o_rxdat_lcrd
);

  // Allocation bus
  logic                 alloc_rd;
  logic                 alloc_wr;
  logic [RD_IDX_W-1:0]  alloc_rd_idx;
  logic [WR_IDX_W-1:0]  alloc_wr_idx;
  line_desc_t           alloc_desc;
  logic                 alloc_rd_pend;
  logic [AW_SEQ_W-1:0]  alloc_exit_seq;

  // Pending reads
  logic [AW_SEQ_W-1:0]  split_seq;
  logic                 pend_chk_valid;
  logic [RD_IDX_W-1:0]  pend_chk_idx;
  logic [LINE_ADDR_W-1:0] pend_chk_line;
  logic [MASTER_W-1:0]  pend_chk_master;
  logic [TAG_W-1:0]     pend_chk_tag;
  logic                 pend_chk_nonsecure;
  logic                 rd_pend_any;

  // Free tracker offers
  logic                 rd_free_valid;
  logic [RD_IDX_W-1:0]  rd_free_idx;
  logic                 wr_free_valid;
  logic [WR_IDX_W-1:0]  wr_free_idx;

  // Checker
  logic                 chk_rd_valid;
  logic                 chk_wr_valid;
  logic [RD_IDX_W-1:0]  chk_rd_idx;
  logic [WR_IDX_W-1:0]  chk_wr_idx;
  logic                 chk_pass;
  logic                 chk_snoop;
  logic                 strong_mode;
  logic                 stop_rd;
  logic                 stop_wr;

  // Hazard
  logic                 wr_hold_valid;
  logic [WR_IDX_W-1:0]  wr_hold_idx;
  logic                 rd_hold_valid;
  logic [WR_IDX_W-1:0]  rd_hold_idx;
  logic [NUM_WR-1:0]    geq_vec;
  logic [NUM_WR-1:0]    done_vec;

  // Write data
  logic                 wdata_valid;
  logic [WR_IDX_W-1:0]  wdata_idx;
  logic                 wdata_full;
  logic                 dsend_valid;
  logic                 dsend_ready;
  logic [WR_IDX_W-1:0]  dsend_idx;
  logic [DBID_W-1:0]    dsend_dbid;
  logic                 wline_valid;
  logic                 wline_ready;
  logic [WR_IDX_W-1:0]  wline_idx;
  logic [DBID_W-1:0]    wline_dbid;
  logic [LINE_W-1:0]    wline_data;
  logic [LINE_STRB_W-1:0] wline_strb;
  logic                 wline_delivered_valid;
  logic [WR_IDX_W-1:0]  wline_delivered_idx;

  // Write completion
  logic                 wdone_valid;
  logic [BT_IDX_W-1:0]  wdone_bt_idx;
  logic                 wdone_err;
  logic                 wdone_last;
  logic                 ack_valid;
  logic                 ack_ready;
  txrsp_t               ack;

  // Read return
  logic                 rline_valid;
  logic                 rline_ready;
  logic [RD_IDX_W-1:0]  rline_idx;
  logic [LINE_W-1:0]    rline_data;
  logic                 rline_err;
  logic                 rfree_valid;
  logic [RD_IDX_W-1:0]  rfree_idx;

  // Requests and responses
  logic                 rd_req_valid;
  logic                 rd_req_ready;
  txreq_t               rd_req;
  logic                 rd_req_resend;
  logic                 rd_credit_avail;
  logic                 wr_req_valid;
  logic                 wr_req_ready;
  txreq_t               wr_req;
  logic                 wr_req_resend;
  logic                 wr_credit_avail;
  logic [RSP_LANES-1:0] wr_rsp_valid;
  rxrsp_t [RSP_LANES-1:0] wr_rsp;
  logic [RSP_LANES-1:0] rd_retry_valid;
  logic [RSP_LANES-1:0][RD_IDX_W-1:0] rd_retry_idx;
  logic [RSP_LANES-1:0] rd_retry_ok;
  logic [RSP_LANES-1:0] wr_retry_ok;
  logic                 rxdat_valid;
  logic                 rxdat_ready;
  rxdat_t               rxdat;
  logic [DATA_W-1:0]    rxdat_data;
  logic [NUM_RD-1:0]    rd_expect;
  logic                 rxdat_seen_valid;
  logic [RD_IDX_W-1:0]  rxdat_seen_idx;

  // Status
  logic                 wr_wait_data;
  logic                 wr_unaccepted;
  logic                 wr_busy;
  logic                 wr_unexpected;
  logic                 rd_unaccepted;
  logic                 rd_unexpected;
  logic                 link_unexpected;
  logic                 link_err;

  assign link_err = link_unexpected | rd_unexpected | wr_unexpected;

  clb_axi_in #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_axi_in (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_awvalid       (i_awvalid),
    .o_awready       (o_awready),
    .i_awid          (i_awid),
    .i_awaddr        (i_awaddr),
    .i_awlen         (i_awlen),
    .i_awsize        (i_awsize),
    .i_awburst       (i_awburst),
    .i_awprot        (i_awprot),
    .i_awuser        (i_awuser),
    .i_wvalid        (i_wvalid),
    .o_wready        (o_wready),
    .i_wdata         (i_wdata),
    .i_wstrb         (i_wstrb),
    .i_wlast         (i_wlast),
    .o_bvalid        (o_bvalid),
    .i_bready        (i_bready),
    .o_bid           (o_bid),
    .o_bresp         (o_bresp),
    .i_arvalid       (i_arvalid),
    .o_arready       (o_arready),
    .i_arid          (i_arid),
    .i_araddr        (i_araddr),
    .i_arlen         (i_arlen),
    .i_arsize        (i_arsize),
    .i_arburst       (i_arburst),
    .i_arprot        (i_arprot),
    .i_aruser        (i_aruser),
    .o_rvalid        (o_rvalid),
    .i_rready        (i_rready),
    .o_rid           (o_rid),
    .o_rdata         (o_rdata),
    .o_rresp         (o_rresp),
    .o_rlast         (o_rlast),
    .i_strong        (strong_mode),
    .i_stop_rd       (stop_rd),
    .i_stop_wr       (stop_wr),
    .i_rd_free_valid (rd_free_valid),
    .i_rd_free_idx   (rd_free_idx),
    .i_wr_free_valid (wr_free_valid),
    .i_wr_free_idx   (wr_free_idx),
    .o_alloc_rd      (alloc_rd),
    .o_alloc_wr      (alloc_wr),
    .o_alloc_rd_idx  (alloc_rd_idx),
    .o_alloc_wr_idx  (alloc_wr_idx),
    .o_alloc_desc    (alloc_desc),
    .o_alloc_rd_pend (alloc_rd_pend),
    .o_alloc_exit_seq(alloc_exit_seq),
    .o_split_seq     (split_seq),
    .i_pend_chk      (pend_chk_valid),
    .i_rd_pend       (rd_pend_any),
    .o_wdata_valid   (wdata_valid),
    .o_wdata_idx     (wdata_idx),
    .o_wdata_full    (wdata_full),
    .i_dsend_valid   (dsend_valid),
    .o_dsend_ready   (dsend_ready),
    .i_dsend_idx     (dsend_idx),
    .i_dsend_dbid    (dsend_dbid),
    .o_wline_valid   (wline_valid),
    .i_wline_ready   (wline_ready),
    .o_wline_idx     (wline_idx),
    .o_wline_dbid    (wline_dbid),
    .o_wline_data    (wline_data),
    .o_wline_strb    (wline_strb),
    .i_wdone_valid   (wdone_valid),
    .i_wdone_bt_idx  (wdone_bt_idx),
    .i_wdone_err     (wdone_err),
    .i_wdone_last    (wdone_last),
    .i_rline_valid   (rline_valid),
    .o_rline_ready   (rline_ready),
    .i_rline_idx     (rline_idx),
    .i_rline_data    (rline_data),
    .i_rline_err     (rline_err),
    .o_rfree_valid   (rfree_valid),
    .o_rfree_idx     (rfree_idx)
  );

  clb_check #(
    .DATA_W     (DATA_W),
    .NUM_RD     (NUM_RD),
    .NUM_WR     (NUM_WR),
    .NUM_REGIONS(NUM_REGIONS)
  ) u_check (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_psel              (i_psel),
    .i_penable           (i_penable),
    .i_pwrite            (i_pwrite),
    .i_paddr             (i_paddr),
    .i_pwdata            (i_pwdata),
    .i_pstrb             (i_pstrb),
    .i_pprot             (i_pprot),
    .o_pready            (o_pready),
    .o_prdata            (o_prdata),
    .o_pslverr           (o_pslverr),
    .o_irq               (o_irq),
    .i_alloc_rd          (alloc_rd),
    .i_alloc_wr          (alloc_wr),
    .i_alloc_rd_idx      (alloc_rd_idx),
    .i_alloc_wr_idx      (alloc_wr_idx),
    .i_alloc_desc        (alloc_desc),
    .i_alloc_rd_pend     (alloc_rd_pend),
    .i_pend_chk_valid    (pend_chk_valid),
    .i_pend_chk_idx      (pend_chk_idx),
    .i_pend_chk_line     (pend_chk_line),
    .i_pend_chk_master   (pend_chk_master),
    .i_pend_chk_tag      (pend_chk_tag),
    .i_pend_chk_nonsecure(pend_chk_nonsecure),
    .o_chk_rd_valid      (chk_rd_valid),
    .o_chk_wr_valid      (chk_wr_valid),
    .o_chk_rd_idx        (chk_rd_idx),
    .o_chk_wr_idx        (chk_wr_idx),
    .o_chk_pass          (chk_pass),
    .o_chk_snoop         (chk_snoop),
    .o_strong            (strong_mode),
    .o_stop_rd           (stop_rd),
    .o_stop_wr           (stop_wr),
    .i_wr_wait_data      (wr_wait_data),
    .i_wr_unaccepted     (wr_unaccepted),
    .i_wr_busy           (wr_busy),
    .i_rd_unaccepted     (rd_unaccepted),
    .i_link_err          (link_err)
  );

  clb_hazard #(
    .NUM_WR(NUM_WR)
  ) u_hazard (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_strong       (strong_mode),
    .i_alloc_rd     (alloc_rd),
    .i_alloc_wr     (alloc_wr),
    .i_alloc_wr_idx (alloc_wr_idx),
    .i_alloc_desc   (alloc_desc),
    .i_geq_vec      (geq_vec),
    .i_done_vec     (done_vec),
    .o_wr_hold_valid(wr_hold_valid),
    .o_wr_hold_idx  (wr_hold_idx),
    .o_rd_hold_valid(rd_hold_valid),
    .o_rd_hold_idx  (rd_hold_idx)
  );

  clb_rd_trk #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_rd_trk (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .o_free_valid        (rd_free_valid),
    .o_free_idx          (rd_free_idx),
    .i_alloc_rd          (alloc_rd),
    .i_alloc_rd_idx      (alloc_rd_idx),
    .i_alloc_desc        (alloc_desc),
    .i_alloc_pend        (alloc_rd_pend),
    .i_alloc_exit_seq    (alloc_exit_seq),
    .i_alloc_wr          (alloc_wr),
    .i_alloc_wr_idx      (alloc_wr_idx),
    .i_hold_valid        (rd_hold_valid),
    .i_hold_idx          (rd_hold_idx),
    .i_done_vec          (done_vec),
    .i_split_seq         (split_seq),
    .i_stop_rd           (stop_rd),
    .o_pend_chk_valid    (pend_chk_valid),
    .o_pend_chk_idx      (pend_chk_idx),
    .o_pend_chk_line     (pend_chk_line),
    .o_pend_chk_master   (pend_chk_master),
    .o_pend_chk_tag      (pend_chk_tag),
    .o_pend_chk_nonsecure(pend_chk_nonsecure),
    .o_pend_any          (rd_pend_any),
    .i_chk_valid         (chk_rd_valid),
    .i_chk_idx           (chk_rd_idx),
    .i_chk_pass          (chk_pass),
    .i_chk_snoop         (chk_snoop),
    .o_req_valid         (rd_req_valid),
    .i_req_ready         (rd_req_ready),
    .o_req               (rd_req),
    .o_req_resend        (rd_req_resend),
    .i_credit_avail      (rd_credit_avail),
    .i_retry_valid       (rd_retry_valid),
    .i_retry_idx         (rd_retry_idx),
    .o_retry_ok          (rd_retry_ok),
    .i_rxdat_valid       (rxdat_valid),
    .o_rxdat_ready       (rxdat_ready),
    .i_rxdat             (rxdat),
    .i_rxdat_data        (rxdat_data),
    .o_rd_expect         (rd_expect),
    .i_rxdat_seen_valid  (rxdat_seen_valid),
    .i_rxdat_seen_idx    (rxdat_seen_idx),
    .o_rline_valid       (rline_valid),
    .i_rline_ready       (rline_ready),
    .o_rline_idx         (rline_idx),
    .o_rline_data        (rline_data),
    .o_rline_err         (rline_err),
    .i_rfree_valid       (rfree_valid),
    .i_rfree_idx         (rfree_idx),
    .o_unaccepted        (rd_unaccepted),
    .o_unexpected        (rd_unexpected)
  );

  clb_wr_trk #(
    .NUM_WR(NUM_WR)
  ) u_wr_trk (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_strong      (strong_mode),
    .o_free_valid  (wr_free_valid),
    .o_free_idx    (wr_free_idx),
    .i_alloc_wr    (alloc_wr),
    .i_alloc_wr_idx(alloc_wr_idx),
    .i_alloc_desc  (alloc_desc),
    .i_hold_valid  (wr_hold_valid),
    .i_hold_idx    (wr_hold_idx),
    .i_chk_valid   (chk_wr_valid),
    .i_chk_idx     (chk_wr_idx),
    .i_chk_pass    (chk_pass),
    .i_chk_snoop   (chk_snoop),
    .i_wdata_valid (wdata_valid),
    .i_wdata_idx   (wdata_idx),
    .i_wdata_full  (wdata_full),
    .o_req_valid   (wr_req_valid),
    .i_req_ready   (wr_req_ready),
    .o_req         (wr_req),
    .o_req_resend  (wr_req_resend),
    .i_credit_avail(wr_credit_avail),
    .i_rsp_valid   (wr_rsp_valid),
    .i_rsp         (wr_rsp),
    .o_retry_ok    (wr_retry_ok),
    .o_dsend_valid (dsend_valid),
    .i_dsend_ready (dsend_ready),
    .o_dsend_idx   (dsend_idx),
    .o_dsend_dbid  (dsend_dbid),
    .i_wline_delivered_valid(wline_delivered_valid),
    .i_wline_delivered_idx  (wline_delivered_idx),
    .o_ack_valid   (ack_valid),
    .i_ack_ready   (ack_ready),
    .o_ack         (ack),
    .o_wdone_valid (wdone_valid),
    .o_wdone_bt_idx(wdone_bt_idx),
    .o_wdone_err   (wdone_err),
    .o_wdone_last  (wdone_last),
    .o_geq_vec     (geq_vec),
    .o_done_vec    (done_vec),
    .o_wait_data   (wr_wait_data),
    .o_unaccepted  (wr_unaccepted),
    .o_busy        (wr_busy),
    .o_unexpected  (wr_unexpected)
  );

  clb_link #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
  ) u_link (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .o_txreq_valid    (o_txreq_valid),
    .o_txreq          (o_txreq),
    .i_txreq_lcrd     (i_txreq_lcrd),
    .o_txdat_valid    (o_txdat_valid),
    .o_txdat          (o_txdat),
    .o_txdat_data     (o_txdat_data),
    .o_txdat_be       (o_txdat_be),
    .i_txdat_lcrd     (i_txdat_lcrd),
    .o_txrsp_valid    (o_txrsp_valid),
    .o_txrsp          (o_txrsp),
    .i_txrsp_lcrd     (i_txrsp_lcrd),
    .i_rxrsp_valid    (i_rxrsp_valid),
    .i_rxrsp          (i_rxrsp),
    .o_rxrsp_lcrd     (o_rxrsp_lcrd),
    .i_rxdat_valid    (i_rxdat_valid),
    .i_rxdat          (i_rxdat),
    .i_rxdat_data     (i_rxdat_data),
    .o_rxdat_lcrd     (o_rxdat_lcrd),
    .i_rd_req_valid   (rd_req_valid),
    .o_rd_req_ready   (rd_req_ready),
    .i_rd_req         (rd_req),
    .i_rd_req_resend  (rd_req_resend),
    .o_rd_credit_avail(rd_credit_avail),
    .i_wr_req_valid   (wr_req_valid),
    .o_wr_req_ready   (wr_req_ready),
    .i_wr_req         (wr_req),
    .i_wr_req_resend  (wr_req_resend),
    .o_wr_credit_avail(wr_credit_avail),
    .o_wr_rsp_valid   (wr_rsp_valid),
    .o_wr_rsp         (wr_rsp),
    .o_rd_retry_valid (rd_retry_valid),
    .o_rd_retry_idx   (rd_retry_idx),
    .i_rd_retry_ok    (rd_retry_ok),
    .i_wr_retry_ok    (wr_retry_ok),
    .o_rxdat_valid    (rxdat_valid),
    .i_rxdat_ready    (rxdat_ready),
    .o_rxdat          (rxdat),
    .o_rxdat_data     (rxdat_data),
    .i_rd_expect      (rd_expect),
    .o_rxdat_seen_valid(rxdat_seen_valid),
    .o_rxdat_seen_idx (rxdat_seen_idx),
    .i_wline_valid    (wline_valid),
    .o_wline_ready    (wline_ready),
    .i_wline_idx      (wline_idx),
    .i_wline_dbid     (wline_dbid),
    .i_wline_data     (wline_data),
    .i_wline_strb     (wline_strb),
    .o_wline_delivered_valid(wline_delivered_valid),
    .o_wline_delivered_idx  (wline_delivered_idx),
    .i_ack_valid      (ack_valid),
    .o_ack_ready      (ack_ready),
    .i_ack            (ack),
    .o_link_err       (link_unexpected)
  );

endmodule

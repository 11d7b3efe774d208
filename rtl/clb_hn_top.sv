// Home node top level

module clb_hn_top
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_IO = 2,
  parameter int NUM_CPU = 4,
  parameter int NUM_HT = 128,
  parameter int NUM_EVT = 8,
  parameter int SF_SETS = 2048,
  parameter int SF_WAYS = 8,
  localparam int STRB_W = DATA_W / 8,
  localparam int SET_W = $clog2(SF_SETS),
  localparam int WAY_W = (SF_WAYS > 1) ? $clog2(SF_WAYS) : 1
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,

  // I/O ports TXREQ
  input  logic   [NUM_IO-1:0]                   i_io_txreq_valid,
  input  txreq_t [NUM_IO-1:0]                   i_io_txreq,
  output logic   [NUM_IO-1:0]                   o_io_txreq_lcrd,

  // I/O ports TXDAT
  input  logic   [NUM_IO-1:0]                   i_io_txdat_valid,
  input  txdat_t [NUM_IO-1:0]                   i_io_txdat,
  input  logic   [NUM_IO-1:0][DATA_W-1:0]       i_io_txdat_data,
  input  logic   [NUM_IO-1:0][STRB_W-1:0]       i_io_txdat_be,
  output logic   [NUM_IO-1:0]                   o_io_txdat_lcrd,

  // I/O ports TXRSP
  input  logic   [NUM_IO-1:0]                   i_io_txrsp_valid,
  input  txrsp_t [NUM_IO-1:0]                   i_io_txrsp,
  output logic   [NUM_IO-1:0]                   o_io_txrsp_lcrd,

  // I/O ports RXRSP
  output logic   [NUM_IO-1:0][RSP_LANES-1:0]    o_io_rxrsp_valid,
  output rxrsp_t [NUM_IO-1:0][RSP_LANES-1:0]    o_io_rxrsp,
  input  logic   [NUM_IO-1:0][RSP_LANES-1:0]    i_io_rxrsp_lcrd,

  // I/O ports RXDAT
  output logic   [NUM_IO-1:0]                   o_io_rxdat_valid,
  output rxdat_t [NUM_IO-1:0]                   o_io_rxdat,
  output logic   [NUM_IO-1:0][DATA_W-1:0]       o_io_rxdat_data,
  input  logic   [NUM_IO-1:0]                   i_io_rxdat_lcrd,

  // Cache ports TXREQ
  input  logic   [NUM_CPU-1:0]                  i_cpu_txreq_valid,
  input  creq_t  [NUM_CPU-1:0]                  i_cpu_txreq,
  output logic   [NUM_CPU-1:0]                  o_cpu_txreq_lcrd,

  // Cache ports TXDAT
  input  logic   [NUM_CPU-1:0]                  i_cpu_txdat_valid,
  input  cdat_t  [NUM_CPU-1:0]                  i_cpu_txdat,
  input  logic   [NUM_CPU-1:0][DATA_W-1:0]      i_cpu_txdat_data,
  input  logic   [NUM_CPU-1:0][STRB_W-1:0]      i_cpu_txdat_be,
  output logic   [NUM_CPU-1:0]                  o_cpu_txdat_lcrd,

  // Cache ports TXRSP
  input  logic   [NUM_CPU-1:0]                  i_cpu_txrsp_valid,
  input  crsp_t  [NUM_CPU-1:0]                  i_cpu_txrsp,
  output logic   [NUM_CPU-1:0]                  o_cpu_txrsp_lcrd,

  // Cache ports RXRSP
  output logic   [NUM_CPU-1:0]                  o_cpu_rxrsp_valid,
  output chrsp_t [NUM_CPU-1:0]                  o_cpu_rxrsp,
  input  logic   [NUM_CPU-1:0]                  i_cpu_rxrsp_lcrd,

  // Cache ports RXDAT
  output logic   [NUM_CPU-1:0]                  o_cpu_rxdat_valid,
  output chdat_t [NUM_CPU-1:0]                  o_cpu_rxdat,
  output logic   [NUM_CPU-1:0][DATA_W-1:0]      o_cpu_rxdat_data,
  input  logic   [NUM_CPU-1:0]                  i_cpu_rxdat_lcrd,

  // Cache ports RXSNP
  output logic   [NUM_CPU-1:0]                  o_cpu_rxsnp_valid,
  output csnp_t  [NUM_CPU-1:0]                  o_cpu_rxsnp,
  input  logic   [NUM_CPU-1:0]                  i_cpu_rxsnp_lcrd,

  // Memory AW
  output logic                                  o_m_awvalid,
  input  logic                                  i_m_awready,
  output logic [MEM_ID_W-1:0]                   o_m_awid,
  output logic [ADDR_W-1:0]                     o_m_awaddr,
  output logic [LEN_W-1:0]                      o_m_awlen,
  output logic [SIZE_W-1:0]                     o_m_awsize,
  output logic [BURST_W-1:0]                    o_m_awburst,
  output logic [PROT_W-1:0]                     o_m_awprot,
  output logic [MEM_USER_W-1:0]                 o_m_awuser,

  // Memory W
  output logic                                  o_m_wvalid,
  input  logic                                  i_m_wready,
  output logic [DATA_W-1:0]                     o_m_wdata,
  output logic [STRB_W-1:0]                     o_m_wstrb,
  output logic                                  o_m_wlast,

  // Memory B
  input  logic                                  i_m_bvalid,
  output logic                                  o_m_bready,
  input  logic [MEM_ID_W-1:0]                   i_m_bid,
  input  logic [RESP_W-1:0]                     i_m_bresp,

  // Memory AR
  output logic                                  o_m_arvalid,
  input  logic                                  i_m_arready,
  output logic [MEM_ID_W-1:0]                   o_m_arid,
  output logic [ADDR_W-1:0]                     o_m_araddr,
  output logic [LEN_W-1:0]                      o_m_arlen,
  output logic [SIZE_W-1:0]                     o_m_arsize,
  output logic [BURST_W-1:0]                    o_m_arburst,
  output logic [PROT_W-1:0]                     o_m_arprot,
  output logic [MEM_USER_W-1:0]                 o_m_aruser,

  // Memory R
  input  logic                                  i_m_rvalid,
  output logic                                  o_m_rready,
  input  logic [MEM_ID_W-1:0]                   i_m_rid,
  input  logic [DATA_W-1:0]                     i_m_rdata,
  input  logic [RESP_W-1:0]                     i_m_rresp,
  input  logic                                  i_m_rlast,

  // APB4
  input  logic                                  i_psel,
  input  logic                                  i_penable,
  input  logic                                  i_pwrite,
  input  logic [APB_ADDR_W-1:0]                 i_paddr,
  input  logic [APB_DATA_W-1:0]                 i_pwdata,
  input  logic [3:0]                            i_pstrb,
  input  logic [PROT_W-1:0]                     i_pprot,
  output logic                                  o_pready,
  output logic [APB_DATA_W-1:0]                 o_prdata,
  output logic                                  o_pslverr,

  output logic                                  o_irq
);

  // Request ports: I/O ports first, then cache ports
  localparam int NUM_PORT = NUM_IO + NUM_CPU;
  // Buffer sources and sinks: every port, then memory
  localparam int NUM_BUF = NUM_PORT + 1;
  localparam int MEM_BUF = NUM_PORT;
  // Error sources: every port, the trackers and the snoop unit
  localparam int NUM_ERR = NUM_PORT + 2;
  localparam int SNP_CNT_W = $clog2(NUM_CPU + 1);

  // Snoop filter sweep
  logic                                 sweep_done;

  // Port request heads
  logic    [NUM_PORT-1:0]               req_valid;
  hn_req_t [NUM_PORT-1:0]               req;
  logic    [NUM_PORT-1:0]               req_pop;

  // Ingress to the pipeline
  logic                                 acc_valid;
  logic                                 acc_ready;
  hn_acc_t                              acc;
  logic                                 dec_valid;
  logic [HT_IDX_W-1:0]                  dec_htid;
  logic                                 park_valid;
  hn_acc_t                              park;
  logic                                 evt_valid;
  logic [HT_IDX_W-1:0]                  evt_htid;
  logic                                 evt_take;
  logic [NUM_HT-1:0]                    trk_end;

  // Snoop filter
  logic                                 sf_rd_valid;
  logic [SET_W-1:0]                     sf_rd_set;
  sf_entry_t [SF_WAYS-1:0]              sf_rd_ways;
  logic                                 sf_wr_valid;
  logic [SET_W-1:0]                     sf_wr_set;
  logic [WAY_W-1:0]                     sf_wr_way;
  sf_entry_t                            sf_wr_entry;

  // Buffer sources and their completions
  logic     [NUM_BUF-1:0]               buf_in_valid;
  logic     [NUM_BUF-1:0]               buf_in_ready;
  hn_beat_t [NUM_BUF-1:0]               buf_in;
  logic     [NUM_BUF-1:0][DATA_W-1:0]   buf_in_data;
  logic     [NUM_BUF-1:0][STRB_W-1:0]   buf_in_be;
  logic     [NUM_BUF-1:0]               buf_done_valid;
  hn_beat_t [NUM_BUF-1:0]               buf_done;
  logic     [NUM_HT-1:0]                buf_clear;

  // Buffer sinks
  logic [NUM_BUF-1:0]                   buf_rd_valid;
  logic [NUM_BUF-1:0]                   buf_rd_ready;
  logic [NUM_BUF-1:0][HT_IDX_W-1:0]     buf_rd_htid;
  logic [NUM_BUF-1:0]                   buf_out_valid;
  logic [NUM_BUF-1:0]                   buf_out_ready;
  logic [NUM_BUF-1:0][DATA_W-1:0]       buf_out_data;
  logic [NUM_BUF-1:0][STRB_W-1:0]       buf_out_be;
  logic [NUM_BUF-1:0][BEAT_NUM_W-1:0]   buf_out_beat;
  logic [NUM_BUF-1:0]                   buf_out_last;

  // Write data expected by the trackers, per port
  logic [NUM_PORT-1:0][NUM_HT-1:0]      wdat_open;

  // CompAcks
  logic [NUM_PORT-1:0]                  ack_valid;
  logic [NUM_PORT-1:0][HT_IDX_W-1:0]    ack_htid;

  // Memory requests and write responses
  logic                                 mrd_valid;
  logic                                 mrd_ready;
  hn_mem_req_t                          mrd;
  logic                                 mwr_valid;
  logic                                 mwr_ready;
  hn_mem_req_t                          mwr;
  logic                                 bresp_valid;
  logic [HT_IDX_W-1:0]                  bresp_htid;
  logic                                 bresp_err;

  // Snoops
  logic                                 snp_req_valid;
  logic                                 snp_req_ready;
  hn_snp_req_t                          snp_req;
  logic       [NUM_CPU-1:0]             snp_send_valid;
  logic       [NUM_CPU-1:0]             snp_send_ready;
  csnp_t      [NUM_CPU-1:0]             snp_send;
  logic       [NUM_CPU-1:0]             snprsp_valid;
  hn_snprsp_t [NUM_CPU-1:0]             snprsp;
  logic       [NUM_CPU-1:0][NUM_HT-1:0] snpdat_open;
  logic       [NUM_CPU-1:0][NUM_HT-1:0] snprsp_open;
  logic       [NUM_HT-1:0]              snp_done;
  logic       [NUM_HT-1:0]              snp_data;
  logic       [NUM_HT-1:0]              snp_dirty;
  logic       [SNP_CNT_W-1:0]           snp_sent_count;

  // Responses asked by the trackers: without data and with data
  logic        [NUM_PORT-1:0]           nrsp_valid;
  logic        [NUM_PORT-1:0]           nrsp_ready;
  hn_rsp_req_t [NUM_PORT-1:0]           nrsp;
  logic        [NUM_PORT-1:0]           drsp_valid;
  logic        [NUM_PORT-1:0]           drsp_ready;
  hn_rsp_req_t [NUM_PORT-1:0]           drsp;
  logic        [NUM_PORT-1:0]           drsp_done_valid;
  logic        [NUM_PORT-1:0][HT_IDX_W-1:0] drsp_done_htid;

  // Flits for the ports to send
  logic   [NUM_IO-1:0][RSP_LANES-1:0]   io_send_rsp_valid;
  logic   [NUM_IO-1:0][RSP_LANES-1:0]   io_send_rsp_ready;
  rxrsp_t [NUM_IO-1:0][RSP_LANES-1:0]   io_send_rsp;
  logic   [NUM_IO-1:0]                  io_send_dat_valid;
  logic   [NUM_IO-1:0]                  io_send_dat_ready;
  rxdat_t [NUM_IO-1:0]                  io_send_dat;
  logic   [NUM_IO-1:0][DATA_W-1:0]      io_send_dat_data;
  logic   [NUM_CPU-1:0]                 cpu_send_rsp_valid;
  logic   [NUM_CPU-1:0]                 cpu_send_rsp_ready;
  chrsp_t [NUM_CPU-1:0]                 cpu_send_rsp;
  logic   [NUM_CPU-1:0]                 cpu_send_dat_valid;
  logic   [NUM_CPU-1:0]                 cpu_send_dat_ready;
  chdat_t [NUM_CPU-1:0]                 cpu_send_dat;
  logic   [NUM_CPU-1:0][DATA_W-1:0]     cpu_send_dat_data;

  // Error events and counter events
  hn_err_t [NUM_ERR-1:0]                err;
  logic                                 sf_evict_event;
  logic                                 park_event;

  // I/O ports
  for (genvar p = 0; p < NUM_IO; p++) begin : g_io
    clb_hn_io_port #(
      .DATA_W  (DATA_W),
      .NUM_HT  (NUM_HT),
      .PORT_IDX(p)
    ) u_io_port (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sweep_done      (sweep_done),
      .i_txreq_valid     (i_io_txreq_valid[p]),
      .i_txreq           (i_io_txreq[p]),
      .o_txreq_lcrd      (o_io_txreq_lcrd[p]),
      .i_txdat_valid     (i_io_txdat_valid[p]),
      .i_txdat           (i_io_txdat[p]),
      .i_txdat_data      (i_io_txdat_data[p]),
      .i_txdat_be        (i_io_txdat_be[p]),
      .o_txdat_lcrd      (o_io_txdat_lcrd[p]),
      .i_txrsp_valid     (i_io_txrsp_valid[p]),
      .i_txrsp           (i_io_txrsp[p]),
      .o_txrsp_lcrd      (o_io_txrsp_lcrd[p]),
      .o_rxrsp_valid     (o_io_rxrsp_valid[p]),
      .o_rxrsp           (o_io_rxrsp[p]),
      .i_rxrsp_lcrd      (i_io_rxrsp_lcrd[p]),
      .o_rxdat_valid     (o_io_rxdat_valid[p]),
      .o_rxdat           (o_io_rxdat[p]),
      .o_rxdat_data      (o_io_rxdat_data[p]),
      .i_rxdat_lcrd      (i_io_rxdat_lcrd[p]),
      .o_req_valid       (req_valid[p]),
      .o_req             (req[p]),
      .i_req_pop         (req_pop[p]),
      .o_wdat_valid      (buf_in_valid[p]),
      .i_wdat_ready      (buf_in_ready[p]),
      .o_wdat            (buf_in[p]),
      .o_wdat_data       (buf_in_data[p]),
      .o_wdat_be         (buf_in_be[p]),
      .i_wdat_open       (wdat_open[p]),
      .o_ack_valid       (ack_valid[p]),
      .o_ack_htid        (ack_htid[p]),
      .i_send_rsp_valid  (io_send_rsp_valid[p]),
      .o_send_rsp_ready  (io_send_rsp_ready[p]),
      .i_send_rsp        (io_send_rsp[p]),
      .i_send_dat_valid  (io_send_dat_valid[p]),
      .o_send_dat_ready  (io_send_dat_ready[p]),
      .i_send_dat        (io_send_dat[p]),
      .i_send_dat_data   (io_send_dat_data[p]),
      .o_err             (err[p])
    );
  end

  // Cache ports
  for (genvar c = 0; c < NUM_CPU; c++) begin : g_cpu
    localparam int P = NUM_IO + c;

    clb_hn_cpu_port #(
      .DATA_W  (DATA_W),
      .NUM_HT  (NUM_HT),
      .PORT_IDX(c)
    ) u_cpu_port (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sweep_done      (sweep_done),
      .i_txreq_valid     (i_cpu_txreq_valid[c]),
      .i_txreq           (i_cpu_txreq[c]),
      .o_txreq_lcrd      (o_cpu_txreq_lcrd[c]),
      .i_txdat_valid     (i_cpu_txdat_valid[c]),
      .i_txdat           (i_cpu_txdat[c]),
      .i_txdat_data      (i_cpu_txdat_data[c]),
      .i_txdat_be        (i_cpu_txdat_be[c]),
      .o_txdat_lcrd      (o_cpu_txdat_lcrd[c]),
      .i_txrsp_valid     (i_cpu_txrsp_valid[c]),
      .i_txrsp           (i_cpu_txrsp[c]),
      .o_txrsp_lcrd      (o_cpu_txrsp_lcrd[c]),
      .o_rxrsp_valid     (o_cpu_rxrsp_valid[c]),
      .o_rxrsp           (o_cpu_rxrsp[c]),
      .i_rxrsp_lcrd      (i_cpu_rxrsp_lcrd[c]),
      .o_rxdat_valid     (o_cpu_rxdat_valid[c]),
      .o_rxdat           (o_cpu_rxdat[c]),
      .o_rxdat_data      (o_cpu_rxdat_data[c]),
      .i_rxdat_lcrd      (i_cpu_rxdat_lcrd[c]),
      .o_rxsnp_valid     (o_cpu_rxsnp_valid[c]),
      .o_rxsnp           (o_cpu_rxsnp[c]),
      .i_rxsnp_lcrd      (i_cpu_rxsnp_lcrd[c]),
      .o_req_valid       (req_valid[P]),
      .o_req             (req[P]),
      .i_req_pop         (req_pop[P]),
      .o_wdat_valid      (buf_in_valid[P]),
      .i_wdat_ready      (buf_in_ready[P]),
      .o_wdat            (buf_in[P]),
      .o_wdat_data       (buf_in_data[P]),
      .o_wdat_be         (buf_in_be[P]),
      .i_wdat_open       (wdat_open[P]),
      .i_snpdat_open     (snpdat_open[c]),
      .i_snprsp_open     (snprsp_open[c]),
      .o_ack_valid       (ack_valid[P]),
      .o_ack_htid        (ack_htid[P]),
      .o_snprsp_valid    (snprsp_valid[c]),
      .o_snprsp          (snprsp[c]),
      .i_send_rsp_valid  (cpu_send_rsp_valid[c]),
      .o_send_rsp_ready  (cpu_send_rsp_ready[c]),
      .i_send_rsp        (cpu_send_rsp[c]),
      .i_send_dat_valid  (cpu_send_dat_valid[c]),
      .o_send_dat_ready  (cpu_send_dat_ready[c]),
      .i_send_dat        (cpu_send_dat[c]),
      .i_send_dat_data   (cpu_send_dat_data[c]),
      .i_send_snp_valid  (snp_send_valid[c]),
      .o_send_snp_ready  (snp_send_ready[c]),
      .i_send_snp        (snp_send[c]),
      .o_err             (err[P])
    );
  end

  // Ingress
  clb_hn_ingress #(
    .NUM_IO (NUM_IO),
    .NUM_CPU(NUM_CPU),
    .NUM_HT (NUM_HT),
    .NUM_EVT(NUM_EVT)
  ) u_ingress (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_sweep_done (sweep_done),
    .i_req_valid  (req_valid),
    .i_req        (req),
    .o_req_pop    (req_pop),
    .o_acc_valid  (acc_valid),
    .i_acc_ready  (acc_ready),
    .o_acc        (acc),
    .i_dec_valid  (dec_valid),
    .i_dec_htid   (dec_htid),
    .i_park_valid (park_valid),
    .i_park       (park),
    .o_evt_valid  (evt_valid),
    .o_evt_htid   (evt_htid),
    .i_evt_take   (evt_take),
    .i_end        (trk_end),
    .o_park_event (park_event)
  );

  // Snoop filter
  clb_hn_sf #(
    .SF_SETS(SF_SETS),
    .SF_WAYS(SF_WAYS)
  ) u_sf (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_sweep_done (sweep_done),
    .i_rd_valid   (sf_rd_valid),
    .i_rd_set     (sf_rd_set),
    .o_rd_ways    (sf_rd_ways),
    .i_wr_valid   (sf_wr_valid),
    .i_wr_set     (sf_wr_set),
    .i_wr_way     (sf_wr_way),
    .i_wr_entry   (sf_wr_entry)
  );

  // Coherence pipeline and trackers
  localparam int UPPER_W = LINE_ADDR_W - SET_W;

  // Decision stage to trackers, and the line CAM between them
  logic                          alloc_valid;
  hn_trk_alloc_t                 alloc;
  logic                          evict_valid;
  hn_trk_alloc_t                 evict;
  logic                          cam_valid;
  logic [LINE_ADDR_W-1:0]        cam_line;
  logic [SF_WAYS-1:0][UPPER_W-1:0] cam_way_upper;
  hn_link_t                      cam_pred;
  hn_link_t [SF_WAYS-1:0]        cam_way_pred;
  logic [SF_WAYS-1:0]            cam_rec_ways;

  clb_hn_pipe #(
    .NUM_CPU(NUM_CPU),
    .NUM_HT (NUM_HT),
    .SF_SETS(SF_SETS),
    .SF_WAYS(SF_WAYS)
  ) u_pipe (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_acc_valid     (acc_valid),
    .o_acc_ready     (acc_ready),
    .i_acc           (acc),
    .o_dec_valid     (dec_valid),
    .o_dec_htid      (dec_htid),
    .o_park_valid    (park_valid),
    .o_park          (park),
    .i_evt_valid     (evt_valid),
    .i_evt_htid      (evt_htid),
    .o_evt_take      (evt_take),
    .o_sf_rd_valid   (sf_rd_valid),
    .o_sf_rd_set     (sf_rd_set),
    .i_sf_rd_ways    (sf_rd_ways),
    .o_sf_wr_valid   (sf_wr_valid),
    .o_sf_wr_set     (sf_wr_set),
    .o_sf_wr_way     (sf_wr_way),
    .o_sf_wr_entry   (sf_wr_entry),
    .o_cam_valid     (cam_valid),
    .o_cam_line      (cam_line),
    .o_cam_way_upper (cam_way_upper),
    .i_cam_pred      (cam_pred),
    .i_cam_way_pred  (cam_way_pred),
    .i_cam_rec_ways  (cam_rec_ways),
    .i_end           (trk_end),
    .o_alloc_valid   (alloc_valid),
    .o_alloc         (alloc),
    .o_evict_valid   (evict_valid),
    .o_evict         (evict),
    .o_sf_evict_event(sf_evict_event)
  );

  clb_hn_trk #(
    .NUM_IO (NUM_IO),
    .NUM_CPU(NUM_CPU),
    .NUM_HT (NUM_HT),
    .SF_SETS(SF_SETS),
    .SF_WAYS(SF_WAYS)
  ) u_trk (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_alloc_valid    (alloc_valid),
    .i_alloc          (alloc),
    .i_evict_valid    (evict_valid),
    .i_evict          (evict),
    .i_cam_valid      (cam_valid),
    .i_cam_line       (cam_line),
    .i_cam_way_upper  (cam_way_upper),
    .o_cam_pred       (cam_pred),
    .o_cam_way_pred   (cam_way_pred),
    .o_cam_rec_ways   (cam_rec_ways),
    .i_done_valid     (buf_done_valid),
    .i_done           (buf_done),
    .o_buf_clear      (buf_clear),
    .o_wdat_open      (wdat_open),
    .i_ack_valid      (ack_valid),
    .i_ack_htid       (ack_htid),
    .o_mrd_valid      (mrd_valid),
    .i_mrd_ready      (mrd_ready),
    .o_mrd            (mrd),
    .o_mwr_valid      (mwr_valid),
    .i_mwr_ready      (mwr_ready),
    .o_mwr            (mwr),
    .i_bresp_valid    (bresp_valid),
    .i_bresp_htid     (bresp_htid),
    .i_bresp_err      (bresp_err),
    .o_snp_req_valid  (snp_req_valid),
    .i_snp_req_ready  (snp_req_ready),
    .o_snp_req        (snp_req),
    .i_snp_done       (snp_done),
    .i_snp_data       (snp_data),
    .i_snp_dirty      (snp_dirty),
    .o_nrsp_valid     (nrsp_valid),
    .i_nrsp_ready     (nrsp_ready),
    .o_nrsp           (nrsp),
    .o_drsp_valid     (drsp_valid),
    .i_drsp_ready     (drsp_ready),
    .o_drsp           (drsp),
    .i_drsp_done_valid(drsp_done_valid),
    .i_drsp_done_htid (drsp_done_htid),
    .o_end            (trk_end),
    .o_err            (err[NUM_PORT])
  );

  // Snoop issue and response counting
  clb_hn_snp #(
    .NUM_CPU(NUM_CPU),
    .NUM_HT (NUM_HT)
  ) u_snp (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_req_valid    (snp_req_valid),
    .o_req_ready    (snp_req_ready),
    .i_req          (snp_req),
    .o_snp_valid    (snp_send_valid),
    .i_snp_ready    (snp_send_ready),
    .o_snp          (snp_send),
    .i_rsp_valid    (snprsp_valid),
    .i_rsp          (snprsp),
    .i_dat_valid    (buf_done_valid[NUM_IO+:NUM_CPU]),
    .i_dat          (buf_done[NUM_IO+:NUM_CPU]),
    .o_done         (snp_done),
    .o_data         (snp_data),
    .o_dirty        (snp_dirty),
    .o_snpdat_open  (snpdat_open),
    .o_snprsp_open  (snprsp_open),
    .o_err          (err[NUM_PORT+1]),
    .o_sent_count   (snp_sent_count)
  );

  // Data buffer
  clb_hn_dbuf #(
    .DATA_W (DATA_W),
    .NUM_HT (NUM_HT),
    .NUM_BUF(NUM_BUF)
  ) u_dbuf (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_in_valid   (buf_in_valid),
    .o_in_ready   (buf_in_ready),
    .i_in         (buf_in),
    .i_in_data    (buf_in_data),
    .i_in_be      (buf_in_be),
    .o_done_valid (buf_done_valid),
    .o_done       (buf_done),
    .i_clear      (buf_clear),
    .i_rd_valid   (buf_rd_valid),
    .o_rd_ready   (buf_rd_ready),
    .i_rd_htid    (buf_rd_htid),
    .o_out_valid  (buf_out_valid),
    .i_out_ready  (buf_out_ready),
    .o_out_data   (buf_out_data),
    .o_out_be     (buf_out_be),
    .o_out_beat   (buf_out_beat),
    .o_out_last   (buf_out_last)
  );

  // Memory port
  clb_hn_mem #(
    .DATA_W(DATA_W),
    .NUM_HT(NUM_HT)
  ) u_mem (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .o_m_awvalid   (o_m_awvalid),
    .i_m_awready   (i_m_awready),
    .o_m_awid      (o_m_awid),
    .o_m_awaddr    (o_m_awaddr),
    .o_m_awlen     (o_m_awlen),
    .o_m_awsize    (o_m_awsize),
    .o_m_awburst   (o_m_awburst),
    .o_m_awprot    (o_m_awprot),
    .o_m_awuser    (o_m_awuser),
    .o_m_wvalid    (o_m_wvalid),
    .i_m_wready    (i_m_wready),
    .o_m_wdata     (o_m_wdata),
    .o_m_wstrb     (o_m_wstrb),
    .o_m_wlast     (o_m_wlast),
    .i_m_bvalid    (i_m_bvalid),
    .o_m_bready    (o_m_bready),
    .i_m_bid       (i_m_bid),
    .i_m_bresp     (i_m_bresp),
    .o_m_arvalid   (o_m_arvalid),
    .i_m_arready   (i_m_arready),
    .o_m_arid      (o_m_arid),
    .o_m_araddr    (o_m_araddr),
    .o_m_arlen     (o_m_arlen),
    .o_m_arsize    (o_m_arsize),
    .o_m_arburst   (o_m_arburst),
    .o_m_arprot    (o_m_arprot),
    .o_m_aruser    (o_m_aruser),
    .i_m_rvalid    (i_m_rvalid),
    .o_m_rready    (o_m_rready),
    .i_m_rid       (i_m_rid),
    .i_m_rdata     (i_m_rdata),
    .i_m_rresp     (i_m_rresp),
    .i_m_rlast     (i_m_rlast),
    .i_rd_valid    (mrd_valid),
    .o_rd_ready    (mrd_ready),
    .i_rd          (mrd),
    .i_wr_valid    (mwr_valid),
    .o_wr_ready    (mwr_ready),
    .i_wr          (mwr),
    .o_rdat_valid  (buf_in_valid[MEM_BUF]),
    .i_rdat_ready  (buf_in_ready[MEM_BUF]),
    .o_rdat        (buf_in[MEM_BUF]),
    .o_rdat_data   (buf_in_data[MEM_BUF]),
    .o_rdat_be     (buf_in_be[MEM_BUF]),
    .o_wbuf_valid  (buf_rd_valid[MEM_BUF]),
    .i_wbuf_ready  (buf_rd_ready[MEM_BUF]),
    .o_wbuf_htid   (buf_rd_htid[MEM_BUF]),
    .i_wdat_valid  (buf_out_valid[MEM_BUF]),
    .o_wdat_ready  (buf_out_ready[MEM_BUF]),
    .i_wdat_data   (buf_out_data[MEM_BUF]),
    .i_wdat_be     (buf_out_be[MEM_BUF]),
    .i_wdat_last   (buf_out_last[MEM_BUF]),
    .o_bresp_valid (bresp_valid),
    .o_bresp_htid  (bresp_htid),
    .o_bresp_err   (bresp_err)
  );

  // Response and data issue
  clb_hn_rsp #(
    .DATA_W (DATA_W),
    .NUM_IO (NUM_IO),
    .NUM_CPU(NUM_CPU)
  ) u_rsp (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_nrsp_valid       (nrsp_valid),
    .o_nrsp_ready       (nrsp_ready),
    .i_nrsp             (nrsp),
    .i_drsp_valid       (drsp_valid),
    .o_drsp_ready       (drsp_ready),
    .i_drsp             (drsp),
    .o_drsp_done_valid  (drsp_done_valid),
    .o_drsp_done_htid   (drsp_done_htid),
    .o_rd_valid         (buf_rd_valid[NUM_PORT-1:0]),
    .i_rd_ready         (buf_rd_ready[NUM_PORT-1:0]),
    .o_rd_htid          (buf_rd_htid[NUM_PORT-1:0]),
    .i_out_valid        (buf_out_valid[NUM_PORT-1:0]),
    .o_out_ready        (buf_out_ready[NUM_PORT-1:0]),
    .i_out_data         (buf_out_data[NUM_PORT-1:0]),
    .i_out_beat         (buf_out_beat[NUM_PORT-1:0]),
    .i_out_last         (buf_out_last[NUM_PORT-1:0]),
    .o_io_rsp_valid     (io_send_rsp_valid),
    .i_io_rsp_ready     (io_send_rsp_ready),
    .o_io_rsp           (io_send_rsp),
    .o_io_dat_valid     (io_send_dat_valid),
    .i_io_dat_ready     (io_send_dat_ready),
    .o_io_dat           (io_send_dat),
    .o_io_dat_data      (io_send_dat_data),
    .o_cpu_rsp_valid    (cpu_send_rsp_valid),
    .i_cpu_rsp_ready    (cpu_send_rsp_ready),
    .o_cpu_rsp          (cpu_send_rsp),
    .o_cpu_dat_valid    (cpu_send_dat_valid),
    .i_cpu_dat_ready    (cpu_send_dat_ready),
    .o_cpu_dat          (cpu_send_dat),
    .o_cpu_dat_data     (cpu_send_dat_data)
  );

  // Registers
  clb_hn_regs #(
    .NUM_IO (NUM_IO),
    .NUM_CPU(NUM_CPU),
    .NUM_ERR(NUM_ERR)
  ) u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr          (i_paddr),
    .i_pwdata         (i_pwdata),
    .i_pstrb          (i_pstrb),
    .i_pprot          (i_pprot),
    .o_pready         (o_pready),
    .o_prdata         (o_prdata),
    .o_pslverr        (o_pslverr),
    .o_irq            (o_irq),
    .i_sweep_done     (sweep_done),
    .i_err            (err),
    .i_snp_sent_count (snp_sent_count),
    .i_sf_evict_event (sf_evict_event),
    .i_park_event     (park_event)
  );

endmodule

// Bridge above the home node

module clb_hn_chain_tb
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_ref_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  parameter int NUM_REGIONS = 32,
  parameter int HN_NUM_IO = 2,
  parameter int HN_NUM_CPU = 4,
  parameter int HN_NUM_HT = 128,
  parameter int HN_NUM_EVT = 8,
  parameter int HN_SF_SETS = 2048,
  parameter int HN_SF_WAYS = 8,
  localparam int STRB_W = DATA_W / 8,
  localparam int DATA_BYTES = DATA_W / 8,
  localparam int BEATS_PER_LINE = 512 / DATA_W,
  localparam int MEM_ID_W = clb_hn_pkg::MEM_ID_W,
  localparam int MEM_USER_W = clb_hn_pkg::MEM_USER_W
);

  // Credits that the idle partners hand to the home
  localparam int IDLE_RSP_CREDITS = 4;
  localparam int IDLE_DAT_CREDITS = 8;
  localparam int IDLE_SNP_CREDITS = 4;

  // Home register map
  localparam bit [11:0] HN_CTRL = 12'h000;
  localparam bit [11:0] HN_STATUS = 12'h004;
  localparam bit [11:0] HN_ERR_INFO = 12'h008;
  localparam bit [11:0] HN_ERR_ADDR_LO = 12'h00C;
  localparam bit [11:0] HN_ERR_ADDR_HI = 12'h010;
  localparam bit [11:0] HN_SNP_COUNT = 12'h014;
  localparam bit [11:0] HN_SF_EVICT_COUNT = 12'h018;
  localparam bit [11:0] HN_PARK_COUNT = 12'h01C;

  // Quiet cycles after which a missing memory access counts as lost
  localparam int LOST_ACCESS_CYCLES = 2000;


  // Clock, reset and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Bridge AXI
  logic                   awvalid;
  logic                   awready;
  logic [ID_W-1:0]        awid;
  logic [ADDR_W-1:0]      awaddr;
  logic [LEN_W-1:0]       awlen;
  logic [SIZE_W-1:0]      awsize;
  logic [BURST_W-1:0]     awburst;
  logic [PROT_W-1:0]      awprot;
  logic [USER_W-1:0]      awuser;
  logic                   wvalid;
  logic                   wready;
  logic [DATA_W-1:0]      wdata;
  logic [STRB_W-1:0]      wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [ID_W-1:0]        bid;
  logic [RESP_W-1:0]      bresp;
  logic                   arvalid;
  logic                   arready;
  logic [ID_W-1:0]        arid;
  logic [ADDR_W-1:0]      araddr;
  logic [LEN_W-1:0]       arlen;
  logic [SIZE_W-1:0]      arsize;
  logic [BURST_W-1:0]     arburst;
  logic [PROT_W-1:0]      arprot;
  logic [USER_W-1:0]      aruser;
  logic                   rvalid;
  logic                   rready;
  logic [ID_W-1:0]        rid;
  logic [DATA_W-1:0]      rdata;
  logic [RESP_W-1:0]      rresp;
  logic                   rlast;

  // Bridge APB
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [APB_ADDR_W-1:0]  paddr;
  logic [APB_DATA_W-1:0]  pwdata;
  logic [3:0]             pstrb;
  logic [PROT_W-1:0]      pprot;
  logic                   pready;
  logic [APB_DATA_W-1:0]  prdata;
  logic                   pslverr;
  logic                   irq;

  // Link between the bridge and I/O port 0
  logic                   txreq_valid;
  txreq_t                 txreq;
  logic                   txreq_lcrd;
  logic                   txdat_valid;
  txdat_t                 txdat;
  logic [DATA_W-1:0]      txdat_data;
  logic [STRB_W-1:0]      txdat_be;
  logic                   txdat_lcrd;
  logic                   txrsp_valid;
  txrsp_t                 txrsp;
  logic                   txrsp_lcrd;
  logic [RSP_LANES-1:0]   rxrsp_valid;
  rxrsp_t [RSP_LANES-1:0] rxrsp;
  logic [RSP_LANES-1:0]   rxrsp_lcrd;
  logic                   rxdat_valid;
  rxdat_t                 rxdat;
  logic [DATA_W-1:0]      rxdat_data;
  logic                   rxdat_lcrd;

  // Home I/O ports
  logic   [HN_NUM_IO-1:0]                 io_txreq_valid;
  txreq_t [HN_NUM_IO-1:0]                 io_txreq;
  logic   [HN_NUM_IO-1:0]                 io_txreq_lcrd;
  logic   [HN_NUM_IO-1:0]                 io_txdat_valid;
  txdat_t [HN_NUM_IO-1:0]                 io_txdat;
  logic   [HN_NUM_IO-1:0][DATA_W-1:0]     io_txdat_data;
  logic   [HN_NUM_IO-1:0][STRB_W-1:0]     io_txdat_be;
  logic   [HN_NUM_IO-1:0]                 io_txdat_lcrd;
  logic   [HN_NUM_IO-1:0]                 io_txrsp_valid;
  txrsp_t [HN_NUM_IO-1:0]                 io_txrsp;
  logic   [HN_NUM_IO-1:0]                 io_txrsp_lcrd;
  logic   [HN_NUM_IO-1:0][RSP_LANES-1:0]  io_rxrsp_valid;
  rxrsp_t [HN_NUM_IO-1:0][RSP_LANES-1:0]  io_rxrsp;
  logic   [HN_NUM_IO-1:0][RSP_LANES-1:0]  io_rxrsp_lcrd;
  logic   [HN_NUM_IO-1:0]                 io_rxdat_valid;
  rxdat_t [HN_NUM_IO-1:0]                 io_rxdat;
  logic   [HN_NUM_IO-1:0][DATA_W-1:0]     io_rxdat_data;
  logic   [HN_NUM_IO-1:0]                 io_rxdat_lcrd;

  // Home cache ports
  logic                   [HN_NUM_CPU-1:0]             cpu_txreq_lcrd;
  logic                   [HN_NUM_CPU-1:0]             cpu_txdat_lcrd;
  logic                   [HN_NUM_CPU-1:0]             cpu_txrsp_lcrd;
  logic                   [HN_NUM_CPU-1:0]             cpu_rxrsp_valid;
  clb_hn_pkg::chrsp_t     [HN_NUM_CPU-1:0]             cpu_rxrsp;
  logic                   [HN_NUM_CPU-1:0]             cpu_rxrsp_lcrd;
  logic                   [HN_NUM_CPU-1:0]             cpu_rxdat_valid;
  clb_hn_pkg::chdat_t     [HN_NUM_CPU-1:0]             cpu_rxdat;
  logic                   [HN_NUM_CPU-1:0][DATA_W-1:0] cpu_rxdat_data;
  logic                   [HN_NUM_CPU-1:0]             cpu_rxdat_lcrd;
  logic                   [HN_NUM_CPU-1:0]             cpu_rxsnp_valid;
  clb_hn_pkg::csnp_t      [HN_NUM_CPU-1:0]             cpu_rxsnp;
  logic                   [HN_NUM_CPU-1:0]             cpu_rxsnp_lcrd;

  // Home memory port
  logic                   m_awvalid;
  logic                   m_awready;
  logic [MEM_ID_W-1:0]    m_awid;
  logic [ADDR_W-1:0]      m_awaddr;
  logic [LEN_W-1:0]       m_awlen;
  logic [SIZE_W-1:0]      m_awsize;
  logic [BURST_W-1:0]     m_awburst;
  logic [PROT_W-1:0]      m_awprot;
  logic [MEM_USER_W-1:0]  m_awuser;
  logic                   m_wvalid;
  logic                   m_wready;
  logic [DATA_W-1:0]      m_wdata;
  logic [STRB_W-1:0]      m_wstrb;
  logic                   m_wlast;
  logic                   m_bvalid;
  logic                   m_bready;
  logic [MEM_ID_W-1:0]    m_bid;
  logic [RESP_W-1:0]      m_bresp;
  logic                   m_arvalid;
  logic                   m_arready;
  logic [MEM_ID_W-1:0]    m_arid;
  logic [ADDR_W-1:0]      m_araddr;
  logic [LEN_W-1:0]       m_arlen;
  logic [SIZE_W-1:0]      m_arsize;
  logic [BURST_W-1:0]     m_arburst;
  logic [PROT_W-1:0]      m_arprot;
  logic [MEM_USER_W-1:0]  m_aruser;
  logic                   m_rvalid;
  logic                   m_rready;
  logic [MEM_ID_W-1:0]    m_rid;
  logic [DATA_W-1:0]      m_rdata;
  logic [RESP_W-1:0]      m_rresp;
  logic                   m_rlast;

  // Home APB
  logic                   hn_psel;
  logic                   hn_penable;
  logic                   hn_pwrite;
  logic [APB_ADDR_W-1:0]  hn_paddr;
  logic [APB_DATA_W-1:0]  hn_pwdata;
  logic [3:0]             hn_pstrb;
  logic [PROT_W-1:0]      hn_pprot;
  logic                   hn_pready;
  logic [APB_DATA_W-1:0]  hn_prdata;
  logic                   hn_pslverr;
  logic                   hn_irq;

  clb_top #(
    .DATA_W      (DATA_W),
    .NUM_RD      (NUM_RD),
    .NUM_WR      (NUM_WR),
    .NUM_REGIONS (NUM_REGIONS)
  ) u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_awvalid     (awvalid),
    .o_awready     (awready),
    .i_awid        (awid),
    .i_awaddr      (awaddr),
    .i_awlen       (awlen),
    .i_awsize      (awsize),
    .i_awburst     (awburst),
    .i_awprot      (awprot),
    .i_awuser      (awuser),
    .i_wvalid      (wvalid),
    .o_wready      (wready),
    .i_wdata       (wdata),
    .i_wstrb       (wstrb),
    .i_wlast       (wlast),
    .o_bvalid      (bvalid),
    .i_bready      (bready),
    .o_bid         (bid),
    .o_bresp       (bresp),
    .i_arvalid     (arvalid),
    .o_arready     (arready),
    .i_arid        (arid),
    .i_araddr      (araddr),
    .i_arlen       (arlen),
    .i_arsize      (arsize),
    .i_arburst     (arburst),
    .i_arprot      (arprot),
    .i_aruser      (aruser),
    .o_rvalid      (rvalid),
    .i_rready      (rready),
    .o_rid         (rid),
    .o_rdata       (rdata),
    .o_rresp       (rresp),
    .o_rlast       (rlast),
    .i_psel        (psel),
    .i_penable     (penable),
    .i_pwrite      (pwrite),
    .i_paddr       (paddr),
    .i_pwdata      (pwdata),
    .i_pstrb       (pstrb),
    .i_pprot       (pprot),
    .o_pready      (pready),
    .o_prdata      (prdata),
    .o_pslverr     (pslverr),
    .o_irq         (irq),
    .o_txreq_valid (txreq_valid),
    .o_txreq       (txreq),
    .i_txreq_lcrd  (txreq_lcrd),
    .o_txdat_valid (txdat_valid),
    .o_txdat       (txdat),
    .o_txdat_data  (txdat_data),
    .o_txdat_be    (txdat_be),
    .i_txdat_lcrd  (txdat_lcrd),
    .o_txrsp_valid (txrsp_valid),
    .o_txrsp       (txrsp),
    .i_txrsp_lcrd  (txrsp_lcrd),
    .i_rxrsp_valid (rxrsp_valid),
    .i_rxrsp       (rxrsp),
    .o_rxrsp_lcrd  (rxrsp_lcrd),
    .i_rxdat_valid (rxdat_valid),
    .i_rxdat       (rxdat),
    .i_rxdat_data  (rxdat_data),
    .o_rxdat_lcrd  (rxdat_lcrd)
  );

  // Bridge on I/O port 0, the other I/O ports idle
  always_comb begin
    io_txreq_valid = '0;
    io_txreq = '0;
    io_txdat_valid = '0;
    io_txdat = '0;
    io_txdat_data = '0;
    io_txdat_be = '0;
    io_txrsp_valid = '0;
    io_txrsp = '0;
    io_txreq_valid[0] = txreq_valid;
    io_txreq[0] = txreq;
    io_txdat_valid[0] = txdat_valid;
    io_txdat[0] = txdat;
    io_txdat_data[0] = txdat_data;
    io_txdat_be[0] = txdat_be;
    io_txrsp_valid[0] = txrsp_valid;
    io_txrsp[0] = txrsp;
  end

  assign txreq_lcrd = io_txreq_lcrd[0];
  assign txdat_lcrd = io_txdat_lcrd[0];
  assign txrsp_lcrd = io_txrsp_lcrd[0];
  assign rxrsp_valid = io_rxrsp_valid[0];
  assign rxrsp = io_rxrsp[0];
  assign rxdat_valid = io_rxdat_valid[0];
  assign rxdat = io_rxdat[0];
  assign rxdat_data = io_rxdat_data[0];

  // Idle partners hand out their receive credits after reset, one pulse a cycle
  int idle_given;
  logic idle_rsp_lcrd;
  logic idle_dat_lcrd;
  logic idle_snp_lcrd;

  always @(posedge clk) begin
    if (!rst_n) idle_given <= 0;
    else if (idle_given < 16) idle_given <= idle_given + 1;
  end

  assign idle_rsp_lcrd = rst_n && (idle_given < IDLE_RSP_CREDITS);
  assign idle_dat_lcrd = rst_n && (idle_given < IDLE_DAT_CREDITS);
  assign idle_snp_lcrd = rst_n && (idle_given < IDLE_SNP_CREDITS);

  always_comb begin
    io_rxrsp_lcrd = '0;
    io_rxdat_lcrd = '0;
    io_rxrsp_lcrd[0] = rxrsp_lcrd;
    io_rxdat_lcrd[0] = rxdat_lcrd;
    for (int p = 1; p < HN_NUM_IO; p++) begin
      io_rxrsp_lcrd[p] = {RSP_LANES{idle_rsp_lcrd}};
      io_rxdat_lcrd[p] = idle_dat_lcrd;
    end
    cpu_rxrsp_lcrd = {HN_NUM_CPU{idle_rsp_lcrd}};
    cpu_rxdat_lcrd = {HN_NUM_CPU{idle_dat_lcrd}};
    cpu_rxsnp_lcrd = {HN_NUM_CPU{idle_snp_lcrd}};
  end

  clb_hn_top #(
    .DATA_W  (DATA_W),
    .NUM_IO  (HN_NUM_IO),
    .NUM_CPU (HN_NUM_CPU),
    .NUM_HT  (HN_NUM_HT),
    .NUM_EVT (HN_NUM_EVT),
    .SF_SETS (HN_SF_SETS),
    .SF_WAYS (HN_SF_WAYS)
  ) u_hn (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_io_txreq_valid  (io_txreq_valid),
    .i_io_txreq        (io_txreq),
    .o_io_txreq_lcrd   (io_txreq_lcrd),
    .i_io_txdat_valid  (io_txdat_valid),
    .i_io_txdat        (io_txdat),
    .i_io_txdat_data   (io_txdat_data),
    .i_io_txdat_be     (io_txdat_be),
    .o_io_txdat_lcrd   (io_txdat_lcrd),
    .i_io_txrsp_valid  (io_txrsp_valid),
    .i_io_txrsp        (io_txrsp),
    .o_io_txrsp_lcrd   (io_txrsp_lcrd),
    .o_io_rxrsp_valid  (io_rxrsp_valid),
    .o_io_rxrsp        (io_rxrsp),
    .i_io_rxrsp_lcrd   (io_rxrsp_lcrd),
    .o_io_rxdat_valid  (io_rxdat_valid),
    .o_io_rxdat        (io_rxdat),
    .o_io_rxdat_data   (io_rxdat_data),
    .i_io_rxdat_lcrd   (io_rxdat_lcrd),
    .i_cpu_txreq_valid ('0),
    .i_cpu_txreq       ('0),
    .o_cpu_txreq_lcrd  (cpu_txreq_lcrd),
    .i_cpu_txdat_valid ('0),
    .i_cpu_txdat       ('0),
    .i_cpu_txdat_data  ('0),
    .i_cpu_txdat_be    ('0),
    .o_cpu_txdat_lcrd  (cpu_txdat_lcrd),
    .i_cpu_txrsp_valid ('0),
    .i_cpu_txrsp       ('0),
    .o_cpu_txrsp_lcrd  (cpu_txrsp_lcrd),
    .o_cpu_rxrsp_valid (cpu_rxrsp_valid),
    .o_cpu_rxrsp       (cpu_rxrsp),
    .i_cpu_rxrsp_lcrd  (cpu_rxrsp_lcrd),
    .o_cpu_rxdat_valid (cpu_rxdat_valid),
    .o_cpu_rxdat       (cpu_rxdat),
    .o_cpu_rxdat_data  (cpu_rxdat_data),
    .i_cpu_rxdat_lcrd  (cpu_rxdat_lcrd),
    .o_cpu_rxsnp_valid (cpu_rxsnp_valid),
    .o_cpu_rxsnp       (cpu_rxsnp),
    .i_cpu_rxsnp_lcrd  (cpu_rxsnp_lcrd),
    .o_m_awvalid       (m_awvalid),
    .i_m_awready       (m_awready),
    .o_m_awid          (m_awid),
    .o_m_awaddr        (m_awaddr),
    .o_m_awlen         (m_awlen),
    .o_m_awsize        (m_awsize),
    .o_m_awburst       (m_awburst),
    .o_m_awprot        (m_awprot),
    .o_m_awuser        (m_awuser),
    .o_m_wvalid        (m_wvalid),
    .i_m_wready        (m_wready),
    .o_m_wdata         (m_wdata),
    .o_m_wstrb         (m_wstrb),
    .o_m_wlast         (m_wlast),
    .i_m_bvalid        (m_bvalid),
    .o_m_bready        (m_bready),
    .i_m_bid           (m_bid),
    .i_m_bresp         (m_bresp),
    .o_m_arvalid       (m_arvalid),
    .i_m_arready       (m_arready),
    .o_m_arid          (m_arid),
    .o_m_araddr        (m_araddr),
    .o_m_arlen         (m_arlen),
    .o_m_arsize        (m_arsize),
    .o_m_arburst       (m_arburst),
    .o_m_arprot        (m_arprot),
    .o_m_aruser        (m_aruser),
    .i_m_rvalid        (m_rvalid),
    .o_m_rready        (m_rready),
    .i_m_rid           (m_rid),
    .i_m_rdata         (m_rdata),
    .i_m_rresp         (m_rresp),
    .i_m_rlast         (m_rlast),
    .i_psel            (hn_psel),
    .i_penable         (hn_penable),
    .i_pwrite          (hn_pwrite),
    .i_paddr           (hn_paddr),
    .i_pwdata          (hn_pwdata),
    .i_pstrb           (hn_pstrb),
    .i_pprot           (hn_pprot),
    .o_pready          (hn_pready),
    .o_prdata          (hn_prdata),
    .o_pslverr         (hn_pslverr),
    .o_irq             (hn_irq)
  );

  clb_hn_chain_mem #(
    .DATA_W     (DATA_W),
    .MEM_ID_W   (MEM_ID_W),
    .MEM_USER_W (MEM_USER_W)
  ) u_mem (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_awvalid (m_awvalid),
    .o_awready (m_awready),
    .i_awid    (m_awid),
    .i_awaddr  (m_awaddr),
    .i_awlen   (m_awlen),
    .i_awsize  (m_awsize),
    .i_awburst (m_awburst),
    .i_awprot  (m_awprot),
    .i_awuser  (m_awuser),
    .i_wvalid  (m_wvalid),
    .o_wready  (m_wready),
    .i_wdata   (m_wdata),
    .i_wstrb   (m_wstrb),
    .i_wlast   (m_wlast),
    .o_bvalid  (m_bvalid),
    .i_bready  (m_bready),
    .o_bid     (m_bid),
    .o_bresp   (m_bresp),
    .i_arvalid (m_arvalid),
    .o_arready (m_arready),
    .i_arid    (m_arid),
    .i_araddr  (m_araddr),
    .i_arlen   (m_arlen),
    .i_arsize  (m_arsize),
    .i_arburst (m_arburst),
    .i_arprot  (m_arprot),
    .i_aruser  (m_aruser),
    .o_rvalid  (m_rvalid),
    .i_rready  (m_rready),
    .o_rid     (m_rid),
    .o_rdata   (m_rdata),
    .o_rresp   (m_rresp),
    .o_rlast   (m_rlast)
  );

  clb_axi_master #(
    .DATA_W (DATA_W)
  ) u_axi (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_awvalid (awvalid),
    .i_awready (awready),
    .o_awid    (awid),
    .o_awaddr  (awaddr),
    .o_awlen   (awlen),
    .o_awsize  (awsize),
    .o_awburst (awburst),
    .o_awprot  (awprot),
    .o_awuser  (awuser),
    .o_wvalid  (wvalid),
    .i_wready  (wready),
    .o_wdata   (wdata),
    .o_wstrb   (wstrb),
    .o_wlast   (wlast),
    .i_bvalid  (bvalid),
    .o_bready  (bready),
    .o_arvalid (arvalid),
    .i_arready (arready),
    .o_arid    (arid),
    .o_araddr  (araddr),
    .o_arlen   (arlen),
    .o_arsize  (arsize),
    .o_arburst (arburst),
    .o_arprot  (arprot),
    .o_aruser  (aruser),
    .i_rvalid  (rvalid),
    .o_rready  (rready),
    .i_rid     (rid),
    .i_rlast   (rlast)
  );

  clb_apb_master u_apb (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_pready  (pready),
    .i_prdata  (prdata),
    .i_pslverr (pslverr)
  );

  clb_apb_master u_hn_apb (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_psel    (hn_psel),
    .o_penable (hn_penable),
    .o_pwrite  (hn_pwrite),
    .o_paddr   (hn_paddr),
    .o_pwdata  (hn_pwdata),
    .o_pstrb   (hn_pstrb),
    .o_pprot   (hn_pprot),
    .i_pready  (hn_pready),
    .i_prdata  (hn_prdata),
    .i_pslverr (hn_pslverr)
  );

  // Link records, as the bridge's behavioural home keeps them
  typedef struct {
    longint                 cycle;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_STRB_W-1:0] be;
    logic [LINE_W-1:0]      data;
    logic [TXN_ID_W-1:0]    txn_id;
    logic [TAG_W-1:0]       tag;
    logic [MASTER_W-1:0]    master;
    logic                   non_secure;
  } ack_rec_t;

  typedef struct {
    longint                 cycle;
    req_op_e                op;
    logic [TXN_ID_W-1:0]    txn_id;
    logic [LINE_ADDR_W-1:0] line;
    logic [TAG_W-1:0]       tag;
    logic [MASTER_W-1:0]    master;
    logic                   non_secure;
    logic                   allow_retry;
  } req_rec_t;

  typedef struct {
    longint                 cycle;
    logic [LINE_ADDR_W-1:0] line;
    logic [TXN_ID_W-1:0]    txn_id;
  } read_rec_t;

  // The bridge's scoreboard and tests read their home through u_home. Here it is a record of the
  // link kept at the ports, with the memory model's image. The behavioural home's latency and retry
  // settings do nothing, because the home node sets its own timing and never retries.
  class clb_hn_link_view;
    ack_rec_t             ack_log[$];
    req_rec_t             req_log[$];
    read_rec_t            read_log[$];
    logic [RSP_LANES-1:0] rxrsp_injected;
    logic                 rxdat_injected;

    function new();
      rxrsp_injected = '0;
      rxdat_injected = 1'b0;
    endfunction

    function void set_grant_latency(int min, int max);
    endfunction

    function void set_comp_latency(int min, int max);
    endfunction

    function void set_retry(int percent, int retry_lo, int retry_hi, int credit_lo, int credit_hi);
    endfunction

    function void set_trackers(int n);
    endfunction

    function void set_verbose(bit on);
    endfunction

    function logic [7:0] mem_peek(bit [ADDR_W-1:0] addr);
      return u_mem.mem_peek(addr);
    endfunction

    function bit idle();
      return link_idle();
    endfunction
  endclass

  clb_hn_link_view u_home;

  // Reference model and error count
  clb_ref_model model;
  int error_count;
  string test_name;

  function automatic void tb_error(string msg);
    error_count++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic int total_errors();
    return error_count + model.errors + u_mem.errors();
  endfunction

  // Open transactions on the link and the memory accesses each one owes
  typedef struct {
    txreq_t                 req;
    logic [DBID_W-1:0]      dbid;
    bit                     granted;
    bit                     comp;
    bit                     acked;
    bit                     aw_seen;
    int                     beats;
    logic [LINE_W-1:0]      data;
    logic [LINE_STRB_W-1:0] be;
  } link_write_t;

  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    logic [MEM_USER_W-1:0]  user;
    logic [PROT_W-1:0]      prot;
    logic [TXN_ID_W-1:0]    txn_id;
  } mem_read_t;

  typedef struct {
    logic [LINE_W-1:0]      data;
    logic [LINE_STRB_W-1:0] be;
    logic [DBID_W-1:0]      dbid;
  } mem_write_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
  } mem_beat_t;

  txreq_t      link_reads[int];
  txreq_t      link_wait_grant[int];
  link_write_t link_writes[int];
  mem_read_t   mem_reads[$];
  mem_write_t  mem_w_order[$];
  mem_beat_t   mem_w_beats[$];
  int          mem_w_beat;
  longint      quiet_cycles;
  int          n_mem_reads;
  int          n_mem_writes;
  int          n_grants;
  int          n_early_w;

  function automatic logic [MEM_USER_W-1:0] io_user(txreq_t req);
    return {1'b0, req.master, req.tag};
  endfunction

  function automatic logic [PROT_W-1:0] io_prot(txreq_t req);
    return {1'b0, req.non_secure, 1'b0};
  endfunction

  // Nothing open on the link and at memory. A memory access that never comes is reported at the end,
  // once the ports have been quiet for a while.
  function automatic bit link_idle();
    int owed;
    owed = mem_reads.size();
    foreach (link_writes[d]) if (!link_writes[d].aw_seen) owed++;
    if (link_reads.size() != 0 || link_wait_grant.size() != 0 || !u_mem.idle()) return 0;
    foreach (link_writes[d]) if (!link_writes[d].acked) return 0;
    return (owed == 0) || (quiet_cycles > LOST_ACCESS_CYCLES);
  endfunction

  function automatic void link_reset();
    link_reads.delete();
    link_wait_grant.delete();
    link_writes.delete();
    mem_reads.delete();
    mem_w_order.delete();
    mem_w_beats.delete();
    mem_w_beat = 0;
  endfunction

  // Follow the link and the memory port
  always @(posedge clk) begin
    if (!rst_n) begin
      link_reset();
      quiet_cycles = 0;
    end else begin
      bit active;
      active = txreq_valid || txdat_valid || txrsp_valid || (rxrsp_valid != 0) || rxdat_valid || m_awvalid ||
               m_wvalid || m_arvalid || m_rvalid || m_bvalid;
      quiet_cycles = active ? 0 : quiet_cycles + 1;

      // Requests
      if (txreq_valid) begin
        req_rec_t rec;
        rec.cycle = cycle;
        rec.op = txreq.op;
        rec.txn_id = txreq.txn_id;
        rec.line = txreq.line;
        rec.tag = txreq.tag;
        rec.master = txreq.master;
        rec.non_secure = txreq.non_secure;
        rec.allow_retry = txreq.allow_retry;
        u_home.req_log.push_back(rec);
        if (!txreq.allow_retry) tb_error($sformatf("request txn %02h sent with allow-retry clear", txreq.txn_id));
        if (link_reads.exists(txreq.txn_id) || link_wait_grant.exists(txreq.txn_id))
          tb_error($sformatf("request txn %02h sent while its transaction is open", txreq.txn_id));
        if (op_is_write(txreq.op)) begin
          link_wait_grant[txreq.txn_id] = txreq;
        end else begin
          link_reads[txreq.txn_id] = txreq;
          mem_reads.push_back('{txreq.line, io_user(txreq), io_prot(txreq), txreq.txn_id});
        end
      end

      // Responses on either lane: WriteGrant and Comp of writes only
      for (int lane = 0; lane < RSP_LANES; lane++) begin
        if (rxrsp_valid[lane]) begin
          rxrsp_t r;
          r = rxrsp[lane];
          if (r.kind == RSP_RETRY || r.kind == RSP_CREDIT_GRANT)
            tb_error($sformatf("home sent %s for txn %02h", r.kind.name(), r.txn_id));
          else if (r.cls != CLASS_WRITE)
            tb_error($sformatf("home sent %s of class read for txn %02h", r.kind.name(), r.txn_id));
          else if (int'(r.dbid) >= HN_NUM_HT)
            tb_error($sformatf("%s for txn %02h with dbid %02h, not a tracker", r.kind.name(), r.txn_id, r.dbid));
          else if (r.kind == RSP_WRITE_GRANT) begin
            link_write_t w;
            if (!link_wait_grant.exists(r.txn_id)) begin
              tb_error($sformatf("WriteGrant for txn %02h, which waits for none", r.txn_id));
            end else if (link_writes.exists(r.dbid)) begin
              tb_error($sformatf("WriteGrant for txn %02h reuses dbid %02h of a live write", r.txn_id, r.dbid));
            end else begin
              w.req = link_wait_grant[r.txn_id];
              w.dbid = r.dbid;
              w.granted = 1;
              w.comp = 0;
              w.acked = 0;
              w.aw_seen = 0;
              w.beats = 0;
              w.data = '0;
              w.be = '0;
              link_writes[r.dbid] = w;
              link_wait_grant.delete(r.txn_id);
              n_grants++;
            end
          end else begin
            if (!link_writes.exists(r.dbid) || link_writes[r.dbid].req.txn_id != r.txn_id ||
                link_writes[r.dbid].comp)
              tb_error($sformatf("Comp for txn %02h dbid %02h, which waits for none", r.txn_id, r.dbid));
            else begin
              if (link_writes[r.dbid].beats != BEATS_PER_LINE)
                tb_error($sformatf("Comp for txn %02h after %0d of %0d data flits", r.txn_id,
                                   link_writes[r.dbid].beats, BEATS_PER_LINE));
              link_writes[r.dbid].comp = 1;
            end
            if (r.err) tb_error($sformatf("Comp for txn %02h carries an error", r.txn_id));
          end
        end
      end

      // Write data
      if (txdat_valid) begin
        if (!link_writes.exists(txdat.dbid)) begin
          tb_error($sformatf("bridge sent data to dbid %02h, which no WriteGrant gave", txdat.dbid));
        end else begin
          int b;
          b = int'(txdat.beat);
          link_writes[txdat.dbid].data[b*DATA_W+:DATA_W] = txdat_data;
          link_writes[txdat.dbid].be[b*STRB_W+:STRB_W] = txdat_be;
          link_writes[txdat.dbid].beats++;
        end
      end

      // CompAck makes the write visible at the home
      if (txrsp_valid) begin
        if (!link_writes.exists(txrsp.dbid) || link_writes[txrsp.dbid].acked) begin
          tb_error($sformatf("bridge sent CompAck for dbid %02h, which has no open write", txrsp.dbid));
        end else begin
          ack_rec_t rec;
          link_write_t w;
          w = link_writes[txrsp.dbid];
          rec.cycle = cycle;
          rec.line = w.req.line;
          rec.be = w.be;
          rec.data = w.data;
          rec.txn_id = w.req.txn_id;
          rec.tag = w.req.tag;
          rec.master = w.req.master;
          rec.non_secure = w.req.non_secure;
          u_home.ack_log.push_back(rec);
          link_writes[txrsp.dbid].acked = 1;
          if (w.aw_seen) link_writes.delete(txrsp.dbid);
        end
      end

      // Read data ends a read with its last flit
      if (rxdat_valid) begin
        if (!link_reads.exists(rxdat.txn_id)) begin
          tb_error($sformatf("read data for txn %02h, which has no open read", rxdat.txn_id));
        end else if (rxdat.last) begin
          u_home.read_log.push_back('{cycle, link_reads[rxdat.txn_id].line, rxdat.txn_id});
          link_reads.delete(rxdat.txn_id);
        end
      end

      // Memory reads: one for each request, with its master, tag and security
      if (m_arvalid && m_arready) begin
        int hit;
        hit = -1;
        n_mem_reads++;
        if (int'(m_arid) >= HN_NUM_HT) tb_error($sformatf("ARID %02h is not a tracker", m_arid));
        foreach (mem_reads[i]) if (mem_reads[i].line == m_araddr[ADDR_W-1:LINE_OFS_W]) begin
          if (hit < 0) hit = i;
          if (mem_reads[i].user == m_aruser && mem_reads[i].prot == m_arprot) begin
            hit = i;
            break;
          end
        end
        if (hit < 0) begin
          tb_error($sformatf("memory read of %010h, which no open request asked for", m_araddr));
        end else begin
          if (mem_reads[hit].user != m_aruser || mem_reads[hit].prot != m_arprot)
            tb_error($sformatf("memory read of %010h with ARUSER %02h ARPROT %0d, request txn %02h expects %02h %0d",
                               m_araddr, m_aruser, m_arprot, mem_reads[hit].txn_id, mem_reads[hit].user,
                               mem_reads[hit].prot));
          mem_reads.delete(hit);
        end
      end

      // Memory writes: AWID names the write's tracker, its dbid
      if (m_awvalid && m_awready) begin
        n_mem_writes++;
        if (!link_writes.exists(m_awid) || link_writes[m_awid].aw_seen) begin
          tb_error($sformatf("memory write of %010h with AWID %02h, which names no granted write", m_awaddr,
                             m_awid));
        end else begin
          link_write_t w;
          w = link_writes[m_awid];
          if (m_awaddr[ADDR_W-1:LINE_OFS_W] != w.req.line || m_awuser != io_user(w.req) ||
              m_awprot != io_prot(w.req))
            tb_error($sformatf("memory write of %010h USER %02h PROT %0d for txn %02h of line %09h, expected %02h %0d",
                               m_awaddr, m_awuser, m_awprot, w.req.txn_id, w.req.line, io_user(w.req),
                               io_prot(w.req)));
          mem_w_order.push_back('{w.data, w.be, w.dbid});
          link_writes[m_awid].aw_seen = 1;
          if (w.acked) link_writes.delete(m_awid);
        end
      end

      // W beats in AW order, with the requester's bytes and strobes. A beat may come before its AW,
      // as AXI allows, and then waits here for it.
      if (m_wvalid && m_wready) begin
        if (mem_w_order.size() == 0) n_early_w++;
        mem_w_beats.push_back('{m_wdata, m_wstrb});
      end
      while (mem_w_order.size() > 0 && mem_w_beats.size() > 0) begin
        mem_write_t e;
        mem_beat_t w;
        logic [STRB_W-1:0] be;
        logic [DATA_W-1:0] data;
        e = mem_w_order[0];
        w = mem_w_beats.pop_front();
        be = e.be[mem_w_beat*STRB_W+:STRB_W];
        data = e.data[mem_w_beat*DATA_W+:DATA_W];
        if (w.strb != be)
          tb_error($sformatf("memory W beat %0d of dbid %02h with WSTRB %h, the write enabled %h", mem_w_beat, e.dbid,
                             w.strb, be));
        for (int k = 0; k < STRB_W; k++)
          if (be[k] && w.data[8*k+:8] !== data[8*k+:8]) begin
            tb_error($sformatf("memory W beat %0d of dbid %02h byte %0d is %02h, the write sent %02h", mem_w_beat,
                               e.dbid, k, w.data[8*k+:8], data[8*k+:8]));
            break;
          end
        if (mem_w_beat == BEATS_PER_LINE - 1) begin
          void'(mem_w_order.pop_front());
          mem_w_beat = 0;
        end else begin
          mem_w_beat++;
        end
      end

      // Nothing at the idle ports, and no snoop, since no cache holds a line
      for (int p = 1; p < HN_NUM_IO; p++)
        if (io_rxrsp_valid[p] != 0 || io_rxdat_valid[p]) tb_error($sformatf("home sent a flit to idle I/O port %0d", p));
      for (int c = 0; c < HN_NUM_CPU; c++)
        if (cpu_rxrsp_valid[c] || cpu_rxdat_valid[c] || cpu_rxsnp_valid[c])
          tb_error($sformatf("home sent a flit to cache port %0d, which holds no line", c));
    end
  end

  `include "clb_scoreboard.svh"

  `include "clb_tb_tasks.svh"

  // Home register accesses, which must succeed
  task automatic hn_reg_write(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] rdata;
    bit slverr;
    bit timeout;
    u_hn_apb.transfer(1'b1, addr, data, 4'hF, 3'b000, rdata, slverr, timeout);
    if (timeout || slverr) tb_error($sformatf("home register write %03h: timeout %0b PSLVERR %0b", addr, timeout, slverr));
  endtask

  task automatic hn_reg_read(input bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    bit timeout;
    u_hn_apb.transfer(1'b0, addr, 32'h0, 4'h0, 3'b000, data, slverr, timeout);
    if (timeout || slverr) tb_error($sformatf("home register read %03h: timeout %0b PSLVERR %0b", addr, timeout, slverr));
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle == watchdog) begin
      $display("[%0d] ERROR watchdog: test %s still running after %0d cycles", cycle, test_name, watchdog);
      $display("  model outstanding %0d, bfm busy %0b, link idle %0b, memory idle %0b", model.outstanding,
               u_axi.busy(), link_idle(), u_mem.idle());
      $display("  open on the link: %0d reads, %0d writes without grant, %0d granted writes", link_reads.size(),
               link_wait_grant.size(), link_writes.size());
      $display("TEST %s FAIL (%0d errors)", test_name, total_errors() + 1);
      $fatal(1, "watchdog");
    end
  end

  `include "clb_tests.svh"

  // Memory latencies of the specification's performance conditions, with stalls on every channel
  task automatic mem_busy();
    u_mem.set_read_latency(60, 140);
    u_mem.set_write_latency(20, 60);
    u_mem.set_stalls(20, 20, 20, 20);
    u_mem.set_interleave(30);
  endtask

  // Short memory latencies, so that same-line transactions meet at the home
  task automatic mem_fast();
    u_mem.set_read_latency(2, 12);
    u_mem.set_write_latency(1, 8);
    u_mem.set_stalls(10, 10, 10, 10);
    u_mem.set_interleave(50);
  endtask

  // Wait for the sweep and switch on the home's interrupt
  task automatic hn_start();
    bit [31:0] v;
    int polls;
    polls = 0;
    do begin
      hn_reg_read(HN_STATUS, v);
      polls++;
    end while (!v[0] && polls < HN_SF_SETS);
    if (!v[0]) tb_error("STATUS.SWEEP_DONE never set");
    $display("[%0d] home sweep done after %0d STATUS reads", cycle, polls);
    hn_reg_write(HN_CTRL, 32'h1);
  endtask

  // The home's records after the traffic: no error, no snoop, eviction or parked request
  task automatic hn_end_checks(input bit mem_write_errors);
    bit [31:0] status;
    bit [31:0] info;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    bit [31:0] snoops;
    bit [31:0] evictions;
    bit [31:0] parked;
    int owed;
    hn_reg_read(HN_STATUS, status);
    hn_reg_read(HN_ERR_INFO, info);
    hn_reg_read(HN_ERR_ADDR_LO, addr_lo);
    hn_reg_read(HN_ERR_ADDR_HI, addr_hi);
    hn_reg_read(HN_SNP_COUNT, snoops);
    hn_reg_read(HN_SF_EVICT_COUNT, evictions);
    hn_reg_read(HN_PARK_COUNT, parked);
    $display("[%0d] home: STATUS %08h ERR_INFO %08h ERR_ADDR %02h_%08h, %0d snoops, %0d evictions, %0d parked",
             cycle, status, info, addr_hi, addr_lo, snoops, evictions, parked);
    if (mem_write_errors) begin
      bit [39:0] first;
      first = u_mem.first_write_error;
      if (status != 32'h3)
        tb_error($sformatf("home STATUS %08h after failed memory writes, expected SWEEP_DONE and MEM_ERR", status));
      if (!info[0] || info[7:4] != 4'(clb_hn_pkg::ERR_MEM_WRITE) || info[14:12] != 3'(clb_hn_pkg::CH_MEM_B))
        tb_error($sformatf("home ERR_INFO %08h, expected a memory write error on memory B", info));
      if ({addr_hi[7:0], addr_lo} != first)
        tb_error($sformatf("home ERR_ADDR %02h_%08h, first failed memory write %010h", addr_hi[7:0], addr_lo, first));
      if (!hn_irq) tb_error("home o_irq low with an error recorded and IRQ_EN set");
    end else begin
      if (status != 32'h1) tb_error($sformatf("home STATUS %08h, expected SWEEP_DONE alone", status));
      if (info[0]) tb_error($sformatf("home recorded an error: ERR_INFO %08h", info));
      if (hn_irq) tb_error("home o_irq high");
    end
    if (snoops != 0 || evictions != 0 || parked != 0)
      tb_error($sformatf("home counted %0d snoops, %0d evictions and %0d parked requests with no cache traffic",
                         snoops, evictions, parked));

    owed = mem_reads.size();
    foreach (link_writes[d]) if (!link_writes[d].aw_seen) owed++;
    if (owed != 0) tb_error($sformatf("%0d link requests never reached memory", owed));
    if (mem_w_beats.size() != 0) tb_error($sformatf("%0d memory W beats without an AW", mem_w_beats.size()));
    foreach (link_writes[d]) if (!link_writes[d].acked)
      tb_error($sformatf("write txn %02h dbid %02h never acknowledged", link_writes[d].req.txn_id, d));
    $display("[%0d] link: %0d requests, %0d WriteGrants, %0d CompAcks; memory: %0d reads, %0d writes, most in flight %0d and %0d, %0d W beats before their AW",
             cycle, u_home.req_log.size(), n_grants, u_home.ack_log.size(), n_mem_reads, n_mem_writes, u_mem.max_reads,
             u_mem.max_writes, n_early_w);
  endtask

  // Failed memory reads and writes. A failed read reaches the bridge as SLVERR, which the model expects
  // from the flits, and a failed write is recorded by the home.
  task automatic test_mem_errors();
    mem_fast();
    u_mem.set_errors(20, 20);
    for (int round = 0; round < 4; round++) begin
      for (int w = 0; w < 8; w++) begin
        write_lines(8'(w), 40'h00_2400_0000 + 40'(w) * 40'h1000 + 40'(round) * 40'h100, 2, PROT_SEC, 6'h0);
        read_lines(8'(8 + w), 40'h00_2400_0000 + 40'(w) * 40'h1000, 4, PROT_SEC, 6'h0);
      end
      wait_idle();
    end
    u_mem.set_errors(0, 0);
    if (u_mem.n_read_errors == 0 || u_mem.n_write_errors == 0)
      tb_error($sformatf("memory failed %0d reads and %0d writes, both must fail", u_mem.n_read_errors,
                         u_mem.n_write_errors));
  endtask

  // Data beats at the bridge's AXI port, and the link's request and data credits at the bridge
  longint perf_r_beats;
  longint perf_w_beats;
  int     perf_req_credits;
  int     perf_dat_credits;
  bit     perf_window;
  longint perf_req_flits;
  longint perf_req_starved;
  longint perf_dat_starved;

  always @(posedge clk) begin
    if (!rst_n) begin
      perf_r_beats <= 0;
      perf_w_beats <= 0;
      perf_req_credits <= 0;
      perf_dat_credits <= 0;
    end else begin
      if (rvalid && rready) perf_r_beats <= perf_r_beats + 1;
      if (wvalid && wready) perf_w_beats <= perf_w_beats + 1;
      perf_req_credits <= perf_req_credits + int'(txreq_lcrd) - int'(txreq_valid);
      perf_dat_credits <= perf_dat_credits + int'(txdat_lcrd) - int'(txdat_valid);
      if (perf_window) begin
        if (txreq_valid) perf_req_flits++;
        if (perf_req_credits == 0) perf_req_starved++;
        if (perf_dat_credits == 0) perf_dat_starved++;
      end
    end
  end

  // Memory of the specification's performance conditions, always ready
  task automatic mem_perf();
    u_mem.set_read_latency(60, 140);
    u_mem.set_write_latency(20, 60);
    u_mem.set_stalls(0, 0, 0, 0);
    u_mem.set_interleave(0);
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);
  endtask

  // Beats per cycle over a window after a warm-up, on R or on W
  task automatic perf_measure(input bit is_write, input longint warm, input longint window, output real ratio);
    longint start_beats;
    longint start_cycle;
    longint beats;
    while ((is_write ? perf_w_beats : perf_r_beats) < warm) @(posedge clk);
    start_beats = is_write ? perf_w_beats : perf_r_beats;
    start_cycle = cycle;
    while ((is_write ? perf_w_beats : perf_r_beats) < warm + window) @(posedge clk);
    beats = (is_write ? perf_w_beats : perf_r_beats) - start_beats;
    ratio = real'(beats) / real'(cycle - start_cycle);
    $display("PERF %s bandwidth: %0.1f%% of peak (%0d beats in %0d cycles, DATA_W %0d)", is_write ? "write" : "read",
             100.0 * ratio, beats, cycle - start_cycle, DATA_W);
  endtask

  function automatic void perf_judge(string name, real ratio, real target, string conditions);
    $display("PERF %s: %0.1f%%, target %0.0f%% (%s): target %s", name, 100.0 * ratio, 100.0 * target, conditions,
             (ratio >= target) ? "met" : "missed");
    if (ratio < target) tb_error($sformatf("%s %0.1f%% below the target %0.0f%%", name, 100.0 * ratio, 100.0 * target));
  endfunction

  // Queue aligned INCR16 bursts of full beats: reads on 8 IDs, writes on one ID or four
  task automatic perf_traffic(input int bursts, input bit reads, input bit writes, input int write_ids);
    for (int n = 0; n < bursts; n++) begin
      if (reads) axi_read(8'(n % 8), 40'h00_6000_0000 + 40'(n) * 40'(16 * DATA_BYTES), 15, MAX_SIZE, 1, PROT_SEC, 6'h0);
      if (writes) begin
        bit [DATA_W-1:0] data[$];
        bit [STRB_W-1:0] strb[$];
        for (int k = 0; k < 16; k++) begin
          data.push_back({DATA_W / 32{32'(n * 16 + k)}});
          strb.push_back('1);
        end
        axi_write(8'(16 + n % write_ids), 40'h00_7000_0000 + 40'(n) * 40'(16 * DATA_BYTES), 15, MAX_SIZE, 1, PROT_SEC,
                  6'h0, data, strb);
      end
    end
  endtask

  // Bandwidth with the bridge in front, under the bridge's own read and write conditions
  task automatic test_perf(input bit reads, input bit writes);
    int window;
    real read_ratio;
    real write_ratio;
    if (!$value$plusargs("PERF_BEATS=%d", window)) window = 2000;
    mem_perf();
    if (writes && !reads) set_strong(1);
    $display("[%0d] perf: %0d beats measured after 1000, INCR16 %s%s", cycle, window, reads ? "reads on 8 IDs " : "",
             writes ? (reads ? "and writes on 4 IDs" : "writes on one ID in strong mode") : "");
    perf_traffic((window + 1000 + 256) / 16, reads, writes, reads ? 4 : 1);
    perf_req_flits = 0;
    perf_req_starved = 0;
    perf_dat_starved = 0;
    fork
      if (reads) perf_measure(1'b0, 1000, window, read_ratio);
      if (writes) perf_measure(1'b1, 1000, window, write_ratio);
      begin
        while ((reads ? perf_r_beats : perf_w_beats) < 1000) @(posedge clk);
        perf_window = 1;
        while ((reads ? perf_r_beats : perf_w_beats) < 1000 + window) @(posedge clk);
        perf_window = 0;
      end
    join
    $display("PERF link over %0d %s beats: %0d requests, %0d cycles without a TXREQ credit and %0d without a TXDAT credit at the bridge",
             window, reads ? "read" : "write", perf_req_flits, perf_req_starved, perf_dat_starved);
    if (reads)
      perf_judge(writes ? "full-duplex read bandwidth" : "read bandwidth", read_ratio, writes ? 0.90 : 0.95,
                 "memory read latency 60-140, write 20-60, no cache traffic");
    if (writes)
      perf_judge(reads ? "full-duplex write bandwidth" : "ordered write bandwidth", write_ratio, 0.90,
                 "memory read latency 60-140, write 20-60, no cache traffic");
    wait_idle();
  endtask

  // Bursts of a random test. The large build simulates about three times slower than the small one,
  // so it runs fewer to stay within a minute.
  function automatic int burst_count(int small_count, int large_count);
    int count;
    if ($value$plusargs("COUNT=%d", count)) return count;
    return (DATA_W == 256) ? large_count : small_count;
  endfunction

  task automatic run_chain_test(input string name, output bit found);
    found = 1;
    case (name)
      "hn_chain_smoke": begin
        mem_fast();
        test_smoke();
      end
      "hn_chain_bursts": begin
        mem_fast();
        test_bursts();
      end
      "hn_chain_random": begin
        mem_busy();
        test_random(0, burst_count(200, 80));
      end
      "hn_chain_random_strong": begin
        mem_busy();
        test_random(1, burst_count(150, 60));
      end
      "hn_chain_random_fast": begin
        mem_fast();
        test_random(0, burst_count(200, 120));
      end
      "hn_chain_random_strong_fast": begin
        mem_fast();
        test_random(1, burst_count(150, 80));
      end
      "hn_chain_same_line": begin
        mem_fast();
        test_same_line_reads();
      end
      "hn_chain_check_fail": begin
        mem_fast();
        test_check_fail();
      end
      "hn_chain_mem_errors": test_mem_errors();
      "hn_chain_perf_read_bw": test_perf(1'b1, 1'b0);
      "hn_chain_perf_write_bw": test_perf(1'b0, 1'b1);
      "hn_chain_perf_duplex": test_perf(1'b1, 1'b1);
      default: found = 0;
    endcase
  endtask

  // Test dispatcher
  initial begin
    bit found;
    rst_n = 1'b0;
    cycle = 0;
    error_count = 0;
    n_mem_reads = 0;
    n_mem_writes = 0;
    n_grants = 0;
    n_early_w = 0;
    perf_window = 0;
    u_home = new();
    model = new(DATA_BYTES, NUM_RD, NUM_WR, NUM_REGIONS);
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 300000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hn_chain_smoke";
    $display("TEST %s starting (DATA_W %0d, bridge NUM_RD %0d NUM_WR %0d NUM_REGIONS %0d, home NUM_IO %0d NUM_CPU %0d NUM_HT %0d NUM_EVT %0d SF %0d x %0d)",
             test_name, DATA_W, NUM_RD, NUM_WR, NUM_REGIONS, HN_NUM_IO, HN_NUM_CPU, HN_NUM_HT, HN_NUM_EVT,
             HN_SF_SETS, HN_SF_WAYS);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // The smoke test starts its traffic at once, and it waits at the bridge for the home's first
    // credits. The others start once the sweep has ended, so that their timed sources overlap.
    if (test_name == "hn_chain_smoke") begin
      fork
        hn_start();
      join_none
      run_chain_test(test_name, found);
      wait fork;
    end else begin
      hn_start();
      run_chain_test(test_name, found);
    end
    if (!found) begin
      $display("TEST %s FAIL (unknown test)", test_name);
      $fatal(1, "unknown test %s", test_name);
    end else begin
      end_checks();
      hn_end_checks(test_name == "hn_chain_mem_errors");
      if (total_errors() == 0) begin
        $display("TEST %s PASS", test_name);
        $finish;
      end else begin
        $display("TEST %s FAIL (%0d errors)", test_name, total_errors());
        $fatal(1, "test failed");
      end
    end
  end

endmodule

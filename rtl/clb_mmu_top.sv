// System MMU top level

module clb_mmu_top
  import clb_mmu_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int ID_W = 8,
  parameter int NUM_TLB = 64,
  parameter int NUM_WC = 32,
  parameter int NUM_WALK = 4,
  parameter int NUM_AR = 16,
  parameter int NUM_AW = 16,
  parameter int NUM_IDT = 16,
  parameter int NUM_CTX = 8,
  localparam int STRB_W = DATA_W / 8
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Upstream AW
  input  logic                   i_awvalid,
  output logic                   o_awready,
  input  logic [ID_W-1:0]        i_awid,
  input  logic [VA_W-1:0]        i_awaddr,
  input  logic [LEN_W-1:0]       i_awlen,
  input  logic [SIZE_W-1:0]      i_awsize,
  input  logic [BURST_W-1:0]     i_awburst,
  input  logic [PROT_W-1:0]      i_awprot,
  input  logic [USER_W-1:0]      i_awuser,

  // Upstream W
  input  logic                   i_wvalid,
  output logic                   o_wready,
  input  logic [DATA_W-1:0]      i_wdata,
  input  logic [STRB_W-1:0]      i_wstrb,
  input  logic                   i_wlast,

  // Upstream B
  output logic                   o_bvalid,
  input  logic                   i_bready,
  output logic [ID_W-1:0]        o_bid,
  output logic [RESP_W-1:0]      o_bresp,

  // Upstream AR
  input  logic                   i_arvalid,
  output logic                   o_arready,
  input  logic [ID_W-1:0]        i_arid,
  input  logic [VA_W-1:0]        i_araddr,
  input  logic [LEN_W-1:0]       i_arlen,
  input  logic [SIZE_W-1:0]      i_arsize,
  input  logic [BURST_W-1:0]     i_arburst,
  input  logic [PROT_W-1:0]      i_arprot,
  input  logic [USER_W-1:0]      i_aruser,

  // Upstream R
  output logic                   o_rvalid,
  input  logic                   i_rready,
  output logic [ID_W-1:0]        o_rid,
  output logic [DATA_W-1:0]      o_rdata,
  output logic [RESP_W-1:0]      o_rresp,
  output logic                   o_rlast,

  // Downstream AW
  output logic                   o_m_awvalid,
  input  logic                   i_m_awready,
  output logic [ID_W-1:0]        o_m_awid,
  output logic [PA_W-1:0]        o_m_awaddr,
  output logic [LEN_W-1:0]       o_m_awlen,
  output logic [SIZE_W-1:0]      o_m_awsize,
  output logic [BURST_W-1:0]     o_m_awburst,
  output logic [PROT_W-1:0]      o_m_awprot,
  output logic [USER_W-1:0]      o_m_awuser,

  // Downstream W
  output logic                   o_m_wvalid,
  input  logic                   i_m_wready,
  output logic [DATA_W-1:0]      o_m_wdata,
  output logic [STRB_W-1:0]      o_m_wstrb,
  output logic                   o_m_wlast,

  // Downstream B
  input  logic                   i_m_bvalid,
  output logic                   o_m_bready,
  input  logic [ID_W-1:0]        i_m_bid,
  input  logic [RESP_W-1:0]      i_m_bresp,

  // Downstream AR
  output logic                   o_m_arvalid,
  input  logic                   i_m_arready,
  output logic [ID_W-1:0]        o_m_arid,
  output logic [PA_W-1:0]        o_m_araddr,
  output logic [LEN_W-1:0]       o_m_arlen,
  output logic [SIZE_W-1:0]      o_m_arsize,
  output logic [BURST_W-1:0]     o_m_arburst,
  output logic [PROT_W-1:0]      o_m_arprot,
  output logic [USER_W-1:0]      o_m_aruser,

  // Downstream R
  input  logic                   i_m_rvalid,
  output logic                   o_m_rready,
  input  logic [ID_W-1:0]        i_m_rid,
  input  logic [DATA_W-1:0]      i_m_rdata,
  input  logic [RESP_W-1:0]      i_m_rresp,
  input  logic                   i_m_rlast,

  // Walk port AR
  output logic                   o_walk_arvalid,
  input  logic                   i_walk_arready,
  output logic [WALK_ID_W-1:0]   o_walk_arid,
  output logic [PA_W-1:0]        o_walk_araddr,
  output logic [LEN_W-1:0]       o_walk_arlen,
  output logic [SIZE_W-1:0]      o_walk_arsize,
  output logic [BURST_W-1:0]     o_walk_arburst,
  output logic [PROT_W-1:0]      o_walk_arprot,

  // Walk port R
  input  logic                   i_walk_rvalid,
  output logic                   o_walk_rready,
  input  logic [WALK_ID_W-1:0]   i_walk_rid,
  input  logic [WALK_DATA_W-1:0] i_walk_rdata,
  input  logic [RESP_W-1:0]      i_walk_rresp,
  input  logic                   i_walk_rlast,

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

  output logic                   o_irq
);

  localparam int NUM_PORTS = 2;
  localparam int PORT_AR = 0;
  localparam int PORT_AW = 1;

  // Configuration
  logic                                   enable;
  logic                                   ar_after_aw;
  logic [NUM_STREAMS-1:0]                 stream_valid;
  logic [NUM_STREAMS-1:0][CTX_W-1:0]      stream_ctx;
  ctx_cfg_t [NUM_CTX-1:0]                 ctx_cfg;
  logic                                   inv_valid;
  inv_cmd_t                               inv;

  // Generations
  logic                                   gen;
  logic [1:0]                             gen_busy_ar;
  logic [1:0]                             gen_busy_aw;
  logic [1:0]                             gen_busy_walk;

  // AW progress seen by the AR queue
  logic [AW_CNT_W-1:0]                    aw_acc_cnt;
  logic [AW_CNT_W-1:0]                    aw_out_cnt;

  // TLB lookups, one port a channel
  logic [NUM_PORTS-1:0]                   lookup_valid;
  logic [NUM_PORTS-1:0][CTX_W-1:0]        lookup_ctx;
  logic [NUM_PORTS-1:0][VPN_W-1:0]        lookup_vpn;
  logic [NUM_PORTS-1:0][PROT_W-1:0]       lookup_prot;
  logic [NUM_PORTS-1:0]                   lookup_write;
  logic [NUM_PORTS-1:0]                   lookup_hit;
  logic [NUM_PORTS-1:0]                   lookup_perm_ok;
  logic [NUM_PORTS-1:0]                   lookup_first_use;
  logic [NUM_PORTS-1:0][PPN_W-1:0]        lookup_ppn;

  // TLB probe and fill
  logic                                   probe_valid;
  logic [CTX_W-1:0]                       probe_ctx;
  logic [VPN_W-1:0]                       probe_vpn;
  logic                                   probe_hit;
  logic                                   tlb_fill_valid;
  tlb_entry_t                             tlb_fill;

  // Walk requests and results
  logic [NUM_PORTS-1:0]                   walk_valid;
  walk_req_t [NUM_PORTS-1:0]              walk_req;
  logic [NUM_PORTS-1:0]                   walk_ready;
  logic [NUM_PORTS-1:0][WALK_ID_W-1:0]    walk_slot;
  logic                                   walk_done_valid;
  logic [WALK_ID_W-1:0]                   walk_done_slot;
  walk_result_t                           walk_done;

  // Walk cache
  logic                                   wc_lookup_valid;
  wc_lookup_t                             wc_lookup;
  logic                                   wc_result_valid;
  wc_result_t                             wc_result;
  logic                                   wc_fill_valid;
  wc_entry_t                              wc_fill;

  // Fault reports
  logic [NUM_PORTS-1:0]                   fault_valid;
  fault_rec_t [NUM_PORTS-1:0]             fault;

  // Local errors and completions
  logic                                   rerr_valid;
  logic                                   rerr_ready;
  logic [ID_W-1:0]                        rerr_id;
  logic [LEN_W-1:0]                       rerr_len;
  logic                                   werr_valid;
  logic                                   werr_ready;
  logic [ID_W-1:0]                        werr_id;
  logic                                   ar_done_valid;
  logic [ID_W-1:0]                        ar_done_id;
  logic                                   aw_done_valid;
  logic [ID_W-1:0]                        aw_done_id;

  // W decisions
  logic                                   wdec_valid;
  logic                                   wdec_drop;
  logic                                   wdec_ready;
  logic                                   drop_done;

  // AR translation queue
  clb_mmu_req #(
    .ID_W(ID_W),
    .NUM_Q(NUM_AR),
    .NUM_IDT(NUM_IDT),
    .NUM_CTX(NUM_CTX),
    .IS_WRITE(0)
  ) u_ar (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_avalid(i_arvalid),
    .o_aready(o_arready),
    .i_aid(i_arid),
    .i_aaddr(i_araddr),
    .i_alen(i_arlen),
    .i_asize(i_arsize),
    .i_aburst(i_arburst),
    .i_aprot(i_arprot),
    .i_auser(i_aruser),
    .o_m_avalid(o_m_arvalid),
    .i_m_aready(i_m_arready),
    .o_m_aid(o_m_arid),
    .o_m_aaddr(o_m_araddr),
    .o_m_alen(o_m_arlen),
    .o_m_asize(o_m_arsize),
    .o_m_aburst(o_m_arburst),
    .o_m_aprot(o_m_arprot),
    .o_m_auser(o_m_aruser),
    .i_enable(enable),
    .i_ar_after_aw(ar_after_aw),
    .i_stream_valid(stream_valid),
    .i_stream_ctx(stream_ctx),
    .i_ctx_cfg(ctx_cfg),
    .i_gen(gen),
    .o_gen_busy(gen_busy_ar),
    .i_inv_valid(inv_valid),
    .o_aw_acc_cnt(),
    .o_aw_out_cnt(),
    .i_aw_acc_cnt(aw_acc_cnt),
    .i_aw_out_cnt(aw_out_cnt),
    .o_lookup_valid(lookup_valid[PORT_AR]),
    .o_lookup_ctx(lookup_ctx[PORT_AR]),
    .o_lookup_vpn(lookup_vpn[PORT_AR]),
    .o_lookup_prot(lookup_prot[PORT_AR]),
    .o_lookup_write(lookup_write[PORT_AR]),
    .i_lookup_hit(lookup_hit[PORT_AR]),
    .i_lookup_perm_ok(lookup_perm_ok[PORT_AR]),
    .i_lookup_first_use(lookup_first_use[PORT_AR]),
    .i_lookup_ppn(lookup_ppn[PORT_AR]),
    .o_walk_valid(walk_valid[PORT_AR]),
    .o_walk_req(walk_req[PORT_AR]),
    .i_walk_ready(walk_ready[PORT_AR]),
    .i_walk_slot(walk_slot[PORT_AR]),
    .i_walk_done_valid(walk_done_valid),
    .i_walk_done_slot(walk_done_slot),
    .i_walk_done(walk_done),
    .o_fault_valid(fault_valid[PORT_AR]),
    .o_fault(fault[PORT_AR]),
    .o_err_valid(rerr_valid),
    .i_err_ready(rerr_ready),
    .o_err_id(rerr_id),
    .o_err_len(rerr_len),
    .i_done_valid(ar_done_valid),
    .i_done_id(ar_done_id),
    .o_wdec_valid(),
    .o_wdec_drop(),
    .i_wdec_ready(1'b0)
  );

  // AW translation queue
  clb_mmu_req #(
    .ID_W(ID_W),
    .NUM_Q(NUM_AW),
    .NUM_IDT(NUM_IDT),
    .NUM_CTX(NUM_CTX),
    .IS_WRITE(1)
  ) u_aw (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_avalid(i_awvalid),
    .o_aready(o_awready),
    .i_aid(i_awid),
    .i_aaddr(i_awaddr),
    .i_alen(i_awlen),
    .i_asize(i_awsize),
    .i_aburst(i_awburst),
    .i_aprot(i_awprot),
    .i_auser(i_awuser),
    .o_m_avalid(o_m_awvalid),
    .i_m_aready(i_m_awready),
    .o_m_aid(o_m_awid),
    .o_m_aaddr(o_m_awaddr),
    .o_m_alen(o_m_awlen),
    .o_m_asize(o_m_awsize),
    .o_m_aburst(o_m_awburst),
    .o_m_aprot(o_m_awprot),
    .o_m_auser(o_m_awuser),
    .i_enable(enable),
    .i_ar_after_aw(1'b0),
    .i_stream_valid(stream_valid),
    .i_stream_ctx(stream_ctx),
    .i_ctx_cfg(ctx_cfg),
    .i_gen(gen),
    .o_gen_busy(gen_busy_aw),
    .i_inv_valid(inv_valid),
    .o_aw_acc_cnt(aw_acc_cnt),
    .o_aw_out_cnt(aw_out_cnt),
    .i_aw_acc_cnt('0),
    .i_aw_out_cnt('0),
    .o_lookup_valid(lookup_valid[PORT_AW]),
    .o_lookup_ctx(lookup_ctx[PORT_AW]),
    .o_lookup_vpn(lookup_vpn[PORT_AW]),
    .o_lookup_prot(lookup_prot[PORT_AW]),
    .o_lookup_write(lookup_write[PORT_AW]),
    .i_lookup_hit(lookup_hit[PORT_AW]),
    .i_lookup_perm_ok(lookup_perm_ok[PORT_AW]),
    .i_lookup_first_use(lookup_first_use[PORT_AW]),
    .i_lookup_ppn(lookup_ppn[PORT_AW]),
    .o_walk_valid(walk_valid[PORT_AW]),
    .o_walk_req(walk_req[PORT_AW]),
    .i_walk_ready(walk_ready[PORT_AW]),
    .i_walk_slot(walk_slot[PORT_AW]),
    .i_walk_done_valid(walk_done_valid),
    .i_walk_done_slot(walk_done_slot),
    .i_walk_done(walk_done),
    .o_fault_valid(fault_valid[PORT_AW]),
    .o_fault(fault[PORT_AW]),
    .o_err_valid(werr_valid),
    .i_err_ready(werr_ready),
    .o_err_id(werr_id),
    .o_err_len(),
    .i_done_valid(aw_done_valid),
    .i_done_id(aw_done_id),
    .o_wdec_valid(wdec_valid),
    .o_wdec_drop(wdec_drop),
    .i_wdec_ready(wdec_ready)
  );

  // TLB
  clb_mmu_tlb #(
    .NUM_TLB(NUM_TLB),
    .NUM_PORTS(NUM_PORTS)
  ) u_tlb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_lookup_valid(lookup_valid),
    .i_lookup_ctx(lookup_ctx),
    .i_lookup_vpn(lookup_vpn),
    .i_lookup_prot(lookup_prot),
    .i_lookup_write(lookup_write),
    .o_lookup_hit(lookup_hit),
    .o_lookup_perm_ok(lookup_perm_ok),
    .o_lookup_first_use(lookup_first_use),
    .o_lookup_ppn(lookup_ppn),
    .i_probe_valid(probe_valid),
    .i_probe_ctx(probe_ctx),
    .i_probe_vpn(probe_vpn),
    .o_probe_hit(probe_hit),
    .i_fill_valid(tlb_fill_valid),
    .i_fill(tlb_fill),
    .i_inv_valid(inv_valid),
    .i_inv(inv)
  );

  // Page table walker
  clb_mmu_ptw #(
    .NUM_WALK(NUM_WALK),
    .NUM_CTX(NUM_CTX),
    .NUM_PORTS(NUM_PORTS)
  ) u_ptw (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ctx_cfg(ctx_cfg),
    .i_gen(gen),
    .o_gen_busy(gen_busy_walk),
    .i_inv_valid(inv_valid),
    .i_walk_valid(walk_valid),
    .i_walk_req(walk_req),
    .o_walk_ready(walk_ready),
    .o_walk_slot(walk_slot),
    .o_done_valid(walk_done_valid),
    .o_done_slot(walk_done_slot),
    .o_done(walk_done),
    .o_probe_valid(probe_valid),
    .o_probe_ctx(probe_ctx),
    .o_probe_vpn(probe_vpn),
    .i_probe_hit(probe_hit),
    .o_tlb_fill_valid(tlb_fill_valid),
    .o_tlb_fill(tlb_fill),
    .o_wc_lookup_valid(wc_lookup_valid),
    .o_wc_lookup(wc_lookup),
    .i_wc_result_valid(wc_result_valid),
    .i_wc_result(wc_result),
    .o_wc_fill_valid(wc_fill_valid),
    .o_wc_fill(wc_fill),
    .o_walk_arvalid(o_walk_arvalid),
    .i_walk_arready(i_walk_arready),
    .o_walk_arid(o_walk_arid),
    .o_walk_araddr(o_walk_araddr),
    .o_walk_arprot(o_walk_arprot),
    .i_walk_rvalid(i_walk_rvalid),
    .o_walk_rready(o_walk_rready),
    .i_walk_rid(i_walk_rid),
    .i_walk_rdata(i_walk_rdata),
    .i_walk_rresp(i_walk_rresp),
    .i_walk_rlast(i_walk_rlast)
  );

  // Single 8-byte beats on the walk port
  assign o_walk_arlen = '0;
  assign o_walk_arsize = SIZE_W'(3);
  assign o_walk_arburst = BURST_W'(1);

  // Walk cache
  clb_mmu_wcache #(
    .NUM_WC(NUM_WC)
  ) u_wcache (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_lookup_valid(wc_lookup_valid),
    .i_lookup(wc_lookup),
    .o_result_valid(wc_result_valid),
    .o_result(wc_result),
    .i_fill_valid(wc_fill_valid),
    .i_fill(wc_fill),
    .i_inv_valid(inv_valid),
    .i_inv(inv)
  );

  // W path
  clb_mmu_wdat #(
    .DATA_W(DATA_W),
    .NUM_DEC(NUM_AW)
  ) u_wdat (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_wvalid(i_wvalid),
    .o_wready(o_wready),
    .i_wdata(i_wdata),
    .i_wstrb(i_wstrb),
    .i_wlast(i_wlast),
    .o_m_wvalid(o_m_wvalid),
    .i_m_wready(i_m_wready),
    .o_m_wdata(o_m_wdata),
    .o_m_wstrb(o_m_wstrb),
    .o_m_wlast(o_m_wlast),
    .i_dec_valid(wdec_valid),
    .i_dec_drop(wdec_drop),
    .o_dec_ready(wdec_ready),
    .o_drop_done(drop_done)
  );

  // Responses
  clb_mmu_resp #(
    .DATA_W(DATA_W),
    .ID_W(ID_W),
    .NUM_ERR(NUM_AW)
  ) u_resp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_m_bvalid(i_m_bvalid),
    .o_m_bready(o_m_bready),
    .i_m_bid(i_m_bid),
    .i_m_bresp(i_m_bresp),
    .i_m_rvalid(i_m_rvalid),
    .o_m_rready(o_m_rready),
    .i_m_rid(i_m_rid),
    .i_m_rdata(i_m_rdata),
    .i_m_rresp(i_m_rresp),
    .i_m_rlast(i_m_rlast),
    .o_bvalid(o_bvalid),
    .i_bready(i_bready),
    .o_bid(o_bid),
    .o_bresp(o_bresp),
    .o_rvalid(o_rvalid),
    .i_rready(i_rready),
    .o_rid(o_rid),
    .o_rdata(o_rdata),
    .o_rresp(o_rresp),
    .o_rlast(o_rlast),
    .i_rerr_valid(rerr_valid),
    .o_rerr_ready(rerr_ready),
    .i_rerr_id(rerr_id),
    .i_rerr_len(rerr_len),
    .i_werr_valid(werr_valid),
    .o_werr_ready(werr_ready),
    .i_werr_id(werr_id),
    .i_drop_done(drop_done),
    .o_ar_done_valid(ar_done_valid),
    .o_ar_done_id(ar_done_id),
    .o_aw_done_valid(aw_done_valid),
    .o_aw_done_id(aw_done_id)
  );

  // Registers
  clb_mmu_regs #(
    .NUM_CTX(NUM_CTX),
    .NUM_PORTS(NUM_PORTS)
  ) u_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .i_pwrite(i_pwrite),
    .i_paddr(i_paddr),
    .i_pwdata(i_pwdata),
    .i_pstrb(i_pstrb),
    .i_pprot(i_pprot),
    .o_pready(o_pready),
    .o_prdata(o_prdata),
    .o_pslverr(o_pslverr),
    .o_enable(enable),
    .o_ar_after_aw(ar_after_aw),
    .o_stream_valid(stream_valid),
    .o_stream_ctx(stream_ctx),
    .o_ctx_cfg(ctx_cfg),
    .o_inv_valid(inv_valid),
    .o_inv(inv),
    .o_gen(gen),
    .i_gen_busy(gen_busy_ar | gen_busy_aw | gen_busy_walk),
    .i_fault_valid(fault_valid),
    .i_fault(fault),
    .o_irq(o_irq)
  );

endmodule

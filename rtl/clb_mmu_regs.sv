// System MMU registers

module clb_mmu_regs
  import clb_mmu_pkg::*;
#(
  parameter int NUM_CTX = 8,
  parameter int NUM_PORTS = 2
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // APB4
  input  logic                                i_psel,
  input  logic                                i_penable,
  input  logic                                i_pwrite,
  input  logic [APB_ADDR_W-1:0]               i_paddr,
  input  logic [APB_DATA_W-1:0]               i_pwdata,
  input  logic [3:0]                          i_pstrb,
  input  logic [PROT_W-1:0]                   i_pprot,
  output logic                                o_pready,
  output logic [APB_DATA_W-1:0]               o_prdata,
  output logic                                o_pslverr,

  // Configuration
  output logic                                o_enable,
  output logic                                o_ar_after_aw,
  output logic [NUM_STREAMS-1:0]              o_stream_valid,
  output logic [NUM_STREAMS-1:0][CTX_W-1:0]   o_stream_ctx,
  output ctx_cfg_t [NUM_CTX-1:0]              o_ctx_cfg,

  // Invalidation
  output logic                                o_inv_valid,
  output inv_cmd_t                            o_inv,

  // Generations for SYNC
  output logic                                o_gen,
  input  logic [1:0]                          i_gen_busy,

  // Fault reports, one port a channel
  input  logic [NUM_PORTS-1:0]                i_fault_valid,
  input  fault_rec_t [NUM_PORTS-1:0]          i_fault,

  output logic                                o_irq
);

  localparam int STRB_W = APB_DATA_W / 8;
  localparam int NONSECURE_BIT = 1;

  // Records 0 to NUM_CTX-1 belong to the contexts, the last one is global
  localparam int NUM_REC = NUM_CTX + 1;
  localparam int REC_GLOBAL = NUM_CTX;
  localparam int REC_IDX_W = $clog2(NUM_REC);

  // Windows
  localparam int STREAM_NUM_LSB = 2;
  localparam int CTX_OFS_W = $clog2(REG_CTX_STRIDE);
  localparam logic [APB_ADDR_W-1:0] CTX_WINDOW_SIZE = APB_ADDR_W'(MAX_CTX * REG_CTX_STRIDE);
  localparam logic [APB_ADDR_W-1:0] STREAM_WINDOW_SIZE = APB_ADDR_W'(4 * NUM_STREAMS);
  localparam logic [APB_ADDR_W-1:0] FAULT_WINDOW_SIZE = 12'h020;

  // Register fields not in the package
  localparam int SYNC_STATUS_ACTIVE = 0;
  localparam int SYNC_STATUS_PENDING = 1;
  localparam int INV_ADDR_LO_W = APB_DATA_W - PAGE_OFS_W;
  localparam int INV_ADDR_HI_W = VPN_W - INV_ADDR_LO_W;
  localparam int TTBR_HI_W = IPA_W - APB_DATA_W;
  localparam int VTTBR_HI_W = PA_W - APB_DATA_W;
  localparam int VA_HI_W = VA_W - APB_DATA_W;
  localparam int IPA_HI_W = IPA_W - APB_DATA_W;
  localparam int T0SZ_W = 6;
  localparam int SL0_W = 2;
  localparam int INV_KIND_W = 2;

  // Cycles after a generation flip before its drain status is trusted, so that a transaction taken in
  // the flip cycle is seen busy even where the busy flags are registered
  localparam int SETTLE_CYCLES = 2;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // Selected register
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_CTRL,
    SEL_SYNC,
    SEL_SYNC_STATUS,
    SEL_INV_CMD,
    SEL_INV_ADDR_LO,
    SEL_INV_ADDR_HI,
    SEL_IRQ_STATUS,
    SEL_STREAM,
    SEL_CFG,
    SEL_TTBR_LO,
    SEL_TTBR_HI,
    SEL_VTTBR_LO,
    SEL_VTTBR_HI,
    SEL_FSR,
    SEL_VA_LO,
    SEL_VA_HI,
    SEL_IPA_LO,
    SEL_IPA_HI
  } sel_e;

  // APB phases and decode
  logic                                   setup;
  logic                                   access;
  logic                                   nonsecure;
  sel_e                                   sel;
  logic [APB_ADDR_W-1:0]                  addr;
  logic [APB_ADDR_W-1:0]                  ctx_rel;
  logic [APB_ADDR_W-1:0]                  ctx_ofs;
  logic [APB_ADDR_W-1:0]                  stream_rel;
  logic [APB_ADDR_W-1:0]                  gfault_ofs;
  logic                                   in_ctx_window;
  logic                                   in_stream_window;
  logic                                   in_gfault_window;
  logic [CTX_W-1:0]                       ctx_num;
  logic                                   ctx_exists;
  logic [STREAM_W-1:0]                    stream_num;
  logic [REC_IDX_W-1:0]                   rec_num;
  logic                                   sel_ctx_reg;

  // Values seen by the access
  logic [APB_DATA_W-1:0]                  write_mask;
  logic [APB_DATA_W-1:0]                  old_value;
  logic [APB_DATA_W-1:0]                  new_value;
  logic [APB_DATA_W-1:0]                  read_data;
  ctx_cfg_t                               sel_cfg;
  logic [APB_DATA_W-1:0]                  rec_fsr;
  logic [VA_W-1:0]                        rec_va;
  logic [IPA_W-1:0]                       rec_ipa;
  logic                                   sel_ctx_ns;
  logic [CTX_W-1:0]                       stream_old_ctx;
  logic [CTX_W-1:0]                       stream_new_ctx;
  logic                                   secure_err;
  logic                                   write_ok;

  logic [APB_DATA_W-1:0]                  prdata_r;
  logic                                   err_r;

  // Control, stream table and contexts
  logic                                   enable_r;
  logic                                   ar_after_aw_r;
  logic                                   gfault_irq_en_r;
  logic                                   gfault_irq_en_nxt;
  logic                                   ctrl_write;
  logic [NUM_STREAMS-1:0]                 stream_valid_r;
  logic [NUM_STREAMS-1:0]                 stream_valid_nxt;
  logic [NUM_STREAMS-1:0][CTX_W-1:0]      stream_ctx_r;
  logic [NUM_STREAMS-1:0][CTX_W-1:0]      stream_ctx_nxt;
  ctx_cfg_t [NUM_CTX-1:0]                 ctx_cfg_r;
  ctx_cfg_t [NUM_CTX-1:0]                 ctx_cfg_nxt;

  // Invalidation
  logic [VPN_W-1:0]                       inv_page_r;
  logic [VPN_W-1:0]                       inv_page_nxt;
  inv_kind_e                              inv_kind_r;
  logic [CTX_W-1:0]                       inv_ctx_r;
  logic                                   inv_valid_r;
  logic                                   inv_write;

  // SYNC
  logic                                   sync_write;
  logic                                   gen_r;
  logic                                   active_r;
  logic                                   pending_r;
  logic [SETTLE_W-1:0]                    settle_r;
  logic                                   old_gen_busy;
  logic                                   drained;

  // Fault records and interrupt
  logic                                   rec_clear;
  logic [NUM_CTX-1:0]                     ctx_irq_en;
  logic [NUM_CTX-1:0]                     ctx_irq_en_nxt;
  logic [MAX_CTX:0]                       irq_status;

  // Merge the strobed bytes of a write into a register image
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_image,
                                                  input logic [APB_DATA_W-1:0] data, input logic [APB_DATA_W-1:0] mask);
    return (old_image & ~mask) | (data & mask);
  endfunction

  // Register image of a stream entry
  function automatic logic [APB_DATA_W-1:0] stream_image(input logic valid, input logic [CTX_W-1:0] ctx);
    logic [APB_DATA_W-1:0] image;
    image = '0;
    image[STREAM_VALID] = valid;
    image[STREAM_CTX_LO+:CTX_W] = ctx;
    return image;
  endfunction

  // NS bit of a context, with an absent context taken as secure
  function automatic logic ctx_ns(input ctx_cfg_t [NUM_CTX-1:0] cfg, input logic [CTX_W-1:0] ctx);
    logic ns;
    ns = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx == CTX_W'(c)) begin
        ns = cfg[c].ns;
      end
    end
    return ns;
  endfunction

  // Split the address into windows
  assign setup     = i_psel && !i_penable;
  assign access    = i_psel && i_penable;
  assign nonsecure = i_pprot[NONSECURE_BIT];

  assign addr             = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign ctx_rel          = addr - REG_CTX_BASE;
  assign in_ctx_window    = (ctx_rel < CTX_WINDOW_SIZE);
  assign ctx_num          = ctx_rel[CTX_OFS_W+:CTX_W];
  assign ctx_ofs          = {{(APB_ADDR_W - CTX_OFS_W) {1'b0}}, ctx_rel[CTX_OFS_W-1:0]};
  assign ctx_exists       = ({1'b0, ctx_num} < (CTX_W + 1)'(NUM_CTX));
  assign stream_rel       = addr - REG_STREAM_BASE;
  assign in_stream_window = (stream_rel < STREAM_WINDOW_SIZE);
  assign stream_num       = stream_rel[STREAM_NUM_LSB+:STREAM_W];
  assign gfault_ofs       = addr - REG_GFAULT_BASE;
  assign in_gfault_window = (gfault_ofs < FAULT_WINDOW_SIZE);
  assign rec_num          = in_ctx_window ? REC_IDX_W'(ctx_num) : REC_IDX_W'(REC_GLOBAL);

  // Name the register at the address
  always_comb begin
    sel = SEL_NONE;
    if (in_ctx_window) begin
      if (ctx_exists) begin
        unique case (ctx_ofs)
          CTX_CFG: sel = SEL_CFG;
          CTX_TTBR_LO: sel = SEL_TTBR_LO;
          CTX_TTBR_HI: sel = SEL_TTBR_HI;
          CTX_VTTBR_LO: sel = SEL_VTTBR_LO;
          CTX_VTTBR_HI: sel = SEL_VTTBR_HI;
          CTX_FAULT + FAULT_FSR: sel = SEL_FSR;
          CTX_FAULT + FAULT_VA_LO: sel = SEL_VA_LO;
          CTX_FAULT + FAULT_VA_HI: sel = SEL_VA_HI;
          CTX_FAULT + FAULT_IPA_LO: sel = SEL_IPA_LO;
          CTX_FAULT + FAULT_IPA_HI: sel = SEL_IPA_HI;
          default: sel = SEL_NONE;
        endcase
      end
    end else if (in_stream_window) begin
      sel = SEL_STREAM;
    end else if (in_gfault_window) begin
      unique case (gfault_ofs)
        FAULT_FSR: sel = SEL_FSR;
        FAULT_VA_LO: sel = SEL_VA_LO;
        FAULT_VA_HI: sel = SEL_VA_HI;
        FAULT_IPA_LO: sel = SEL_IPA_LO;
        FAULT_IPA_HI: sel = SEL_IPA_HI;
        default: sel = SEL_NONE;
      endcase
    end else begin
      unique case (addr)
        REG_CTRL: sel = SEL_CTRL;
        REG_SYNC: sel = SEL_SYNC;
        REG_SYNC_STATUS: sel = SEL_SYNC_STATUS;
        REG_INV_CMD: sel = SEL_INV_CMD;
        REG_INV_ADDR_LO: sel = SEL_INV_ADDR_LO;
        REG_INV_ADDR_HI: sel = SEL_INV_ADDR_HI;
        REG_IRQ_STATUS: sel = SEL_IRQ_STATUS;
        default: sel = SEL_NONE;
      endcase
    end
  end

  // Registers of the addressed context
  always_comb begin
    sel_cfg = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_num == CTX_W'(c)) begin
        sel_cfg = ctx_cfg_r[c];
      end
    end
  end

  assign sel_ctx_ns     = sel_cfg.ns;
  assign stream_old_ctx = stream_ctx_r[stream_num];

  // Read the current image of the addressed register
  always_comb begin
    old_value = '0;
    unique case (sel)
      SEL_CTRL: begin
        old_value[CTRL_ENABLE]        = enable_r;
        old_value[CTRL_AR_AFTER_AW]   = ar_after_aw_r;
        old_value[CTRL_GFAULT_IRQ_EN] = gfault_irq_en_r;
      end
      SEL_SYNC_STATUS: begin
        old_value[SYNC_STATUS_ACTIVE]  = active_r;
        old_value[SYNC_STATUS_PENDING] = pending_r;
      end
      SEL_INV_ADDR_LO: old_value = {inv_page_r[INV_ADDR_LO_W-1:0], PAGE_OFS_W'(0)};
      SEL_INV_ADDR_HI: old_value = APB_DATA_W'(inv_page_r[VPN_W-1:INV_ADDR_LO_W]);
      SEL_IRQ_STATUS: old_value = APB_DATA_W'(irq_status);
      SEL_STREAM: old_value = stream_image(stream_valid_r[stream_num], stream_ctx_r[stream_num]);
      SEL_CFG: begin
        old_value[CFG_S1_EN]              = sel_cfg.s1_en;
        old_value[CFG_S2_EN]              = sel_cfg.s2_en;
        old_value[CFG_NS]                 = sel_cfg.ns;
        old_value[CFG_PF_EN]              = sel_cfg.pf_en;
        old_value[CFG_IRQ_EN]             = sel_cfg.irq_en;
        old_value[CFG_T0SZ_LO+:T0SZ_W]    = sel_cfg.t0sz;
        old_value[CFG_VT0SZ_LO+:T0SZ_W]   = sel_cfg.vt0sz;
        old_value[CFG_SL0_LO+:SL0_W]      = sel_cfg.sl0;
      end
      SEL_TTBR_LO: old_value = sel_cfg.ttbr[APB_DATA_W-1:0];
      SEL_TTBR_HI: old_value = APB_DATA_W'(sel_cfg.ttbr[APB_DATA_W+:TTBR_HI_W]);
      SEL_VTTBR_LO: old_value = sel_cfg.vttbr[APB_DATA_W-1:0];
      SEL_VTTBR_HI: old_value = APB_DATA_W'(sel_cfg.vttbr[APB_DATA_W+:VTTBR_HI_W]);
      SEL_FSR: old_value = rec_fsr;
      SEL_VA_LO: old_value = rec_va[APB_DATA_W-1:0];
      SEL_VA_HI: old_value = APB_DATA_W'(rec_va[APB_DATA_W+:VA_HI_W]);
      SEL_IPA_LO: old_value = rec_ipa[APB_DATA_W-1:0];
      SEL_IPA_HI: old_value = APB_DATA_W'(rec_ipa[APB_DATA_W+:IPA_HI_W]);
      default: old_value = '0;
    endcase
  end

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      write_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  assign new_value      = merge(old_value, i_pwdata, write_mask);
  assign stream_new_ctx = new_value[STREAM_CTX_LO+:CTX_W];
  assign sel_ctx_reg    = in_ctx_window && (sel != SEL_NONE);

  // Refuse a non-secure write on the values before and after it
  always_comb begin
    secure_err = 1'b0;
    if (nonsecure && i_pwrite) begin
      if (sel == SEL_CTRL) begin
        secure_err = 1'b1;
      end
      if (sel_ctx_reg && !sel_ctx_ns) begin
        secure_err = 1'b1;
      end
      if ((sel == SEL_CFG) && !new_value[CFG_NS]) begin
        secure_err = 1'b1;
      end
      if ((sel == SEL_STREAM) && (!ctx_ns(ctx_cfg_r, stream_old_ctx) || !ctx_ns(ctx_cfg_r, stream_new_ctx))) begin
        secure_err = 1'b1;
      end
    end
  end

  // Hide a secure context from non-secure reads
  always_comb begin
    read_data = old_value;
    if (i_pwrite || (nonsecure && sel_ctx_reg && !sel_ctx_ns)) begin
      read_data = '0;
    end
  end

  // Sample the read data and the verdict in the setup phase; nothing they depend on can change
  // before the access phase, because only an APB write changes the configuration.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
      err_r    <= 1'b0;
    end else if (setup) begin
      prdata_r <= read_data;
      err_r    <= secure_err;
    end
  end

  assign write_ok  = access && i_pwrite && !err_r;
  assign o_pready  = i_rst_n;
  assign o_prdata  = prdata_r;
  assign o_pslverr = i_rst_n && access && err_r;

  // Control register
  assign ctrl_write        = write_ok && (sel == SEL_CTRL);
  assign gfault_irq_en_nxt = ctrl_write ? new_value[CTRL_GFAULT_IRQ_EN] : gfault_irq_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r        <= 1'b0;
      ar_after_aw_r   <= 1'b0;
      gfault_irq_en_r <= 1'b0;
    end else if (ctrl_write) begin
      enable_r        <= new_value[CTRL_ENABLE];
      ar_after_aw_r   <= new_value[CTRL_AR_AFTER_AW];
      gfault_irq_en_r <= new_value[CTRL_GFAULT_IRQ_EN];
    end
  end

  // Stream table
  always_comb begin
    stream_valid_nxt = stream_valid_r;
    stream_ctx_nxt   = stream_ctx_r;
    if (write_ok && (sel == SEL_STREAM)) begin
      stream_valid_nxt[stream_num] = new_value[STREAM_VALID];
      stream_ctx_nxt[stream_num]   = new_value[STREAM_CTX_LO+:CTX_W];
    end
  end

  // Context registers
  always_comb begin
    ctx_cfg_nxt = ctx_cfg_r;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (write_ok && (ctx_num == CTX_W'(c))) begin
        unique case (sel)
          SEL_CFG: begin
            ctx_cfg_nxt[c].s1_en  = new_value[CFG_S1_EN];
            ctx_cfg_nxt[c].s2_en  = new_value[CFG_S2_EN];
            ctx_cfg_nxt[c].ns     = new_value[CFG_NS];
            ctx_cfg_nxt[c].pf_en  = new_value[CFG_PF_EN];
            ctx_cfg_nxt[c].irq_en = new_value[CFG_IRQ_EN];
            ctx_cfg_nxt[c].t0sz   = new_value[CFG_T0SZ_LO+:T0SZ_W];
            ctx_cfg_nxt[c].vt0sz  = new_value[CFG_VT0SZ_LO+:T0SZ_W];
            ctx_cfg_nxt[c].sl0    = new_value[CFG_SL0_LO+:SL0_W];
          end
          SEL_TTBR_LO: ctx_cfg_nxt[c].ttbr[APB_DATA_W-1:0] = new_value;
          SEL_TTBR_HI: ctx_cfg_nxt[c].ttbr[APB_DATA_W+:TTBR_HI_W] = new_value[TTBR_HI_W-1:0];
          SEL_VTTBR_LO: ctx_cfg_nxt[c].vttbr[APB_DATA_W-1:0] = new_value;
          SEL_VTTBR_HI: ctx_cfg_nxt[c].vttbr[APB_DATA_W+:VTTBR_HI_W] = new_value[VTTBR_HI_W-1:0];
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_valid_r <= '0;
      stream_ctx_r   <= '0;
      ctx_cfg_r      <= '0;
    end else begin
      stream_valid_r <= stream_valid_nxt;
      stream_ctx_r   <= stream_ctx_nxt;
      ctx_cfg_r      <= ctx_cfg_nxt;
    end
  end

  assign o_enable       = enable_r;
  assign o_ar_after_aw  = ar_after_aw_r;
  assign o_stream_valid = stream_valid_r;
  assign o_stream_ctx   = stream_ctx_r;
  assign o_ctx_cfg      = ctx_cfg_r;

  // Invalidation address and command
  assign inv_write = write_ok && (sel == SEL_INV_CMD);

  always_comb begin
    inv_page_nxt = inv_page_r;
    if (write_ok && (sel == SEL_INV_ADDR_LO)) begin
      inv_page_nxt[INV_ADDR_LO_W-1:0] = new_value[APB_DATA_W-1:PAGE_OFS_W];
    end
    if (write_ok && (sel == SEL_INV_ADDR_HI)) begin
      inv_page_nxt[VPN_W-1:INV_ADDR_LO_W] = new_value[INV_ADDR_HI_W-1:0];
    end
  end

  // INV_CMD reads as zero, so its strobed fields merge with the last command written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_page_r  <= '0;
      inv_kind_r  <= INV_ALL;
      inv_ctx_r   <= '0;
      inv_valid_r <= 1'b0;
    end else begin
      inv_page_r  <= inv_page_nxt;
      inv_valid_r <= inv_write;
      if (inv_write && i_pstrb[0]) begin
        inv_kind_r <= inv_kind_e'(i_pwdata[INV_KIND_LO+:INV_KIND_W]);
        inv_ctx_r  <= i_pwdata[INV_CTX_LO+:CTX_W];
      end
    end
  end

  assign o_inv_valid = i_rst_n && inv_valid_r;
  assign o_inv.kind  = inv_kind_r;
  assign o_inv.ctx   = inv_ctx_r;
  assign o_inv.page  = inv_page_r;

  // Flip the generation on SYNC and hold ACTIVE until the old one drains. A SYNC written while one
  // is active is served by one more flip once the active generation has drained.
  assign sync_write = write_ok && (sel == SEL_SYNC);
  assign old_gen_busy = i_gen_busy[!gen_r];
  assign drained      = active_r && (settle_r == '0) && !old_gen_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r     <= 1'b0;
      active_r  <= 1'b0;
      pending_r <= 1'b0;
      settle_r  <= '0;
    end else begin
      if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
      if (!active_r) begin
        if (sync_write) begin
          gen_r    <= !gen_r;
          active_r <= 1'b1;
          settle_r <= SETTLE_W'(SETTLE_CYCLES);
        end
      end else if (drained) begin
        if (pending_r || sync_write) begin
          gen_r     <= !gen_r;
          pending_r <= 1'b0;
          settle_r  <= SETTLE_W'(SETTLE_CYCLES);
        end else begin
          active_r <= 1'b0;
        end
      end else if (sync_write) begin
        pending_r <= 1'b1;
      end
    end
  end

  assign o_gen = gen_r;

  // Fault records and interrupt
  assign rec_clear = write_ok && (sel == SEL_FSR) && new_value[FSR_VALID] && i_pstrb[0];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_irq_en[c]     = ctx_cfg_r[c].irq_en;
      ctx_irq_en_nxt[c] = ctx_cfg_nxt[c].irq_en;
    end
  end

  clb_mmu_regs_fault #(
    .NUM_CTX(NUM_CTX),
    .NUM_PORTS(NUM_PORTS)
  ) u_fault (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_fault_valid(i_fault_valid),
    .i_fault(i_fault),
    .i_rec_num(rec_num),
    .i_clear(rec_clear),
    .o_fsr(rec_fsr),
    .o_va(rec_va),
    .o_ipa(rec_ipa),
    .i_ctx_irq_en(ctx_irq_en),
    .i_ctx_irq_en_nxt(ctx_irq_en_nxt),
    .i_gfault_irq_en(gfault_irq_en_r),
    .i_gfault_irq_en_nxt(gfault_irq_en_nxt),
    .o_irq_status(irq_status),
    .o_irq(o_irq)
  );

  // Address and protection bits outside every register
  logic unused_in;
  assign unused_in = ^{i_paddr[1:0], i_pprot[PROT_W-1:NONSECURE_BIT+1], i_pprot[NONSECURE_BIT-1:0]};

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (NUM_CTX >= 1 && NUM_CTX <= MAX_CTX)
    else $fatal(1, "NUM_CTX must be 1 to MAX_CTX");
  end

  access_after_setup_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && access) |-> $past(setup));
  access_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> $stable(i_paddr) && $stable(i_pwrite) && $stable(i_pprot));
  write_data_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && i_pwrite |-> $stable(i_pwdata) && $stable(i_pstrb));
  inv_pulse_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_inv_valid |=> !o_inv_valid);
  inv_page_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_inv_valid |-> $stable(inv_page_r));
  pending_needs_active_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r |-> active_r);
  gen_flip_on_sync_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (gen_r != $past(gen_r)) |-> $past(sync_write || (pending_r && drained)));
  sync_done_drained_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $fell(active_r) |-> $past(!old_gen_busy && !pending_r && !sync_write));
  refused_write_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pslverr |-> !write_ok);
  refused_no_change_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pslverr |=> $stable({enable_r, ar_after_aw_r, gfault_irq_en_r, stream_valid_r, stream_ctx_r, ctx_cfg_r}));

  // Only a secure write changes a secure context or makes a context secure
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_secure
    secure_ctx_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && !$past(ctx_cfg_r[c].ns) && $changed(ctx_cfg_r[c]) |-> $past(write_ok && !nonsecure));
    ns_clear_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $fell(ctx_cfg_r[c].ns) |-> $past(write_ok && !nonsecure));
  end

  // Only a secure write changes a stream entry that names a secure context, before or after
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_secure
    secure_stream_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $changed({stream_valid_r[s], stream_ctx_r[s]})
      && (!$past(ctx_ns(ctx_cfg_r, stream_ctx_r[s])) || !ctx_ns(ctx_cfg_r, stream_ctx_r[s]))
      |-> $past(write_ok && !nonsecure));
  end
`endif
  // verilog_format: on

endmodule

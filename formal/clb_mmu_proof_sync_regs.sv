// SYNC register proof harness

module clb_mmu_proof_sync_regs
  import clb_mmu_pkg::*;
#(
  parameter int NUM_CTX = 2,
  parameter int NUM_PORTS = 2
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_psel,
  input logic                  i_penable,
  input logic                  i_pwrite,
  input logic [APB_ADDR_W-1:0] i_paddr,
  input logic [APB_DATA_W-1:0] i_pwdata,
  input logic [3:0]            i_pstrb,
  input logic [PROT_W-1:0]     i_pprot,
  input logic [1:0]            i_gen_busy
);

  logic                                pready;
  logic [APB_DATA_W-1:0]               prdata;
  logic                                pslverr;
  logic                                enable;
  logic                                ar_after_aw;
  logic [NUM_STREAMS-1:0]              stream_valid;
  logic [NUM_STREAMS-1:0][CTX_W-1:0]   stream_ctx;
  ctx_cfg_t [NUM_CTX-1:0]              ctx_cfg;
  logic                                inv_valid;
  inv_cmd_t                            inv;
  logic                                gen;
  logic                                irq;

  clb_mmu_regs #(
    .NUM_CTX(NUM_CTX),
    .NUM_PORTS(NUM_PORTS)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .i_pwrite(i_pwrite),
    .i_paddr(i_paddr),
    .i_pwdata(i_pwdata),
    .i_pstrb(i_pstrb),
    .i_pprot(i_pprot),
    .o_pready(pready),
    .o_prdata(prdata),
    .o_pslverr(pslverr),
    .o_enable(enable),
    .o_ar_after_aw(ar_after_aw),
    .o_stream_valid(stream_valid),
    .o_stream_ctx(stream_ctx),
    .o_ctx_cfg(ctx_cfg),
    .o_inv_valid(inv_valid),
    .o_inv(inv),
    .o_gen(gen),
    .i_gen_busy(i_gen_busy),
    .i_fault_valid('0),
    .i_fault('0),
    .o_irq(irq)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Keep to the APB protocol: an access phase follows its setup phase with the same transfer
  logic                  setup_r;
  logic [APB_ADDR_W-1:0] addr_r;
  logic                  write_r;
  logic [PROT_W-1:0]     prot_r;
  logic [APB_DATA_W-1:0] wdata_r;
  logic [3:0]            strb_r;

  always_ff @(posedge i_clk) begin
    setup_r <= i_rst_n && i_psel && !i_penable;
    addr_r  <= i_paddr;
    write_r <= i_pwrite;
    prot_r  <= i_pprot;
    wdata_r <= i_pwdata;
    strb_r  <= i_pstrb;
  end

  always_comb begin
    if (i_rst_n && i_psel && i_penable) begin
      assume (setup_r);
      assume (i_paddr == addr_r);
      assume (i_pwrite == write_r);
      assume (i_pprot == prot_r);
      if (i_pwrite) begin
        assume (i_pwdata == wdata_r);
        assume (i_pstrb == strb_r);
      end
    end
  end

  // SYNC writes and SYNC_STATUS reads at the port
  logic access;
  logic sync_write;
  logic status_read;

  assign access      = i_psel && i_penable && pready;
  assign sync_write  = access && i_pwrite && !pslverr && ({i_paddr[APB_ADDR_W-1:2], 2'b00} == REG_SYNC);
  assign status_read = access && !i_pwrite && ({i_paddr[APB_ADDR_W-1:2], 2'b00} == REG_SYNC_STATUS);

  // Owe a drain report for the generation current at each SYNC write; a report counts only while
  // that generation is no longer current, because until then new transactions still join it
  logic [1:0] owe_r;
  logic [1:0] owe_nxt;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      owe_nxt[g] = (owe_r[g] && !(!i_gen_busy[g] && (gen != 1'(g)))) || (sync_write && (gen == 1'(g)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owe_r <= '0;
    end else begin
      owe_r <= owe_nxt;
    end
  end

  // Mark a pending SYNC that was served, for the witness
  logic pend_seen_r;
  logic gen_r;

  always_ff @(posedge i_clk) begin
    gen_r <= gen;
    if (!i_rst_n) begin
      pend_seen_r <= 1'b0;
    end else if (status_read && prdata[1]) begin
      pend_seen_r <= 1'b1;
    end else if (status_read && !prdata[0]) begin
      pend_seen_r <= 1'b0;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // ACTIVE reads 0 only with every owed generation reported empty
      if (status_read && !prdata[0]) sync_status_a: assert (owe_r == '0);
      idle_drained_a: assert (u_dut.active_r || (owe_r == '0));

      // A pending SYNC owes the current generation, so it is never lost
      if (u_dut.pending_r) pending_owed_a: assert (owe_r[gen]);
      if (owe_r[gen]) owed_pending_a: assert (u_dut.pending_r);

      // The generation flips only to one that was reported empty while not current
      if (started_r && (gen != gen_r)) flip_empty_a: assert (!owe_r[gen]);
    end
  end

`ifdef CLB_MMU_PROOF_SYNC_COVER
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (status_read && !prdata[0] && pend_seen_r);
    end
  end
`endif

endmodule

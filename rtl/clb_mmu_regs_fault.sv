// System MMU fault records

module clb_mmu_regs_fault
  import clb_mmu_pkg::*;
#(
  parameter int NUM_CTX = 8,
  parameter int NUM_PORTS = 2
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Fault reports, one port a channel
  input  logic [NUM_PORTS-1:0]             i_fault_valid,
  input  fault_rec_t [NUM_PORTS-1:0]       i_fault,

  // Addressed record
  input  logic [$clog2(NUM_CTX + 1)-1:0]   i_rec_num,
  input  logic                             i_clear,
  output logic [APB_DATA_W-1:0]            o_fsr,
  output logic [VA_W-1:0]                  o_va,
  output logic [IPA_W-1:0]                 o_ipa,

  // Interrupt enables, now and after this cycle's write
  input  logic [NUM_CTX-1:0]               i_ctx_irq_en,
  input  logic [NUM_CTX-1:0]               i_ctx_irq_en_nxt,
  input  logic                             i_gfault_irq_en,
  input  logic                             i_gfault_irq_en_nxt,

  output logic [MAX_CTX:0]                 o_irq_status,
  output logic                             o_irq
);

  // Records 0 to NUM_CTX-1 belong to the contexts, the last one is global
  localparam int NUM_REC = NUM_CTX + 1;
  localparam int REC_GLOBAL = NUM_CTX;
  localparam int REC_IDX_W = $clog2(NUM_REC);

  localparam int IRQ_STATUS_GLOBAL = MAX_CTX;
  localparam int LEVEL_W = 2;
  localparam int FAULT_ID_W = 8;
  localparam int FAULT_TYPE_W = 3;

  typedef struct packed {
    logic                     valid;
    logic                     multi;
    fault_e                   fault;
    logic                     stage2;
    logic [LEVEL_W-1:0]       level;
    logic                     write;
    logic                     s1walk;
    logic [STREAM_W-1:0]      stream;
    logic [FAULT_ID_W-1:0]    id;
    logic [VA_W-1:0]          va;
    logic [IPA_W-1:0]         ipa;
  } record_t;

  record_t [NUM_REC-1:0]                  rec_r;
  record_t [NUM_REC-1:0]                  rec_nxt;
  record_t                                sel_rec;
  logic [NUM_PORTS-1:0][REC_IDX_W-1:0]    fault_rec;
  logic [NUM_PORTS-1:0]                   fault_take;
  record_t [NUM_PORTS-1:0]                fault_fill;
  logic [NUM_REC-1:0]                     irq_pending_nxt;
  logic [MAX_CTX:0]                       irq_status;
  logic                                   irq_r;

  // Route each fault report to its record
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fault_rec[p]  = i_fault[p].global_rec ? REC_IDX_W'(REC_GLOBAL) : REC_IDX_W'(i_fault[p].ctx);
      fault_take[p] = i_fault_valid[p] && (i_fault[p].global_rec || (32'(i_fault[p].ctx) < NUM_CTX));
      fault_fill[p].valid  = 1'b1;
      fault_fill[p].multi  = 1'b0;
      fault_fill[p].fault  = i_fault[p].fault;
      fault_fill[p].stage2 = i_fault[p].stage2;
      fault_fill[p].level  = i_fault[p].level;
      fault_fill[p].write  = i_fault[p].write;
      fault_fill[p].s1walk = i_fault[p].s1walk;
      fault_fill[p].stream = i_fault[p].stream;
      fault_fill[p].id     = i_fault[p].id;
      fault_fill[p].va     = i_fault[p].va;
      fault_fill[p].ipa    = i_fault[p].ipa;
    end
  end

  // Capture the first fault, mark later ones; the lower port (AR) goes first in a shared cycle, and
  // a fault in the cycle of a clear starts a new record
  always_comb begin
    rec_nxt = rec_r;
    for (int r = 0; r < NUM_REC; r++) begin
      if (i_clear && (i_rec_num == REC_IDX_W'(r))) begin
        rec_nxt[r] = '0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (fault_take[p] && (fault_rec[p] == REC_IDX_W'(r))) begin
          if (rec_nxt[r].valid) begin
            rec_nxt[r].multi = 1'b1;
          end else begin
            rec_nxt[r] = fault_fill[p];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_r <= '0;
    end else begin
      rec_r <= rec_nxt;
    end
  end

  // Read the addressed record
  always_comb begin
    sel_rec = '0;
    for (int r = 0; r < NUM_REC; r++) begin
      if (i_rec_num == REC_IDX_W'(r)) begin
        sel_rec = rec_r[r];
      end
    end
  end

  always_comb begin
    o_fsr                               = '0;
    o_fsr[FSR_VALID]                    = sel_rec.valid;
    o_fsr[FSR_MULTI]                    = sel_rec.multi;
    o_fsr[FSR_TYPE_LO+:FAULT_TYPE_W]    = sel_rec.fault;
    o_fsr[FSR_STAGE2]                   = sel_rec.stage2;
    o_fsr[FSR_LEVEL_LO+:LEVEL_W]        = sel_rec.level;
    o_fsr[FSR_WRITE]                    = sel_rec.write;
    o_fsr[FSR_S1WALK]                   = sel_rec.s1walk;
    o_fsr[FSR_STREAM_LO+:STREAM_W]      = sel_rec.stream;
    o_fsr[FSR_ID_LO+:FAULT_ID_W]        = sel_rec.id;
  end

  assign o_va  = sel_rec.va;
  assign o_ipa = sel_rec.ipa;

  // Interrupt status, with o_irq registered from the next state so that it matches IRQ_STATUS
  always_comb begin
    irq_status = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      irq_status[c] = rec_r[c].valid && i_ctx_irq_en[c];
    end
    irq_status[IRQ_STATUS_GLOBAL] = rec_r[REC_GLOBAL].valid && i_gfault_irq_en;
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      irq_pending_nxt[c] = rec_nxt[c].valid && i_ctx_irq_en_nxt[c];
    end
    irq_pending_nxt[REC_GLOBAL] = rec_nxt[REC_GLOBAL].valid && i_gfault_irq_en_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |irq_pending_nxt;
    end
  end

  assign o_irq_status = irq_status;
  assign o_irq        = irq_r;

  // verilog_format: off
`ifndef SYNTHESIS
  // Valid and MULTI bits of every record
  logic [NUM_REC-1:0] rec_valid;
  logic [NUM_REC-1:0] rec_multi;

  always_comb begin
    for (int r = 0; r < NUM_REC; r++) begin
      rec_valid[r] = rec_r[r].valid;
      rec_multi[r] = rec_r[r].multi;
    end
  end

  irq_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_irq == (|irq_status));
  multi_needs_valid_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rec_multi & ~rec_valid) == '0);
`endif
  // verilog_format: on

endmodule

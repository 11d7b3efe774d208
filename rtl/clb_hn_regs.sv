// Home node registers

module clb_hn_regs
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int NUM_IO = 2,
  parameter int NUM_CPU = 4,
  parameter int NUM_ERR = 8,
  localparam int SNP_CNT_W = $clog2(NUM_CPU + 1)
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // APB4
  input  logic                        i_psel,
  input  logic                        i_penable,
  input  logic                        i_pwrite,
  input  logic    [APB_ADDR_W-1:0]    i_paddr,
  input  logic    [APB_DATA_W-1:0]    i_pwdata,
  input  logic    [3:0]               i_pstrb,
  input  logic    [PROT_W-1:0]        i_pprot,
  output logic                        o_pready,
  output logic    [APB_DATA_W-1:0]    o_prdata,
  output logic                        o_pslverr,

  output logic                        o_irq,

  // Status and events
  input  logic                        i_sweep_done,
  input  hn_err_t [NUM_ERR-1:0]       i_err,
  input  logic    [SNP_CNT_W-1:0]     i_snp_sent_count,
  input  logic                        i_sf_evict_event,
  input  logic                        i_park_event
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_SNP_COUNT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_SF_EVICT_COUNT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_PARK_COUNT = 12'h01C;

  // Fields
  localparam int CTRL_IRQ_EN = 0;
  localparam int STATUS_SWEEP_DONE = 0;
  localparam int STATUS_MEM_ERR = 1;
  localparam int STATUS_IO_ERR_LO = 8;
  localparam int STATUS_CPU_ERR_LO = 12;
  localparam int INFO_VALID = 0;
  localparam int INFO_KIND_LO = 4;
  localparam int INFO_PORT_LO = 8;
  localparam int INFO_CHAN_LO = 12;
  localparam int INFO_ID_LO = 16;
  localparam int ADDR_LO_LINE_W = APB_DATA_W - LINE_OFS_W;
  localparam int ADDR_HI_LINE_W = LINE_ADDR_W - ADDR_LO_LINE_W;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_CTRL,
    SEL_STATUS,
    SEL_ERR_INFO,
    SEL_ERR_ADDR_LO,
    SEL_ERR_ADDR_HI,
    SEL_SNP_COUNT,
    SEL_SF_EVICT_COUNT,
    SEL_PARK_COUNT
  } sel_e;

  // APB decode
  logic                    setup;
  logic                    access;
  logic [APB_ADDR_W-1:0]   addr;
  sel_e                    sel;
  sel_e                    sel_r;
  logic [APB_DATA_W-1:0]   read_data;
  logic [APB_DATA_W-1:0]   prdata_r;
  logic                    err_r;
  logic                    write;
  logic [APB_DATA_W-1:0]   write_mask;
  logic [APB_DATA_W-1:0]   write_ones;

  // Control and status
  logic                    irq_en_r;
  logic                    mem_err_r;
  logic                    mem_err_nxt;
  logic [NUM_IO-1:0]       io_err_r;
  logic [NUM_IO-1:0]       io_err_nxt;
  logic [NUM_CPU-1:0]      cpu_err_r;
  logic [NUM_CPU-1:0]      cpu_err_nxt;

  // Error record
  logic                    rec_valid_r;
  hn_err_t                 rec_r;
  logic                    rec_clear;
  logic                    any_err;
  hn_err_t                 first_err;

  // Counters
  logic [APB_DATA_W-1:0]   snp_count_r;
  logic [APB_DATA_W-1:0]   evict_count_r;
  logic [APB_DATA_W-1:0]   park_count_r;
  logic                    pprot_unused;

  // Name the register at the address
  assign setup  = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign addr   = {i_paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    unique case (addr)
      REG_CTRL: sel = SEL_CTRL;
      REG_STATUS: sel = SEL_STATUS;
      REG_ERR_INFO: sel = SEL_ERR_INFO;
      REG_ERR_ADDR_LO: sel = SEL_ERR_ADDR_LO;
      REG_ERR_ADDR_HI: sel = SEL_ERR_ADDR_HI;
      REG_SNP_COUNT: sel = SEL_SNP_COUNT;
      REG_SF_EVICT_COUNT: sel = SEL_SF_EVICT_COUNT;
      REG_PARK_COUNT: sel = SEL_PARK_COUNT;
      default: sel = SEL_NONE;
    endcase
  end

  // Build the read image
  always_comb begin
    read_data = '0;
    unique case (sel)
      SEL_CTRL: read_data[CTRL_IRQ_EN] = irq_en_r;
      SEL_STATUS: begin
        read_data[STATUS_SWEEP_DONE]                = i_sweep_done;
        read_data[STATUS_MEM_ERR]                   = mem_err_r;
        read_data[STATUS_IO_ERR_LO+:NUM_IO]         = io_err_r;
        read_data[STATUS_CPU_ERR_LO+:NUM_CPU]       = cpu_err_r;
      end
      SEL_ERR_INFO: begin
        read_data[INFO_VALID]                       = rec_valid_r;
        read_data[INFO_KIND_LO+:$bits(hn_err_kind_e)] = rec_r.kind;
        read_data[INFO_PORT_LO+:$bits(hn_port_t)]   = rec_r.port;
        read_data[INFO_CHAN_LO+:$bits(hn_chan_e)]   = rec_r.chan;
        read_data[INFO_ID_LO+:TXN_ID_W]             = rec_r.id;
      end
      SEL_ERR_ADDR_LO: read_data = {rec_r.line[ADDR_LO_LINE_W-1:0], LINE_OFS_W'(0)};
      SEL_ERR_ADDR_HI: read_data[ADDR_HI_LINE_W-1:0] = rec_r.line[LINE_ADDR_W-1:ADDR_LO_LINE_W];
      SEL_SNP_COUNT: read_data = snp_count_r;
      SEL_SF_EVICT_COUNT: read_data = evict_count_r;
      SEL_PARK_COUNT: read_data = park_count_r;
      default: read_data = '0;
    endcase
  end

  // Sample the read data and the verdict in the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
      err_r    <= 1'b0;
      sel_r    <= SEL_NONE;
    end else if (setup) begin
      prdata_r <= read_data;
      err_r    <= (sel == SEL_NONE);
      sel_r    <= sel;
    end
  end

  assign o_pready  = i_rst_n;
  assign o_prdata  = access ? prdata_r : '0;
  assign o_pslverr = access && err_r;

  // Expand the byte strobes of a write
  assign write = access && i_pwrite && !err_r;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      write_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  assign write_ones = write ? (i_pwdata & write_mask) : '0;

  // Update the interrupt enable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_en_r <= 1'b0;
    end else if (write && (sel_r == SEL_CTRL) && i_pstrb[0]) begin
      irq_en_r <= i_pwdata[CTRL_IRQ_EN];
    end
  end

  // Pick the lowest-numbered error event of the cycle
  always_comb begin
    any_err   = 1'b0;
    first_err = '0;
    for (int s = NUM_ERR - 1; s >= 0; s--) begin
      if (i_err[s].kind != ERR_NONE) begin
        any_err   = 1'b1;
        first_err = i_err[s];
      end
    end
  end

  // Set sticky bits from every event, after clearing the ones written. A new event wins over a clear
  // in the same cycle.
  always_comb begin
    mem_err_nxt = mem_err_r;
    io_err_nxt  = io_err_r;
    cpu_err_nxt = cpu_err_r;
    if (sel_r == SEL_STATUS) begin
      mem_err_nxt = mem_err_nxt && !write_ones[STATUS_MEM_ERR];
      io_err_nxt  = io_err_nxt & ~write_ones[STATUS_IO_ERR_LO+:NUM_IO];
      cpu_err_nxt = cpu_err_nxt & ~write_ones[STATUS_CPU_ERR_LO+:NUM_CPU];
    end
    for (int s = 0; s < NUM_ERR; s++) begin
      if (i_err[s].kind == ERR_MEM_WRITE) begin
        mem_err_nxt = 1'b1;
      end else if (i_err[s].kind != ERR_NONE) begin
        for (int p = 0; p < NUM_IO; p++) begin
          if (!i_err[s].port.cpu && (i_err[s].port.idx == PORT_IDX_W'(p))) begin
            io_err_nxt[p] = 1'b1;
          end
        end
        for (int c = 0; c < NUM_CPU; c++) begin
          if (i_err[s].port.cpu && (i_err[s].port.idx == PORT_IDX_W'(c))) begin
            cpu_err_nxt[c] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_err_r <= 1'b0;
      io_err_r  <= '0;
      cpu_err_r <= '0;
    end else begin
      mem_err_r <= mem_err_nxt;
      io_err_r  <= io_err_nxt;
      cpu_err_r <= cpu_err_nxt;
    end
  end

  // Keep the first error until software clears it
  assign rec_clear = (sel_r == SEL_ERR_INFO) && write_ones[INFO_VALID];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_r       <= '0;
    end else if (any_err && (!rec_valid_r || rec_clear)) begin
      rec_valid_r <= 1'b1;
      rec_r       <= first_err;
    end else if (rec_clear) begin
      rec_valid_r <= 1'b0;
    end
  end

  assign o_irq = rec_valid_r && irq_en_r;

  // Count events, wrapping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_count_r   <= '0;
      evict_count_r <= '0;
      park_count_r  <= '0;
    end else begin
      snp_count_r   <= snp_count_r + APB_DATA_W'(i_snp_sent_count);
      evict_count_r <= evict_count_r + APB_DATA_W'(i_sf_evict_event);
      park_count_r  <= park_count_r + APB_DATA_W'(i_park_event);
    end
  end

  // Ignore PPROT
  assign pprot_unused = ^i_pprot;

`ifndef SYNTHESIS
  access_after_setup_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(setup));
  access_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $stable(i_paddr) && $stable(i_pwrite));
  write_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (access && i_pwrite) |-> $stable(
    i_pwdata
  ) && $stable(
    i_pstrb
  ));
  slverr_access_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> access);
  record_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rec_valid_r && !rec_clear) |=> (rec_valid_r && $stable(
    rec_r
  )));
  record_taken_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (any_err && !rec_valid_r) |=> rec_valid_r);
  irq_record_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq |-> rec_valid_r);
`endif

endmodule

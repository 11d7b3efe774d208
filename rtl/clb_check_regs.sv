// Checker register file and region table

module clb_check_regs
  import clb_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  parameter int NUM_REGIONS = 32,
  localparam int LIMIT_W = LINE_ADDR_W + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [           3:0] i_pstrb,
  input  logic [    PROT_W-1:0] i_pprot,
  output logic                  o_pready,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pslverr,

  output logic o_irq,

  // Commit control
  output logic o_commit_start,
  input  logic i_commit_busy,
  input  logic i_commit_apply,
  output logic o_mode_change,

  // Active table
  output logic                                    o_strong,
  output logic [NUM_REGIONS-1:0]                  o_region_enable,
  output logic [NUM_REGIONS-1:0]                  o_region_secure,
  output logic [NUM_REGIONS-1:0]                  o_region_snooped,
  output logic [NUM_REGIONS-1:0][      TAG_W-1:0] o_region_tag,
  output logic [NUM_REGIONS-1:0][NUM_MASTERS-1:0] o_region_master_mask,
  output logic [NUM_REGIONS-1:0][LINE_ADDR_W-1:0] o_region_base,
  output logic [NUM_REGIONS-1:0][    LIMIT_W-1:0] o_region_limit,

  // Failing line from the match pipeline
  input logic                   i_fault_valid,
  input logic [LINE_ADDR_W-1:0] i_fault_line,
  input logic [   MASTER_W-1:0] i_fault_master,
  input logic [      TAG_W-1:0] i_fault_tag,
  input logic                   i_fault_write,
  input logic                   i_fault_nonsecure,

  input logic i_link_err
);

  // Address map
  localparam int WORD_W = APB_ADDR_W - 2;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_ADDR_LO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_ADDR_HI = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_INFO = 12'h02C;

  // Region window at 0x400, one 0x20 block per region
  localparam logic [1:0] REGION_WINDOW = 2'b01;
  localparam int REGION_NUM_W = 5;
  localparam int REGION_NUM_LSB = 5;
  localparam int REGION_IDX_W = (NUM_REGIONS > 1) ? $clog2(NUM_REGIONS) : 1;

  typedef enum logic [2:0] {
    REGION_BASE_LO = 3'd0,
    REGION_BASE_HI = 3'd1,
    REGION_SIZE_LO = 3'd2,
    REGION_SIZE_HI = 3'd3,
    REGION_ATTR    = 3'd4
  } region_reg_e;

  // Register contents
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'hC1B0_0100;
  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = {8'(DATA_W / 8), 8'(NUM_REGIONS), 8'(NUM_WR), 8'(NUM_RD)};

  // Field positions
  localparam int CTRL_STRONG = 0;
  localparam int CTRL_IRQ_EN = 1;
  localparam int COMMIT_START = 0;
  localparam int STATUS_COMMIT_BUSY = 0;
  localparam int STATUS_LINK_ERR = 1;
  localparam int STATUS_STRONG_ACTIVE = 2;
  localparam int FAULT_VALID = 0;
  localparam int FAULT_COUNT_LSB = 16;
  localparam int FAULT_COUNT_W = 16;
  localparam int INFO_MASTER_LSB = 0;
  localparam int INFO_TAG_LSB = 4;
  localparam int INFO_WRITE = 8;
  localparam int INFO_NONSECURE = 9;
  localparam int ATTR_ENABLE = 0;
  localparam int ATTR_SECURE = 1;
  localparam int ATTR_SNOOPED = 2;
  localparam int ATTR_TAG_LSB = 4;
  localparam int ATTR_MASK_LSB = 8;
  localparam int NONSECURE_BIT = 1;

  // Byte address bits [39:32] sit in the HI registers
  localparam int LO_LINE_W = APB_DATA_W - LINE_OFS_W;
  localparam int HI_LINE_W = LINE_ADDR_W - LO_LINE_W;

  // APB phases and decode
  logic                                             setup;
  logic                                             access;
  logic        [       WORD_W-1:0]                  word;
  logic                                             sel_id;
  logic                                             sel_config;
  logic                                             sel_ctrl;
  logic                                             sel_commit;
  logic                                             sel_status;
  logic                                             sel_fault_status;
  logic                                             sel_fault_addr_lo;
  logic                                             sel_fault_addr_hi;
  logic                                             sel_fault_info;
  logic                                             sel_region;
  logic        [ REGION_NUM_W-1:0]                  region_num;
  logic        [ REGION_IDX_W-1:0]                  region_idx;
  region_reg_e                                      region_reg;

  logic        [   APB_DATA_W-1:0]                  read_data;
  logic        [   APB_DATA_W-1:0]                  write_mask;
  logic                                             access_err;
  logic                                             write_ok;
  logic                                             region_write;
  logic                                             byte0_write;

  logic        [   APB_DATA_W-1:0]                  prdata_r;
  logic                                             nonsecure_err_r;
  logic                                             shadow_write_r;

  // Shadow table
  logic        [  NUM_REGIONS-1:0]                  shadow_enable_r;
  logic        [  NUM_REGIONS-1:0]                  shadow_enable_nxt;
  logic        [  NUM_REGIONS-1:0]                  shadow_secure_r;
  logic        [  NUM_REGIONS-1:0]                  shadow_secure_nxt;
  logic        [  NUM_REGIONS-1:0]                  shadow_snooped_r;
  logic        [  NUM_REGIONS-1:0]                  shadow_snooped_nxt;
  logic        [  NUM_REGIONS-1:0][      TAG_W-1:0] shadow_tag_r;
  logic        [  NUM_REGIONS-1:0][      TAG_W-1:0] shadow_tag_nxt;
  logic        [  NUM_REGIONS-1:0][NUM_MASTERS-1:0] shadow_mask_r;
  logic        [  NUM_REGIONS-1:0][NUM_MASTERS-1:0] shadow_mask_nxt;
  logic        [  NUM_REGIONS-1:0][LINE_ADDR_W-1:0] shadow_base_r;
  logic        [  NUM_REGIONS-1:0][LINE_ADDR_W-1:0] shadow_base_nxt;
  logic        [  NUM_REGIONS-1:0][LINE_ADDR_W-1:0] shadow_size_r;
  logic        [  NUM_REGIONS-1:0][LINE_ADDR_W-1:0] shadow_size_nxt;
  logic        [  NUM_REGIONS-1:0][    LIMIT_W-1:0] shadow_limit_r;
  logic        [  NUM_REGIONS-1:0][    LIMIT_W-1:0] shadow_limit_nxt;
  logic                                             shadow_strong_r;
  logic                                             shadow_strong_nxt;

  logic                                             limit_pending_r;
  logic        [ REGION_IDX_W-1:0]                  limit_region_r;
  logic        [      LIMIT_W-1:0]                  limit_sum;

  // Active table
  logic        [  NUM_REGIONS-1:0]                  active_enable_r;
  logic        [  NUM_REGIONS-1:0]                  active_secure_r;
  logic        [  NUM_REGIONS-1:0]                  active_snooped_r;
  logic        [  NUM_REGIONS-1:0][      TAG_W-1:0] active_tag_r;
  logic        [  NUM_REGIONS-1:0][NUM_MASTERS-1:0] active_mask_r;
  logic        [  NUM_REGIONS-1:0][LINE_ADDR_W-1:0] active_base_r;
  logic        [  NUM_REGIONS-1:0][    LIMIT_W-1:0] active_limit_r;
  logic                                             active_strong_r;

  // Control, status and fault record
  logic                                             irq_en_r;
  logic                                             irq_en_nxt;
  logic                                             link_err_r;
  logic                                             link_err_nxt;
  logic                                             link_err_clear;
  logic                                             fault_clear;
  logic                                             fault_valid_r;
  logic                                             fault_valid_nxt;
  logic        [FAULT_COUNT_W-1:0]                  fault_count_r;
  logic        [FAULT_COUNT_W-1:0]                  fault_count_nxt;
  logic        [  LINE_ADDR_W-1:0]                  fault_line_r;
  logic        [  LINE_ADDR_W-1:0]                  fault_line_nxt;
  logic        [     MASTER_W-1:0]                  fault_master_r;
  logic        [     MASTER_W-1:0]                  fault_master_nxt;
  logic        [        TAG_W-1:0]                  fault_tag_r;
  logic        [        TAG_W-1:0]                  fault_tag_nxt;
  logic                                             fault_write_r;
  logic                                             fault_write_nxt;
  logic                                             fault_nonsecure_r;
  logic                                             fault_nonsecure_nxt;
  logic                                             irq_r;

  // Merge the strobed bytes of a write into a register image
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] data, input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Register images of the address fields
  function automatic logic [APB_DATA_W-1:0] lo_image(input logic [LO_LINE_W-1:0] bits);
    return {bits, LINE_OFS_W'(0)};
  endfunction

  function automatic logic [APB_DATA_W-1:0] hi_image(input logic [HI_LINE_W-1:0] bits);
    return APB_DATA_W'(bits);
  endfunction

  function automatic logic [APB_DATA_W-1:0] attr_image(input logic enable, input logic secure, input logic snooped,
                                                       input logic [TAG_W-1:0] tag, input logic [NUM_MASTERS-1:0] mask);
    logic [APB_DATA_W-1:0] image;
    image = '0;
    image[ATTR_ENABLE] = enable;
    image[ATTR_SECURE] = secure;
    image[ATTR_SNOOPED] = snooped;
    image[ATTR_TAG_LSB+:TAG_W] = tag;
    image[ATTR_MASK_LSB+:NUM_MASTERS] = mask;
    return image;
  endfunction

  // Decode the address
  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign word = i_paddr[APB_ADDR_W-1:2];

  assign sel_id = (word == ADDR_ID[APB_ADDR_W-1:2]);
  assign sel_config = (word == ADDR_CONFIG[APB_ADDR_W-1:2]);
  assign sel_ctrl = (word == ADDR_CTRL[APB_ADDR_W-1:2]);
  assign sel_commit = (word == ADDR_COMMIT[APB_ADDR_W-1:2]);
  assign sel_status = (word == ADDR_STATUS[APB_ADDR_W-1:2]);
  assign sel_fault_status = (word == ADDR_FAULT_STATUS[APB_ADDR_W-1:2]);
  assign sel_fault_addr_lo = (word == ADDR_FAULT_ADDR_LO[APB_ADDR_W-1:2]);
  assign sel_fault_addr_hi = (word == ADDR_FAULT_ADDR_HI[APB_ADDR_W-1:2]);
  assign sel_fault_info = (word == ADDR_FAULT_INFO[APB_ADDR_W-1:2]);

  assign region_num = i_paddr[REGION_NUM_LSB+:REGION_NUM_W];
  assign region_idx = region_num[REGION_IDX_W-1:0];
  assign region_reg = region_reg_e'(i_paddr[4:2]);
  assign sel_region = (i_paddr[APB_ADDR_W-1:APB_ADDR_W-2] == REGION_WINDOW)
                   && ({1'b0, region_num} < (REGION_NUM_W + 1)'(NUM_REGIONS))
                   && (i_paddr[4:2] <= REGION_ATTR);

  // Read mux, sampled in the setup phase
  always_comb begin
    read_data = '0;
    if (sel_id) begin
      read_data = ID_VALUE;
    end else if (sel_config) begin
      read_data = CONFIG_VALUE;
    end else if (sel_ctrl) begin
      read_data[CTRL_STRONG] = shadow_strong_r;
      read_data[CTRL_IRQ_EN] = irq_en_r;
    end else if (sel_commit) begin
      read_data[COMMIT_START] = i_commit_busy;
    end else if (sel_status) begin
      read_data[STATUS_COMMIT_BUSY]   = i_commit_busy;
      read_data[STATUS_LINK_ERR]      = link_err_r;
      read_data[STATUS_STRONG_ACTIVE] = active_strong_r;
    end else if (sel_fault_status) begin
      read_data[FAULT_VALID] = fault_valid_r;
      read_data[FAULT_COUNT_LSB+:FAULT_COUNT_W] = fault_count_r;
    end else if (sel_fault_addr_lo) begin
      read_data = lo_image(fault_line_r[LO_LINE_W-1:0]);
    end else if (sel_fault_addr_hi) begin
      read_data = hi_image(fault_line_r[LINE_ADDR_W-1:LO_LINE_W]);
    end else if (sel_fault_info) begin
      read_data[INFO_MASTER_LSB+:MASTER_W] = fault_master_r;
      read_data[INFO_TAG_LSB+:TAG_W]       = fault_tag_r;
      read_data[INFO_WRITE]                = fault_write_r;
      read_data[INFO_NONSECURE]            = fault_nonsecure_r;
    end else if (sel_region) begin
      unique case (region_reg)
        REGION_BASE_LO: read_data = lo_image(shadow_base_r[region_idx][LO_LINE_W-1:0]);
        REGION_BASE_HI: read_data = hi_image(shadow_base_r[region_idx][LINE_ADDR_W-1:LO_LINE_W]);
        REGION_SIZE_LO: read_data = lo_image(shadow_size_r[region_idx][LO_LINE_W-1:0]);
        REGION_SIZE_HI: read_data = hi_image(shadow_size_r[region_idx][LINE_ADDR_W-1:LO_LINE_W]);
        default: begin
          read_data = attr_image(
            shadow_enable_r[region_idx],
            shadow_secure_r[region_idx],
            shadow_snooped_r[region_idx],
            shadow_tag_r[region_idx],
            shadow_mask_r[region_idx]
          );
        end
      endcase
    end

    // Non-secure reads see only ID
    if (i_pprot[NONSECURE_BIT] && !sel_id) begin
      read_data = '0;
    end
  end

  // Register read data and the error terms in the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r        <= '0;
      nonsecure_err_r <= 1'b0;
      shadow_write_r  <= 1'b0;
    end else if (setup) begin
      prdata_r        <= i_pwrite ? '0 : read_data;
      nonsecure_err_r <= i_pprot[NONSECURE_BIT] && !sel_id;
      shadow_write_r  <= i_pwrite && (sel_ctrl || sel_region);
    end
  end

  // Judge the access phase
  assign access_err = nonsecure_err_r || (shadow_write_r && i_commit_busy);
  assign write_ok   = access && i_pwrite && !access_err;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      write_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  assign byte0_write = write_ok && i_pstrb[0];
  assign region_write = write_ok && sel_region;

  assign o_pready = i_rst_n;
  assign o_prdata = prdata_r;
  assign o_pslverr = access && access_err;

  // Start a commit
  assign o_commit_start = byte0_write && sel_commit && i_pwdata[COMMIT_START] && !i_commit_busy;

  // Shadow region writes
  always_comb begin
    logic [APB_DATA_W-1:0] merged;

    shadow_enable_nxt  = shadow_enable_r;
    shadow_secure_nxt  = shadow_secure_r;
    shadow_snooped_nxt = shadow_snooped_r;
    shadow_tag_nxt     = shadow_tag_r;
    shadow_mask_nxt    = shadow_mask_r;
    shadow_base_nxt    = shadow_base_r;
    shadow_size_nxt    = shadow_size_r;
    merged             = '0;

    for (int n = 0; n < NUM_REGIONS; n++) begin
      if (region_write && (region_idx == REGION_IDX_W'(n))) begin
        unique case (region_reg)
          REGION_BASE_LO: begin
            merged = merge(lo_image(shadow_base_r[n][LO_LINE_W-1:0]), i_pwdata, write_mask);
            shadow_base_nxt[n][LO_LINE_W-1:0] = merged[APB_DATA_W-1:LINE_OFS_W];
          end
          REGION_BASE_HI: begin
            merged = merge(hi_image(shadow_base_r[n][LINE_ADDR_W-1:LO_LINE_W]), i_pwdata, write_mask);
            shadow_base_nxt[n][LINE_ADDR_W-1:LO_LINE_W] = merged[HI_LINE_W-1:0];
          end
          REGION_SIZE_LO: begin
            merged = merge(lo_image(shadow_size_r[n][LO_LINE_W-1:0]), i_pwdata, write_mask);
            shadow_size_nxt[n][LO_LINE_W-1:0] = merged[APB_DATA_W-1:LINE_OFS_W];
          end
          REGION_SIZE_HI: begin
            merged = merge(hi_image(shadow_size_r[n][LINE_ADDR_W-1:LO_LINE_W]), i_pwdata, write_mask);
            shadow_size_nxt[n][LINE_ADDR_W-1:LO_LINE_W] = merged[HI_LINE_W-1:0];
          end
          default: begin
            merged = merge(
              attr_image(
                shadow_enable_r[n], shadow_secure_r[n], shadow_snooped_r[n], shadow_tag_r[n], shadow_mask_r[n]
              ),
              i_pwdata,
              write_mask
            );
            shadow_enable_nxt[n] = merged[ATTR_ENABLE];
            shadow_secure_nxt[n] = merged[ATTR_SECURE];
            shadow_snooped_nxt[n] = merged[ATTR_SNOOPED];
            shadow_tag_nxt[n] = merged[ATTR_TAG_LSB+:TAG_W];
            shadow_mask_nxt[n] = merged[ATTR_MASK_LSB+:NUM_MASTERS];
          end
        endcase
      end
    end
  end

  // Recompute the limit of a region the cycle after its base or size is written.
  // The next APB access phase is two cycles later, so a commit never sees a stale limit.
  assign limit_sum = {1'b0, shadow_base_r[limit_region_r]} + {1'b0, shadow_size_r[limit_region_r]};

  always_comb begin
    shadow_limit_nxt = shadow_limit_r;
    for (int n = 0; n < NUM_REGIONS; n++) begin
      if (limit_pending_r && (limit_region_r == REGION_IDX_W'(n))) begin
        shadow_limit_nxt[n] = limit_sum;
      end
    end
  end

  // Control register
  always_comb begin
    shadow_strong_nxt = shadow_strong_r;
    irq_en_nxt        = irq_en_r;
    if (byte0_write && sel_ctrl) begin
      shadow_strong_nxt = i_pwdata[CTRL_STRONG];
      irq_en_nxt        = i_pwdata[CTRL_IRQ_EN];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_enable_r  <= '0;
      shadow_secure_r  <= '0;
      shadow_snooped_r <= '0;
      shadow_tag_r     <= '0;
      shadow_mask_r    <= '0;
      shadow_base_r    <= '0;
      shadow_size_r    <= '0;
      shadow_limit_r   <= '0;
      shadow_strong_r  <= 1'b0;
      irq_en_r         <= 1'b0;
      limit_pending_r  <= 1'b0;
      limit_region_r   <= '0;
    end else begin
      shadow_enable_r  <= shadow_enable_nxt;
      shadow_secure_r  <= shadow_secure_nxt;
      shadow_snooped_r <= shadow_snooped_nxt;
      shadow_tag_r     <= shadow_tag_nxt;
      shadow_mask_r    <= shadow_mask_nxt;
      shadow_base_r    <= shadow_base_nxt;
      shadow_size_r    <= shadow_size_nxt;
      shadow_limit_r   <= shadow_limit_nxt;
      shadow_strong_r  <= shadow_strong_nxt;
      irq_en_r         <= irq_en_nxt;
      limit_pending_r  <= region_write && (region_reg != REGION_ATTR);
      limit_region_r   <= region_idx;
    end
  end

  // Copy the shadows on commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_enable_r <= '0;
      active_strong_r <= 1'b0;
    end else if (i_commit_apply) begin
      active_enable_r <= shadow_enable_r;
      active_strong_r <= shadow_strong_r;
    end
  end

  // Fields of a disabled region are never looked at, so they need no reset
  always_ff @(posedge i_clk) begin
    if (i_commit_apply) begin
      active_secure_r  <= shadow_secure_r;
      active_snooped_r <= shadow_snooped_r;
      active_tag_r     <= shadow_tag_r;
      active_mask_r    <= shadow_mask_r;
      active_base_r    <= shadow_base_r;
      active_limit_r   <= shadow_limit_r;
    end
  end

  assign o_mode_change        = (shadow_strong_r != active_strong_r);
  assign o_strong             = active_strong_r;
  assign o_region_enable      = active_enable_r;
  assign o_region_secure      = active_secure_r;
  assign o_region_snooped     = active_snooped_r;
  assign o_region_tag         = active_tag_r;
  assign o_region_master_mask = active_mask_r;
  assign o_region_base        = active_base_r;
  assign o_region_limit       = active_limit_r;

  // Sticky link error
  assign link_err_clear       = byte0_write && sel_status && i_pwdata[STATUS_LINK_ERR];
  assign link_err_nxt         = i_link_err || (link_err_r && !link_err_clear);

  // Fault record; a fault in the cycle of a clear starts a new record
  assign fault_clear          = byte0_write && sel_fault_status && i_pwdata[FAULT_VALID];

  always_comb begin
    fault_valid_nxt     = fault_valid_r;
    fault_count_nxt     = fault_count_r;
    fault_line_nxt      = fault_line_r;
    fault_master_nxt    = fault_master_r;
    fault_tag_nxt       = fault_tag_r;
    fault_write_nxt     = fault_write_r;
    fault_nonsecure_nxt = fault_nonsecure_r;

    if (fault_clear) begin
      fault_valid_nxt = 1'b0;
      fault_count_nxt = '0;
    end

    if (i_fault_valid) begin
      if (fault_valid_nxt) begin
        if (fault_count_nxt != '1) begin
          fault_count_nxt = fault_count_nxt + 1'b1;
        end
      end else begin
        fault_valid_nxt     = 1'b1;
        fault_line_nxt      = i_fault_line;
        fault_master_nxt    = i_fault_master;
        fault_tag_nxt       = i_fault_tag;
        fault_write_nxt     = i_fault_write;
        fault_nonsecure_nxt = i_fault_nonsecure;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_err_r        <= 1'b0;
      fault_valid_r     <= 1'b0;
      fault_count_r     <= '0;
      fault_line_r      <= '0;
      fault_master_r    <= '0;
      fault_tag_r       <= '0;
      fault_write_r     <= 1'b0;
      fault_nonsecure_r <= 1'b0;
      irq_r             <= 1'b0;
    end else begin
      link_err_r        <= link_err_nxt;
      fault_valid_r     <= fault_valid_nxt;
      fault_count_r     <= fault_count_nxt;
      fault_line_r      <= fault_line_nxt;
      fault_master_r    <= fault_master_nxt;
      fault_tag_r       <= fault_tag_nxt;
      fault_write_r     <= fault_write_nxt;
      fault_nonsecure_r <= fault_nonsecure_nxt;
      irq_r             <= fault_valid_nxt && irq_en_nxt;
    end
  end

  assign o_irq = irq_r;

  // Address and data bits outside every register
  logic unused_apb;
  assign unused_apb = ^{i_paddr[1:0], i_pprot[PROT_W-1:NONSECURE_BIT+1], i_pprot[NONSECURE_BIT-1:0]};

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (NUM_REGIONS <= (1 << REGION_NUM_W))
    else $fatal(1, "NUM_REGIONS must fit the region window");
  end

  access_after_setup_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && access) |-> $past(setup));
  access_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> $stable(i_paddr) && $stable(i_pwrite) && $stable(i_pprot));
  irq_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_irq == (fault_valid_r && irq_en_r));
  limit_not_busy_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(limit_pending_r && i_commit_busy));
  shadow_frozen_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_busy |=> $stable({shadow_enable_r, shadow_secure_r, shadow_snooped_r, shadow_tag_r,
                               shadow_mask_r, shadow_base_r, shadow_size_r, shadow_limit_r,
                               shadow_strong_r, irq_en_r}));
  active_frozen_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_commit_apply |=> $stable({active_enable_r, active_strong_r}));
  apply_when_busy_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_apply |-> i_commit_busy);
  fault_count_clear_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !fault_valid_r |-> (fault_count_r == '0));
`endif
// verilog_format: on

endmodule

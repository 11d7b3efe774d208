// Region match pipeline

module clb_check_match
  import clb_pkg::*;
#(
  parameter int NUM_RD = 96,
  parameter int NUM_WR = 64,
  parameter int NUM_REGIONS = 32,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR),
  localparam int LIMIT_W = LINE_ADDR_W + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Allocation bus
  input logic                      i_alloc_rd,
  input logic                      i_alloc_wr,
  input logic       [RD_IDX_W-1:0] i_alloc_rd_idx,
  input logic       [WR_IDX_W-1:0] i_alloc_wr_idx,
  input line_desc_t                i_alloc_desc,
  input logic                      i_alloc_rd_pend,

  // Check of a read that leaves the pending state, on a cycle with no allocation
  input logic                      i_pend_chk_valid,
  input logic [      RD_IDX_W-1:0] i_pend_chk_idx,
  input logic [   LINE_ADDR_W-1:0] i_pend_chk_line,
  input logic [      MASTER_W-1:0] i_pend_chk_master,
  input logic [         TAG_W-1:0] i_pend_chk_tag,
  input logic                      i_pend_chk_nonsecure,

  // Active region table
  input logic [NUM_REGIONS-1:0]                  i_region_enable,
  input logic [NUM_REGIONS-1:0]                  i_region_secure,
  input logic [NUM_REGIONS-1:0]                  i_region_snooped,
  input logic [NUM_REGIONS-1:0][      TAG_W-1:0] i_region_tag,
  input logic [NUM_REGIONS-1:0][NUM_MASTERS-1:0] i_region_master_mask,
  input logic [NUM_REGIONS-1:0][LINE_ADDR_W-1:0] i_region_base,
  input logic [NUM_REGIONS-1:0][    LIMIT_W-1:0] i_region_limit,

  // Check results
  output logic                o_chk_rd_valid,
  output logic                o_chk_wr_valid,
  output logic [RD_IDX_W-1:0] o_chk_rd_idx,
  output logic [WR_IDX_W-1:0] o_chk_wr_idx,
  output logic                o_chk_pass,
  output logic                o_chk_snoop,

  // Failing line, same cycle as its result is registered
  output logic                   o_fault_valid,
  output logic [LINE_ADDR_W-1:0] o_fault_line,
  output logic [   MASTER_W-1:0] o_fault_master,
  output logic [      TAG_W-1:0] o_fault_tag,
  output logic                   o_fault_write,
  output logic                   o_fault_nonsecure,

  // A line is allocated or still in flight
  output logic o_busy
);

  localparam int IDX_W = (RD_IDX_W > WR_IDX_W) ? RD_IDX_W : WR_IDX_W;
  localparam int NONSECURE_BIT = 1;

  logic                   alloc_valid;
  logic [      IDX_W-1:0] alloc_idx;
  logic                   in_rd;
  logic                   in_valid;
  logic [      IDX_W-1:0] in_idx;
  logic [LINE_ADDR_W-1:0] in_line;
  logic [   MASTER_W-1:0] in_master;
  logic [      TAG_W-1:0] in_tag;
  logic                   in_nonsecure;
  logic [NUM_REGIONS-1:0] hit;

  logic                   s1_rd_r;
  logic                   s1_wr_r;
  logic [      IDX_W-1:0] s1_idx_r;
  logic [LINE_ADDR_W-1:0] s1_line_r;
  logic [   MASTER_W-1:0] s1_master_r;
  logic [      TAG_W-1:0] s1_tag_r;
  logic                   s1_nonsecure_r;
  logic [NUM_REGIONS-1:0] s1_hit_r;

  logic                   s1_valid;
  logic [NUM_REGIONS-1:0] region_pass;
  logic [NUM_REGIONS-1:0] region_nonsnoop;
  logic                   any_hit;
  logic                   any_fail;
  logic                   any_nonsnoop;
  logic                   default_pass;
  logic                   line_pass;
  logic                   line_snoop;

  logic                   chk_rd_valid_r;
  logic                   chk_wr_valid_r;
  logic [      IDX_W-1:0] chk_idx_r;
  logic                   chk_pass_r;
  logic                   chk_snoop_r;

  // Pick the allocated line or a pending read's check, which has the cycle to itself
  assign alloc_valid  = i_alloc_rd || i_alloc_wr;
  assign alloc_idx    = i_alloc_wr ? IDX_W'(i_alloc_wr_idx) : IDX_W'(i_alloc_rd_idx);
  assign in_rd        = (i_alloc_rd && !i_alloc_rd_pend) || i_pend_chk_valid;
  assign in_valid     = alloc_valid || i_pend_chk_valid;
  assign in_idx       = i_pend_chk_valid ? IDX_W'(i_pend_chk_idx) : alloc_idx;
  assign in_line      = i_pend_chk_valid ? i_pend_chk_line : i_alloc_desc.line;
  assign in_master    = i_pend_chk_valid ? i_pend_chk_master : i_alloc_desc.master;
  assign in_tag       = i_pend_chk_valid ? i_pend_chk_tag : i_alloc_desc.tag;
  assign in_nonsecure = i_pend_chk_valid ? i_pend_chk_nonsecure : i_alloc_desc.prot[NONSECURE_BIT];

  // Stage 1: compare against base and limit
  always_comb begin
    for (int n = 0; n < NUM_REGIONS; n++) begin
      hit[n] = i_region_enable[n] && (in_line >= i_region_base[n]) && ({1'b0, in_line} < i_region_limit[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_rd_r <= 1'b0;
      s1_wr_r <= 1'b0;
    end else begin
      s1_rd_r <= in_rd;
      s1_wr_r <= i_alloc_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid) begin
      s1_idx_r       <= in_idx;
      s1_line_r      <= in_line;
      s1_master_r    <= in_master;
      s1_tag_r       <= in_tag;
      s1_nonsecure_r <= in_nonsecure;
      s1_hit_r       <= hit;
    end
  end

  // Stage 2: apply the region rules
  assign s1_valid = s1_rd_r || s1_wr_r;

  always_comb begin
    for (int n = 0; n < NUM_REGIONS; n++) begin
      region_pass[n] = (!i_region_secure[n] || !s1_nonsecure_r)
                    && i_region_master_mask[n][s1_master_r]
                    && (s1_wr_r ? (i_region_tag[n] >= s1_tag_r) : (s1_tag_r >= i_region_tag[n]));
      region_nonsnoop[n] = !i_region_snooped[n] || (i_region_tag[n] != '0);
    end
  end

  assign any_hit      = |s1_hit_r;
  assign any_fail     = |(s1_hit_r & ~region_pass);
  assign any_nonsnoop = |(s1_hit_r & region_nonsnoop);

  // The default region is non-secure, open to every master and has tag 0
  assign default_pass = !s1_wr_r || (s1_tag_r == '0);
  assign line_pass    = any_hit ? !any_fail : default_pass;
  assign line_snoop   = !any_nonsnoop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_rd_valid_r <= 1'b0;
      chk_wr_valid_r <= 1'b0;
      chk_idx_r      <= '0;
      chk_pass_r     <= 1'b0;
      chk_snoop_r    <= 1'b0;
    end else begin
      chk_rd_valid_r <= s1_rd_r;
      chk_wr_valid_r <= s1_wr_r;
      if (s1_valid) begin
        chk_idx_r   <= s1_idx_r;
        chk_pass_r  <= line_pass;
        chk_snoop_r <= line_snoop;
      end
    end
  end

  assign o_chk_rd_valid    = chk_rd_valid_r;
  assign o_chk_wr_valid    = chk_wr_valid_r;
  assign o_chk_rd_idx      = chk_idx_r[RD_IDX_W-1:0];
  assign o_chk_wr_idx      = chk_idx_r[WR_IDX_W-1:0];
  assign o_chk_pass        = chk_pass_r;
  assign o_chk_snoop       = chk_snoop_r;

  // Fault event
  assign o_fault_valid     = s1_valid && !line_pass;
  assign o_fault_line      = s1_line_r;
  assign o_fault_master    = s1_master_r;
  assign o_fault_tag       = s1_tag_r;
  assign o_fault_write     = s1_wr_r;
  assign o_fault_nonsecure = s1_nonsecure_r;

  assign o_busy            = in_valid || s1_valid || chk_rd_valid_r || chk_wr_valid_r;

  // Descriptor fields the checker does not use
  logic unused_desc;
  assign unused_desc = ^{i_alloc_desc.offset,
                         i_alloc_desc.beats,
                         i_alloc_desc.len,
                         i_alloc_desc.size,
                         i_alloc_desc.burst,
                         i_alloc_desc.id,
                         i_alloc_desc.prot[PROT_W-1:NONSECURE_BIT+1],
                         i_alloc_desc.prot[NONSECURE_BIT-1:0],
                         i_alloc_desc.last,
                         i_alloc_desc.aw_seq,
                         i_alloc_desc.bt_idx};

  // verilog_format: off
`ifndef SYNTHESIS
  alloc_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_alloc_rd && i_alloc_wr));
  result_onehot_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_chk_rd_valid && o_chk_wr_valid));
  rd_result_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_rd && !i_alloc_rd_pend |-> ##2 (o_chk_rd_valid && (o_chk_rd_idx == $past(i_alloc_rd_idx, 2))));
  pend_result_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pend_chk_valid |-> ##2 (o_chk_rd_valid && (o_chk_rd_idx == $past(i_pend_chk_idx, 2))));
  pend_alloc_unchecked_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_rd && i_alloc_rd_pend |=> !s1_rd_r);
  pend_chk_alone_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pend_chk_valid |-> !alloc_valid);
  wr_result_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_wr |-> ##2 (o_chk_wr_valid && (o_chk_wr_idx == $past(i_alloc_wr_idx, 2))));
  rd_result_cause_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chk_rd_valid |-> $past(s1_rd_r));
  wr_result_cause_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chk_wr_valid |-> $past(s1_wr_r));
  result_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_chk_rd_valid || o_chk_wr_valid) |-> !$isunknown({chk_idx_r, o_chk_pass, o_chk_snoop}));
  alloc_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_alloc_rd, i_alloc_wr, i_pend_chk_valid}));
`endif
// verilog_format: on

endmodule

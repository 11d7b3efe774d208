// Region check and commit proof harness

module clb_proof_chk_commit
  import clb_pkg::*;
#(
  parameter int DATA_W = 128,
  parameter int NUM_RD = 4,
  parameter int NUM_WR = 4,
  parameter int NUM_REGIONS = 2,
  localparam int RD_IDX_W = $clog2(NUM_RD),
  localparam int WR_IDX_W = $clog2(NUM_WR),
  localparam int LIMIT_W = LINE_ADDR_W + 1
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_psel,
  input logic                   i_penable,
  input logic                   i_pwrite,
  input logic [APB_ADDR_W-1:0]  i_paddr,
  input logic [APB_DATA_W-1:0]  i_pwdata,
  input logic [3:0]             i_pstrb,
  input logic [PROT_W-1:0]      i_pprot,
  input logic                   i_alloc_rd,
  input logic                   i_alloc_wr,
  input logic [RD_IDX_W-1:0]    i_alloc_rd_idx,
  input logic [WR_IDX_W-1:0]    i_alloc_wr_idx,
  input line_desc_t             i_alloc_desc,
  input logic                   i_alloc_rd_pend,
  input logic                   i_pend_chk_valid,
  input logic [RD_IDX_W-1:0]    i_pend_chk_idx,
  input logic [LINE_ADDR_W-1:0] i_pend_chk_line,
  input logic [MASTER_W-1:0]    i_pend_chk_master,
  input logic [TAG_W-1:0]       i_pend_chk_tag,
  input logic                   i_pend_chk_nonsecure,
  input logic                   i_wr_wait_data,
  input logic                   i_wr_unaccepted,
  input logic                   i_wr_busy,
  input logic                   i_rd_unaccepted,
  input logic                   i_link_err
);

  logic                  o_pready;
  logic [APB_DATA_W-1:0] o_prdata;
  logic                  o_pslverr;
  logic                  o_irq;
  logic                  o_chk_rd_valid;
  logic                  o_chk_wr_valid;
  logic [RD_IDX_W-1:0]   o_chk_rd_idx;
  logic [WR_IDX_W-1:0]   o_chk_wr_idx;
  logic                  o_chk_pass;
  logic                  o_chk_snoop;
  logic                  o_strong;
  logic                  o_stop_rd;
  logic                  o_stop_wr;

  clb_check #(
    .DATA_W     (DATA_W),
    .NUM_RD     (NUM_RD),
    .NUM_WR     (NUM_WR),
    .NUM_REGIONS(NUM_REGIONS)
  ) u_dut (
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
    .i_alloc_rd          (i_alloc_rd),
    .i_alloc_wr          (i_alloc_wr),
    .i_alloc_rd_idx      (i_alloc_rd_idx),
    .i_alloc_wr_idx      (i_alloc_wr_idx),
    .i_alloc_desc        (i_alloc_desc),
    .i_alloc_rd_pend     (i_alloc_rd_pend),
    .i_pend_chk_valid    (i_pend_chk_valid),
    .i_pend_chk_idx      (i_pend_chk_idx),
    .i_pend_chk_line     (i_pend_chk_line),
    .i_pend_chk_master   (i_pend_chk_master),
    .i_pend_chk_tag      (i_pend_chk_tag),
    .i_pend_chk_nonsecure(i_pend_chk_nonsecure),
    .o_chk_rd_valid      (o_chk_rd_valid),
    .o_chk_wr_valid      (o_chk_wr_valid),
    .o_chk_rd_idx        (o_chk_rd_idx),
    .o_chk_wr_idx        (o_chk_wr_idx),
    .o_chk_pass          (o_chk_pass),
    .o_chk_snoop         (o_chk_snoop),
    .o_strong            (o_strong),
    .o_stop_rd           (o_stop_rd),
    .o_stop_wr           (o_stop_wr),
    .i_wr_wait_data      (i_wr_wait_data),
    .i_wr_unaccepted     (i_wr_unaccepted),
    .i_wr_busy           (i_wr_busy),
    .i_rd_unaccepted     (i_rd_unaccepted),
    .i_link_err          (i_link_err)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Table of the specification: the shadow registers as they stood at the last commit
  logic [NUM_REGIONS-1:0]                  ref_enable_r;
  logic [NUM_REGIONS-1:0]                  ref_secure_r;
  logic [NUM_REGIONS-1:0]                  ref_snooped_r;
  logic [NUM_REGIONS-1:0][TAG_W-1:0]       ref_tag_r;
  logic [NUM_REGIONS-1:0][NUM_MASTERS-1:0] ref_mask_r;
  logic [NUM_REGIONS-1:0][LINE_ADDR_W-1:0] ref_base_r;
  logic [NUM_REGIONS-1:0][LINE_ADDR_W-1:0] ref_size_r;
  logic                                    apply;

  assign apply = u_dut.commit_apply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_enable_r <= '0;
    end else if (apply) begin
      ref_enable_r <= u_dut.u_regs.shadow_enable_r;
    end
    if (apply) begin
      ref_secure_r  <= u_dut.u_regs.shadow_secure_r;
      ref_snooped_r <= u_dut.u_regs.shadow_snooped_r;
      ref_tag_r     <= u_dut.u_regs.shadow_tag_r;
      ref_mask_r    <= u_dut.u_regs.shadow_mask_r;
      ref_base_r    <= u_dut.u_regs.shadow_base_r;
      ref_size_r    <= u_dut.u_regs.shadow_size_r;
    end
  end

  // Region rules, with region n covering [base, base + size)
  function automatic logic [1:0] judge(input logic [LINE_ADDR_W-1:0] line, input logic [MASTER_W-1:0] master,
                                       input logic [TAG_W-1:0] tag, input logic nonsecure, input logic write);
    logic hit;
    logic any_hit;
    logic any_fail;
    logic any_nonsnoop;
    any_hit      = 1'b0;
    any_fail     = 1'b0;
    any_nonsnoop = 1'b0;
    for (int n = 0; n < NUM_REGIONS; n++) begin
      hit = ref_enable_r[n] && (line >= ref_base_r[n])
         && ({1'b0, line} < ({1'b0, ref_base_r[n]} + {1'b0, ref_size_r[n]}));
      if (hit) begin
        any_hit = 1'b1;
        if (ref_secure_r[n] && nonsecure) any_fail = 1'b1;
        if (!ref_mask_r[n][master]) any_fail = 1'b1;
        if (write && (ref_tag_r[n] < tag)) any_fail = 1'b1;
        if (!write && (tag < ref_tag_r[n])) any_fail = 1'b1;
        if (!ref_snooped_r[n] || (ref_tag_r[n] != '0)) any_nonsnoop = 1'b1;
      end
    end
    return {any_hit ? !any_fail : (!write || (tag == '0)), !any_nonsnoop};
  endfunction

  // Lines due for a result, with the result of the table in force when they entered the check
  logic [NUM_RD-1:0]       due_rd_r;
  logic [NUM_WR-1:0]       due_wr_r;
  logic [NUM_RD-1:0][1:0]  want_rd_r;
  logic [NUM_WR-1:0][1:0]  want_wr_r;
  logic [1:0]              alloc_want;
  logic [1:0]              pend_want;

  assign alloc_want = judge(i_alloc_desc.line, i_alloc_desc.master, i_alloc_desc.tag, i_alloc_desc.prot[1],
                            i_alloc_wr);
  assign pend_want  = judge(i_pend_chk_line, i_pend_chk_master, i_pend_chk_tag, i_pend_chk_nonsecure, 1'b0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_rd_r <= '0;
      due_wr_r <= '0;
    end else begin
      if (o_chk_rd_valid) due_rd_r[o_chk_rd_idx] <= 1'b0;
      if (o_chk_wr_valid) due_wr_r[o_chk_wr_idx] <= 1'b0;
      if (i_alloc_rd && !i_alloc_rd_pend) due_rd_r[i_alloc_rd_idx] <= 1'b1;
      if (i_pend_chk_valid) due_rd_r[i_pend_chk_idx] <= 1'b1;
      if (i_alloc_wr) due_wr_r[i_alloc_wr_idx] <= 1'b1;
    end
    if (i_alloc_rd) want_rd_r[i_alloc_rd_idx] <= alloc_want;
    if (i_pend_chk_valid) want_rd_r[i_pend_chk_idx] <= pend_want;
    if (i_alloc_wr) want_wr_r[i_alloc_wr_idx] <= alloc_want;
  end

  // Check pipeline against the table of the specification
  logic [NUM_REGIONS-1:0] s1_hit_want;
  logic [1:0]             s1_want;

  always_comb begin
    for (int n = 0; n < NUM_REGIONS; n++) begin
      s1_hit_want[n] = ref_enable_r[n] && (u_dut.u_match.s1_line_r >= ref_base_r[n])
                    && ({1'b0, u_dut.u_match.s1_line_r} < ({1'b0, ref_base_r[n]} + {1'b0, ref_size_r[n]}));
    end
  end

  assign s1_want = judge(u_dut.u_match.s1_line_r, u_dut.u_match.s1_master_r, u_dut.u_match.s1_tag_r,
                         u_dut.u_match.s1_nonsecure_r, u_dut.u_match.s1_wr_r);

  // APB access phase held from its setup phase
  logic                  setup_r;
  logic [APB_ADDR_W-1:0] setup_addr_r;
  logic                  setup_write_r;
  logic [APB_DATA_W-1:0] setup_wdata_r;
  logic [3:0]            setup_strb_r;
  logic [PROT_W-1:0]     setup_prot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) setup_r <= 1'b0;
    else setup_r <= i_psel && !i_penable;
    setup_addr_r  <= i_paddr;
    setup_write_r <= i_pwrite;
    setup_wdata_r <= i_pwdata;
    setup_strb_r  <= i_pstrb;
    setup_prot_r  <= i_pprot;
  end

  // Neighbour behaviour
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // APB: an access phase follows each setup phase with the same transfer
      assume (i_penable == setup_r);
      if (i_penable) begin
        assume (i_psel && (i_paddr == setup_addr_r) && (i_pwrite == setup_write_r) && (i_pwdata == setup_wdata_r)
                && (i_pstrb == setup_strb_r) && (i_pprot == setup_prot_r));
      end

      // The splitters offer one line a cycle, none while stopped, on a tracker with no check due
      assume ((32'(i_alloc_rd) + 32'(i_alloc_wr) + 32'(i_pend_chk_valid)) <= 1);
      if (o_stop_rd) assume (!i_alloc_rd && !i_pend_chk_valid);
      if (o_stop_wr) assume (!i_alloc_wr);
      if (i_alloc_rd) assume (!due_rd_r[i_alloc_rd_idx]);
      if (i_pend_chk_valid) assume (!due_rd_r[i_pend_chk_idx]);
      if (i_alloc_wr) assume (!due_wr_r[i_alloc_wr_idx]);
    end
  end

  // Properties
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CLB_PROOF_CHK_COMMIT
      // Each result belongs to a line due for one and is the judgement of the table in force when the
      // line entered the check, so no commit takes effect while a line is in the check
      if (o_chk_rd_valid) assert (due_rd_r[o_chk_rd_idx] && ({o_chk_pass, o_chk_snoop} == want_rd_r[o_chk_rd_idx]));
      if (o_chk_wr_valid) assert (due_wr_r[o_chk_wr_idx] && ({o_chk_pass, o_chk_snoop} == want_wr_r[o_chk_wr_idx]));
      assert (!(o_chk_rd_valid && o_chk_wr_valid));
      if (apply) assert ((due_rd_r == '0) && (due_wr_r == '0));

      // Invariants that make the checks inductive
      assert (u_dut.u_commit.stop_wr_r == (u_dut.u_commit.state_r != 2'd0));
      assert (u_dut.u_commit.stop_rd_r == u_dut.u_commit.state_r[1]);
      if (u_dut.u_commit.state_r == 2'd3) assert (!u_dut.pipe_busy);
      if (u_dut.u_commit.state_r != 2'd0) assert (!u_dut.u_regs.limit_pending_r);
      assert (u_dut.u_regs.active_enable_r == ref_enable_r);
      for (int n = 0; n < NUM_REGIONS; n++) begin
        if (!(u_dut.u_regs.limit_pending_r && (u_dut.u_regs.limit_region_r == n)))
          assert (u_dut.u_regs.shadow_limit_r[n] == {1'b0, u_dut.u_regs.shadow_base_r[n]} + {1'b0, u_dut.u_regs.shadow_size_r[n]});
        if (ref_enable_r[n]) begin
          assert (u_dut.u_regs.active_secure_r[n] == ref_secure_r[n]);
          assert (u_dut.u_regs.active_snooped_r[n] == ref_snooped_r[n]);
          assert (u_dut.u_regs.active_tag_r[n] == ref_tag_r[n]);
          assert (u_dut.u_regs.active_mask_r[n] == ref_mask_r[n]);
          assert (u_dut.u_regs.active_base_r[n] == ref_base_r[n]);
          assert (u_dut.u_regs.active_limit_r[n] == {1'b0, ref_base_r[n]} + {1'b0, ref_size_r[n]});
        end
      end
      assert (!(u_dut.u_match.s1_rd_r && u_dut.u_match.s1_wr_r));
      assert (!(u_dut.u_match.chk_rd_valid_r && u_dut.u_match.chk_wr_valid_r));
      assert (due_rd_r == ((u_dut.u_match.s1_rd_r ? (NUM_RD'(1) << u_dut.u_match.s1_idx_r) : '0)
                         | (u_dut.u_match.chk_rd_valid_r ? (NUM_RD'(1) << u_dut.u_match.chk_idx_r) : '0)));
      assert (due_wr_r == ((u_dut.u_match.s1_wr_r ? (NUM_WR'(1) << u_dut.u_match.s1_idx_r) : '0)
                         | (u_dut.u_match.chk_wr_valid_r ? (NUM_WR'(1) << u_dut.u_match.chk_idx_r) : '0)));
      if (u_dut.u_match.s1_rd_r || u_dut.u_match.s1_wr_r) begin
        assert (u_dut.u_match.s1_hit_r == s1_hit_want);
        if (u_dut.u_match.s1_rd_r) begin
          assert (due_rd_r[u_dut.u_match.s1_idx_r] && (want_rd_r[u_dut.u_match.s1_idx_r] == s1_want));
          if (u_dut.u_match.chk_rd_valid_r) assert (u_dut.u_match.chk_idx_r != u_dut.u_match.s1_idx_r);
        end else begin
          assert (due_wr_r[u_dut.u_match.s1_idx_r] && (want_wr_r[u_dut.u_match.s1_idx_r] == s1_want));
          if (u_dut.u_match.chk_wr_valid_r) assert (u_dut.u_match.chk_idx_r != u_dut.u_match.s1_idx_r);
        end
      end
      cover (o_chk_rd_valid && o_chk_pass && ref_enable_r[0] && $past(apply, 4));
      cover (o_chk_wr_valid && !o_chk_pass && (ref_enable_r != '0));
      cover (o_chk_rd_valid && u_dut.commit_busy && (u_dut.u_regs.shadow_enable_r != ref_enable_r));
`endif
    end
  end

endmodule

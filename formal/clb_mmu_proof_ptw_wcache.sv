// Walk cache proof harness, for what the walker needs of it

module clb_mmu_proof_ptw_wcache
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WC = 4
) (
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_lookup_valid,
  input wc_lookup_t i_lookup,
  input logic       i_fill_valid,
  input wc_entry_t  i_fill,
  input logic       i_inv_valid,
  input inv_cmd_t   i_inv
);

  logic       result_valid;
  wc_result_t result;

  clb_mmu_wcache #(
    .NUM_WC(NUM_WC)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_lookup_valid(i_lookup_valid),
    .i_lookup(i_lookup),
    .o_result_valid(result_valid),
    .o_result(result),
    .i_fill_valid(i_fill_valid),
    .i_fill(i_fill),
    .i_inv_valid(i_inv_valid),
    .i_inv(i_inv)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Fill only the kinds the walker fills, tables above level 3, as the walk slot proof asserts
  always_comb begin
    if (i_rst_n && i_fill_valid) begin
      assume (i_fill.kind inside {WC_S1_TABLE, WC_S2_TABLE, WC_S2_LEAF});
      if (i_fill.kind != WC_S2_LEAF) assume (i_fill.level != 2'd3);
    end
  end

  // Answer every lookup two cycles later, with no leaf for a stage-1 lookup and no table at level 3
  logic [1:0] lookup_r;
  logic [1:0] stage2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_r <= '0;
    end else begin
      lookup_r <= {lookup_r[0], i_lookup_valid};
    end
    stage2_r <= {stage2_r[0], i_lookup.stage2};
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      result_time_a: assert (result_valid == lookup_r[1]);
      if (result_valid && !stage2_r[1]) result_leaf_a: assert (!result.leaf_hit);
      if (result_valid && result.table_hit) result_level_a: assert (result.table_level != 2'd3);
    end
  end

`ifdef CLB_MMU_PROOF_PTW_INV
  // Keep the stored and pending tables above level 3
  for (genvar e = 0; e < NUM_WC; e++) begin : g_entry
    always @(posedge i_clk) begin
      if (i_rst_n && u_dut.entry_valid[e] && (u_dut.entry_r[e].kind != WC_S2_LEAF))
        entry_level_a: assert (u_dut.entry_r[e].level != 2'd3);
      if (i_rst_n && u_dut.entry_valid[e]) entry_kind_a: assert (u_dut.entry_r[e].kind inside {WC_S1_TABLE, WC_S2_TABLE, WC_S2_LEAF});
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && u_dut.pend_valid && (u_dut.pend_entry.kind != WC_S2_LEAF))
      pend_level_a: assert (u_dut.pend_entry.level != 2'd3);
    if (i_rst_n && u_dut.pend_valid) pend_kind_a: assert (u_dut.pend_entry.kind inside {WC_S1_TABLE, WC_S2_TABLE, WC_S2_LEAF});
  end
`endif

`ifdef CLB_MMU_PROOF_PTW_COVER
  always @(posedge i_clk) begin
    if (i_rst_n) cover (result_valid && result.table_hit && result.leaf_hit && (result.table_level == 2'd2));
  end
`endif

endmodule

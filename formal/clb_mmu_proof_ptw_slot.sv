// Walk slot proof harness

module clb_mmu_proof_ptw_slot
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WALK = 2,
  parameter int END_BOUND = 10,
  parameter int FREE_BOUND = 13,
  localparam int CNT_W = 6
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_start,
  input logic [CTX_W-1:0]       i_start_ctx,
  input logic [VPN_W-1:0]       i_start_vpn,
  input logic                   i_start_demand,
  input ctx_cfg_t               i_start_cfg,
  input logic                   i_start_gen,
  input logic                   i_join,
  input logic                   i_inv_valid,
  input logic                   i_lookup_grant,
  input wc_result_t             i_lookup_result,
  input logic                   i_read_grant,
  input logic                   i_read_valid,
  input logic [WALK_DATA_W-1:0] i_read_data,
  input logic                   i_read_err,
  input logic                   i_fill_grant,
  input logic                   i_done_grant
);

  logic               busy;
  logic               joinable;
  logic               live;
  logic [CTX_W-1:0]   ctx;
  logic [VPN_W-1:0]   vpn;
  logic               gen;
  logic               demand;
  logic               stale;
  logic               lookup_req;
  wc_lookup_t         lookup;
  logic               lookup_done;
  logic               read_req;
  logic [PA_W-1:0]    read_addr;
  logic               read_ns;
  logic               fill_req;
  wc_entry_t          fill;
  logic               done_req;
  walk_result_t       result;

  clb_mmu_ptw_slot #(
    .NUM_WALK(NUM_WALK)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_start),
    .i_start_ctx(i_start_ctx),
    .i_start_vpn(i_start_vpn),
    .i_start_demand(i_start_demand),
    .i_start_cfg(i_start_cfg),
    .i_start_gen(i_start_gen),
    .i_join(i_join),
    .i_inv_valid(i_inv_valid),
    .o_busy(busy),
    .o_joinable(joinable),
    .o_live(live),
    .o_ctx(ctx),
    .o_vpn(vpn),
    .o_gen(gen),
    .o_demand(demand),
    .o_stale(stale),
    .o_lookup_req(lookup_req),
    .o_lookup(lookup),
    .i_lookup_grant(i_lookup_grant),
    .i_lookup_done(lookup_done),
    .i_lookup_result(i_lookup_result),
    .o_read_req(read_req),
    .o_read_addr(read_addr),
    .o_read_ns(read_ns),
    .i_read_grant(i_read_grant),
    .i_read_valid(i_read_valid),
    .i_read_data(i_read_data),
    .i_read_err(i_read_err),
    .o_fill_req(fill_req),
    .o_fill(fill),
    .i_fill_grant(i_fill_grant),
    .o_done_req(done_req),
    .o_result(result),
    .i_done_grant(i_done_grant)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Start an idle slot, and join only a joinable walk
  always_comb begin
    if (i_rst_n) begin
      if (i_start) assume (!busy);
      if (i_join) assume (joinable);
    end
  end

  // Grant only a request, and never refuse a request two cycles in a row, as the round-robin picks
  // of two slots do
  logic lookup_lost_r;
  logic fill_lost_r;
  logic done_lost_r;

  always_ff @(posedge i_clk) begin
    lookup_lost_r <= i_rst_n && lookup_req && !i_lookup_grant;
    fill_lost_r   <= i_rst_n && fill_req && !i_fill_grant;
    done_lost_r   <= i_rst_n && done_req && !i_done_grant;
  end

  always_comb begin
    if (i_rst_n) begin
      if (i_lookup_grant) assume (lookup_req);
      if (i_fill_grant) assume (fill_req);
      if (i_done_grant) assume (done_req);
      if (i_read_grant) assume (read_req);
      if (lookup_lost_r && lookup_req) assume (i_lookup_grant);
      if (fill_lost_r && fill_req) assume (i_fill_grant);
      if (done_lost_r && done_req) assume (i_done_grant);
    end
  end

  // Finish each lookup three cycles after its grant, as the walker's lookup pipeline does
  logic [2:0] lookup_pipe_r;
  logic [2:0] stage2_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_pipe_r <= '0;
    end else begin
      lookup_pipe_r <= {lookup_pipe_r[1:0], i_lookup_grant};
    end
    stage2_pipe_r <= {stage2_pipe_r[1:0], lookup.stage2};
  end

  assign lookup_done = lookup_pipe_r[2];

  // Hit only stage-2 leaves, and cached tables above level 3, as the walk cache does
  always_comb begin
    if (i_rst_n && lookup_done) begin
      assume (stage2_pipe_r[2] || !i_lookup_result.leaf_hit);
      assume (!i_lookup_result.table_hit || (i_lookup_result.table_level != 2'd3));
    end
  end

  // Return one descriptor for each read granted, no earlier than two cycles after the grant
  logic read_out_r;
  logic read_young_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_out_r   <= 1'b0;
      read_young_r <= 1'b0;
    end else begin
      read_out_r   <= (read_out_r || i_read_grant) && !i_read_valid;
      read_young_r <= i_read_grant;
    end
  end

  always_comb begin
    if (i_rst_n && i_read_valid) assume (read_out_r && !read_young_r);
  end

  // Count from each descriptor until the slot asks for another read or ends
  logic [3:0]       state;
  logic             bcast;
  logic             freed;
  logic             armed_r;
  logic [CNT_W-1:0] wait_r;
  logic             told_r;

  assign state = 4'(u_dut.state_r);
  assign bcast = (state == 4'd12) && u_dut.demand_r;
  assign freed = armed_r && (state == 4'd0) && !told_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || read_req || (state == 4'd0)) begin
      armed_r <= 1'b0;
      told_r  <= 1'b0;
      wait_r  <= '0;
    end else if (i_read_valid) begin
      armed_r <= 1'b1;
      told_r  <= 1'b0;
      wait_r  <= CNT_W'(2);
    end else if (armed_r) begin
      told_r <= told_r || bcast;
      wait_r <= wait_r + CNT_W'(wait_r != '1);
    end
  end

  // Wait counted from the R beat at the walk port, one cycle ahead of the descriptor at the slot
  logic [CNT_W-1:0] wait_now;

  assign wait_now = i_read_valid ? CNT_W'(1) : wait_r;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (armed_r && bcast) walk_end_a: assert (wait_now <= CNT_W'(END_BOUND));
      if (freed) walk_free_a: assert (wait_now <= CNT_W'(FREE_BOUND));
      if (armed_r) walk_wait_a: assert (wait_now <= CNT_W'(FREE_BOUND));

      // Cache tables only above level 3, which the walk cache's lookups rely on
      if (fill_req && (fill.kind != WC_S2_LEAF)) fill_level_a: assert (fill.level != 2'd3);
    end
  end

`ifdef CLB_MMU_PROOF_PTW_INV
  // Tie the harness pipelines to the slot state
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      lookup_wait_a: assert ((32'(lookup_pipe_r[0]) + 32'(lookup_pipe_r[1]) + 32'(lookup_pipe_r[2])) ==
                             (((state == 4'd3) || (state == 4'd8)) ? 1 : 0));
      read_wait_a: assert (read_out_r == ((state == 4'd5) || (state == 4'd10)));
      state_range_a: assert (state <= 4'd12);
      if ((state == 4'd3) || (state == 4'd8) || (state == 4'd5) || (state == 4'd10) || (state == 4'd12) || (state == 4'd0))
        wait_fill_a: assert (!u_dut.fill_pending);
      if ((state != 4'd0) && u_dut.since_armed_r) since_a: assert (armed_r && (CNT_W'(u_dut.since_read_r) + CNT_W'(2) == wait_r));
      if (armed_r && (state != 4'd0) && !u_dut.since_armed_r)
        unarmed_a: assert ((state == 4'd4) || (state == 4'd9) || (state == 4'd11) || (state == 4'd12));
      if (armed_r) armed_count_a: assert (wait_r >= CNT_W'(2));
      if (told_r) told_a: assert (armed_r && (state == 4'd0));
      if (lookup_pipe_r[0]) stage_a: assert (stage2_pipe_r[0] == (state == 4'd8));
      if (lookup_pipe_r[1]) stage1_a: assert (stage2_pipe_r[1] == (state == 4'd8));
      if (lookup_pipe_r[2]) stage2_a: assert (stage2_pipe_r[2] == (state == 4'd8));
    end
  end
`endif

`ifdef CLB_MMU_PROOF_PTW_COVER
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (armed_r && bcast && (wait_now == CNT_W'(END_BOUND)));
      cover (freed && (wait_now == CNT_W'(FREE_BOUND)));
    end
  end
`endif

endmodule

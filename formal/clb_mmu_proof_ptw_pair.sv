// Walk slot pair proof harness

module clb_mmu_proof_ptw_pair
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WALK = 2,
  parameter int END_BOUND = 10,
  parameter int FREE_BOUND = 11,
  localparam int CNT_W = 6
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic [NUM_WALK-1:0]                 i_start,
  input logic [NUM_WALK-1:0][CTX_W-1:0]      i_start_ctx,
  input logic [NUM_WALK-1:0][VPN_W-1:0]      i_start_vpn,
  input logic [NUM_WALK-1:0]                 i_start_demand,
  input ctx_cfg_t [NUM_WALK-1:0]             i_start_cfg,
  input logic [NUM_WALK-1:0]                 i_join,
  input logic                                i_inv_valid,
  input wc_result_t                          i_lookup_result,
  input logic [NUM_WALK-1:0]                 i_read_grant,
  input logic [NUM_WALK-1:0]                 i_read_valid,
  input logic [WALK_DATA_W-1:0]              i_read_data,
  input logic                                i_read_err
);

  logic [NUM_WALK-1:0]            busy;
  logic [NUM_WALK-1:0]            joinable;
  logic [NUM_WALK-1:0]            lookup_req;
  wc_lookup_t [NUM_WALK-1:0]      lookup;
  logic [NUM_WALK-1:0]            lookup_grant;
  logic [NUM_WALK-1:0]            lookup_done;
  logic [NUM_WALK-1:0]            read_req;
  logic [NUM_WALK-1:0]            fill_req;
  wc_entry_t [NUM_WALK-1:0]       fill;
  logic [NUM_WALK-1:0]            fill_grant;
  logic [NUM_WALK-1:0]            done_req;
  logic [NUM_WALK-1:0]            done_grant;
  logic                           lookup_any;
  logic                           fill_any;
  logic                           done_any;

  // Both slots with the walker's three round-robin picks between them
  for (genvar s = 0; s < NUM_WALK; s++) begin : g_slot
    clb_mmu_ptw_slot #(
      .NUM_WALK(NUM_WALK)
    ) u_slot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start[s]),
      .i_start_ctx(i_start_ctx[s]),
      .i_start_vpn(i_start_vpn[s]),
      .i_start_demand(i_start_demand[s]),
      .i_start_cfg(i_start_cfg[s]),
      .i_start_gen(1'b0),
      .i_join(i_join[s]),
      .i_inv_valid(i_inv_valid),
      .o_busy(busy[s]),
      .o_joinable(joinable[s]),
      .o_live(),
      .o_ctx(),
      .o_vpn(),
      .o_gen(),
      .o_demand(),
      .o_stale(),
      .o_lookup_req(lookup_req[s]),
      .o_lookup(lookup[s]),
      .i_lookup_grant(lookup_grant[s]),
      .i_lookup_done(lookup_done[s]),
      .i_lookup_result(i_lookup_result),
      .o_read_req(read_req[s]),
      .o_read_addr(),
      .o_read_ns(),
      .i_read_grant(i_read_grant[s]),
      .i_read_valid(i_read_valid[s]),
      .i_read_data(i_read_data),
      .i_read_err(i_read_err),
      .o_fill_req(fill_req[s]),
      .o_fill(fill[s]),
      .i_fill_grant(fill_grant[s]),
      .o_done_req(done_req[s]),
      .o_result(),
      .i_done_grant(done_grant[s])
    );
  end

  clb_mmu_ptw_rr #(.NUM(NUM_WALK)) u_lookup_rr (
    .i_clk(i_clk), .i_rst_n(i_rst_n), .i_req(lookup_req), .o_valid(lookup_any), .o_grant(lookup_grant)
  );
  clb_mmu_ptw_rr #(.NUM(NUM_WALK)) u_fill_rr (
    .i_clk(i_clk), .i_rst_n(i_rst_n), .i_req(fill_req), .o_valid(fill_any), .o_grant(fill_grant)
  );
  clb_mmu_ptw_rr #(.NUM(NUM_WALK)) u_done_rr (
    .i_clk(i_clk), .i_rst_n(i_rst_n), .i_req(done_req), .o_valid(done_any), .o_grant(done_grant)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Finish each lookup three cycles after its grant, as the walker's lookup pipeline does
  logic [NUM_WALK-1:0][2:0] lookup_pipe_r;
  logic [2:0]               stage2_pipe_r;
  logic                     stage2_now;

  always_comb begin
    stage2_now = 1'b0;
    for (int s = 0; s < NUM_WALK; s++) begin
      stage2_now = stage2_now | (lookup_grant[s] & lookup[s].stage2);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_WALK; s++) begin
      if (!i_rst_n) begin
        lookup_pipe_r[s] <= '0;
      end else begin
        lookup_pipe_r[s] <= {lookup_pipe_r[s][1:0], lookup_grant[s]};
      end
    end
    stage2_pipe_r <= {stage2_pipe_r[1:0], stage2_now};
  end

  always_comb begin
    for (int s = 0; s < NUM_WALK; s++) begin
      lookup_done[s] = lookup_pipe_r[s][2];
    end
  end

  // Hit only stage-2 leaves, and cached tables above level 3, as the walk cache does
  always_comb begin
    if (i_rst_n && (lookup_done != '0)) begin
      assume (stage2_pipe_r[2] || !i_lookup_result.leaf_hit);
      assume (!i_lookup_result.table_hit || (i_lookup_result.table_level != 2'd3));
    end
  end

  // Start idle slots, and a prefetch walk only with every slot idle, join joinable walks, grant
  // one read a cycle, and return one descriptor a cycle for a read granted two or more cycles before
  logic [NUM_WALK-1:0] read_out_r;
  logic [NUM_WALK-1:0] read_young_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_out_r   <= '0;
      read_young_r <= '0;
    end else begin
      read_out_r   <= (read_out_r | i_read_grant) & ~i_read_valid;
      read_young_r <= i_read_grant;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume ((i_start & busy) == '0);
      for (int s = 0; s < NUM_WALK; s++) begin
        if (i_start[s] && !i_start_demand[s]) assume ((busy == '0) && (i_start == (NUM_WALK'(1) << s)));
      end
      assume ((i_join & ~joinable) == '0);
      assume ((i_read_grant & ~read_req) == '0);
      assume ((i_read_grant & (i_read_grant - 1'b1)) == '0);
      assume ((i_read_valid & (i_read_valid - 1'b1)) == '0);
      assume ((i_read_valid & ~(read_out_r & ~read_young_r)) == '0);
    end
  end

  // Count from each descriptor until the slot asks for another read or ends
  for (genvar s = 0; s < NUM_WALK; s++) begin : g_bound
    logic [3:0]       state;
    logic             bcast;
    logic             freed;
    logic             armed_r;
    logic             told_r;
    logic [CNT_W-1:0] wait_r;
    logic [CNT_W-1:0] wait_now;

    assign state    = 4'(g_slot[s].u_slot.state_r);
    assign bcast    = (state == 4'd12) && g_slot[s].u_slot.demand_r;
    assign freed    = armed_r && (state == 4'd0) && !told_r;
    assign wait_now = i_read_valid[s] ? CNT_W'(1) : wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || read_req[s] || (state == 4'd0)) begin
        armed_r <= 1'b0;
        told_r  <= 1'b0;
        wait_r  <= '0;
      end else if (i_read_valid[s]) begin
        armed_r <= 1'b1;
        told_r  <= 1'b0;
        wait_r  <= CNT_W'(2);
      end else if (armed_r) begin
        told_r <= told_r || bcast;
        wait_r <= wait_r + CNT_W'(wait_r != '1);
      end
    end

    always @(posedge i_clk) begin
      if (i_rst_n) begin
        if (armed_r && bcast) walk_end_a: assert (wait_now <= CNT_W'(END_BOUND));
        if (freed) walk_free_a: assert (wait_now <= CNT_W'(FREE_BOUND));
        if (armed_r) walk_wait_a: assert (wait_now <= CNT_W'(FREE_BOUND));

        // Cache tables only above level 3, which the walk cache's lookups rely on
        if (fill_req[s] && (fill[s].kind != WC_S2_LEAF)) fill_level_a: assert (fill[s].level != 2'd3);
      end
    end

`ifdef CLB_MMU_PROOF_PTW_COVER
    always @(posedge i_clk) begin
      if (i_rst_n) begin
        cover (armed_r && bcast && (wait_now == CNT_W'(END_BOUND)));
        cover (freed && (wait_now == CNT_W'(FREE_BOUND)));
      end
    end
`endif
  end

endmodule

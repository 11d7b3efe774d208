// Walker proof harness

module clb_mmu_proof_ptw
  import clb_mmu_pkg::*;
#(
  parameter int NUM_WALK = 2,
  parameter int NUM_CTX = 2,
  parameter int NUM_PORTS = 2,
  parameter int END_BOUND = 10,
  parameter int FREE_BOUND = 11,
  localparam int SLOT_W = WALK_ID_W,
  localparam int CNT_W = 6
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input ctx_cfg_t [NUM_CTX-1:0]              i_ctx_cfg,
  input logic                                i_gen,
  input logic                                i_inv_valid,
  input logic [NUM_PORTS-1:0]                i_walk_valid,
  input walk_req_t [NUM_PORTS-1:0]           i_walk_req,
  input logic                                i_probe_hit,
  input wc_result_t                          i_wc_result,
  input logic                                i_walk_arready,
  input logic                                i_walk_rvalid,
  input logic [WALK_ID_W-1:0]                i_walk_rid,
  input logic [WALK_DATA_W-1:0]              i_walk_rdata,
  input logic [RESP_W-1:0]                   i_walk_rresp
);

  logic [1:0]                          gen_busy;
  logic [NUM_PORTS-1:0]                walk_ready;
  logic [NUM_PORTS-1:0][WALK_ID_W-1:0] walk_slot;
  logic                                done_valid;
  logic [WALK_ID_W-1:0]                done_slot;
  walk_result_t                        done;
  logic                                probe_valid;
  logic [CTX_W-1:0]                    probe_ctx;
  logic [VPN_W-1:0]                    probe_vpn;
  logic                                tlb_fill_valid;
  tlb_entry_t                          tlb_fill;
  logic                                wc_lookup_valid;
  wc_lookup_t                          wc_lookup;
  logic                                wc_result_valid;
  logic                                wc_fill_valid;
  wc_entry_t                           wc_fill;
  logic                                walk_arvalid;
  logic [WALK_ID_W-1:0]                walk_arid;
  logic [PA_W-1:0]                     walk_araddr;
  logic [PROT_W-1:0]                   walk_arprot;
  logic                                walk_rready;

  clb_mmu_ptw #(
    .NUM_WALK(NUM_WALK),
    .NUM_CTX(NUM_CTX),
    .NUM_PORTS(NUM_PORTS)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ctx_cfg(i_ctx_cfg),
    .i_gen(i_gen),
    .o_gen_busy(gen_busy),
    .i_inv_valid(i_inv_valid),
    .i_walk_valid(i_walk_valid),
    .i_walk_req(i_walk_req),
    .o_walk_ready(walk_ready),
    .o_walk_slot(walk_slot),
    .o_done_valid(done_valid),
    .o_done_slot(done_slot),
    .o_done(done),
    .o_probe_valid(probe_valid),
    .o_probe_ctx(probe_ctx),
    .o_probe_vpn(probe_vpn),
    .i_probe_hit(i_probe_hit),
    .o_tlb_fill_valid(tlb_fill_valid),
    .o_tlb_fill(tlb_fill),
    .o_wc_lookup_valid(wc_lookup_valid),
    .o_wc_lookup(wc_lookup),
    .i_wc_result_valid(wc_result_valid),
    .i_wc_result(i_wc_result),
    .o_wc_fill_valid(wc_fill_valid),
    .o_wc_fill(wc_fill),
    .o_walk_arvalid(walk_arvalid),
    .i_walk_arready(i_walk_arready),
    .o_walk_arid(walk_arid),
    .o_walk_araddr(walk_araddr),
    .o_walk_arprot(walk_arprot),
    .i_walk_rvalid(i_walk_rvalid),
    .o_walk_rready(walk_rready),
    .i_walk_rid(i_walk_rid),
    .i_walk_rdata(i_walk_rdata),
    .i_walk_rresp(i_walk_rresp),
    .i_walk_rlast(1'b1)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  logic running_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    running_r <= i_rst_n;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // Answer every walk cache lookup two cycles later, as the walk cache does
  logic [1:0] wc_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wc_pipe_r <= '0;
    end else begin
      wc_pipe_r <= {wc_pipe_r[0], wc_lookup_valid};
    end
  end

  assign wc_result_valid = wc_pipe_r[1];

  // Hit only stage-2 leaves, and cached tables above level 3, as the walk cache does
  logic [1:0] wc_stage2_r;

  always_ff @(posedge i_clk) begin
    wc_stage2_r <= {wc_stage2_r[0], wc_lookup.stage2};
  end

  always_comb begin
    if (i_rst_n && wc_result_valid) begin
      assume (wc_stage2_r[1] || !i_wc_result.leaf_hit);
      assume (!i_wc_result.table_hit || (i_wc_result.table_level != 2'd3));
    end
  end

  // Return one beat for each read taken, with its slot as RID, at any time
  logic [NUM_WALK-1:0] ar_take;
  logic [NUM_WALK-1:0] r_take;
  logic [NUM_WALK-1:0] outstanding_r;

  always_comb begin
    for (int s = 0; s < NUM_WALK; s++) begin
      ar_take[s] = walk_arvalid && i_walk_arready && (walk_arid == SLOT_W'(s));
      r_take[s]  = i_walk_rvalid && walk_rready && (i_walk_rid == SLOT_W'(s));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= (outstanding_r | ar_take) & ~r_take;
    end
  end

  always_comb begin
    if (i_rst_n && i_walk_rvalid) begin
      assume (walk_rready);
      assume (32'(i_walk_rid) < NUM_WALK);
      assume (outstanding_r[i_walk_rid]);
    end
  end

  // Count from each slot's R beat until the slot asks for another read or its walk ends
  logic [NUM_WALK-1:0]            slot_read_req;
  logic [NUM_WALK-1:0]            slot_busy;
  logic [NUM_WALK-1:0]            bcast;
  logic [NUM_WALK-1:0]            freed;
  logic [NUM_WALK-1:0]            told_r;
  logic [NUM_WALK-1:0]            armed_r;
  logic [NUM_WALK-1:0][CNT_W-1:0] wait_r;
  logic [NUM_WALK-1:0][CNT_W-1:0] wait_now;

  assign slot_read_req = u_dut.slot_read_req;
  assign slot_busy     = u_dut.slot_busy;

  always_comb begin
    for (int s = 0; s < NUM_WALK; s++) begin
      bcast[s]    = done_valid && (done_slot == SLOT_W'(s));
      freed[s]    = armed_r[s] && !slot_busy[s] && !told_r[s];
      wait_now[s] = wait_r[s] + CNT_W'(armed_r[s] && (wait_r[s] != '1));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_WALK; s++) begin
      if (!i_rst_n || slot_read_req[s] || !slot_busy[s]) begin
        armed_r[s] <= 1'b0;
        told_r[s]  <= 1'b0;
        wait_r[s]  <= '0;
      end else if (r_take[s]) begin
        armed_r[s] <= 1'b1;
        told_r[s]  <= 1'b0;
        wait_r[s]  <= CNT_W'(1);
      end else begin
        told_r[s] <= told_r[s] || (armed_r[s] && bcast[s]);
        wait_r[s] <= wait_now[s];
      end
    end
  end

`ifdef CLB_MMU_PROOF_PTW_INV
  // Keep the port and the walk cache pipeline consistent with the harness
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      pipe_a: assert (wc_pipe_r == u_dut.wc_pipe_valid_r);
      ar_range_a: assert (!u_dut.u_port.ar_valid_r || (32'(u_dut.u_port.ar_id_r) < NUM_WALK));
      r_range_a: assert (!u_dut.u_port.r_valid_r || (32'(u_dut.u_port.r_id_r) < NUM_WALK));
      lookup_range_a: assert (!u_dut.lookup_valid_r || (32'(u_dut.lookup_slot_r) < NUM_WALK));
      if (running_r) rready_a: assert (walk_rready);
    end
  end
`endif

`ifdef CLB_MMU_PROOF_PTW_END
  // Walk end bound: a broadcast, or the free of a slot that was not broadcast
  for (genvar s = 0; s < NUM_WALK; s++) begin : g_bound
    always @(posedge i_clk) begin
      if (i_rst_n) begin
        if (armed_r[s] && bcast[s]) walk_end_a: assert (wait_r[s] <= CNT_W'(END_BOUND));
        if (freed[s]) walk_free_a: assert (wait_r[s] <= CNT_W'(FREE_BOUND));
        if (armed_r[s]) walk_wait_a: assert (wait_r[s] <= CNT_W'(FREE_BOUND));
      end
    end
`ifdef CLB_MMU_PROOF_PTW_INV
    // Tie each slot's wait states to the read port and the walk cache pipeline
    logic [3:0] state;
    logic       fill_pending;
    logic       in_read;
    logic       in_lookup;
    int         reads;
    int         lookups;

    assign state        = 4'(u_dut.g_slot[s].u_slot.state_r);
    assign fill_pending = u_dut.g_slot[s].u_slot.fill_pending;
    assign in_read      = (state == 4'd5) || (state == 4'd10);
    assign in_lookup    = (state == 4'd3) || (state == 4'd8);

    always_comb begin
      reads   = int'(u_dut.u_port.ar_valid_r && (u_dut.u_port.ar_id_r == SLOT_W'(s))) + int'(outstanding_r[s]) +
                int'(u_dut.u_port.r_valid_r && (u_dut.u_port.r_id_r == SLOT_W'(s)));
      lookups = int'(u_dut.lookup_valid_r && (u_dut.lookup_slot_r == SLOT_W'(s))) +
                int'(u_dut.wc_pipe_valid_r[0] && (u_dut.wc_pipe_slot_r[0] == SLOT_W'(s))) +
                int'(u_dut.wc_pipe_valid_r[1] && (u_dut.wc_pipe_slot_r[1] == SLOT_W'(s)));
    end

    always @(posedge i_clk) begin
      if (i_rst_n) begin
        read_slot_a: assert (reads == (in_read ? 1 : 0));
        lookup_slot_a: assert (lookups == (in_lookup ? 1 : 0));
        state_range_a: assert (state <= 4'd12);
        if (in_read || in_lookup || (state == 4'd12) || (state == 4'd0)) wait_fill_a: assert (!fill_pending);
        if (told_r[s]) told_a: assert (armed_r[s] && (state == 4'd0));
      end
    end
`endif
  end

`ifdef CLB_MMU_PROOF_PTW_COVER
  // Reach the bound on any slot
  logic [NUM_WALK-1:0] end_hit;
  logic [NUM_WALK-1:0] free_hit;

  always_comb begin
    for (int s = 0; s < NUM_WALK; s++) begin
      end_hit[s]  = armed_r[s] && bcast[s] && (wait_r[s] == CNT_W'(END_BOUND));
      free_hit[s] = freed[s] && (wait_r[s] == CNT_W'(FREE_BOUND));
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (end_hit != '0);
      cover (free_hit != '0);
    end
  end
`endif
`endif

`ifdef CLB_MMU_PROOF_PTW_GLUE
  // Check the slot ports against the timing that the slot proof assumes
  logic [NUM_WALK-1:0][2:0] granted_r;
  logic [NUM_WALK-1:0]      read_out_r;
  logic [NUM_WALK-1:0]      read_young_r;
  logic [NUM_WALK-1:0]      r_take_r;
  logic [NUM_WALK-1:0]      demand_grant_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_WALK; s++) begin
      if (!i_rst_n) begin
        granted_r[s]      <= '0;
        read_out_r[s]     <= 1'b0;
        read_young_r[s]   <= 1'b0;
        r_take_r[s]       <= 1'b0;
        demand_grant_r[s] <= 1'b0;
      end else begin
        granted_r[s]      <= {granted_r[s][1:0], u_dut.lookup_grant[s]};
        read_out_r[s]     <= (read_out_r[s] || u_dut.read_grant[s]) && !u_dut.slot_read_valid[s];
        read_young_r[s]   <= u_dut.read_grant[s];
        r_take_r[s]       <= r_take[s];
        demand_grant_r[s] <= u_dut.done_grant[s] && u_dut.slot_demand[s];
      end
    end
  end

  for (genvar s = 0; s < NUM_WALK; s++) begin : g_glue
    always @(posedge i_clk) begin
      if (i_rst_n) begin
        // Each lookup finishes three cycles after its grant
        lookup_done_a: assert (u_dut.slot_lookup_done[s] == granted_r[s][2]);

        // Each R beat reaches its slot in the next cycle, for a read granted two or more cycles before
        read_valid_a: assert (u_dut.slot_read_valid[s] == r_take_r[s]);
        if (u_dut.slot_read_valid[s]) read_out_a: assert (read_out_r[s] && !read_young_r[s]);
        if (u_dut.read_grant[s]) read_grant_a: assert (u_dut.slot_read_req[s]);

        // A walk granted the result port with a joined request is broadcast in the next cycle
        if (demand_grant_r[s]) bcast_a: assert (done_valid && (done_slot == SLOT_W'(s)));
        if (bcast[s]) bcast_only_a: assert (demand_grant_r[s]);

        // Start only an idle slot, and join only a joinable walk
        if (u_dut.slot_start[s]) glue_start_a: assert (!slot_busy[s]);
        if (u_dut.slot_join[s]) glue_join_a: assert (u_dut.slot_joinable[s]);
        if (u_dut.slot_start[s] && u_dut.slot_src_pf[s]) glue_prefetch_a: assert ((slot_busy == '0) && (u_dut.slot_start == (NUM_WALK'(1) << s)));

        // Keep the read port consistent with the reads outstanding
        glue_read_a: assert ((int'(u_dut.u_port.ar_valid_r && (u_dut.u_port.ar_id_r == SLOT_W'(s))) +
                              int'(outstanding_r[s]) + int'(u_dut.u_port.r_valid_r && (u_dut.u_port.r_id_r == SLOT_W'(s))))
                             == (read_out_r[s] ? 1 : 0));
        if (u_dut.u_port.ar_valid_r && (u_dut.u_port.ar_id_r == SLOT_W'(s))) glue_young_a: assert (!outstanding_r[s]);
        if (read_young_r[s]) glue_ar_a: assert (u_dut.u_port.ar_valid_r && (u_dut.u_port.ar_id_r == SLOT_W'(s)));
        glue_wait_a: assert (read_out_r[s] == ((4'(u_dut.g_slot[s].u_slot.state_r) == 4'd5) || (4'(u_dut.g_slot[s].u_slot.state_r) == 4'd10)));
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      glue_pipe_a: assert (wc_pipe_r == u_dut.wc_pipe_valid_r);
      glue_range_a: assert (!u_dut.u_port.ar_valid_r || (32'(u_dut.u_port.ar_id_r) < NUM_WALK));
      glue_r_range_a: assert (!u_dut.u_port.r_valid_r || (32'(u_dut.u_port.r_id_r) < NUM_WALK));
      glue_lookup_a: assert (!u_dut.lookup_valid_r || (32'(u_dut.lookup_slot_r) < NUM_WALK));
      if (u_dut.lookup_valid_r) glue_lookup_slot_a: assert (granted_r[u_dut.lookup_slot_r][0]);
      if (u_dut.wc_pipe_valid_r[0]) glue_pipe0_a: assert (granted_r[u_dut.wc_pipe_slot_r[0]][1]);
      if (u_dut.wc_pipe_valid_r[1]) glue_pipe1_a: assert (granted_r[u_dut.wc_pipe_slot_r[1]][2]);
      glue_pipe_one_a: assert ((u_dut.lookup_valid_r == (granted_r[0][0] || granted_r[1][0])) &&
                               (u_dut.wc_pipe_valid_r[0] == (granted_r[0][1] || granted_r[1][1])) &&
                               (u_dut.wc_pipe_valid_r[1] == (granted_r[0][2] || granted_r[1][2])));
      glue_grant_one_a: assert (!(granted_r[0] & granted_r[1]));
      read_grant_one_a: assert ((u_dut.read_grant & (u_dut.read_grant - 1'b1)) == '0);
      read_valid_one_a: assert ((u_dut.slot_read_valid & (u_dut.slot_read_valid - 1'b1)) == '0);
      if (running_r) glue_rready_a: assert (walk_rready);
      if (done_valid) glue_done_a: assert (u_dut.done_valid_r);
    end
  end
`endif

`ifdef CLB_MMU_PROOF_SYNC_WALK
  // Record the generation of every walk from its start to the free of its slot
  logic [NUM_WALK-1:0] slot_start;
  logic [NUM_WALK-1:0] live_r;
  logic [NUM_WALK-1:0] walk_gen_r;
  logic [1:0]          gen_busy_r;
  logic                gen_r;
  logic [1:0]          held;

  assign slot_start = u_dut.slot_start;

  always_ff @(posedge i_clk) begin
    gen_busy_r <= gen_busy;
    gen_r      <= i_gen;
    for (int s = 0; s < NUM_WALK; s++) begin
      if (!i_rst_n) begin
        live_r[s] <= 1'b0;
      end else if (slot_start[s]) begin
        live_r[s]     <= 1'b1;
        walk_gen_r[s] <= i_gen;
      end else if (!slot_busy[s]) begin
        live_r[s] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      held[g] = 1'b0;
      for (int s = 0; s < NUM_WALK; s++) begin
        held[g] = held[g] || (live_r[s] && slot_busy[s] && (walk_gen_r[s] == 1'(g)));
      end
    end
  end

  for (genvar g = 0; g < 2; g++) begin : g_gen
    always @(posedge i_clk) begin
      if (i_rst_n) begin
        // A generation reads empty only with none of its walks left
        if (!gen_busy[g]) gen_empty_a: assert (!held[g]);

        // A generation turns busy only through a walk started while it was current
        if (running_r && gen_busy[g] && !gen_busy_r[g]) gen_rise_a: assert (gen_r == 1'(g));
      end
    end
  end

  for (genvar s = 0; s < NUM_WALK; s++) begin : g_live
    always @(posedge i_clk) begin
      if (i_rst_n && slot_busy[s]) begin
        live_busy_a: assert (live_r[s]);
        live_gen_a: assert (walk_gen_r[s] == u_dut.slot_gen[s]);
      end
    end
  end

`ifdef CLB_MMU_PROOF_PTW_COVER
  // Hold the old generation with a single walk that started before the flip
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (gen_busy[!i_gen] && (live_r != '0) && ((live_r & (live_r - 1'b1)) == '0) && (gen_r == i_gen) && held[!i_gen] && !gen_busy[i_gen]);
    end
  end
`endif
`endif

endmodule

// Translation queue drain proof harness

module clb_mmu_proof_sync_req
  import clb_mmu_pkg::*;
#(
  parameter int ID_W = 1,
  parameter int NUM_Q = 4,
  parameter int NUM_IDT = 2,
  parameter int NUM_CTX = 2,
  parameter bit IS_WRITE = 1'b0,
  localparam int NUM_ID = 1 << ID_W,
  localparam int CNT_W = 9
) (
  input logic                              i_clk,
  input logic                              i_rst_n,
  input logic                              i_avalid,
  input logic [ID_W-1:0]                   i_aid,
  input logic [VA_W-1:0]                   i_aaddr,
  input logic [LEN_W-1:0]                  i_alen,
  input logic [SIZE_W-1:0]                 i_asize,
  input logic [BURST_W-1:0]                i_aburst,
  input logic [PROT_W-1:0]                 i_aprot,
  input logic [USER_W-1:0]                 i_auser,
  input logic                              i_m_aready,
  input logic                              i_enable,
  input logic                              i_ar_after_aw,
  input logic [NUM_STREAMS-1:0]            i_stream_valid,
  input logic [NUM_STREAMS-1:0][CTX_W-1:0] i_stream_ctx,
  input ctx_cfg_t [NUM_CTX-1:0]            i_ctx_cfg,
  input logic                              i_gen,
  input logic                              i_inv_valid,
  input logic [AW_CNT_W-1:0]               i_aw_acc_cnt,
  input logic [AW_CNT_W-1:0]               i_aw_out_cnt,
  input logic                              i_lookup_hit,
  input logic                              i_lookup_perm_ok,
  input logic                              i_lookup_first_use,
  input logic [PPN_W-1:0]                  i_lookup_ppn,
  input logic                              i_walk_ready,
  input logic [WALK_ID_W-1:0]              i_walk_slot,
  input logic                              i_walk_done_valid,
  input logic [WALK_ID_W-1:0]              i_walk_done_slot,
  input walk_result_t                      i_walk_done,
  input logic                              i_err_ready,
  input logic                              i_done_valid,
  input logic [ID_W-1:0]                   i_done_id,
  input logic                              i_wdec_ready
);

  logic                 aready;
  logic                 m_avalid;
  logic [ID_W-1:0]      m_aid;
  logic [PA_W-1:0]      m_aaddr;
  logic [LEN_W-1:0]     m_alen;
  logic [SIZE_W-1:0]    m_asize;
  logic [BURST_W-1:0]   m_aburst;
  logic [PROT_W-1:0]    m_aprot;
  logic [USER_W-1:0]    m_auser;
  logic [1:0]           gen_busy;
  logic [AW_CNT_W-1:0]  aw_acc_cnt;
  logic [AW_CNT_W-1:0]  aw_out_cnt;
  logic                 lookup_valid;
  logic [CTX_W-1:0]     lookup_ctx;
  logic [VPN_W-1:0]     lookup_vpn;
  logic [PROT_W-1:0]    lookup_prot;
  logic                 lookup_write;
  logic                 walk_valid;
  walk_req_t            walk_req;
  logic                 fault_valid;
  fault_rec_t           fault;
  logic                 err_valid;
  logic [ID_W-1:0]      err_id;
  logic [LEN_W-1:0]     err_len;
  logic                 wdec_valid;
  logic                 wdec_drop;

  clb_mmu_req #(
    .ID_W(ID_W),
    .NUM_Q(NUM_Q),
    .NUM_IDT(NUM_IDT),
    .NUM_CTX(NUM_CTX),
    .IS_WRITE(IS_WRITE)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_avalid(i_avalid),
    .o_aready(aready),
    .i_aid(i_aid),
    .i_aaddr(i_aaddr),
    .i_alen(i_alen),
    .i_asize(i_asize),
    .i_aburst(i_aburst),
    .i_aprot(i_aprot),
    .i_auser(i_auser),
    .o_m_avalid(m_avalid),
    .i_m_aready(i_m_aready),
    .o_m_aid(m_aid),
    .o_m_aaddr(m_aaddr),
    .o_m_alen(m_alen),
    .o_m_asize(m_asize),
    .o_m_aburst(m_aburst),
    .o_m_aprot(m_aprot),
    .o_m_auser(m_auser),
    .i_enable(i_enable),
    .i_ar_after_aw(i_ar_after_aw),
    .i_stream_valid(i_stream_valid),
    .i_stream_ctx(i_stream_ctx),
    .i_ctx_cfg(i_ctx_cfg),
    .i_gen(i_gen),
    .o_gen_busy(gen_busy),
    .i_inv_valid(i_inv_valid),
    .o_aw_acc_cnt(aw_acc_cnt),
    .o_aw_out_cnt(aw_out_cnt),
    .i_aw_acc_cnt(i_aw_acc_cnt),
    .i_aw_out_cnt(i_aw_out_cnt),
    .o_lookup_valid(lookup_valid),
    .o_lookup_ctx(lookup_ctx),
    .o_lookup_vpn(lookup_vpn),
    .o_lookup_prot(lookup_prot),
    .o_lookup_write(lookup_write),
    .i_lookup_hit(i_lookup_hit),
    .i_lookup_perm_ok(i_lookup_perm_ok),
    .i_lookup_first_use(i_lookup_first_use),
    .i_lookup_ppn(i_lookup_ppn),
    .o_walk_valid(walk_valid),
    .o_walk_req(walk_req),
    .i_walk_ready(i_walk_ready),
    .i_walk_slot(i_walk_slot),
    .i_walk_done_valid(i_walk_done_valid),
    .i_walk_done_slot(i_walk_done_slot),
    .i_walk_done(i_walk_done),
    .o_fault_valid(fault_valid),
    .o_fault(fault),
    .o_err_valid(err_valid),
    .i_err_ready(i_err_ready),
    .o_err_id(err_id),
    .o_err_len(err_len),
    .i_done_valid(i_done_valid),
    .i_done_id(i_done_id),
    .o_wdec_valid(wdec_valid),
    .o_wdec_drop(wdec_drop),
    .i_wdec_ready(i_wdec_ready)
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

  // Port events
  logic accept;
  logic m_take;
  logic err_take;

  assign accept   = i_avalid && aready;
  assign m_take   = m_avalid && i_m_aready;
  assign err_take = err_valid && i_err_ready;

  // Hold a burst until it is accepted, as AXI requires
  logic                 hold_r;
  logic [ID_W-1:0]      aid_r;
  logic [VA_W-1:0]      aaddr_r;
  logic [LEN_W-1:0]     alen_r;
  logic [SIZE_W-1:0]    asize_r;
  logic [BURST_W-1:0]   aburst_r;
  logic [PROT_W-1:0]    aprot_r;
  logic [USER_W-1:0]    auser_r;

  always_ff @(posedge i_clk) begin
    hold_r   <= i_rst_n && i_avalid && !aready;
    aid_r    <= i_aid;
    aaddr_r  <= i_aaddr;
    alen_r   <= i_alen;
    asize_r  <= i_asize;
    aburst_r <= i_aburst;
    aprot_r  <= i_aprot;
    auser_r  <= i_auser;
  end

  always_comb begin
    if (i_rst_n && hold_r) begin
      assume (i_avalid);
      assume ({i_aid, i_aaddr, i_alen, i_asize, i_aburst, i_aprot, i_auser} ==
              {aid_r, aaddr_r, alen_r, asize_r, aburst_r, aprot_r, auser_r});
    end
  end

  // Tie the AW queue's read-order inputs off, as the top does
  always_comb begin
    if (IS_WRITE) begin
      assume (!i_ar_after_aw);
      assume (i_aw_acc_cnt == '0);
      assume (i_aw_out_cnt == '0);
    end
  end

  // Keep W decision room unless this queue pushed, as the W decision FIFO does
  logic wdec_room_r;

  always_ff @(posedge i_clk) begin
    wdec_room_r <= i_rst_n && i_wdec_ready && !wdec_valid;
  end

  always_comb begin
    if (i_rst_n && wdec_room_r && IS_WRITE) assume (i_wdec_ready);
  end

  // Shadow count of bursts per ID and generation, from acceptance to the upstream response; the
  // response of an ID retires its oldest burst, which is of the older generation while one remains
  logic [NUM_ID-1:0][1:0][CNT_W-1:0] gen_cnt_r;
  logic [NUM_ID-1:0][CNT_W-1:0]      resp_cnt_r;
  logic [1:0][CNT_W+ID_W-1:0]        gen_total;
  logic                              gen_r;
  logic [1:0]                        gen_busy_r;

  always_ff @(posedge i_clk) begin
    gen_r      <= i_gen;
    gen_busy_r <= gen_busy;
    for (int d = 0; d < NUM_ID; d++) begin
      if (!i_rst_n) begin
        gen_cnt_r[d]  <= '0;
        resp_cnt_r[d] <= '0;
      end else begin
        logic older;
        older = (gen_cnt_r[d][!i_gen] != '0) ? !i_gen : i_gen;
        for (int g = 0; g < 2; g++) begin
          gen_cnt_r[d][g] <= gen_cnt_r[d][g] + CNT_W'(accept && (i_aid == ID_W'(d)) && (i_gen == 1'(g)))
                                             - CNT_W'(i_done_valid && (i_done_id == ID_W'(d)) && (older == 1'(g)));
        end
        resp_cnt_r[d] <= resp_cnt_r[d] + CNT_W'(m_take && (m_aid == ID_W'(d))) + CNT_W'(err_take && (err_id == ID_W'(d)))
                                       - CNT_W'(i_done_valid && (i_done_id == ID_W'(d)));
      end
    end
  end

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      gen_total[g] = '0;
      for (int d = 0; d < NUM_ID; d++) begin
        gen_total[g] = gen_total[g] + (CNT_W + ID_W)'(gen_cnt_r[d][g]);
      end
    end
  end

  // Answer only a burst that went downstream or to the local responses
  always_comb begin
    if (i_rst_n && i_done_valid) assume (resp_cnt_r[i_done_id] != '0);
  end

  // Flip the generation only to one that this queue reports empty, as the SYNC registers do
  always_comb begin
    if (i_rst_n && running_r && (i_gen != gen_r)) assume (!gen_busy_r[i_gen]);
  end

  for (genvar g = 0; g < 2; g++) begin : g_gen
    always @(posedge i_clk) begin
      if (i_rst_n) begin
        // A generation reads empty only with none of its bursts left
        if (!gen_busy[g]) gen_empty_a: assert (gen_total[g] == '0);

        // A generation turns busy only through a burst accepted while it was current
        if (running_r && gen_busy[g] && !gen_busy_r[g]) gen_rise_a: assert (gen_r == 1'(g));
      end
    end
  end

`ifdef CLB_MMU_PROOF_SYNC_INV
  // Tie the shadow counts to the queue entries, the ID table and the output registers
  logic [NUM_ID-1:0][1:0][CNT_W-1:0] table_cnt;
  logic [NUM_ID-1:0][1:0][CNT_W-1:0] queue_cnt;
  logic [NUM_ID-1:0][CNT_W-1:0]      table_total;

  always_comb begin
    for (int d = 0; d < NUM_ID; d++) begin
      table_total[d] = '0;
      for (int g = 0; g < 2; g++) begin
        table_cnt[d][g] = '0;
        queue_cnt[d][g] = '0;
        for (int k = 0; k < NUM_IDT; k++) begin
          if (u_dut.u_idt.valid_r[k] && (u_dut.u_idt.id_r[k] == ID_W'(d))) begin
            table_cnt[d][g] = table_cnt[d][g] + CNT_W'(u_dut.u_idt.cnt_r[k][g]);
          end
        end
        for (int q = 0; q < NUM_Q; q++) begin
          if (u_dut.entry_valid[q] && (u_dut.entry_id[q] == ID_W'(d)) && (u_dut.entry_gen[q] == 1'(g))) begin
            queue_cnt[d][g] = queue_cnt[d][g] + CNT_W'(1);
          end
        end
        table_total[d] = table_total[d] + table_cnt[d][g];
      end
    end
  end

  for (genvar d = 0; d < NUM_ID; d++) begin : g_id
    always @(posedge i_clk) begin
      if (i_rst_n && !IS_WRITE) begin
        table_out_a: assert (table_total[d] == resp_cnt_r[d] + CNT_W'(m_avalid && (m_aid == ID_W'(d))) +
                                               CNT_W'(err_valid && (err_id == ID_W'(d))));
        gen0_a: assert (gen_cnt_r[d][0] == table_cnt[d][0] + queue_cnt[d][0]);
        gen1_a: assert (gen_cnt_r[d][1] == table_cnt[d][1] + queue_cnt[d][1]);
      end
    end
  end
`endif

`ifdef CLB_MMU_PROOF_SYNC_COVER
  // Hold the old generation with a burst downstream after the flip, then drain it
  logic old_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_held_r <= 1'b0;
    end else if (gen_busy[!i_gen] && (gen_r == i_gen) && (resp_cnt_r != '0) && (gen_total[i_gen] != '0)) begin
      old_held_r <= 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (old_held_r && !gen_busy[!i_gen]);
    end
  end
`endif

endmodule

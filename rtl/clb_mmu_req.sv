// System MMU translation queue

module clb_mmu_req
  import clb_mmu_pkg::*;
  import clb_onehot_pkg::*;
#(
  parameter int ID_W = 8,
  parameter int NUM_Q = 16,
  parameter int NUM_IDT = 16,
  parameter int NUM_CTX = 8,
  parameter bit IS_WRITE = 1'b0
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,

  // Upstream address channel
  input  logic                              i_avalid,
  output logic                              o_aready,
  input  logic [ID_W-1:0]                   i_aid,
  input  logic [VA_W-1:0]                   i_aaddr,
  input  logic [LEN_W-1:0]                  i_alen,
  input  logic [SIZE_W-1:0]                 i_asize,
  input  logic [BURST_W-1:0]                i_aburst,
  input  logic [PROT_W-1:0]                 i_aprot,
  input  logic [USER_W-1:0]                 i_auser,

  // Downstream address channel
  output logic                              o_m_avalid,
  input  logic                              i_m_aready,
  output logic [ID_W-1:0]                   o_m_aid,
  output logic [PA_W-1:0]                   o_m_aaddr,
  output logic [LEN_W-1:0]                  o_m_alen,
  output logic [SIZE_W-1:0]                 o_m_asize,
  output logic [BURST_W-1:0]                o_m_aburst,
  output logic [PROT_W-1:0]                 o_m_aprot,
  output logic [USER_W-1:0]                 o_m_auser,

  // Configuration
  input  logic                              i_enable,
  input  logic                              i_ar_after_aw,
  input  logic [NUM_STREAMS-1:0]            i_stream_valid,
  input  logic [NUM_STREAMS-1:0][CTX_W-1:0] i_stream_ctx,
  input  ctx_cfg_t [NUM_CTX-1:0]            i_ctx_cfg,
  input  logic                              i_gen,
  output logic [1:0]                        o_gen_busy,
  input  logic                              i_inv_valid,

  // AW progress, driven by the AW queue and read by the AR queue
  output logic [AW_CNT_W-1:0]               o_aw_acc_cnt,
  output logic [AW_CNT_W-1:0]               o_aw_out_cnt,
  input  logic [AW_CNT_W-1:0]               i_aw_acc_cnt,
  input  logic [AW_CNT_W-1:0]               i_aw_out_cnt,

  // TLB lookup
  output logic                              o_lookup_valid,
  output logic [CTX_W-1:0]                  o_lookup_ctx,
  output logic [VPN_W-1:0]                  o_lookup_vpn,
  output logic [PROT_W-1:0]                 o_lookup_prot,
  output logic                              o_lookup_write,
  input  logic                              i_lookup_hit,
  input  logic                              i_lookup_perm_ok,
  input  logic                              i_lookup_first_use,
  input  logic [PPN_W-1:0]                  i_lookup_ppn,

  // Walks
  output logic                              o_walk_valid,
  output walk_req_t                         o_walk_req,
  input  logic                              i_walk_ready,
  input  logic [WALK_ID_W-1:0]              i_walk_slot,
  input  logic                              i_walk_done_valid,
  input  logic [WALK_ID_W-1:0]              i_walk_done_slot,
  input  walk_result_t                      i_walk_done,

  // Fault report
  output logic                              o_fault_valid,
  output fault_rec_t                        o_fault,

  // Local error responses
  output logic                              o_err_valid,
  input  logic                              i_err_ready,
  output logic [ID_W-1:0]                   o_err_id,
  output logic [LEN_W-1:0]                  o_err_len,

  // Upstream response sent
  input  logic                              i_done_valid,
  input  logic [ID_W-1:0]                   i_done_id,

  // W forward or drop, AW queue only
  output logic                              o_wdec_valid,
  output logic                              o_wdec_drop,
  input  logic                              i_wdec_ready
);

  localparam int IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam int IDT_CNT_W = 8;

  // Entries
  logic [NUM_Q-1:0]                 entry_valid;
  logic [NUM_Q-1:0]                 entry_translated;
  logic [NUM_Q-1:0]                 entry_reported;
  logic [NUM_Q-1:0]                 entry_gen;
  logic [NUM_Q-1:0]                 entry_pf_en;
  logic [NUM_Q-1:0][CTX_W-1:0]      entry_ctx;
  logic [NUM_Q-1:0][ID_W-1:0]       entry_id;
  logic [NUM_Q-1:0][VPN_W-1:0]      entry_vpn;
  logic [NUM_Q-1:0][PAGE_OFS_W-1:0] entry_offset;
  logic [NUM_Q-1:0][LEN_W-1:0]      entry_len;
  logic [NUM_Q-1:0][SIZE_W-1:0]     entry_size;
  logic [NUM_Q-1:0][BURST_W-1:0]    entry_burst;
  logic [NUM_Q-1:0][PROT_W-1:0]     entry_prot;
  logic [NUM_Q-1:0][USER_W-1:0]     entry_user;
  logic [NUM_Q-1:0][PPN_W-1:0]      entry_page;
  fault_rec_t [NUM_Q-1:0]           entry_fault_rec;

  // Entry states
  logic [NUM_Q-1:0]                 relook_vec;
  logic [NUM_Q-1:0]                 lookup_wait_vec;
  logic [NUM_Q-1:0]                 miss_vec;
  logic [NUM_Q-1:0]                 ready_vec;
  logic [NUM_Q-1:0]                 fault_vec;
  logic [NUM_Q-1:0]                 issued_vec;
  logic [NUM_Q-1:0]                 aw_ok;

  // Upstream acceptance
  logic                             aready_r;
  logic                             accept;
  logic [CTX_W-1:0]                 in_ctx;
  logic [PROT_W-1:0]                in_prot;
  logic                             in_translate;
  logic [NUM_Q-1:0]                 free_vec;
  logic [NUM_Q-1:0]                 alloc_slot;
  logic [NUM_Q-1:0]                 alloc_vec;
  logic [NUM_Q-1:0]                 same_id;

  // TLB lookup pipeline
  logic                             lookup_valid_r;
  logic [NUM_Q-1:0]                 lookup_sel_r;
  logic [CTX_W-1:0]                 lookup_ctx_r;
  logic [VPN_W-1:0]                 lookup_vpn_r;
  logic [PROT_W-1:0]                lookup_prot_r;
  logic [NUM_Q-1:0]                 result_pipe_r;
  logic [NUM_Q-1:0]                 result_sel_r;
  logic                             lookup_new;
  logic                             lookup_again;
  logic [NUM_Q-1:0]                 relook_sel;
  logic [NUM_Q-1:0]                 relook_take;
  logic [IDX_W-1:0]                 relook_idx;
  logic [NUM_Q-1:0]                 result_vec;
  logic                             result_ok;
  logic [NUM_Q-1:0]                 result_ready;

  // Walk requests
  logic [NUM_Q-1:0]                 walk_take;
  logic                             walk_accept;
  logic [IDX_W-1:0]                 walk_accept_idx;
  logic                             hint_set;
  logic [CTX_W-1:0]                 hint_ctx;
  logic [VPN_W-1:0]                 hint_vpn;

  // Age, same-ID order and the ID table
  logic [NUM_Q-1:0][NUM_Q-1:0]      older;
  logic [NUM_Q-1:0][NUM_Q-1:0]      same_pair;
  logic [NUM_Q-1:0]                 id_head;
  logic [NUM_Q-1:0]                 head_vec;
  logic [NUM_Q-1:0]                 idt_issue_ok;
  logic [NUM_Q-1:0]                 idt_idle;
  logic                             idt_err_ok;
  logic [1:0]                       idt_gen_busy;

  // Downstream issue
  logic                             issue_go;
  logic [NUM_Q-1:0]                 issue_sel;
  logic [ID_W-1:0]                  issue_id;
  logic                             issue_busy;
  logic                             out_handshake;
  logic                             out_commit;
  logic                             out_cancel;
  logic [NUM_Q-1:0]                 out_sel;
  logic                             out_gen;

  // Local error hand-off and fault reports
  logic                             err_waiting;
  logic                             err_go;
  logic [NUM_Q-1:0]                 err_sel;
  logic [ID_W-1:0]                  err_id;
  logic                             err_gen;
  logic                             err_busy;
  logic [NUM_Q-1:0]                 report_sel;

  // Leaving entries and AW progress
  logic [NUM_Q-1:0]                 leave;
  logic                             issue_leave;
  logic                             aw_out;
  logic [AW_CNT_W-1:0]              aw_acc_cnt_r;
  logic [AW_CNT_W-1:0]              aw_out_cnt_r;

  // Take the lowest free entry, and note the older entries of the same ID
  assign accept     = i_avalid && o_aready;
  assign free_vec   = ~entry_valid;
  assign alloc_slot = free_vec & (~free_vec + 1'b1);
  assign alloc_vec  = accept ? alloc_slot : '0;

  always_comb begin
    for (int j = 0; j < NUM_Q; j++) begin
      same_id[j] = entry_valid[j] && (entry_id[j] == i_aid);
    end
  end

  // Entries, their states and their translation steps
  clb_mmu_req_entry #(
    .ID_W(ID_W),
    .NUM_Q(NUM_Q),
    .NUM_CTX(NUM_CTX),
    .IS_WRITE(IS_WRITE)
  ) u_entry (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_aid(i_aid),
    .i_aaddr(i_aaddr),
    .i_alen(i_alen),
    .i_asize(i_asize),
    .i_aburst(i_aburst),
    .i_aprot(i_aprot),
    .i_auser(i_auser),
    .o_new_ctx(in_ctx),
    .o_new_prot(in_prot),
    .o_new_translate(in_translate),
    .i_enable(i_enable),
    .i_ar_after_aw(i_ar_after_aw),
    .i_stream_valid(i_stream_valid),
    .i_stream_ctx(i_stream_ctx),
    .i_ctx_cfg(i_ctx_cfg),
    .i_gen(i_gen),
    .i_aw_acc_cnt(i_aw_acc_cnt),
    .i_aw_out_cnt(i_aw_out_cnt),
    .i_alloc_slot(alloc_slot),
    .i_alloc(alloc_vec),
    .i_leave(leave),
    .i_relook_take(relook_take),
    .i_result(result_vec),
    .i_result_ok(result_ok),
    .i_lookup_ppn(i_lookup_ppn),
    .i_inv_valid(i_inv_valid),
    .i_walk_take(walk_take),
    .i_walk_accept(walk_accept),
    .i_walk_accept_idx(walk_accept_idx),
    .i_walk_slot(i_walk_slot),
    .i_walk_done_valid(i_walk_done_valid),
    .i_walk_done_slot(i_walk_done_slot),
    .i_walk_done(i_walk_done),
    .i_issue_valid(issue_go),
    .i_issue_sel(issue_sel),
    .i_cancel_valid(out_cancel),
    .i_cancel_sel(out_sel),
    .i_report_sel(report_sel),
    .o_valid(entry_valid),
    .o_translated(entry_translated),
    .o_reported(entry_reported),
    .o_gen(entry_gen),
    .o_pf_en(entry_pf_en),
    .o_ctx(entry_ctx),
    .o_id(entry_id),
    .o_vpn(entry_vpn),
    .o_offset(entry_offset),
    .o_len(entry_len),
    .o_size(entry_size),
    .o_burst(entry_burst),
    .o_prot(entry_prot),
    .o_user(entry_user),
    .o_page(entry_page),
    .o_fault_rec(entry_fault_rec),
    .o_relook(relook_vec),
    .o_lookup_wait(lookup_wait_vec),
    .o_miss(miss_vec),
    .o_ready(ready_vec),
    .o_fault(fault_vec),
    .o_issued(issued_vec),
    .o_aw_ok(aw_ok)
  );

  // Send a new burst's lookup first, and re-lookups after an invalidation in cycles without one.
  // The lookup fields load from the port on any acceptance, which keeps the context decode off
  // their enables.
  assign lookup_new   = accept && in_translate;

  clb_mmu_req_oldest #(
    .NUM_Q(NUM_Q)
  ) u_relook_pick (
    .i_req  (relook_vec),
    .i_older(older),
    .o_grant(relook_sel)
  );

  assign relook_idx   = IDX_W'(onehot_encode(onehot_vec_t'(relook_sel)));
  assign lookup_again = !accept && (|relook_vec);
  assign relook_take  = lookup_again ? relook_sel : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
      lookup_sel_r   <= '0;
      lookup_ctx_r   <= '0;
      lookup_vpn_r   <= '0;
      lookup_prot_r  <= '0;
      result_pipe_r  <= '0;
      result_sel_r   <= '0;
    end else begin
      lookup_valid_r <= lookup_new || lookup_again;
      lookup_sel_r   <= lookup_new ? alloc_vec : relook_take;
      if (accept) begin
        lookup_ctx_r  <= in_ctx;
        lookup_vpn_r  <= i_aaddr[VA_W-1:PAGE_OFS_W];
        lookup_prot_r <= in_prot;
      end else if (lookup_again) begin
        lookup_ctx_r  <= entry_ctx[relook_idx];
        lookup_vpn_r  <= entry_vpn[relook_idx];
        lookup_prot_r <= entry_prot[relook_idx];
      end
      result_pipe_r <= lookup_sel_r;
      result_sel_r  <= result_pipe_r;
    end
  end

  assign o_lookup_valid = lookup_valid_r && i_rst_n;
  assign o_lookup_ctx   = lookup_ctx_r;
  assign o_lookup_vpn   = lookup_vpn_r;
  assign o_lookup_prot  = lookup_prot_r;
  assign o_lookup_write = IS_WRITE;

  // A hit reported in the cycle of an invalidation may be on a removed entry, so it looks up again
  assign result_vec   = result_sel_r;
  assign result_ok    = i_lookup_hit && i_lookup_perm_ok;
  assign result_ready = (result_ok && !i_inv_valid) ? result_vec : '0;

  // Walk requests, oldest miss first, and a first-use hint for the prefetcher
  assign hint_set = i_lookup_hit && i_lookup_first_use && (|(result_vec & entry_pf_en));

  always_comb begin
    hint_ctx = '0;
    hint_vpn = '0;
    for (int i = 0; i < NUM_Q; i++) begin
      if (result_vec[i]) begin
        hint_ctx = hint_ctx | entry_ctx[i];
        hint_vpn = hint_vpn | entry_vpn[i];
      end
    end
  end

  clb_mmu_req_walk #(
    .NUM_Q(NUM_Q)
  ) u_walk (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_miss(miss_vec),
    .i_older(older),
    .i_entry_ctx(entry_ctx),
    .i_entry_vpn(entry_vpn),
    .o_take(walk_take),
    .o_accept(walk_accept),
    .o_accept_idx(walk_accept_idx),
    .i_hint_valid(hint_set),
    .i_hint_ctx(hint_ctx),
    .i_hint_vpn(hint_vpn),
    .o_walk_valid(o_walk_valid),
    .o_walk_req(o_walk_req),
    .i_walk_ready(i_walk_ready)
  );

  // Downstream issue and its W decision wait
  clb_mmu_req_issue #(
    .ID_W(ID_W),
    .NUM_Q(NUM_Q),
    .IS_WRITE(IS_WRITE)
  ) u_issue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(entry_valid),
    .i_ready(ready_vec),
    .i_issued(issued_vec),
    .i_translated(entry_translated),
    .i_older(older),
    .i_id_head(id_head),
    .i_idt_ok(idt_issue_ok),
    .i_aw_ok(aw_ok),
    .i_err_busy(err_busy),
    .i_gen(entry_gen),
    .i_id(entry_id),
    .i_offset(entry_offset),
    .i_len(entry_len),
    .i_size(entry_size),
    .i_burst(entry_burst),
    .i_prot(entry_prot),
    .i_user(entry_user),
    .i_page(entry_page),
    .i_result(result_vec),
    .i_result_ready(result_ready),
    .i_lookup_ppn(i_lookup_ppn),
    .i_inv_valid(i_inv_valid),
    .o_go(issue_go),
    .o_sel(issue_sel),
    .o_id(issue_id),
    .o_busy(issue_busy),
    .o_handshake(out_handshake),
    .o_commit(out_commit),
    .o_cancel(out_cancel),
    .o_out_sel(out_sel),
    .o_out_gen(out_gen),
    .o_m_avalid(o_m_avalid),
    .i_m_aready(i_m_aready),
    .o_m_aid(o_m_aid),
    .o_m_aaddr(o_m_aaddr),
    .o_m_alen(o_m_alen),
    .o_m_asize(o_m_asize),
    .o_m_aburst(o_m_aburst),
    .o_m_aprot(o_m_aprot),
    .o_m_auser(o_m_auser),
    .i_wdec_ready(i_wdec_ready)
  );

  // Fault reports and the local error hand-off
  clb_mmu_req_fault #(
    .ID_W(ID_W),
    .NUM_Q(NUM_Q),
    .IS_WRITE(IS_WRITE)
  ) u_fault (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_fault(fault_vec),
    .i_reported(entry_reported),
    .i_older(older),
    .i_head(head_vec),
    .i_id_head(id_head),
    .i_idle(idt_idle),
    .i_aw_ok(aw_ok),
    .i_idt_ok(idt_err_ok),
    .i_issue_busy(issue_busy),
    .i_gen(entry_gen),
    .i_id(entry_id),
    .i_len(entry_len),
    .i_rec(entry_fault_rec),
    .o_waiting(err_waiting),
    .o_go(err_go),
    .o_sel(err_sel),
    .o_id(err_id),
    .o_gen(err_gen),
    .o_busy(err_busy),
    .o_report_sel(report_sel),
    .o_err_valid(o_err_valid),
    .i_err_ready(i_err_ready),
    .o_err_id(o_err_id),
    .o_err_len(o_err_len),
    .i_wdec_ready(i_wdec_ready),
    .o_fault_valid(o_fault_valid),
    .o_fault(o_fault)
  );

  // A write's forward or drop decision goes with its AW handshake or its fault hand-off
  assign o_wdec_valid = IS_WRITE && i_rst_n
                     && ((issue_busy && i_m_aready) || (err_busy && i_err_ready));
  assign o_wdec_drop  = err_busy;

  // Reads leave on issue, writes on their first presentation, and faults on the hand-off
  assign issue_leave = issue_go && !IS_WRITE;
  assign leave       = (issue_leave ? issue_sel : '0) | (out_commit ? out_sel : '0) | (err_go ? err_sel : '0);

  // Age and same-ID order
  clb_mmu_req_age #(
    .NUM_Q(NUM_Q)
  ) u_age (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(entry_valid),
    .i_alloc(alloc_vec),
    .i_same_id(same_id),
    .i_leave(leave),
    .o_older(older),
    .o_same(same_pair),
    .o_head(head_vec),
    .o_id_head(id_head)
  );

  // Register ready from next cycle's free entries, counting this cycle's arrival and departures.
  // An invalidation and pending re-lookups hold new bursts off so that the re-lookups get the port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aready_r <= 1'b0;
    end else begin
      aready_r <= (!(&(entry_valid | alloc_vec)) || issue_leave || out_commit || err_go) && !i_inv_valid
                  && !(|(relook_vec & ~relook_take));
    end
  end

  assign o_aready = aready_r && i_rst_n;

  // ID table, counting a burst when it is issued and uncounting a withdrawn write
  clb_mmu_req_idt #(
    .ID_W(ID_W),
    .NUM_Q(NUM_Q),
    .NUM_IDT(NUM_IDT),
    .CNT_W(IDT_CNT_W)
  ) u_idt (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_entry_valid(entry_valid),
    .i_entry_id(entry_id),
    .i_entry_gen(entry_gen),
    .i_entry_same(same_pair),
    .i_alloc(alloc_vec),
    .i_alloc_id(i_aid),
    .i_alloc_same(same_id),
    .i_err_waiting(err_waiting),
    .o_issue_ok(idt_issue_ok),
    .o_idle(idt_idle),
    .o_err_ok(idt_err_ok),
    .i_issue_valid(issue_go),
    .i_issue_sel(issue_sel),
    .i_issue_id(issue_id),
    .i_cancel_valid(out_cancel),
    .i_cancel_sel(out_sel),
    .i_cancel_gen(out_gen),
    .i_err_valid(err_go),
    .i_err_sel(err_sel),
    .i_err_id(err_id),
    .i_err_gen(err_gen),
    .i_done_valid(i_done_valid),
    .i_done_id(i_done_id),
    .i_gen(i_gen),
    .o_gen_busy(idt_gen_busy)
  );

  assign o_gen_busy[0] = idt_gen_busy[0] || (|(entry_valid & ~entry_gen));
  assign o_gen_busy[1] = idt_gen_busy[1] || (|(entry_valid & entry_gen));

  // AW progress for CTRL.AR_AFTER_AW, counted on the downstream handshake or the fault hand-off
  assign aw_out = out_handshake || err_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_acc_cnt_r <= '0;
      aw_out_cnt_r <= '0;
    end else if (IS_WRITE) begin
      aw_acc_cnt_r <= aw_acc_cnt_r + AW_CNT_W'(accept);
      aw_out_cnt_r <= aw_out_cnt_r + AW_CNT_W'(aw_out);
    end
  end

  assign o_aw_acc_cnt = aw_acc_cnt_r;
  assign o_aw_out_cnt = aw_out_cnt_r;

`ifndef SYNTHESIS
  logic dep_ok;

  // An entry with an older entry of its own ID is never the head of its ID
  always_comb begin
    dep_ok = 1'b1;
    for (int i = 0; i < NUM_Q; i++) begin
      for (int j = 0; j < NUM_Q; j++) begin
        if (entry_valid[i] && entry_valid[j] && older[i][j] && (entry_id[i] == entry_id[j]) && id_head[i]) begin
          dep_ok = 1'b0;
        end
      end
    end
  end

  // verilog_format: off
  // Ready and valid low through reset
  reset_quiet_a : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_aready && !o_m_avalid && !o_err_valid && !o_walk_valid && !o_lookup_valid
      && !o_fault_valid && !o_wdec_valid);

  // Upstream masters hold a burst until it is accepted
  up_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_avalid && !o_aready |=> i_avalid && $stable(i_aid) && $stable(i_aaddr) && $stable(i_alen)
      && $stable(i_asize) && $stable(i_aburst) && $stable(i_aprot) && $stable(i_auser));

  // A burst is accepted only into a free entry
  accept_free_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aready |-> !(&entry_valid));

  // Ready from the departure count agrees with the next free entries
  ready_count_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!(&(entry_valid | alloc_vec)) || issue_leave || out_commit || err_go)
      == !(&((entry_valid & ~leave) | alloc_vec)));

  dep_ok_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dep_ok);

  // The W decision FIFO loses room only to this queue's pushes, which keeps o_m_avalid from falling
  wdec_room_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wdec_ready && !o_wdec_valid |=> i_wdec_ready || !IS_WRITE);

  leave_apart_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(issue_go && err_go) || (issue_sel != err_sel));

  // The forward and drop decisions of writes never meet
  write_excl_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !IS_WRITE || !(issue_busy && err_busy));

  // With AR_AFTER_AW, every earlier AW has gone when a read leaves
  ar_after_aw_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ar_after_aw && (issue_go || err_go) |-> !(|(leave & ~aw_ok)));

  // The AW counters stay within a queue of each other, and the out count steps by one at most, so
  // the read queue's equality test cannot miss it
  aw_count_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aw_acc_cnt_r - aw_out_cnt_r) <= AW_CNT_W'(NUM_Q + 2));

  aw_out_step_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !IS_WRITE || !(out_handshake && err_go));

  // A lookup goes out only for an entry that waits for it
  lookup_sent_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lookup_valid |-> $onehot(lookup_sel_r) && ((lookup_sel_r & ~lookup_wait_vec) == '0));
  // verilog_format: on
`endif

endmodule

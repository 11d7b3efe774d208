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
  localparam int FAULT_ID_W = 8;
  localparam int PROT_NS = 1;

  // Entry states
  typedef enum logic [2:0] {
    ST_RELOOK   = 3'd0,
    ST_LOOKUP   = 3'd1,
    ST_MISS     = 3'd2,
    ST_WALK_REQ = 3'd3,
    ST_WALK     = 3'd4,
    ST_READY    = 3'd5,
    ST_FAULT    = 3'd6,
    ST_ISSUED   = 3'd7
  } entry_state_e;

  // AXI fields of one burst
  typedef struct packed {
    logic [ID_W-1:0]    id;
    logic [VA_W-1:0]    addr;
    logic [LEN_W-1:0]   len;
    logic [SIZE_W-1:0]  size;
    logic [BURST_W-1:0] burst;
    logic [PROT_W-1:0]  prot;
    logic [USER_W-1:0]  user;
  } burst_t;

  // Fault syndrome, with the IPA kept in the address field
  typedef struct packed {
    fault_e     fault;
    logic       global_rec;
    logic       stage2;
    logic [1:0] level;
    logic       s1walk;
  } syndrome_t;

  // Entries
  logic [NUM_Q-1:0]              valid_r;
  entry_state_e                  state_r [NUM_Q];
  logic [NUM_Q-1:0]              translated_r;
  logic [NUM_Q-1:0]              reported_r;
  logic [NUM_Q-1:0]              aw_clear_r;
  burst_t                        burst_r [NUM_Q];
  logic [NUM_Q-1:0]              gen_r;
  logic [NUM_Q-1:0][CTX_W-1:0]   ctx_r;
  logic [NUM_Q-1:0]              pf_en_r;
  logic [WALK_ID_W-1:0]          slot_r [NUM_Q];
  logic [AW_CNT_W-1:0]           aw_snapshot_r [NUM_Q];
  logic [IPA_W-1:0]              xaddr_r [NUM_Q];
  syndrome_t                     syndrome_r [NUM_Q];

  logic [NUM_Q-1:0]              valid_nxt;
  entry_state_e                  state_nxt [NUM_Q];
  logic [NUM_Q-1:0]              translated_nxt;
  logic [NUM_Q-1:0]              reported_nxt;
  logic [NUM_Q-1:0]              aw_clear_nxt;
  logic [WALK_ID_W-1:0]          slot_nxt [NUM_Q];
  logic [IPA_W-1:0]              xaddr_nxt [NUM_Q];
  syndrome_t                     syndrome_nxt [NUM_Q];

  // Upstream acceptance
  logic                          aready_r;
  logic                          accept;
  logic [STREAM_W-1:0]           in_stream;
  logic [CTX_W-1:0]              in_ctx;
  logic                          in_s1_en;
  logic                          in_s2_en;
  logic                          in_cfg_ns;
  logic                          in_pf_en;
  logic                          in_high;
  logic                          in_translate;
  logic                          in_ns;
  syndrome_t                     in_syndrome;
  burst_t                        in_burst;
  logic [NUM_Q-1:0]              free_vec;
  logic [NUM_Q-1:0]              alloc_slot;
  logic [NUM_Q-1:0]              alloc_vec;
  logic [NUM_Q-1:0]              same_id;

  // TLB lookup pipeline
  logic                          lookup_valid_r;
  logic [NUM_Q-1:0]              lookup_sel_r;
  logic [CTX_W-1:0]              lookup_ctx_r;
  logic [VPN_W-1:0]              lookup_vpn_r;
  logic [PROT_W-1:0]             lookup_prot_r;
  logic [NUM_Q-1:0]              result_pipe_r;
  logic [NUM_Q-1:0]              result_sel_r;
  logic                          lookup_new;
  logic                          lookup_again;
  logic [NUM_Q-1:0]              relook_vec;
  logic [NUM_Q-1:0]              lookup_wait_vec;
  logic [NUM_Q-1:0]              relook_sel;
  logic [IDX_W-1:0]              relook_idx;
  logic [NUM_Q-1:0]              result_vec;
  logic                          result_ok;
  logic [NUM_Q-1:0]              result_ready;

  // Walk requests
  logic [NUM_Q-1:0]              miss_vec;
  logic [NUM_Q-1:0]              walk_take;
  logic                          walk_accept;
  logic [IDX_W-1:0]              walk_accept_idx;
  logic                          hint_set;
  logic [CTX_W-1:0]              hint_ctx;
  logic [VPN_W-1:0]              hint_vpn;
  logic [NUM_Q-1:0][VPN_W-1:0]   entry_vpn;
  logic [NUM_Q-1:0]              walk_done_take;

  // Per entry conditions
  logic [NUM_Q-1:0][NUM_Q-1:0]   older;
  logic [NUM_Q-1:0][NUM_Q-1:0]   same_pair;
  logic [NUM_Q-1:0]              id_head;
  logic [NUM_Q-1:0]              ready_vec;
  logic [NUM_Q-1:0]              fault_vec;
  logic [NUM_Q-1:0]              head_vec;
  logic [NUM_Q-1:0]              order_ok;
  logic [NUM_Q-1:0]              aw_ok;
  logic [NUM_Q-1:0]              idt_issue_ok;
  logic [NUM_Q-1:0]              idt_idle;
  logic                          idt_err_ok;
  logic [1:0]                    idt_gen_busy;
  logic [NUM_Q-1:0][ID_W-1:0]    entry_id;

  // Downstream issue
  logic                          out_valid_r;
  logic [ID_W-1:0]               out_id_r;
  logic [PA_W-1:0]               out_addr_r;
  logic [LEN_W-1:0]              out_len_r;
  logic [SIZE_W-1:0]             out_size_r;
  logic [BURST_W-1:0]            out_burst_r;
  logic [PROT_W-1:0]             out_prot_r;
  logic [USER_W-1:0]             out_user_r;
  logic                          out_handshake;
  logic                          out_free;
  logic [NUM_Q-1:0]              issue_cand;
  logic [NUM_Q-1:0]              issue_sel;
  logic                          issue_go;
  logic [NUM_Q-1:0]              issued_vec;
  logic [NUM_Q-1:0]              write_load;
  logic [NUM_Q-1:0]              out_sel_r;
  logic                          out_pending_r;
  logic                          out_translated_r;
  logic                          out_gen_r;
  logic                          out_cancel;
  logic                          out_commit;
  burst_t                        issue_burst;
  logic [PPN_W-1:0]              issue_page;
  logic                          issue_gen;

  // Local error hand-off
  logic                          err_valid_r;
  logic [ID_W-1:0]               err_id_r;
  logic [LEN_W-1:0]              err_len_r;
  logic                          err_handshake;
  logic [NUM_Q-1:0]              err_cand;
  logic [NUM_Q-1:0]              err_sel;
  logic                          err_go;
  burst_t                        err_burst;
  logic                          err_gen;

  // Fault reports
  logic                          fault_valid_r;
  fault_rec_t                    fault_r;
  logic [NUM_Q-1:0]              report_cand;
  logic [NUM_Q-1:0]              report_sel;
  fault_rec_t                    report_rec;

  // Leaving entries and AW progress
  logic [NUM_Q-1:0]              leave;
  logic                          issue_leave;
  logic                          aw_out;
  logic [AW_CNT_W-1:0]           aw_acc_cnt_r;
  logic [AW_CNT_W-1:0]           aw_out_cnt_r;

  // Walk result fields that the queue does not use
  logic                          walk_done_unused;

  assign walk_done_unused = ^{i_walk_done.size, i_walk_done.s1_size};

  // Oldest requester by the age matrix
  function automatic logic [NUM_Q-1:0] oldest(input logic [NUM_Q-1:0] req, input logic [NUM_Q-1:0][NUM_Q-1:0] age);
    logic [NUM_Q-1:0] grant;
    for (int i = 0; i < NUM_Q; i++) begin
      grant[i] = req[i] && !(|(req & age[i]));
    end
    return grant;
  endfunction

  // OR-encode a vector that is one-hot or zero
  // Classify the incoming burst from the stream table and its context
  assign accept    = i_avalid && o_aready;
  assign in_stream = i_auser[TAG_W+:STREAM_W];
  assign in_ctx    = i_stream_ctx[in_stream];
  assign in_high   = |i_aaddr[VA_W-1:PA_W];

  // Contexts past NUM_CTX read as zero, so they bypass
  always_comb begin
    in_s1_en  = 1'b0;
    in_s2_en  = 1'b0;
    in_cfg_ns = 1'b0;
    in_pf_en  = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (in_ctx == CTX_W'(c)) begin
        in_s1_en  = i_ctx_cfg[c].s1_en;
        in_s2_en  = i_ctx_cfg[c].s2_en;
        in_cfg_ns = i_ctx_cfg[c].ns;
        in_pf_en  = i_ctx_cfg[c].pf_en;
      end
    end
  end

  always_comb begin
    in_syndrome  = '{fault: FAULT_NONE, global_rec: 1'b0, stage2: 1'b0, level: 2'd0, s1walk: 1'b0};
    in_translate = 1'b0;
    in_ns        = 1'b0;
    if (!i_enable) begin
      if (in_high) begin
        in_syndrome.fault      = FAULT_ADDR_SIZE;
        in_syndrome.global_rec = 1'b1;
      end
    end else if (!i_stream_valid[in_stream]) begin
      in_syndrome.fault      = FAULT_STREAM;
      in_syndrome.global_rec = 1'b1;
    end else begin
      in_ns = in_cfg_ns;
      if (in_s1_en || in_s2_en) begin
        in_translate = 1'b1;
      end else if (in_high) begin
        in_syndrome.fault = FAULT_ADDR_SIZE;
      end
    end
  end

  always_comb begin
    in_burst                = '{id: i_aid, addr: i_aaddr, len: i_alen, size: i_asize,
                                burst: i_aburst, prot: i_aprot, user: i_auser};
    in_burst.prot[PROT_NS] = i_aprot[PROT_NS] || in_ns;
  end

  // Take the lowest free entry, and note the older entries of the same ID
  assign free_vec  = ~valid_r;
  assign alloc_slot = free_vec & (~free_vec + 1'b1);
  assign alloc_vec  = accept ? alloc_slot : '0;

  always_comb begin
    for (int j = 0; j < NUM_Q; j++) begin
      same_id[j]   = valid_r[j] && (burst_r[j].id == i_aid);
      entry_id[j]  = burst_r[j].id;
      entry_vpn[j] = burst_r[j].addr[VA_W-1:PAGE_OFS_W];
    end
  end

  // Decode entry states
  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      issued_vec[i] = valid_r[i] && (state_r[i] == ST_ISSUED);
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      relook_vec[i]      = valid_r[i] && (state_r[i] == ST_RELOOK);
      lookup_wait_vec[i] = valid_r[i] && (state_r[i] == ST_LOOKUP);
      miss_vec[i]        = valid_r[i] && (state_r[i] == ST_MISS);
      ready_vec[i]       = valid_r[i] && (state_r[i] == ST_READY);
      fault_vec[i]       = valid_r[i] && (state_r[i] == ST_FAULT);
      order_ok[i]        = IS_WRITE ? (valid_r[i] && !(|(older[i] & ~issued_vec))) : id_head[i];
      aw_ok[i]           = !i_ar_after_aw || aw_clear_r[i] || (i_aw_out_cnt == aw_snapshot_r[i]);
      walk_done_take[i]  = i_walk_done_valid && valid_r[i] && (state_r[i] == ST_WALK)
                       && (slot_r[i] == i_walk_done_slot);
    end
  end

  // Send a new burst's lookup first, and re-lookups after an invalidation in cycles without one.
  // The lookup fields load from the port on any acceptance, which keeps the context decode off
  // their enables.
  assign lookup_new   = accept && in_translate;
  assign relook_sel   = oldest(relook_vec, older);
  assign relook_idx   = IDX_W'(onehot_encode(onehot_vec_t'(relook_sel)));
  assign lookup_again = !accept && (|relook_vec);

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
      lookup_sel_r   <= lookup_new ? alloc_vec : (lookup_again ? relook_sel : '0);
      if (accept) begin
        lookup_ctx_r  <= in_ctx;
        lookup_vpn_r  <= i_aaddr[VA_W-1:PAGE_OFS_W];
        lookup_prot_r <= in_burst.prot;
      end else if (lookup_again) begin
        lookup_ctx_r  <= ctx_r[relook_idx];
        lookup_vpn_r  <= burst_r[relook_idx].addr[VA_W-1:PAGE_OFS_W];
        lookup_prot_r <= burst_r[relook_idx].prot;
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
  assign hint_set = i_lookup_hit && i_lookup_first_use && (|(result_vec & pf_en_r));

  always_comb begin
    hint_ctx = '0;
    hint_vpn = '0;
    for (int i = 0; i < NUM_Q; i++) begin
      if (result_vec[i]) begin
        hint_ctx = hint_ctx | ctx_r[i];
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
    .i_entry_ctx(ctx_r),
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

  // Issue reads oldest first with no older entry of their ID, and writes from the head only
  assign out_handshake = o_m_avalid && i_m_aready;
  assign out_free      = !out_valid_r || out_handshake;

  // A write stays in the queue until its AW is first presented, because a full W decision FIFO can
  // hold it back past an invalidation. Such a write is withdrawn and looks up again.
  assign out_commit = IS_WRITE && out_pending_r && o_m_avalid;
  assign out_cancel = IS_WRITE && out_pending_r && out_translated_r && i_inv_valid && !i_wdec_ready;

  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      issue_cand[i] = ((ready_vec[i] && !(i_inv_valid && translated_r[i])) || result_ready[i])
                 && order_ok[i] && idt_issue_ok[i] && aw_ok[i];
    end
    if (IS_WRITE && err_valid_r) begin
      issue_cand = '0;
    end
  end

  assign issue_sel = oldest(issue_cand, older);
  assign issue_go  = out_free && (|issue_cand);

  // Mux the issued burst, taking the page straight from the TLB on a hit this cycle
  always_comb begin
    issue_burst = '0;
    issue_page  = '0;
    issue_gen   = 1'b0;
    for (int i = 0; i < NUM_Q; i++) begin
      if (issue_sel[i]) begin
        issue_burst = issue_burst | burst_r[i];
        issue_page  = issue_page | (result_vec[i] ? i_lookup_ppn : xaddr_r[i][PA_W-1:PAGE_OFS_W]);
        issue_gen   = issue_gen | gen_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r      <= 1'b0;
      out_pending_r    <= 1'b0;
      out_sel_r        <= '0;
      out_translated_r <= 1'b0;
      out_gen_r        <= 1'b0;
      out_id_r         <= '0;
      out_addr_r       <= '0;
      out_len_r        <= '0;
      out_size_r       <= '0;
      out_burst_r      <= '0;
      out_prot_r       <= '0;
      out_user_r       <= '0;
    end else if (issue_go) begin
      out_valid_r      <= 1'b1;
      out_pending_r    <= IS_WRITE;
      out_sel_r        <= issue_sel;
      out_translated_r <= |(issue_sel & (translated_r | result_vec));
      out_gen_r        <= issue_gen;
      out_id_r         <= issue_burst.id;
      out_addr_r       <= {issue_page, issue_burst.addr[PAGE_OFS_W-1:0]};
      out_len_r        <= issue_burst.len;
      out_size_r       <= issue_burst.size;
      out_burst_r      <= issue_burst.burst;
      out_prot_r       <= issue_burst.prot;
      out_user_r       <= issue_burst.user;
    end else begin
      if (out_handshake || out_cancel) begin
        out_valid_r <= 1'b0;
      end
      if (out_commit || out_cancel) begin
        out_pending_r <= 1'b0;
      end
    end
  end

  // An AW waits for room in the W decision FIFO, which only this queue fills
  assign o_m_avalid = out_valid_r && (!IS_WRITE || i_wdec_ready) && i_rst_n;
  assign o_m_aid    = out_id_r;
  assign o_m_aaddr  = out_addr_r;
  assign o_m_alen   = out_len_r;
  assign o_m_asize  = out_size_r;
  assign o_m_aburst = out_burst_r;
  assign o_m_aprot  = out_prot_r;
  assign o_m_auser  = out_user_r;

  // Release a reported fault once its ID is idle. A write fault also waits for an empty issue
  // register, so that its drop decision follows the forward decision of the write before it.
  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      err_cand[i] = fault_vec[i] && reported_r[i] && (IS_WRITE ? head_vec[i] : id_head[i])
                 && idt_idle[i] && aw_ok[i] && !(IS_WRITE && out_valid_r);
    end
  end

  assign err_sel       = oldest(err_cand, older);
  assign err_handshake = o_err_valid && i_err_ready;
  assign err_go        = (!err_valid_r || err_handshake) && (|err_cand) && idt_err_ok;

  always_comb begin
    err_burst = '0;
    err_gen   = 1'b0;
    for (int i = 0; i < NUM_Q; i++) begin
      if (err_sel[i]) begin
        err_burst = err_burst | burst_r[i];
        err_gen   = err_gen | gen_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_id_r    <= '0;
      err_len_r   <= '0;
    end else if (err_go) begin
      err_valid_r <= 1'b1;
      err_id_r    <= err_burst.id;
      err_len_r   <= err_burst.len;
    end else if (err_handshake) begin
      err_valid_r <= 1'b0;
    end
  end

  // A write fault hands over its response and its drop decision in one cycle
  assign o_err_valid = err_valid_r && (!IS_WRITE || i_wdec_ready) && i_rst_n;
  assign o_err_id    = err_id_r;
  assign o_err_len   = err_len_r;

  assign o_wdec_valid = IS_WRITE && i_rst_n
                     && ((out_valid_r && i_m_aready) || (err_valid_r && i_err_ready));
  assign o_wdec_drop  = err_valid_r;

  // Report each fault once, oldest first
  assign report_cand = fault_vec & ~reported_r;
  assign report_sel  = oldest(report_cand, older);

  always_comb begin
    report_rec = '0;
    for (int i = 0; i < NUM_Q; i++) begin
      if (report_sel[i]) begin
        report_rec.fault      = syndrome_r[i].fault;
        report_rec.global_rec = syndrome_r[i].global_rec;
        report_rec.ctx        = ctx_r[i];
        report_rec.stage2     = syndrome_r[i].stage2;
        report_rec.level      = syndrome_r[i].level;
        report_rec.s1walk     = syndrome_r[i].s1walk;
        report_rec.stream     = burst_r[i].user[TAG_W+:STREAM_W];
        report_rec.id         = FAULT_ID_W'(burst_r[i].id);
        report_rec.va         = burst_r[i].addr;
        report_rec.ipa        = xaddr_r[i];
      end
    end
    report_rec.write = IS_WRITE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= 1'b0;
      fault_r       <= '0;
    end else begin
      fault_valid_r <= |report_cand;
      if (|report_cand) begin
        fault_r <= report_rec;
      end
    end
  end

  assign o_fault_valid = fault_valid_r && i_rst_n;
  assign o_fault       = fault_r;

  // Reads leave on issue, writes on their first presentation, and faults on the hand-off
  assign issue_leave = issue_go && !IS_WRITE;
  assign leave       = (issue_leave ? issue_sel : '0) | (out_commit ? out_sel_r : '0) | (err_go ? err_sel : '0);
  assign valid_nxt   = (valid_r & ~leave) | alloc_vec;

  // Age and same-ID order
  clb_mmu_req_age #(
    .NUM_Q(NUM_Q)
  ) u_age (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(valid_r),
    .i_alloc(alloc_vec),
    .i_same_id(same_id),
    .i_leave(leave),
    .o_older(older),
    .o_same(same_pair),
    .o_head(head_vec),
    .o_id_head(id_head)
  );

  // Entry state updates
  assign write_load = (IS_WRITE && issue_go) ? issue_sel : '0;

  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      logic                  s1_ok;
      logic                  s2_ok;
      logic [PAGE_OFS_W-1:0] offset;

      state_nxt[i]      = state_r[i];
      translated_nxt[i] = translated_r[i];
      reported_nxt[i]   = reported_r[i];
      aw_clear_nxt[i]   = aw_clear_r[i] || (i_aw_out_cnt == aw_snapshot_r[i]);
      slot_nxt[i]       = slot_r[i];
      xaddr_nxt[i]      = xaddr_r[i];
      syndrome_nxt[i]   = syndrome_r[i];

      offset = burst_r[i].addr[PAGE_OFS_W-1:0];
      s1_ok  = s1_perm_ok(i_walk_done.perm, burst_r[i].prot, IS_WRITE);
      s2_ok  = s2_perm_ok(i_walk_done.perm, burst_r[i].prot, IS_WRITE);

      if (alloc_vec[i]) begin
        translated_nxt[i] = 1'b0;
        reported_nxt[i]   = 1'b0;
        aw_clear_nxt[i]   = (i_aw_acc_cnt == i_aw_out_cnt);
        if (in_syndrome.fault != FAULT_NONE) begin
          state_nxt[i] = ST_FAULT;
        end else begin
          state_nxt[i] = in_translate ? ST_LOOKUP : ST_READY;
        end
      end else begin
        case (state_r[i])
          ST_RELOOK: begin
            if (lookup_again && relook_sel[i]) begin
              state_nxt[i] = ST_LOOKUP;
            end
          end
          ST_LOOKUP: begin
            if (result_vec[i]) begin
              if (!result_ok) begin
                state_nxt[i] = ST_MISS;
              end else begin
                state_nxt[i]      = i_inv_valid ? ST_RELOOK : (write_load[i] ? ST_ISSUED : ST_READY);
                translated_nxt[i] = 1'b1;
                xaddr_nxt[i]      = {i_lookup_ppn, PAGE_OFS_W'(0)};
              end
            end
          end
          ST_MISS: begin
            if (walk_take[i]) begin
              state_nxt[i] = ST_WALK_REQ;
            end
          end
          ST_WALK_REQ: begin
            if (walk_accept && (walk_accept_idx == IDX_W'(i))) begin
              state_nxt[i] = ST_WALK;
              slot_nxt[i]  = i_walk_slot;
            end
          end
          ST_WALK: begin
            if (walk_done_take[i]) begin
              state_nxt[i]    = ST_FAULT;
              syndrome_nxt[i] = '{fault: FAULT_PERMISSION, global_rec: 1'b0, stage2: 1'b0,
                                level: i_walk_done.s1_level, s1walk: 1'b0};
              xaddr_nxt[i]  = '0;
              if (i_walk_done.fault != FAULT_NONE) begin
                syndrome_nxt[i].fault  = i_walk_done.fault;
                syndrome_nxt[i].stage2 = i_walk_done.fault_stage2;
                syndrome_nxt[i].level  = i_walk_done.fault_level;
                syndrome_nxt[i].s1walk = i_walk_done.fault_s1walk;
                if (i_walk_done.fault_stage2 && i_walk_done.fault_s1walk) begin
                  xaddr_nxt[i] = i_walk_done.fault_ipa;
                end else if (i_walk_done.fault_stage2) begin
                  xaddr_nxt[i] = {i_walk_done.fault_ipa[IPA_W-1:PAGE_OFS_W], offset};
                end
              end else if (!s1_ok) begin
                xaddr_nxt[i] = '0;
              end else if (!s2_ok) begin
                syndrome_nxt[i].stage2 = 1'b1;
                syndrome_nxt[i].level  = i_walk_done.s2_level;
                xaddr_nxt[i]           = {i_walk_done.ipa_ppn, offset};
              end else begin
                state_nxt[i]      = ST_READY;
                translated_nxt[i] = 1'b1;
                xaddr_nxt[i]      = {i_walk_done.ppn, PAGE_OFS_W'(0)};
              end
            end
          end
          ST_READY: begin
            if (i_inv_valid && translated_r[i]) begin
              state_nxt[i] = ST_RELOOK;
            end else if (write_load[i]) begin
              state_nxt[i] = ST_ISSUED;
            end
          end
          ST_ISSUED: begin
            if (out_cancel && out_sel_r[i]) begin
              state_nxt[i] = ST_RELOOK;
            end
          end
          ST_FAULT: begin
            if (report_sel[i]) begin
              reported_nxt[i] = 1'b1;
            end
          end
        endcase
      end

      // The free entry next in line takes the port's fields every cycle, so that the upstream
      // valid only gates its control bits and not the wide payload enables
      if (alloc_slot[i]) begin
        syndrome_nxt[i] = in_syndrome;
        xaddr_nxt[i]    = (in_syndrome.fault != FAULT_NONE) ? '0 : i_aaddr[PA_W-1:0];
      end
    end
  end

  // Register ready from next cycle's free entries, counting this cycle's arrival and departures.
  // An invalidation and pending re-lookups hold new bursts off so that the re-lookups get the port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aready_r <= 1'b0;
    end else begin
      aready_r <= (!(&(valid_r | alloc_vec)) || issue_leave || out_commit || err_go) && !i_inv_valid
                  && !(|(relook_vec & ~(lookup_again ? relook_sel : '0)));
    end
  end

  assign o_aready = aready_r && i_rst_n;

  // Entry control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      translated_r <= '0;
      reported_r   <= '0;
      aw_clear_r   <= '0;
      gen_r        <= '0;
      pf_en_r      <= '0;
      for (int i = 0; i < NUM_Q; i++) begin
        state_r[i]       <= ST_READY;
        slot_r[i]        <= '0;
        syndrome_r[i]    <= '0;
        aw_snapshot_r[i] <= '0;
      end
    end else begin
      valid_r      <= valid_nxt;
      translated_r <= translated_nxt;
      reported_r   <= reported_nxt;
      aw_clear_r   <= aw_clear_nxt;
      for (int i = 0; i < NUM_Q; i++) begin
        state_r[i]    <= state_nxt[i];
        slot_r[i]     <= slot_nxt[i];
        syndrome_r[i] <= syndrome_nxt[i];
        if (alloc_slot[i]) begin
          gen_r[i]         <= i_gen;
          pf_en_r[i]       <= in_pf_en && i_enable;
          aw_snapshot_r[i] <= i_aw_acc_cnt;
        end
      end
    end
  end

  // Entry payload, written on entry and on each translation step
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_Q; i++) begin
      if (alloc_slot[i]) begin
        burst_r[i] <= in_burst;
        ctx_r[i]   <= in_ctx;
      end
      xaddr_r[i] <= xaddr_nxt[i];
    end
  end

  // ID table, counting a burst when it is issued and uncounting a withdrawn write
  clb_mmu_req_idt #(
    .ID_W(ID_W),
    .NUM_Q(NUM_Q),
    .NUM_IDT(NUM_IDT),
    .CNT_W(IDT_CNT_W)
  ) u_idt (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_entry_valid(valid_r),
    .i_entry_id(entry_id),
    .i_entry_gen(gen_r),
    .i_entry_same(same_pair),
    .i_alloc(alloc_vec),
    .i_alloc_id(i_aid),
    .i_alloc_same(same_id),
    .i_err_waiting(|err_cand),
    .o_issue_ok(idt_issue_ok),
    .o_idle(idt_idle),
    .o_err_ok(idt_err_ok),
    .i_issue_valid(issue_go),
    .i_issue_sel(issue_sel),
    .i_issue_id(issue_burst.id),
    .i_cancel_valid(out_cancel),
    .i_cancel_sel(out_sel_r),
    .i_cancel_gen(out_gen_r),
    .i_err_valid(err_go),
    .i_err_sel(err_sel),
    .i_err_id(err_burst.id),
    .i_err_gen(err_gen),
    .i_done_valid(i_done_valid),
    .i_done_id(i_done_id),
    .i_gen(i_gen),
    .o_gen_busy(idt_gen_busy)
  );

  assign o_gen_busy[0] = idt_gen_busy[0] || (|(valid_r & ~gen_r));
  assign o_gen_busy[1] = idt_gen_busy[1] || (|(valid_r & gen_r));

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
        if (valid_r[i] && valid_r[j] && older[i][j] && (burst_r[i].id == burst_r[j].id) && id_head[i]) begin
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
    o_aready |-> !(&valid_r));

  // Ready from the departure count agrees with the next free entries
  ready_count_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!(&(valid_r | alloc_vec)) || issue_leave || out_commit || err_go) == !(&valid_nxt));

  dep_ok_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dep_ok);

  // Downstream and hand-off requests hold until taken
  out_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_avalid && !i_m_aready |=> o_m_avalid && $stable(o_m_aid) && $stable(o_m_aaddr)
      && $stable(o_m_alen) && $stable(o_m_asize) && $stable(o_m_aburst) && $stable(o_m_aprot)
      && $stable(o_m_auser));

  out_held_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r && !out_handshake && !out_cancel |=> out_valid_r && $stable(out_addr_r) && $stable(out_id_r));

  // The W decision FIFO loses room only to this queue's pushes, which keeps o_m_avalid from falling
  wdec_room_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wdec_ready && !o_wdec_valid |=> i_wdec_ready || !IS_WRITE);

  err_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(o_err_id) && $stable(o_err_len));

  // Pipelines point at entries in the matching state
  lookup_entry_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(result_vec) && (result_vec & ~valid_r) == '0 && (result_vec & ~lookup_wait_vec) == '0);

  walk_entry_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_accept |-> valid_r[walk_accept_idx] && (state_r[walk_accept_idx] == ST_WALK_REQ));

  leave_apart_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(issue_go && err_go) || (issue_sel != err_sel));

  // Nothing issues on a TLB translation in the cycle an invalidation takes effect
  inv_issue_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_go && i_inv_valid |-> !(|(issue_sel & (translated_r | result_vec))));

  // A burst issues only where the ID table has room for it
  issue_idt_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_go |-> |(issue_sel & idt_issue_ok));

  // A write waiting for its first presentation is the one entry in the issued state
  write_pending_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issued_vec == (out_pending_r ? out_sel_r : '0) && (!out_pending_r || (out_valid_r && $onehot(out_sel_r))));

  write_cancel_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_cancel |-> !o_m_avalid && !issue_go);

  // The forward and drop decisions of writes never meet
  write_excl_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !IS_WRITE || !(out_valid_r && err_valid_r));

  // A read issues with no older entry of its ID
  read_order_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_go |-> !(|(issue_sel & ~order_ok)));

  // With AR_AFTER_AW, every earlier AW has gone when a read leaves
  ar_after_aw_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ar_after_aw && (issue_go || err_go) |-> !(|(leave & ~aw_ok)));

  // The AW counters stay within a queue of each other, and the out count steps by one at most, so
  // the read queue's equality test cannot miss it
  aw_count_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aw_acc_cnt_r - aw_out_cnt_r) <= AW_CNT_W'(NUM_Q + 2));

  aw_out_step_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !IS_WRITE || !(out_handshake && err_go));

  // Only ready entries issue, and only faults leave for a local response
  issue_ready_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_go |-> |(issue_sel & (ready_vec | result_ready)));

  err_fault_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_go |-> |(err_sel & fault_vec));

  // A lookup goes out only for an entry that waits for it
  lookup_sent_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lookup_valid |-> $onehot(lookup_sel_r) && ((lookup_sel_r & ~lookup_wait_vec) == '0));

  // Faults leave only once reported
  err_reported_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_go |-> |(err_sel & reported_r));
  // verilog_format: on
`endif

endmodule

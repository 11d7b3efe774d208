// Translation queue entries

module clb_mmu_req_entry
  import clb_mmu_pkg::*;
#(
  parameter int ID_W = 8,
  parameter int NUM_Q = 16,
  parameter int NUM_CTX = 8,
  parameter bit IS_WRITE = 1'b0,
  localparam int IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,

  // Upstream burst and its classification
  input  logic [ID_W-1:0]                   i_aid,
  input  logic [VA_W-1:0]                   i_aaddr,
  input  logic [LEN_W-1:0]                  i_alen,
  input  logic [SIZE_W-1:0]                 i_asize,
  input  logic [BURST_W-1:0]                i_aburst,
  input  logic [PROT_W-1:0]                 i_aprot,
  input  logic [USER_W-1:0]                 i_auser,
  output logic [CTX_W-1:0]                  o_new_ctx,
  output logic [PROT_W-1:0]                 o_new_prot,
  output logic                              o_new_translate,

  // Configuration
  input  logic                              i_enable,
  input  logic                              i_ar_after_aw,
  input  logic [NUM_STREAMS-1:0]            i_stream_valid,
  input  logic [NUM_STREAMS-1:0][CTX_W-1:0] i_stream_ctx,
  input  ctx_cfg_t [NUM_CTX-1:0]            i_ctx_cfg,
  input  logic                              i_gen,
  input  logic [AW_CNT_W-1:0]               i_aw_acc_cnt,
  input  logic [AW_CNT_W-1:0]               i_aw_out_cnt,

  // Entries taken and left
  input  logic [NUM_Q-1:0]                  i_alloc_slot,
  input  logic [NUM_Q-1:0]                  i_alloc,
  input  logic [NUM_Q-1:0]                  i_leave,

  // TLB lookups and results
  input  logic [NUM_Q-1:0]                  i_relook_take,
  input  logic [NUM_Q-1:0]                  i_result,
  input  logic                              i_result_ok,
  input  logic [PPN_W-1:0]                  i_lookup_ppn,
  input  logic                              i_inv_valid,

  // Walks
  input  logic [NUM_Q-1:0]                  i_walk_take,
  input  logic                              i_walk_accept,
  input  logic [IDX_W-1:0]                  i_walk_accept_idx,
  input  logic [WALK_ID_W-1:0]              i_walk_slot,
  input  logic                              i_walk_done_valid,
  input  logic [WALK_ID_W-1:0]              i_walk_done_slot,
  input  walk_result_t                      i_walk_done,

  // Downstream issue, write withdrawal and fault reports
  input  logic                              i_issue_valid,
  input  logic [NUM_Q-1:0]                  i_issue_sel,
  input  logic                              i_cancel_valid,
  input  logic [NUM_Q-1:0]                  i_cancel_sel,
  input  logic [NUM_Q-1:0]                  i_report_sel,

  // Entry fields
  output logic [NUM_Q-1:0]                  o_valid,
  output logic [NUM_Q-1:0]                  o_translated,
  output logic [NUM_Q-1:0]                  o_reported,
  output logic [NUM_Q-1:0]                  o_gen,
  output logic [NUM_Q-1:0]                  o_pf_en,
  output logic [NUM_Q-1:0][CTX_W-1:0]       o_ctx,
  output logic [NUM_Q-1:0][ID_W-1:0]        o_id,
  output logic [NUM_Q-1:0][VPN_W-1:0]       o_vpn,
  output logic [NUM_Q-1:0][PAGE_OFS_W-1:0]  o_offset,
  output logic [NUM_Q-1:0][LEN_W-1:0]       o_len,
  output logic [NUM_Q-1:0][SIZE_W-1:0]      o_size,
  output logic [NUM_Q-1:0][BURST_W-1:0]     o_burst,
  output logic [NUM_Q-1:0][PROT_W-1:0]      o_prot,
  output logic [NUM_Q-1:0][USER_W-1:0]      o_user,
  output logic [NUM_Q-1:0][PPN_W-1:0]       o_page,
  output fault_rec_t [NUM_Q-1:0]            o_fault_rec,

  // Entry states
  output logic [NUM_Q-1:0]                  o_relook,
  output logic [NUM_Q-1:0]                  o_lookup_wait,
  output logic [NUM_Q-1:0]                  o_miss,
  output logic [NUM_Q-1:0]                  o_ready,
  output logic [NUM_Q-1:0]                  o_fault,
  output logic [NUM_Q-1:0]                  o_issued,
  output logic [NUM_Q-1:0]                  o_aw_ok
);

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

  // Incoming burst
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

  logic [NUM_Q-1:0]              write_load;
  logic [NUM_Q-1:0]              walk_done_take;

  // Walk result fields that the queue does not use
  logic                          walk_done_unused;

  assign walk_done_unused = ^{i_walk_done.size, i_walk_done.s1_size};

  // Classify the incoming burst from the stream table and its context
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

  assign o_new_ctx       = in_ctx;
  assign o_new_prot      = in_burst.prot;
  assign o_new_translate = in_translate;

  // Decode entry states
  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      o_issued[i]       = valid_r[i] && (state_r[i] == ST_ISSUED);
      o_relook[i]       = valid_r[i] && (state_r[i] == ST_RELOOK);
      o_lookup_wait[i]  = valid_r[i] && (state_r[i] == ST_LOOKUP);
      o_miss[i]         = valid_r[i] && (state_r[i] == ST_MISS);
      o_ready[i]        = valid_r[i] && (state_r[i] == ST_READY);
      o_fault[i]        = valid_r[i] && (state_r[i] == ST_FAULT);
      o_aw_ok[i]        = !i_ar_after_aw || aw_clear_r[i] || (i_aw_out_cnt == aw_snapshot_r[i]);
      walk_done_take[i] = i_walk_done_valid && valid_r[i] && (state_r[i] == ST_WALK)
                       && (slot_r[i] == i_walk_done_slot);
    end
  end

  // Update entry states
  assign write_load = (IS_WRITE && i_issue_valid) ? i_issue_sel : '0;
  assign valid_nxt  = (valid_r & ~i_leave) | i_alloc;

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

      if (i_alloc[i]) begin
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
            if (i_relook_take[i]) begin
              state_nxt[i] = ST_LOOKUP;
            end
          end
          ST_LOOKUP: begin
            if (i_result[i]) begin
              if (!i_result_ok) begin
                state_nxt[i] = ST_MISS;
              end else begin
                state_nxt[i]      = i_inv_valid ? ST_RELOOK : (write_load[i] ? ST_ISSUED : ST_READY);
                translated_nxt[i] = 1'b1;
                xaddr_nxt[i]      = {i_lookup_ppn, PAGE_OFS_W'(0)};
              end
            end
          end
          ST_MISS: begin
            if (i_walk_take[i]) begin
              state_nxt[i] = ST_WALK_REQ;
            end
          end
          ST_WALK_REQ: begin
            if (i_walk_accept && (i_walk_accept_idx == IDX_W'(i))) begin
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
            if (i_cancel_valid && i_cancel_sel[i]) begin
              state_nxt[i] = ST_RELOOK;
            end
          end
          ST_FAULT: begin
            if (i_report_sel[i]) begin
              reported_nxt[i] = 1'b1;
            end
          end
        endcase
      end

      // The free entry next in line takes the port's fields every cycle, so that the upstream
      // valid only gates its control bits and not the wide payload enables
      if (i_alloc_slot[i]) begin
        syndrome_nxt[i] = in_syndrome;
        xaddr_nxt[i]    = (in_syndrome.fault != FAULT_NONE) ? '0 : i_aaddr[PA_W-1:0];
      end
    end
  end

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
        if (i_alloc_slot[i]) begin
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
      if (i_alloc_slot[i]) begin
        burst_r[i] <= in_burst;
        ctx_r[i]   <= in_ctx;
      end
      xaddr_r[i] <= xaddr_nxt[i];
    end
  end

  // Drive the entry fields
  assign o_valid      = valid_r;
  assign o_translated = translated_r;
  assign o_reported   = reported_r;
  assign o_gen        = gen_r;
  assign o_pf_en      = pf_en_r;
  assign o_ctx        = ctx_r;

  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      o_id[i]     = burst_r[i].id;
      o_vpn[i]    = burst_r[i].addr[VA_W-1:PAGE_OFS_W];
      o_offset[i] = burst_r[i].addr[PAGE_OFS_W-1:0];
      o_len[i]    = burst_r[i].len;
      o_size[i]   = burst_r[i].size;
      o_burst[i]  = burst_r[i].burst;
      o_prot[i]   = burst_r[i].prot;
      o_user[i]   = burst_r[i].user;
      o_page[i]   = xaddr_r[i][PA_W-1:PAGE_OFS_W];

      o_fault_rec[i]            = '0;
      o_fault_rec[i].fault      = syndrome_r[i].fault;
      o_fault_rec[i].global_rec = syndrome_r[i].global_rec;
      o_fault_rec[i].ctx        = ctx_r[i];
      o_fault_rec[i].stage2     = syndrome_r[i].stage2;
      o_fault_rec[i].level      = syndrome_r[i].level;
      o_fault_rec[i].s1walk     = syndrome_r[i].s1walk;
      o_fault_rec[i].stream     = burst_r[i].user[TAG_W+:STREAM_W];
      o_fault_rec[i].id         = FAULT_ID_W'(burst_r[i].id);
      o_fault_rec[i].va         = burst_r[i].addr;
      o_fault_rec[i].ipa        = xaddr_r[i];
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  // Pipelines point at entries in the matching state
  lookup_entry_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(i_result) && (i_result & ~valid_r) == '0 && (i_result & ~o_lookup_wait) == '0);

  walk_entry_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_accept |-> valid_r[i_walk_accept_idx] && (state_r[i_walk_accept_idx] == ST_WALK_REQ));
  // verilog_format: on
`endif

endmodule

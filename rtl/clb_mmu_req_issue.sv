// Translation queue downstream issue

module clb_mmu_req_issue
  import clb_mmu_pkg::*;
#(
  parameter int ID_W = 8,
  parameter int NUM_Q = 16,
  parameter bit IS_WRITE = 1'b0
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Entries and their order
  input  logic [NUM_Q-1:0]                 i_valid,
  input  logic [NUM_Q-1:0]                 i_ready,
  input  logic [NUM_Q-1:0]                 i_issued,
  input  logic [NUM_Q-1:0]                 i_translated,
  input  logic [NUM_Q-1:0][NUM_Q-1:0]      i_older,
  input  logic [NUM_Q-1:0]                 i_id_head,
  input  logic [NUM_Q-1:0]                 i_idt_ok,
  input  logic [NUM_Q-1:0]                 i_aw_ok,
  input  logic                             i_err_busy,

  // Entry fields
  input  logic [NUM_Q-1:0]                 i_gen,
  input  logic [NUM_Q-1:0][ID_W-1:0]       i_id,
  input  logic [NUM_Q-1:0][PAGE_OFS_W-1:0] i_offset,
  input  logic [NUM_Q-1:0][LEN_W-1:0]      i_len,
  input  logic [NUM_Q-1:0][SIZE_W-1:0]     i_size,
  input  logic [NUM_Q-1:0][BURST_W-1:0]    i_burst,
  input  logic [NUM_Q-1:0][PROT_W-1:0]     i_prot,
  input  logic [NUM_Q-1:0][USER_W-1:0]     i_user,
  input  logic [NUM_Q-1:0][PPN_W-1:0]      i_page,

  // TLB result of this cycle
  input  logic [NUM_Q-1:0]                 i_result,
  input  logic [NUM_Q-1:0]                 i_result_ready,
  input  logic [PPN_W-1:0]                 i_lookup_ppn,
  input  logic                             i_inv_valid,

  // Issue, first presentation and withdrawal
  output logic                             o_go,
  output logic [NUM_Q-1:0]                 o_sel,
  output logic [ID_W-1:0]                  o_id,
  output logic                             o_busy,
  output logic                             o_handshake,
  output logic                             o_commit,
  output logic                             o_cancel,
  output logic [NUM_Q-1:0]                 o_out_sel,
  output logic                             o_out_gen,

  // Downstream address channel
  output logic                             o_m_avalid,
  input  logic                             i_m_aready,
  output logic [ID_W-1:0]                  o_m_aid,
  output logic [PA_W-1:0]                  o_m_aaddr,
  output logic [LEN_W-1:0]                 o_m_alen,
  output logic [SIZE_W-1:0]                o_m_asize,
  output logic [BURST_W-1:0]               o_m_aburst,
  output logic [PROT_W-1:0]                o_m_aprot,
  output logic [USER_W-1:0]                o_m_auser,

  // Room in the W decision FIFO
  input  logic                             i_wdec_ready
);

  logic                       out_valid_r;
  logic [ID_W-1:0]            out_id_r;
  logic [PA_W-1:0]            out_addr_r;
  logic [LEN_W-1:0]           out_len_r;
  logic [SIZE_W-1:0]          out_size_r;
  logic [BURST_W-1:0]         out_burst_r;
  logic [PROT_W-1:0]          out_prot_r;
  logic [USER_W-1:0]          out_user_r;
  logic [NUM_Q-1:0]           out_sel_r;
  logic                       out_pending_r;
  logic                       out_translated_r;
  logic                       out_gen_r;

  logic                       out_free;
  logic [NUM_Q-1:0]           order_ok;
  logic [NUM_Q-1:0]           issue_cand;
  logic [ID_W-1:0]            issue_id;
  logic [PAGE_OFS_W-1:0]      issue_offset;
  logic [LEN_W-1:0]           issue_len;
  logic [SIZE_W-1:0]          issue_size;
  logic [BURST_W-1:0]         issue_burst;
  logic [PROT_W-1:0]          issue_prot;
  logic [USER_W-1:0]          issue_user;
  logic [PPN_W-1:0]           issue_page;
  logic                       issue_gen;

  // Issue reads oldest first with no older entry of their ID, and writes from the head only
  assign o_handshake = o_m_avalid && i_m_aready;
  assign out_free    = !out_valid_r || o_handshake;

  // A write stays in the queue until its AW is first presented, because a full W decision FIFO can
  // hold it back past an invalidation. Such a write is withdrawn and looks up again.
  assign o_commit = IS_WRITE && out_pending_r && o_m_avalid;
  assign o_cancel = IS_WRITE && out_pending_r && out_translated_r && i_inv_valid && !i_wdec_ready;

  always_comb begin
    for (int i = 0; i < NUM_Q; i++) begin
      order_ok[i]   = IS_WRITE ? (i_valid[i] && !(|(i_older[i] & ~i_issued))) : i_id_head[i];
      issue_cand[i] = ((i_ready[i] && !(i_inv_valid && i_translated[i])) || i_result_ready[i])
                   && order_ok[i] && i_idt_ok[i] && i_aw_ok[i];
    end
    if (IS_WRITE && i_err_busy) begin
      issue_cand = '0;
    end
  end

  clb_mmu_req_oldest #(
    .NUM_Q(NUM_Q)
  ) u_pick (
    .i_req  (issue_cand),
    .i_older(i_older),
    .o_grant(o_sel)
  );

  assign o_go  = out_free && (|issue_cand);

  // Mux the issued burst, taking the page straight from the TLB on a hit this cycle
  always_comb begin
    issue_id     = '0;
    issue_offset = '0;
    issue_len    = '0;
    issue_size   = '0;
    issue_burst  = '0;
    issue_prot   = '0;
    issue_user   = '0;
    issue_page   = '0;
    issue_gen    = 1'b0;
    for (int i = 0; i < NUM_Q; i++) begin
      if (o_sel[i]) begin
        issue_id     = issue_id | i_id[i];
        issue_offset = issue_offset | i_offset[i];
        issue_len    = issue_len | i_len[i];
        issue_size   = issue_size | i_size[i];
        issue_burst  = issue_burst | i_burst[i];
        issue_prot   = issue_prot | i_prot[i];
        issue_user   = issue_user | i_user[i];
        issue_page   = issue_page | (i_result[i] ? i_lookup_ppn : i_page[i]);
        issue_gen    = issue_gen | i_gen[i];
      end
    end
  end

  assign o_id = issue_id;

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
    end else if (o_go) begin
      out_valid_r      <= 1'b1;
      out_pending_r    <= IS_WRITE;
      out_sel_r        <= o_sel;
      out_translated_r <= |(o_sel & (i_translated | i_result));
      out_gen_r        <= issue_gen;
      out_id_r         <= issue_id;
      out_addr_r       <= {issue_page, issue_offset};
      out_len_r        <= issue_len;
      out_size_r       <= issue_size;
      out_burst_r      <= issue_burst;
      out_prot_r       <= issue_prot;
      out_user_r       <= issue_user;
    end else begin
      if (o_handshake || o_cancel) begin
        out_valid_r <= 1'b0;
      end
      if (o_commit || o_cancel) begin
        out_pending_r <= 1'b0;
      end
    end
  end

  assign o_busy    = out_valid_r;
  assign o_out_sel = out_sel_r;
  assign o_out_gen = out_gen_r;

  // An AW waits for room in the W decision FIFO, which only this queue fills
  assign o_m_avalid = out_valid_r && (!IS_WRITE || i_wdec_ready) && i_rst_n;
  assign o_m_aid    = out_id_r;
  assign o_m_aaddr  = out_addr_r;
  assign o_m_alen   = out_len_r;
  assign o_m_asize  = out_size_r;
  assign o_m_aburst = out_burst_r;
  assign o_m_aprot  = out_prot_r;
  assign o_m_auser  = out_user_r;

`ifndef SYNTHESIS
  // verilog_format: off
  // The downstream request holds until taken
  out_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_avalid && !i_m_aready |=> o_m_avalid && $stable(o_m_aid) && $stable(o_m_aaddr)
      && $stable(o_m_alen) && $stable(o_m_asize) && $stable(o_m_aburst) && $stable(o_m_aprot)
      && $stable(o_m_auser));

  out_held_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r && !o_handshake && !o_cancel |=> out_valid_r && $stable(out_addr_r) && $stable(out_id_r));

  // Nothing issues on a TLB translation in the cycle an invalidation takes effect
  inv_issue_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go && i_inv_valid |-> !(|(o_sel & (i_translated | i_result))));

  // A burst issues only where the ID table has room for it
  issue_idt_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go |-> |(o_sel & i_idt_ok));

  // A write waiting for its first presentation is the one entry in the issued state
  write_pending_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issued == (out_pending_r ? out_sel_r : '0) && (!out_pending_r || (out_valid_r && $onehot(out_sel_r))));

  write_cancel_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cancel |-> !o_m_avalid && !o_go);

  // A read issues with no older entry of its ID
  read_order_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go |-> !(|(o_sel & ~order_ok)));

  // Only ready entries issue
  issue_ready_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go |-> |(o_sel & (i_ready | i_result_ready)));
  // verilog_format: on
`endif

endmodule

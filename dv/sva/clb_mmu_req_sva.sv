// Translation queue ordering and exit checker

module clb_mmu_req_sva
  import clb_mmu_pkg::*;
#(
  parameter int ID_W = 8,
  parameter int NUM_Q = 16,
  parameter int NUM_IDT = 16,
  parameter bit IS_WRITE = 1'b0,
  localparam int NUM_IDS = 1 << ID_W,
  localparam int IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1
) (
  input logic                              i_clk,
  input logic                              i_rst_n,

  // Ports
  input logic                              i_avalid,
  input logic                              o_aready,
  input logic [ID_W-1:0]                   i_aid,
  input logic [VA_W-1:0]                   i_aaddr,
  input logic [LEN_W-1:0]                  i_alen,
  input logic [SIZE_W-1:0]                 i_asize,
  input logic [BURST_W-1:0]                i_aburst,
  input logic [USER_W-1:0]                 i_auser,
  input logic                              o_m_avalid,
  input logic                              i_m_aready,
  input logic [ID_W-1:0]                   o_m_aid,
  input logic [PA_W-1:0]                   o_m_aaddr,
  input logic [LEN_W-1:0]                  o_m_alen,
  input logic [SIZE_W-1:0]                 o_m_asize,
  input logic [BURST_W-1:0]                o_m_aburst,
  input logic [USER_W-1:0]                 o_m_auser,
  input logic                              o_err_valid,
  input logic                              i_err_ready,
  input logic [ID_W-1:0]                   o_err_id,
  input logic [LEN_W-1:0]                  o_err_len,
  input logic                              o_fault_valid,
  input fault_rec_t                        o_fault,
  input logic                              i_done_valid,
  input logic [ID_W-1:0]                   i_done_id,
  input logic                              i_gen,
  input logic [1:0]                        o_gen_busy,
  input logic                              o_wdec_valid,
  input logic                              o_wdec_drop,
  input logic                              i_wdec_ready,

  // Entry selects, used only to name the burst that leaves
  input logic [NUM_Q-1:0]                  alloc_vec,
  input logic                              issue_go,
  input logic [NUM_Q-1:0]                  issue_sel,
  input logic                              err_go,
  input logic [NUM_Q-1:0]                  err_sel,
  input logic [NUM_Q-1:0]                  report_sel,

  // Queue state
  input logic [NUM_Q-1:0]                  entry_valid,
  input logic [NUM_Q-1:0][ID_W-1:0]        entry_id,
  input logic [NUM_Q-1:0][NUM_Q-1:0]       older,
  input logic [NUM_Q-1:0]                  id_head,
  input logic                              issue_busy,
  input logic                              err_busy,
  input logic [NUM_Q-1:0]                  issue_cand,
  input logic [NUM_Q-1:0]                  err_cand,
  input logic [NUM_Q-1:0]                  report_cand,
  input logic [NUM_Q-1:0]                  relook_vec,
  input logic [NUM_Q-1:0]                  relook_sel,
  input logic [NUM_Q-1:0]                  miss_vec,
  input logic [NUM_Q-1:0]                  miss_sel,
  input logic [NUM_IDT-1:0]                idt_valid,
  input logic [NUM_IDT-1:0][ID_W-1:0]      idt_id,
  input logic [NUM_IDT-1:0][1:0][7:0]      idt_cnt
);

  typedef longint unsigned serial_t;

  typedef struct {
    logic [ID_W-1:0]    id;
    logic [VA_W-1:0]    addr;
    logic [LEN_W-1:0]   len;
    logic [SIZE_W-1:0]  size;
    logic [BURST_W-1:0] burst;
    logic [USER_W-1:0]  user;
    bit                 reported;
  } burst_t;

  // Accepted bursts that have not left, by acceptance number
  burst_t      pend [serial_t];
  serial_t     serial_next;
  serial_t     slot_serial [NUM_Q];
  serial_t     out_serial;
  serial_t     err_serial;
  serial_t     report_serial;
  bit          report_due;
  int unsigned sent [NUM_IDS];
  logic        gen_last;
  logic [1:0]  gen_busy_last;
  bit          started;

  bit          once_bad_r;
  bit          order_bad_r;
  bit          idle_bad_r;
  bit          fault_bad_r;
  bit          report_bad_r;
  bit          wdec_bad_r;
  bit          age_bad_r;
  bit          count_bad_r;
  bit          done_bad_r;
  bit          gen_bad_r;

  function automatic int index_of(input logic [NUM_Q-1:0] vec);
    for (int i = 0; i < NUM_Q; i++) if (vec[i]) return i;
    return 0;
  endfunction

  // An older live burst of the ID, or any older one for writes
  function automatic bit has_elder(input serial_t serial, input logic [ID_W-1:0] id);
    foreach (pend[s]) begin
      if ((s < serial) && (IS_WRITE || (pend[s].id == id))) return 1;
    end
    return 0;
  endfunction

  always_ff @(posedge i_clk) begin
    bit      issue_out;
    bit      err_out;
    serial_t serial;
    int      count;
    bit      out_known;
    bit      err_known;
    bit      listed [NUM_IDS];

    issue_out = o_m_avalid && i_m_aready;
    err_out   = o_err_valid && i_err_ready;

    once_bad_r   <= 0;
    order_bad_r  <= 0;
    idle_bad_r   <= 0;
    fault_bad_r  <= 0;
    report_bad_r <= 0;
    wdec_bad_r   <= 0;
    age_bad_r    <= 0;
    count_bad_r  <= 0;
    done_bad_r   <= 0;
    gen_bad_r    <= 0;

    if (!i_rst_n) begin
      pend.delete();
      serial_next = 0;
      report_due  = 0;
      foreach (sent[x]) sent[x] = 0;
      started = 0;
    end else begin
      // Check the age matrix and ID heads against the acceptance order
      for (int i = 0; i < NUM_Q; i++) begin
        bit head;
        head = entry_valid[i];
        for (int j = 0; j < NUM_Q; j++) begin
          if (entry_valid[i] && entry_valid[j] && (i != j)) begin
            if (older[i][j] != (slot_serial[j] < slot_serial[i])) age_bad_r <= 1;
            if ((entry_id[i] == entry_id[j]) && (slot_serial[j] < slot_serial[i])) head = 0;
          end
        end
        if (id_head[i] != head) age_bad_r <= 1;
      end

      // Check the ID table counts against the bursts issued and not done
      out_known = issue_busy && pend.exists(out_serial);
      err_known = err_busy && pend.exists(err_serial);
      for (int x = 0; x < NUM_IDS; x++) listed[x] = 0;
      for (int k = 0; k < NUM_IDT; k++) begin
        if (idt_valid[k]) begin
          listed[idt_id[k]] = 1;
          count = sent[idt_id[k]];
          if (out_known && (pend[out_serial].id == idt_id[k])) count++;
          if (err_known && (pend[err_serial].id == idt_id[k])) count++;
          if ((int'(idt_cnt[k][0]) + int'(idt_cnt[k][1])) != count) count_bad_r <= 1;
        end
      end
      for (int x = 0; x < NUM_IDS; x++) begin
        if (!listed[x] && (sent[x] != 0)) count_bad_r <= 1;
      end
      if (out_known && !listed[pend[out_serial].id]) count_bad_r <= 1;
      if (err_known && !listed[pend[err_serial].id]) count_bad_r <= 1;

      // Neighbours: a done only for a burst that left, and a generation flip only once the other
      // generation was idle
      if (i_done_valid && (sent[i_done_id] == 0)) done_bad_r <= 1;
      if (started && (i_gen != gen_last) && gen_busy_last[!gen_last]) gen_bad_r <= 1;

      // Fault report of the entry picked last cycle
      if (o_fault_valid) begin
        if (!report_due || !pend.exists(report_serial)) begin
          report_bad_r <= 1;
        end else begin
          if (pend[report_serial].reported || (o_fault.va != pend[report_serial].addr)
              || (o_fault.id != 8'(pend[report_serial].id))) report_bad_r <= 1;
          pend[report_serial].reported = 1;
        end
      end else if (report_due) begin
        report_bad_r <= 1;
      end

      // Downstream issue: a live burst, unchanged, with no elder, never a reported fault
      if (issue_out) begin
        serial = out_serial;
        if (!pend.exists(serial)) begin
          once_bad_r <= 1;
        end else begin
          if ((o_m_aid != pend[serial].id) || (o_m_alen != pend[serial].len) || (o_m_asize != pend[serial].size)
              || (o_m_aburst != pend[serial].burst) || (o_m_auser != pend[serial].user)
              || (o_m_aaddr[PAGE_OFS_W-1:0] != pend[serial].addr[PAGE_OFS_W-1:0])) once_bad_r <= 1;
          if (has_elder(serial, pend[serial].id)) order_bad_r <= 1;
          if (pend[serial].reported) fault_bad_r <= 1;
        end
      end

      // Fault hand-off: a live reported burst with no elder and nothing of its ID downstream
      if (err_out) begin
        serial = err_serial;
        if (!pend.exists(serial) || (issue_out && (out_serial == serial))) begin
          once_bad_r <= 1;
        end else begin
          if ((o_err_id != pend[serial].id) || (o_err_len != pend[serial].len)) once_bad_r <= 1;
          if (has_elder(serial, pend[serial].id)) order_bad_r <= 1;
          if (sent[pend[serial].id] != 0) idle_bad_r <= 1;
          if (!pend[serial].reported) fault_bad_r <= 1;
        end
      end

      // W decisions: forward with each AW, drop with each write fault
      if (IS_WRITE) begin
        if ((o_wdec_valid && i_wdec_ready) != (issue_out || err_out)) wdec_bad_r <= 1;
        if (o_wdec_valid && i_wdec_ready && (o_wdec_drop != err_out)) wdec_bad_r <= 1;
      end else if (o_wdec_valid) begin
        wdec_bad_r <= 1;
      end

      // Retire the leaving bursts and count them out on their done
      if (issue_out && pend.exists(out_serial)) begin
        sent[pend[out_serial].id]++;
        pend.delete(out_serial);
      end
      if (err_out && pend.exists(err_serial)) begin
        sent[pend[err_serial].id]++;
        pend.delete(err_serial);
      end
      if (i_done_valid && (sent[i_done_id] != 0)) sent[i_done_id]--;

      // Follow the bursts through the entries and the two registers
      report_due = report_sel != '0;
      if (report_due) report_serial = slot_serial[index_of(report_sel)];
      if (issue_go) out_serial = slot_serial[index_of(issue_sel)];
      if (err_go) err_serial = slot_serial[index_of(err_sel)];
      if (i_avalid && o_aready) begin
        pend[serial_next] = '{id: i_aid, addr: i_aaddr, len: i_alen, size: i_asize, burst: i_aburst,
                              user: i_auser, reported: 0};
        slot_serial[index_of(alloc_vec)] = serial_next;
        serial_next++;
      end
      started = 1;
    end
    gen_last      <= i_gen;
    gen_busy_last <= o_gen_busy;
  end

  // verilog_format: off
  // Each burst leaves once, unchanged, and only after it was accepted
  once_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !once_bad_r)
    else $error("translation queue: burst left twice, left without acceptance or changed on its way");

  // Each ID's bursts, and all writes, leave in acceptance order
  order_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !order_bad_r)
    else $error("translation queue: burst left ahead of an older burst of its ID");

  // A fault leaves only with nothing of its ID outstanding downstream
  fault_idle_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !idle_bad_r)
    else $error("translation queue: fault handed off while its ID had a burst outstanding");

  // A fault is reported once, leaves after its report, and never goes downstream
  fault_exit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_bad_r)
    else $error("translation queue: fault issued downstream or handed off before its report");

  fault_report_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !report_bad_r)
    else $error("translation queue: fault report for no picked entry, twice or with another address");

  // Forward decisions with each AW, drop decisions with each write fault
  wdec_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !wdec_bad_r)
    else $error("translation queue: W decision missing, extra or of the wrong kind");

  // Age matrix and ID heads follow the acceptance order
  age_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !age_bad_r)
    else $error("translation queue: age matrix or ID head disagrees with the acceptance order");

  // ID table counts equal the bursts issued and not done
  idt_count_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_bad_r)
    else $error("translation queue: ID table count disagrees with the bursts outstanding");

  // One-hot picks, oldest requester granted
  issue_pick_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(issue_sel) && ((issue_sel & ~issue_cand) == '0) && ((issue_cand == '0) == (issue_sel == '0)));
  err_pick_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(err_sel) && ((err_sel & ~err_cand) == '0) && ((err_cand == '0) == (err_sel == '0)));
  report_pick_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(report_sel) && ((report_sel & ~report_cand) == '0) && ((report_cand == '0) == (report_sel == '0)));
  relook_pick_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(relook_sel) && ((relook_sel & ~relook_vec) == '0) && ((relook_vec == '0) == (relook_sel == '0)));
  walk_pick_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(miss_sel) && ((miss_sel & ~miss_vec) == '0) && ((miss_vec == '0) == (miss_sel == '0)));

  // Neighbour rules the proofs assume
  done_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !done_bad_r)
    else $error("translation queue: done for an ID with no burst out");
  gen_flip_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) !gen_bad_r)
    else $error("translation queue: generation flipped while the other one was busy");
  // verilog_format: on

endmodule

// Bind to the RTL only, because a gate-level netlist has no units to reach into
`ifndef CLB_NETLIST
bind clb_mmu_req clb_mmu_req_sva #(
  .ID_W    (ID_W),
  .NUM_Q   (NUM_Q),
  .NUM_IDT (NUM_IDT),
  .IS_WRITE(IS_WRITE)
) u_req_sva (
  .*,
  .issue_cand (u_issue.issue_cand),
  .err_cand   (u_fault.err_cand),
  .report_cand(u_fault.report_cand),
  .miss_sel   (u_walk.oldest_miss),
  .idt_valid  (u_idt.valid_r),
  .idt_id     (u_idt.id_r),
  .idt_cnt    (u_idt.cnt_r)
);
`endif

// Scoreboard of the MMU testbench

  class txn_c;
    int        seq;
    bit        write;
    int        id;
    u64_t      va;
    int        len;
    int        size;
    int        burst;
    bit [2:0]  prot;
    bit [5:0]  user;
    longint    accept_cycle;
    outcome_t  outcomes[$];
    bit        issued;
    bit [39:0] pa;
    int        aw_before;
    int        epoch;
    int        window;
    bit        ar_after_aw;
    logic [DATA_W-1:0] down_data[$];
    logic [1:0]        down_resp[$];
    logic              down_last[$];
    int        up_beats;
    logic [DATA_W-1:0] wdata[$];
    logic [STRB_W-1:0] wstrb[$];
    int        wdown;
    bit        b_seen;
    logic [1:0] b_resp;
  endclass

  // One fault and its possible forms; maybe is set when it may have gone to another record
  typedef struct {
    fault_t alt[$];
    bit     maybe;
  } fault_entry_t;

  // Open transactions and the channels' queues
  txn_c rd_open[int][$];
  txn_c wr_open[int][$];
  txn_c rd_issued[int][$];
  txn_c b_issued[int][$];
  txn_c uw_q[$];
  txn_c dw_q[$];
  txn_c all_writes[$];
  int   txn_seq;
  int   aw_before_cycle;
  int   peak_ids;
  int   open_count;
  int   responses;
  int   local_errors;

  // Fault records seen since each was cleared: contexts 0 to 7, then the global one
  fault_entry_t rec_faults[9][$];

  // Expected memory image, by 8-byte word
  u64_t     exp_words[u64_t];
  bit [7:0] exp_mask[u64_t];

  function automatic void sb_reset();
    rd_open.delete();
    wr_open.delete();
    rd_issued.delete();
    b_issued.delete();
    uw_q.delete();
    dw_q.delete();
    all_writes.delete();
    open_count = 0;
    for (int r = 0; r < 9; r++) rec_faults[r].delete();
    exp_words.delete();
    exp_mask.delete();
    mem.clear_written();
  endfunction

  function automatic string outcome_str(outcome_t o);
    if (o.fault == FAULT_NONE) return $sformatf("PA %010h prot %03b", o.pa, o.prot_out);
    return $sformatf("fault %s %s stage%0d level %0d s1walk %0b ipa %010h", o.fault.name(),
                     o.global_rec ? "global" : $sformatf("ctx %0d", o.ctx), o.stage2 ? 2 : 1, o.level,
                     o.s1walk, o.ipa);
  endfunction

  function automatic string txn_str(txn_c t);
    return $sformatf("%s #%0d id %02h va %012h len %0d size %0d burst %0d prot %03b user %02h",
                     t.write ? "write" : "read", t.seq, t.id, t.va, t.len, t.size, t.burst, t.prot, t.user);
  endfunction

  function automatic bit may_fault(txn_c t);
    foreach (t.outcomes[i]) if (t.outcomes[i].fault != FAULT_NONE) return 1;
    return 0;
  endfunction

  // An older write that has neither issued nor faulted yet may turn into a fault after a table change
  function automatic bit write_may_fault(txn_c t);
    if (!may_fault(t) && !t.issued) refresh(t);
    return may_fault(t);
  endfunction

  function automatic bit may_pass(txn_c t);
    foreach (t.outcomes[i]) if (t.outcomes[i].fault == FAULT_NONE) return 1;
    return 0;
  endfunction

  // Accept an upstream burst and predict its outcomes
  function automatic txn_c sb_accept(bit write, int id, u64_t va, int len, int size, int burst, bit [2:0] prot,
                                     bit [5:0] user);
    txn_c t;
    outcome_t o;
    t = new();
    t.seq = txn_seq++;
    t.write = write;
    t.id = id;
    t.va = va;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.prot = prot;
    t.user = user;
    t.accept_cycle = cycle;
    t.issued = 0;
    t.up_beats = 0;
    t.wdown = 0;
    t.b_seen = 0;
    t.aw_before = aw_before_cycle;
    t.epoch = model.epoch;
    t.window = model.snapshot ? model.epoch : -1;
    t.ar_after_aw = model.cfg.ar_after_aw;
    o = model.translate(va, prot, write, int'(user[5:3]), 0);
    t.outcomes.push_back(o);
    if (model.snapshot) begin
      outcome_t p;
      p = model.translate(va, prot, write, int'(user[5:3]), 1);
      if (p != o) t.outcomes.push_back(p);
    end
    if (((va & 64'hFFF) + u64_t'((len + 1) << size)) > 64'h1000 && burst == 1)
      tb_error($sformatf("testbench sent a burst across 4 KB: %s", txn_str(t)));
    open_count++;
    return t;
  endfunction

  // A burst accepted before a table change may be translated after it, until the SYNC ends
  function automatic void refresh(txn_c t);
    outcome_t o;
    bit known;
    if (!model.snapshot && t.epoch == model.epoch) return;
    for (int old = 0; old <= int'(model.snapshot); old++) begin
      o = model.translate(t.va, t.prot, t.write, int'(t.user[5:3]), old[0]);
      known = 0;
      foreach (t.outcomes[i]) if (t.outcomes[i] == o) known = 1;
      if (!known) t.outcomes.push_back(o);
    end
  endfunction

  // Match a downstream request with the oldest unissued burst of its ID
  function automatic void sb_down_req(bit write, int id, bit [39:0] addr, int len, int size, int burst,
                                      bit [2:0] prot, bit [5:0] user);
    txn_c t;
    bit ok;
    int n;
    n = -1;
    if (write) begin
      if (wr_open.exists(id))
        for (int i = 0; i < wr_open[id].size(); i++) if (!wr_open[id][i].issued) begin n = i; break; end
    end else begin
      if (rd_open.exists(id))
        for (int i = 0; i < rd_open[id].size(); i++) if (!rd_open[id][i].issued) begin n = i; break; end
    end
    if (n < 0) begin
      tb_error($sformatf("downstream %s id %02h addr %010h matches no open burst", write ? "AW" : "AR", id, addr));
      return;
    end
    t = write ? wr_open[id][n] : rd_open[id][n];
    t.issued = 1;
    refresh(t);
    t.pa = addr;
    ok = 0;
    foreach (t.outcomes[i])
      if (t.outcomes[i].fault == FAULT_NONE && t.outcomes[i].pa == addr && t.outcomes[i].prot_out == prot) ok = 1;
    if (!ok) begin
      tb_error($sformatf("downstream %s addr %010h prot %03b for %s", write ? "AW" : "AR", addr, prot, txn_str(t)));
      foreach (t.outcomes[i]) $display("    expected %s", outcome_str(t.outcomes[i]));
    end

    // Once the SYNC after a change has ended, a translation it removed may no longer reach memory
    if (ok && t.window >= 0 && (!model.snapshot || model.epoch != t.window)) begin
      outcome_t now_o;
      bit now_ok;
      now_ok = 0;
      for (int old = 0; old <= int'(model.snapshot); old++) begin
        now_o = model.translate(t.va, t.prot, t.write, int'(t.user[5:3]), old[0]);
        if (now_o.fault == FAULT_NONE && now_o.pa == addr) now_ok = 1;
      end
      if (!now_ok)
        tb_error($sformatf("downstream %s addr %010h for %s after the SYNC that removed its translation, now %s",
                           write ? "AW" : "AR", addr, txn_str(t), outcome_str(now_o)));
    end
    if (len != t.len || size != t.size || burst != t.burst || user != t.user)
      tb_error($sformatf("downstream len %0d size %0d burst %0d user %02h for %s", len, size, burst, user,
                         txn_str(t)));

    // Reads behind older writes when AR_AFTER_AW is set
    if (!write && t.ar_after_aw)
      for (int w = 0; w < t.aw_before; w++)
        if (!all_writes[w].issued && !write_may_fault(all_writes[w]))
          tb_error($sformatf("read %s issued before older %s with AR_AFTER_AW set", txn_str(t),
                             txn_str(all_writes[w])));
    if (write) begin
      dw_q.push_back(t);
      b_issued[id].push_back(t);
    end else begin
      rd_issued[id].push_back(t);
    end

    // At most NUM_IDT IDs of a channel have bursts downstream that are not answered upstream
    begin
      int ids;
      ids = 0;
      if (write) begin
        foreach (wr_open[i]) if (wr_open[i].size() != 0 && wr_open[i][0].issued) ids++;
      end else begin
        foreach (rd_open[i]) if (rd_open[i].size() != 0 && rd_open[i][0].issued) ids++;
      end
      if (ids > peak_ids) peak_ids = ids;
      if (ids > NUM_IDT) tb_error($sformatf("%0d IDs have %s bursts downstream, NUM_IDT is %0d", ids,
                                            write ? "write" : "read", NUM_IDT));
    end
  endfunction

  // Record a local error as a fault of the burst's record, or of each record it may have gone to
  function automatic void sb_note_fault(txn_c t);
    int recs[$];
    local_errors++;
    foreach (t.outcomes[i]) if (t.outcomes[i].fault != FAULT_NONE) begin
      int rec;
      rec = t.outcomes[i].global_rec ? 8 : t.outcomes[i].ctx;
      if (!(rec inside {recs})) recs.push_back(rec);
    end
    foreach (recs[r]) begin
      fault_entry_t e;
      e.maybe = recs.size() > 1;
      foreach (t.outcomes[i]) if (t.outcomes[i].fault != FAULT_NONE &&
                                 (t.outcomes[i].global_rec ? 8 : t.outcomes[i].ctx) == recs[r]) begin
        fault_t f;
        f.fault = t.outcomes[i].fault;
        f.stage2 = t.outcomes[i].stage2;
        f.level = t.outcomes[i].level;
        f.write = t.write;
        f.s1walk = t.outcomes[i].s1walk;
        f.stream = int'(t.user[5:3]);
        f.id = t.id;
        f.va = t.va;
        f.ipa = t.outcomes[i].ipa;
        e.alt.push_back(f);
      end
      rec_faults[recs[r]].push_back(e);
    end
  endfunction

  function automatic void sb_close(txn_c t);
    open_count--;
    responses++;
    if (t.write) void'(wr_open[t.id].pop_front());
    else void'(rd_open[t.id].pop_front());
  endfunction

  // Expected image after a write that completed with OKAY
  function automatic void sb_apply_write(txn_c t);
    for (int n = 0; n <= t.len; n++) begin
      u64_t a;
      u64_t base;
      a = beat_addr(u64_t'(t.pa), t.len, t.size, t.burst, n);
      base = a & ~u64_t'(DATA_BYTES - 1);
      for (int b = 0; b < DATA_BYTES; b++)
        if (t.wstrb[n][b]) begin
          u64_t ba;
          u64_t w;
          ba = base + u64_t'(b);
          w = ba >> 3;
          if (!exp_words.exists(w)) begin
            exp_words[w] = 0;
            exp_mask[w] = 0;
          end
          exp_words[w][8*(ba%8)+:8] = t.wdata[n][8*b+:8];
          exp_mask[w][ba%8] = 1'b1;
        end
    end
  endfunction

  // Port trace, with +TRACE
  bit trace;

  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (rst_n && trace) begin
      if (m_awvalid && s_awready) $display("[%0d] up AW id %02h addr %012h len %0d user %02h", cycle, m_awid, m_awaddr, m_awlen, m_awuser);
      if (m_wvalid && s_wready) $display("[%0d] up W last %0b", cycle, m_wlast);
      if (m_arvalid && s_arready) $display("[%0d] up AR id %02h addr %012h len %0d user %02h", cycle, m_arid, m_araddr, m_arlen, m_aruser);
      if (d_awvalid && d_awready) $display("[%0d] down AW id %02h addr %010h len %0d", cycle, d_awid, d_awaddr, d_awlen);
      if (d_wvalid && d_wready) $display("[%0d] down W last %0b", cycle, d_wlast);
      if (d_arvalid && d_arready) $display("[%0d] down AR id %02h addr %010h len %0d", cycle, d_arid, d_araddr, d_arlen);
      if (d_bvalid && d_bready) $display("[%0d] down B id %02h resp %0d", cycle, d_bid, d_bresp);
      if (s_bvalid && m_bready) $display("[%0d] up B id %02h resp %0d", cycle, s_bid, s_bresp);
      if (s_rvalid && m_rready) $display("[%0d] up R id %02h resp %0d last %0b", cycle, s_rid, s_rresp, s_rlast);
      if (w_arvalid && w_arready) $display("[%0d] walk AR id %0d addr %010h", cycle, w_arid, w_araddr);
      if (w_rvalid && w_rready) $display("[%0d] walk R id %0d resp %0d data %016h", cycle, w_rid, w_rresp, w_rdata);
    end
  end

  // Port monitor
  always @(posedge clk) begin
    if (rst_n) begin
      aw_before_cycle = all_writes.size();

      // Upstream requests
      if (m_awvalid && s_awready) begin
        txn_c t;
        t = sb_accept(1, int'(m_awid), u64_t'(m_awaddr), int'(m_awlen), int'(m_awsize), int'(m_awburst),
                      m_awprot, m_awuser);
        wr_open[t.id].push_back(t);
        uw_q.push_back(t);
        all_writes.push_back(t);
      end
      if (m_wvalid && s_wready) begin
        if (uw_q.size() == 0) begin
          tb_error("upstream W beat taken before its AW was accepted");
        end else begin
          txn_c t;
          t = uw_q[0];
          t.wdata.push_back(m_wdata);
          t.wstrb.push_back(m_wstrb);
          if (m_wlast != (t.wdata.size() == t.len + 1))
            tb_error($sformatf("testbench WLAST out of place on %s", txn_str(t)));
          if (t.wdata.size() == t.len + 1) void'(uw_q.pop_front());
        end
      end
      if (m_arvalid && s_arready) begin
        txn_c t;
        t = sb_accept(0, int'(m_arid), u64_t'(m_araddr), int'(m_arlen), int'(m_arsize), int'(m_arburst),
                      m_arprot, m_aruser);
        rd_open[t.id].push_back(t);
      end

      // Walk reads carry the NS bit of the context that owns the table page
      if (w_arvalid && w_arready && pt.owner.exists(u64_t'(w_araddr) >> 12)) begin
        int c;
        c = pt.owner[u64_t'(w_araddr) >> 12];
        if (c >= 0 && w_arprot[1] != model.cfg.ctx[c].ns)
          tb_error($sformatf("walk read %010h with ARPROT %03b, table of context %0d with NS %0b", w_araddr, w_arprot, c,
                             model.cfg.ctx[c].ns));
      end

      // Downstream requests and data
      if (d_awvalid && d_awready)
        sb_down_req(1, int'(d_awid), d_awaddr, int'(d_awlen), int'(d_awsize), int'(d_awburst), d_awprot,
                    d_awuser);
      if (d_wvalid && d_wready) begin
        if (dw_q.size() == 0) begin
          tb_error("downstream W beat with no downstream AW before it");
        end else begin
          txn_c t;
          int k;
          t = dw_q[0];
          k = t.wdown;
          if (k >= t.wdata.size()) tb_error($sformatf("downstream W beat %0d ahead of upstream on %s", k, txn_str(t)));
          else if (d_wdata != t.wdata[k] || d_wstrb != t.wstrb[k])
            tb_error($sformatf("downstream W beat %0d differs from upstream on %s", k, txn_str(t)));
          if (d_wlast != (k == t.len)) tb_error($sformatf("downstream WLAST on beat %0d of %s", k, txn_str(t)));
          t.wdown++;
          if (t.wdown == t.len + 1) void'(dw_q.pop_front());
        end
      end
      if (d_arvalid && d_arready)
        sb_down_req(0, int'(d_arid), d_araddr, int'(d_arlen), int'(d_arsize), int'(d_arburst), d_arprot,
                    d_aruser);

      // Downstream responses
      if (d_rvalid && d_rready) begin
        int id;
        id = int'(d_rid);
        if (!rd_issued.exists(id) || rd_issued[id].size() == 0) begin
          tb_error($sformatf("downstream R id %02h with no read issued", id));
        end else begin
          txn_c t;
          t = rd_issued[id][0];
          t.down_data.push_back(d_rdata);
          t.down_resp.push_back(d_rresp);
          t.down_last.push_back(d_rlast);
          if (d_rlast) void'(rd_issued[id].pop_front());
        end
      end
      if (d_bvalid && d_bready) begin
        int id;
        id = int'(d_bid);
        if (!b_issued.exists(id) || b_issued[id].size() == 0) begin
          tb_error($sformatf("downstream B id %02h with no write issued", id));
        end else begin
          txn_c t;
          t = b_issued[id].pop_front();
          t.b_seen = 1;
          t.b_resp = d_bresp;
        end
      end

      // Upstream responses, in order per ID
      if (s_rvalid && m_rready) begin
        int id;
        id = int'(s_rid);
        if (!rd_open.exists(id) || rd_open[id].size() == 0) begin
          tb_error($sformatf("upstream R id %02h with no read open", id));
        end else begin
          txn_c t;
          int k;
          t = rd_open[id][0];
          k = t.up_beats;
          if (s_rlast != (k == t.len)) tb_error($sformatf("upstream RLAST %0b on beat %0d of %s", s_rlast, k, txn_str(t)));
          if (t.issued) begin
            if (k >= t.down_data.size())
              tb_error($sformatf("upstream R beat %0d before its downstream beat on %s", k, txn_str(t)));
            else if (s_rdata != t.down_data[k] || s_rresp != t.down_resp[k])
              tb_error($sformatf("upstream R beat %0d resp %0d differs from downstream resp %0d on %s", k, s_rresp,
                                 t.down_resp[k], txn_str(t)));
          end else begin
            if (k == 0) refresh(t);
            if (k == 0 && t.ar_after_aw)
              for (int w = 0; w < t.aw_before; w++)
                if (!all_writes[w].issued && !write_may_fault(all_writes[w]))
                  tb_error($sformatf("faulting read %s answered before older %s with AR_AFTER_AW set", txn_str(t),
                                     txn_str(all_writes[w])));
            if (!may_fault(t)) begin
              tb_error($sformatf("local R beat resp %0d on %s, expected %s", s_rresp, txn_str(t),
                                 outcome_str(t.outcomes[0])));
            end
            if (s_rresp != 2'b10 || s_rdata != '0)
              tb_error($sformatf("local R beat %0d resp %0d data nonzero %0b on %s", k, s_rresp, s_rdata != '0,
                                 txn_str(t)));
          end
          t.up_beats++;
          if (s_rlast || t.up_beats == t.len + 1) begin
            if (!t.issued) sb_note_fault(t);
            sb_close(t);
          end
        end
      end
      if (s_bvalid && m_bready) begin
        int id;
        id = int'(s_bid);
        if (!wr_open.exists(id) || wr_open[id].size() == 0) begin
          tb_error($sformatf("upstream B id %02h with no write open", id));
        end else begin
          txn_c t;
          t = wr_open[id][0];
          if (t.issued) begin
            if (!t.b_seen) tb_error($sformatf("upstream B before downstream B on %s", txn_str(t)));
            else if (s_bresp != t.b_resp)
              tb_error($sformatf("upstream BRESP %0d, downstream %0d on %s", s_bresp, t.b_resp, txn_str(t)));
            if (t.b_seen && t.b_resp == 2'b00) sb_apply_write(t);
          end else begin
            refresh(t);
            if (!may_fault(t))
              tb_error($sformatf("local B resp %0d on %s, expected %s", s_bresp, txn_str(t), outcome_str(t.outcomes[0])));
            if (s_bresp != 2'b10) tb_error($sformatf("local B resp %0d on %s", s_bresp, txn_str(t)));
            if (t.wdata.size() != t.len + 1)
              tb_error($sformatf("local B after %0d of %0d W beats on %s", t.wdata.size(), t.len + 1, txn_str(t)));
            sb_note_fault(t);
          end
          sb_close(t);
        end
      end
    end
  end

  // Compare the downstream memory with the expected image
  function automatic void check_image();
    int bad;
    int words;
    bad = 0;
    words = 0;
    foreach (exp_words[w]) begin
      words++;
      for (int b = 0; b < 8; b++)
        if (exp_mask[w][b] && image_byte((w << 3) + u64_t'(b)) != exp_words[w][8*b+:8]) begin
          if (bad < 8) tb_error($sformatf("memory byte %010h is %02h, expected %02h", (w << 3) + b,
                                          image_byte((w << 3) + u64_t'(b)), exp_words[w][8*b+:8]));
          bad++;
        end
    end
    if (track_written) foreach (mem.written[w])
      for (int b = 0; b < 8; b++)
        if (mem.written[w][b] && !(exp_mask.exists(w) && exp_mask[w][b])) begin
          if (bad < 8) tb_error($sformatf("memory byte %010h written without a completed write to it", (w << 3) + b));
          bad++;
        end
    if (bad != 0) tb_error($sformatf("memory image: %0d bad bytes", bad));
    $display("[%0d] memory image: %0d words compared, %0d bad bytes", cycle, words, bad);
  endfunction

  // Every accepted burst answered once
  function automatic void end_checks();
    foreach (rd_open[id])
      for (int i = 0; i < rd_open[id].size(); i++) tb_error($sformatf("no response for %s", txn_str(rd_open[id][i])));
    foreach (wr_open[id])
      for (int i = 0; i < wr_open[id].size(); i++) tb_error($sformatf("no response for %s", txn_str(wr_open[id][i])));
    if (uw_q.size() != 0) tb_error($sformatf("%0d writes still short of W beats", uw_q.size()));
    if (dw_q.size() != 0) tb_error($sformatf("%0d downstream writes still short of W beats", dw_q.size()));
    check_image();
  endfunction

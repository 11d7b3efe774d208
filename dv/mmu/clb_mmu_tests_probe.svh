// Probe tests

  // Cycle of the last walk R beat, the last APB access, the last SYNC write and the last downstream AR
  longint probe_walk_r_cycle;
  longint probe_apb_cycle;
  longint probe_sync_cycle;
  longint probe_down_ar_cycle[int];
  longint probe_down_aw_cycle[int];
  longint probe_up_r_cycle[int];
  int     probe_sync_exact;

  // Walk reads in issue order, each with the number of reads outstanding when it was issued
  typedef struct {
    u64_t addr;
    int   busy;
  } probe_walk_t;

  probe_walk_t probe_walk_log[$];
  bit          probe_walk_log_on;
  int          probe_walk_busy;
  bit     probe_log_on;
  u64_t   probe_ar_log[$];
  u64_t   probe_aw_log[$];

  initial probe_sync_exact = 0;
  initial probe_walk_log_on = 0;
  initial probe_walk_busy = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_walk_busy = 0;
    end else begin
      if (w_arvalid && w_arready) begin
        if (probe_walk_log_on) probe_walk_log.push_back('{u64_t'(w_araddr), probe_walk_busy});
        probe_walk_busy++;
      end
      if (w_rvalid && w_rready) probe_walk_busy--;
    end
  end
  initial probe_log_on = 0;

  // Downstream address of each request, in issue order
  always @(posedge clk) begin
    if (rst_n && probe_log_on && d_arvalid && d_arready) probe_ar_log.push_back(u64_t'(d_araddr));
    if (rst_n && probe_log_on && d_awvalid && d_awready) probe_aw_log.push_back(u64_t'(d_awaddr));
  end

  always @(posedge clk) begin
    if (rst_n && w_rvalid && w_rready) probe_walk_r_cycle <= cycle;
    if (rst_n && psel && penable && pready) probe_apb_cycle <= cycle;
    if (rst_n && psel && penable && pready && pwrite && paddr == 12'h004) begin
      probe_sync_cycle <= cycle;
      probe_sync_exact <= probe_sync_exact + int'(m_arvalid && s_arready) + int'(m_awvalid && s_awready);
    end
    if (rst_n && d_arvalid && d_arready) probe_down_ar_cycle[int'(d_arid)] = cycle;
    if (rst_n && d_awvalid && d_awready) probe_down_aw_cycle[int'(d_awid)] = cycle;
    if (rst_n && s_rvalid && m_rready && s_rlast) probe_up_r_cycle[int'(s_rid)] = cycle;
  end

  function automatic bit [11:0] probe_rec_base(int rec);
    return (rec == 8) ? 12'h080 : ctx_reg(rec, 12'h20);
  endfunction

  // Fixed walk latency
  function automatic void probe_walk_latency(int cycles);
    u_walk.lat_min = cycles;
    u_walk.lat_max = cycles;
  endfunction

  // Stage-1 context of 4 KB pages over a window
  task automatic probe_s1(int c, int stream, u64_t va, u64_t pa, u64_t bytes, bit pf_en = 0, int t0sz = 16);
    pt.tables[c] = '{default: 0};
    void'(pt.new_s1(c, t0sz));
    map_window(c, va, pa, 0, bytes, PAGE_4K, PAGE_4K);
    set_ctx(c, 1, pf_en);
    set_stream(stream, 1, c);
  endtask

  // Nested context with its stage-1 tables in 4 KB stage-2 pages. The builder keeps that mode afterwards,
  // because a later table of the context must not be placed in a 2 MB stage-2 block over those pages.
  task automatic probe_nested(int c, int stream, u64_t va, u64_t ipa, u64_t pa, u64_t bytes, page_size_e s1,
                              page_size_e s2);
    pt.tables[c] = '{default: 0};
    pt.tbl_block = 0;
    void'(pt.new_s2(c, 24, 1));
    void'(pt.new_s1(c, 16));
    map_window(c, va, ipa, pa, bytes, s1, s2);
    set_ctx(c);
    set_stream(stream, 1, c);
  endtask

  task automatic probe_read_record(int rec, bit ns, output bit [31:0] fsr, output u64_t va, output bit [39:0] ipa);
    bit [31:0] v0;
    bit [31:0] v1;
    bit [31:0] v2;
    bit [31:0] v3;
    bit [31:0] v4;
    bit [11:0] base;
    base = probe_rec_base(rec);
    apb_read(base, ns, v0);
    apb_read(base + 12'h4, ns, v1);
    apb_read(base + 12'h8, ns, v2);
    apb_read(base + 12'hC, ns, v3);
    apb_read(base + 12'h10, ns, v4);
    fsr = v0;
    va = {v2[15:0], v1};
    ipa = {v4[7:0], v3};
  endtask

  task automatic probe_clear(int rec);
    reg_write(probe_rec_base(rec), 32'h1);
    rec_faults[rec].delete();
  endtask

  // Wait until the master has handed over every queued request
  task automatic probe_wait_accepted();
    while (u_axi.ar_q.size() != 0 || u_axi.aw_q.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  // Find an open burst by its VA
  function automatic txn_c probe_find(bit write, int id, u64_t va);
    if (write && wr_open.exists(id)) begin
      for (int i = 0; i < wr_open[id].size(); i++) if (wr_open[id][i].va == va) return wr_open[id][i];
    end
    if (!write && rd_open.exists(id)) begin
      for (int i = 0; i < rd_open[id].size(); i++) if (rd_open[id][i].va == va) return rd_open[id][i];
    end
    return null;
  endfunction

  // A burst that was looked up after an invalidation took effect uses the tables as they are now
  function automatic void probe_expect_current(txn_c held[$], string what);
    foreach (held[i]) begin
      outcome_t o;
      o = model.translate(held[i].va, held[i].prot, held[i].write, int'(held[i].user[5:3]), 0);
      if (!held[i].issued) continue;
      if (o.fault != FAULT_NONE || o.pa != held[i].pa)
        tb_error($sformatf("%s: %s went downstream at PA %010h, the tables give %s", what, txn_str(held[i]), held[i].pa,
                           outcome_str(o)));
    end
  endfunction

  // The stream table is read when a burst is accepted. A burst queued before a switch keeps its context,
  // and one accepted after the switch uses the new one, with no SYNC in between.
  task automatic test_probe_stream_switch_at_accept();
    u64_t va;
    int cur;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    for (int c = 0; c < 2; c++) probe_s1(c, c, va, plan_pa(c, 1), 64'h10000);

    // Warm both contexts on pages 0 to 3
    for (int p = 0; p < 4; p++) begin
      rd(p, va + u64_t'(p) * 64'h1000, 1, 0);
      rd(p + 4, va + u64_t'(p) * 64'h1000, 1, 1);
    end
    wait_idle();
    set_stream(1, 0, 0);
    cur = 0;

    for (int round = 0; round < 8; round++) begin
      int nxt;
      int kind;
      u64_t miss;
      txn_c queued_rd;
      txn_c queued_wr;
      txn_c later[$];
      nxt = 1 - cur;
      kind = round % 4;

      // Switch while idle, then use the stream at once
      set_stream(0, 1, nxt);
      rd(1, va + 64'h40 + u64_t'(round) * 64'h40, 1, 0);
      wr(2, va + 64'h1000 + u64_t'(round) * 64'h80, 1, 0);
      wait_idle();
      cur = nxt;
      nxt = 1 - cur;

      // Queue hits behind misses of their own ID and order, then switch
      probe_walk_latency(150);
      miss = va + u64_t'(4 + round) * 64'h1000;
      rd(1, miss + 64'h40, 1, 0);
      rd(1, va + 64'h2000 + u64_t'(round) * 64'h40, 1, 0);
      wr(2, miss + 64'h800, 1, 0);
      wr(3, va + 64'h3000 + u64_t'(round) * 64'h80, 1, 0);
      probe_wait_accepted();
      repeat (10) @(posedge clk);
      queued_rd = probe_find(0, 1, va + 64'h2000 + u64_t'(round) * 64'h40);
      queued_wr = probe_find(1, 3, va + 64'h3000 + u64_t'(round) * 64'h80);
      if (queued_rd == null || queued_rd.issued || queued_wr == null || queued_wr.issued)
        tb_error($sformatf("round %0d: the hits behind the misses were not held in their queues", round));
      // CTRL is not among the registers read at acceptance, so the held bursts may take either side of an
      // ENABLE change, while the bursts accepted after it must bypass
      case (kind)
        0, 1: set_stream(0, 1, nxt);
        2: set_stream(0, 0, nxt);
        default: begin
          model.begin_change();
          set_ctrl(0);
        end
      endcase

      // Bursts accepted after the write see the new entry
      rd(4, va + 64'h80 + u64_t'(round) * 64'h40, 1, 0);
      wr(5, va + 64'h1800 + u64_t'(round) * 64'h80, 1, 0);
      probe_wait_accepted();
      later.delete();
      later.push_back(probe_find(0, 4, va + 64'h80 + u64_t'(round) * 64'h40));
      later.push_back(probe_find(1, 5, va + 64'h1800 + u64_t'(round) * 64'h80));
      wait_idle();
      if (kind == 3) begin
        foreach (later[i])
          if (later[i] == null || u64_t'(later[i].pa) != later[i].va)
            tb_error($sformatf("round %0d: a burst accepted after ENABLE was cleared did not bypass", round));
        sync_wait();
      end
      progress($sformatf("round %0d, %s with hits queued", round,
                         kind < 2 ? "stream switched" : kind == 2 ? "stream made invalid" : "translation disabled"));
      probe_walk_latency(10);
      if (kind == 2) begin
        check_record(8);
        set_stream(0, 1, nxt);
      end
      if (kind == 3) set_ctrl(1);
      else cur = nxt;
    end
    check_all_records();
  endtask

  // A fault that meets a clear of its record, swept over the offset between them, leaves the record empty
  // or holding the new fault alone. A read and a write that fault together both count.
  task automatic test_probe_fault_record_clear_race();
    short_latency();
    set_ctrl(1);
    pt.tables[7] = '{default: 0};
    set_ctx(7);
    set_stream(6, 1, 7);
    for (int k = 0; k < 2; k++) begin
      int rec;
      int stream;
      int seen_new;
      int seen_empty;
      u64_t base_va;
      fault_e kind;
      rec = k ? 7 : 8;
      stream = k ? 6 : 5;
      kind = k ? FAULT_ADDR_SIZE : FAULT_STREAM;
      base_va = k ? 64'h8000_0000_0000 : plan_pa(0, 0);
      seen_new = 0;
      seen_empty = 0;
      for (int d = 0; d < 24; d++) begin
        bit [31:0] fsr;
        u64_t va;
        u64_t new_va;
        bit [39:0] ipa;
        rd(1, base_va, 1, stream);
        wait_idle();
        new_va = base_va + 64'h1000 + u64_t'(d) * 64'h40;
        fork
          rd(2, new_va, 1, stream);
          begin
            repeat (d) @(posedge clk);
            reg_write(probe_rec_base(rec), 32'h1);
          end
        join
        wait_idle();
        probe_read_record(rec, 0, fsr, va, ipa);
        if (!fsr[0]) begin
          seen_empty++;
        end else if (fsr[1] || va != new_va || fsr[4:2] != 3'(kind) || fsr[5] || fsr[7:6] != 0 || fsr[8] ||
                     fsr[12:10] != 3'(stream) || fsr[23:16] != 8'h02) begin
          tb_error($sformatf("record %0d after a clear %0d cycles after a fault was sent: FSR %08h VA %012h, expected empty or the new fault at %012h alone",
                             rec, d, fsr, va, new_va));
        end else begin
          seen_new++;
        end
        if (fsr[0]) reg_write(probe_rec_base(rec), 32'h1);
        rec_faults[rec].delete();
      end
      $display("[%0d] record %0d: clear before the new fault %0d times, after it %0d times", cycle, rec, seen_new,
               seen_empty);
      if (seen_new == 0 || seen_empty == 0) tb_error($sformatf("record %0d: the sweep did not cross the fault", rec));

      // A read and a write faulting into one record a few cycles apart
      for (int skew = -2; skew <= 2; skew++) begin
        bit [31:0] fsr;
        u64_t va;
        bit [39:0] ipa;
        u64_t rd_va;
        u64_t wr_va;
        longint ar_at;
        longint aw_at;
        rd_va = base_va + 64'h3000 + u64_t'(skew + 2) * 64'h40;
        wr_va = base_va + 64'h4000 + u64_t'(skew + 2) * 64'h40;
        fork
          begin
            if (skew < 0) repeat (-skew) @(posedge clk);
            rd(3, rd_va, 1, stream);
          end
          begin
            if (skew > 0) repeat (skew) @(posedge clk);
            wr(4, wr_va, 1, stream);
          end
          begin
            do @(posedge clk); while (!(m_arvalid && s_arready));
            ar_at = cycle;
          end
          begin
            do @(posedge clk); while (!(m_awvalid && s_awready));
            aw_at = cycle;
          end
        join
        wait_idle();
        probe_read_record(rec, 0, fsr, va, ipa);
        if (!fsr[0] || !fsr[1] || !(va == rd_va || va == wr_va))
          tb_error($sformatf("record %0d after a read and a write fault: FSR %08h VA %012h, expected VALID, MULTI and one of them",
                             rec, fsr, va));
        $display("[%0d] record %0d: read accepted at %0d, write at %0d, the %s was recorded", cycle, rec, ar_at, aw_at,
                 va == rd_va ? "read" : "write");
        if (fsr[0]) reg_write(probe_rec_base(rec), 32'h1);
        rec_faults[rec].delete();
      end
    end
  endtask

  // Second misses on one page, swept across the end of the first one's walk. The page is then moved and
  // invalidated, and after the SYNC only the new translation may be used.
  task automatic test_probe_join_at_walk_end();
    u64_t va[2];
    u64_t ipa;
    probe_walk_latency(10);
    u_slave.lat_min = 2;
    u_slave.lat_max = 6;
    set_ctrl(1);
    va[0] = plan_va(0, 0);
    va[1] = plan_va(1, 0);
    ipa = plan_ipa(1, 0);
    probe_s1(0, 0, va[0], plan_pa(0, 1), 64'h10000);
    probe_nested(1, 1, va[1], ipa, plan_pa(1, 1), 64'h10000, PAGE_4K, PAGE_4K);
    for (int s = 0; s < 2; s++) begin
      int walk_end;

      // Measure when a lone cold miss ends its walk, then sweep the second miss across that cycle
      cold();
      begin
        longint start;
        start = cycle;
        rd(0, va[s] + 64'hF000, 1, s);
        wait_idle();
        walk_end = int'(probe_walk_r_cycle - start);
      end
      $display("[%0d] %s context: a cold walk ends %0d cycles after its miss is queued", cycle, s ? "nested" : "stage-1",
               walk_end);
      for (int d = 0; d < 32; d++) begin
        int delay;
        int p;
        u64_t page;
        delay = walk_end - 16 + d;
        p = d % 15;
        page = va[s] + u64_t'(p) * 64'h1000;
        cold();
        fork
          rd(0, page, 1, s);
          begin
            repeat (delay) @(posedge clk);
            if (d % 4 < 2) rd(1, page + 64'h40, 1, s);
            else wr(1, page + 64'h800, 1, s);
          end
        join
        wait_idle();

        model.begin_change();
        if (s == 0) begin
          pt.map_s1(0, page, plan_pa(0, 2) + u64_t'(d) * 64'h1000, PAGE_4K);
          invalidate((d % 2) ? INV_VA : INV_CTX, 0, page);
        end else begin
          pt.map_s2(1, ipa + u64_t'(p) * 64'h1000, plan_pa(1, 2) + u64_t'(d) * 64'h1000, PAGE_4K);
          invalidate((d % 2) ? INV_IPA : INV_ALL, 1, ipa + u64_t'(p) * 64'h1000);
        end
        sync_wait();
        rd(2, page + 64'h80, 1, s);
        wr(3, page + 64'hC00, 1, s);
        wait_idle();
        if (d % 8 == 7) progress($sformatf("%s context, second miss up to %0d cycles after the first",
                                             s ? "nested" : "stage-1", delay));
      end
    end
  endtask

  // An invalidation written at each cycle around the end of a walk. A stale walk fills neither the TLB nor
  // the walk cache, so after the SYNC only the new translation may be used.
  task automatic test_probe_inv_at_walk_end();
    u64_t va[2];
    u64_t ipa;
    probe_walk_latency(10);
    u_slave.lat_min = 2;
    u_slave.lat_max = 6;
    set_ctrl(1);
    va[0] = plan_va(0, 0);
    va[1] = plan_va(1, 0);
    ipa = plan_ipa(1, 0);
    probe_s1(0, 0, va[0], plan_pa(0, 1), 64'h10000);
    probe_nested(1, 1, va[1], ipa, plan_pa(1, 1), 64'h10000, PAGE_4K, PAGE_4K);
    for (int s = 0; s < 2; s++) begin
      int walk_end;

      // Measure when a lone cold miss ends its walk, then sweep the command across that cycle
      cold();
      begin
        longint start;
        start = cycle;
        rd(0, va[s] + 64'hF000, 1, s);
        wait_idle();
        walk_end = int'(probe_walk_r_cycle - start);
      end
      $display("[%0d] %s context: a cold walk ends %0d cycles after its miss is queued", cycle, s ? "nested" : "stage-1",
               walk_end);
      for (int d = 0; d < 40; d++) begin
        int delay;
        int p;
        txn_c after_cmd[$];
        inv_kind_e kind;
        u64_t page;
        u64_t addr;
        delay = walk_end - 24 + d;
        p = d % 15;
        page = va[s] + u64_t'(p) * 64'h1000;
        addr = s ? ipa + u64_t'(p) * 64'h1000 : page;
        if (s == 0) kind = inv_kind_e'(2'(d % 4));
        else kind = (d % 3 == 0) ? INV_ALL : (d % 3 == 1) ? INV_CTX : INV_IPA;
        cold();
        reg_write(12'h010, 32'(addr) & 32'hFFFF_F000);
        reg_write(12'h014, 32'(addr >> 32) & 32'hFFFF);
        rd(0, page, 1, s);
        repeat (delay) @(posedge clk);
        // Odd stage-1 rounds move the whole level-3 table, so that a stale walk cache entry would be seen
        model.begin_change();
        if (s == 0 && d % 2 == 1) begin
          u64_t slot;
          u64_t old_table;
          u64_t new_table;
          slot = pt.s1_slot(0, page, 2, 0);
          old_table = mem.peek(slot) & 64'h0000_00FF_FFFF_F000;
          new_table = pt.alloc_s1_table(0);
          for (int i = 0; i < 512; i++) mem.poke(new_table + u64_t'(8 * i), mem.peek(old_table + u64_t'(8 * i)));
          mem.poke(new_table + ((page >> 12) & 64'h1FF) * 8,
                   pt.s1_leaf(plan_pa(0, 2) + u64_t'(d) * 64'h1000, 3, 2'b01, 0, 0, 1));
          mem.poke(slot, pt.table_desc(new_table));
        end else if (s == 0) begin
          pt.map_s1(0, page, plan_pa(0, 2) + u64_t'(d) * 64'h1000, PAGE_4K);
        end else begin
          pt.map_s2(1, addr, plan_pa(1, 2) + u64_t'(d) * 64'h1000, PAGE_4K);
        end
        reg_write(12'h00C, {25'h0, 3'(s), 2'h0, 2'(kind)});

        // A miss after the command joins no stale walk and sees the new tables
        rd(1, page + 64'h40, 1, s);
        probe_wait_accepted();
        after_cmd.delete();
        after_cmd.push_back(probe_find(0, 1, page + 64'h40));
        sync_wait();
        probe_expect_current(after_cmd, $sformatf("read accepted after an invalidation %0d cycles into a walk", delay));
        rd(2, page + 64'h80, 1, s);
        wr(3, page + 64'hC00, 1, s);
        wait_idle();
        if (d % 8 == 7) progress($sformatf("%s context, invalidation up to %0d cycles after the miss",
                                             s ? "nested" : "stage-1", delay));
      end
    end
  endtask

  // Faults are never cached, so once the descriptor is fixed in memory the next access walks again and
  // passes with no invalidation
  task automatic test_probe_fault_not_cached();
    u64_t va;
    u64_t f;
    u64_t v1;
    u64_t ipa1;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h4000);
    map_pass_page(0);

    // Invalid leaf, then fixed
    f = va + 64'h10000;
    fault_both("leaf invalid", 0, 0, f, 3'b011, FAULT_TRANSLATION, 0, 3);
    pt.map_s1(0, f, plan_pa(0, 2), PAGE_4K);
    rd(1, f + 64'h40, 2);
    wr(2, f + 64'h400, 2);
    wait_idle();

    // No level-3 table, then one made
    f = va + 64'h40_0000;
    fault_both("level-2 descriptor invalid", 0, 0, f, 3'b011, FAULT_TRANSLATION, 0, 2);
    pt.map_s1(0, f, plan_pa(0, 2) + 64'h1000, PAGE_4K);
    rd(1, f + 64'h40, 2);
    wr(2, f + 64'h400, 2);
    wait_idle();

    // Access flag clear, then set
    f = va + 64'h11000;
    pt.map_s1(0, f, plan_pa(0, 2) + 64'h2000, PAGE_4K, 2'b01, 0, 0, 0);
    fault_both("access flag clear", 0, 0, f, 3'b011, FAULT_ACCESS, 0, 3);
    pt.map_s1(0, f, plan_pa(0, 2) + 64'h2000, PAGE_4K);
    rd(1, f + 64'h40, 2);
    wr(2, f + 64'h400, 2);
    wait_idle();

    // Read-only page in the TLB, a refused write, then the page made writable
    f = va + 64'h12000;
    pt.map_s1(0, f, plan_pa(0, 2) + 64'h3000, PAGE_4K, 2'b11);
    rd(1, f, 2);
    wait_idle();
    fault_case("write to a read-only page held in the TLB", 0, 0, f + 64'h200, 1, 3'b011, FAULT_PERMISSION, 0, 3);
    pt.map_s1(0, f, plan_pa(0, 2) + 64'h3000, PAGE_4K, 2'b01);
    wr(2, f + 64'h400, 2);
    rd(1, f + 64'h40, 2);
    wait_idle();

    // Both TLB forms of that page go with one VA invalidation
    model.begin_change();
    pt.map_s1(0, f, plan_pa(0, 2) + 64'h4000, PAGE_4K, 2'b01);
    invalidate(INV_VA, 0, f);
    sync_wait();
    rd(1, f + 64'h80, 2);
    wr(2, f + 64'h600, 2);
    wait_idle();

    // Walk-port error, then a clean read
    f = va + 64'h13000;
    pt.map_s1(0, f, plan_pa(0, 2) + 64'h5000, PAGE_4K);
    mem.walk_err[pt.s1_slot(0, f, 3, 0) >> 3] = 2'b10;
    fault_both("walk read error", 0, 0, f, 3'b011, FAULT_EXTERNAL, 0, 3);
    mem.walk_err.delete(pt.s1_slot(0, f, 3, 0) >> 3);
    rd(1, f + 64'h40, 2);
    wr(2, f + 64'h400, 2);
    wait_idle();

    // Nested final IPA unmapped, then mapped, then read-only at stage 2 and writable
    v1 = plan_va(1, 0);
    ipa1 = plan_ipa(1, 0);
    probe_nested(1, 1, v1, ipa1, plan_pa(1, 0), 64'h2000, PAGE_4K, PAGE_4K);
    map_pass_page(1);
    pt.map_s1(1, v1 + 64'h2000, ipa1 + 64'h2000, PAGE_4K);
    fault_both("nested final IPA unmapped", 1, 1, v1 + 64'h2000, 3'b011, FAULT_TRANSLATION, 1, 3);
    pt.map_s2(1, ipa1 + 64'h2000, plan_pa(1, 0) + 64'h2000, PAGE_4K, 2'b01);
    fault_case("nested write to a stage-2 read-only page", 1, 1, v1 + 64'h2000, 1, 3'b011, FAULT_PERMISSION, 1, 3);

    // The refused walk may have cached the read-only stage-2 leaf, so this change needs an invalidation
    model.begin_change();
    pt.map_s2(1, ipa1 + 64'h2000, plan_pa(1, 0) + 64'h2000, PAGE_4K, 2'b11);
    invalidate(INV_IPA, 1, ipa1 + 64'h2000);
    sync_wait();
    wr(2, v1 + 64'h2400, 2, 1);
    rd(1, v1 + 64'h2040, 2, 1);
    wait_idle();

    // Nested, a stage-1 table page unmapped at stage 2, then mapped
    begin
      u64_t table_ipa;
      u64_t leaf_pa;
      u64_t good;
      table_ipa = pt.s1_slot_ipa(1, v1, 3);
      leaf_pa = pt.s2_slot(1, table_ipa, 3, 0);
      good = mem.peek(leaf_pa);
      mem.poke(leaf_pa, 0);
      cold();
      fault_both("nested stage-1 table page unmapped", 1, 1, v1, 3'b011, FAULT_TRANSLATION, 1, 3, 1);
      mem.poke(leaf_pa, good);
      rd(1, v1 + 64'h40, 2, 1);
      wr(2, v1 + 64'h400, 2, 1);
      wait_idle();
    end
    check_all_records();
  endtask

  // A demand miss that joins a prefetch of a faulting page makes it a demand walk, so the fault is answered
  // and recorded. No prefetch goes past the top of a 48-bit VA or a 40-bit IPA.
  task automatic test_probe_prefetch_join_fault();
    int delays[8] = '{0, 20, 60, 100, 130, 170, 220, 280};
    u64_t va;
    u64_t warm;
    set_ctrl(1);
    va = plan_va(0, 0);
    warm = va + 64'h1F_0000;
    pt.tables[0] = '{default: 0};
    void'(pt.new_s1(0, 16));
    pt.map_s1(0, warm, plan_pa(0, 1), PAGE_4K);
    for (int r = 0; r < 8; r++) pt.map_s1(0, va + u64_t'(2 * r) * 64'h1000, plan_pa(0, 1) + u64_t'(r + 1) * 64'h1000,
                                         PAGE_4K);
    set_ctx(0, 1, 0);
    set_stream(0, 1, 0);
    for (int r = 0; r < 8; r++) begin
      u64_t page;
      page = va + u64_t'(2 * r) * 64'h1000;
      probe_walk_latency(10);
      set_ctx(0, 1, 0);
      cold();
      rd(0, warm, 1);
      wait_idle();
      set_ctx(0, 1, 1);
      probe_walk_latency(100);
      rd(0, page, 1);
      while (!(m_arvalid && s_arready)) @(posedge clk);
      repeat (delays[r]) @(posedge clk);
      if (r % 2) wr(1, page + 64'h1800, 1);
      else rd(1, page + 64'h1040, 1);
      wait_idle();
      if (rec_faults[0].size() != 1) tb_error($sformatf("round %0d: %0d faults seen, expected 1", r, rec_faults[0].size()));
      $display("[%0d] demand %s of the faulting next page %0d cycles after the miss", cycle, (r % 2) ? "write" : "read",
               delays[r]);
      check_record(0, 1);
    end

    // A walk-port error on the prefetched page, recorded only when a demand joins
    for (int r = 0; r < 4; r++) begin
      u64_t page;
      u64_t slot;
      page = va + u64_t'(32 + 2 * r) * 64'h1000;
      pt.map_s1(0, page, plan_pa(0, 2), PAGE_4K);
      pt.map_s1(0, page + 64'h1000, plan_pa(0, 2) + 64'h1000, PAGE_4K);
      slot = pt.s1_slot(0, page + 64'h1000, 3, 0);
      mem.walk_err[slot >> 3] = (r % 2) ? 2'b11 : 2'b10;
      probe_walk_latency(10);
      set_ctx(0, 1, 0);
      cold();
      rd(0, warm, 1);
      wait_idle();
      set_ctx(0, 1, 1);
      probe_walk_latency(100);
      rd(0, page, 1);
      while (!(m_arvalid && s_arready)) @(posedge clk);
      repeat (r < 2 ? 30 : 0) @(posedge clk);
      if (r < 2) rd(1, page + 64'h1040, 1);
      wait_idle();
      repeat (300) @(posedge clk);
      if (rec_faults[0].size() != (r < 2 ? 1 : 0))
        tb_error($sformatf("walk error round %0d: %0d faults seen", r, rec_faults[0].size()));
      $display("[%0d] walk error on the prefetched page, %s", cycle, r < 2 ? "a demand joined" : "no demand");
      check_record(0, 1);
      mem.walk_err.delete(slot >> 3);
    end

    // Top of the VA and IPA ranges
    probe_walk_latency(10);
    for (int k = 0; k < 2; k++) begin
      int start_reads;
      u64_t top;
      pt.tables[2] = '{default: 0};
      if (k == 0) begin
        void'(pt.new_s1(2, 16));
        top = 64'hFFFF_FFFF_F000;
        pt.map_s1(2, top, plan_pa(2, 0), PAGE_4K);
      end else begin
        void'(pt.new_s2(2, 24, 1));
        top = 64'hFF_FFFF_F000;
        pt.map_s2(2, top, plan_pa(2, 0), PAGE_4K);
      end
      set_ctx(2, 1, 1);
      set_stream(2, 1, 2);
      cold();
      start_reads = u_walk.reads;
      rd(0, top + 64'h40, 2, 2);
      wait_idle();
      repeat (400) @(posedge clk);
      $display("[%0d] top page of the %s range: %0d walk reads", cycle, k ? "40-bit IPA" : "48-bit VA",
               u_walk.reads - start_reads);
      if (u_walk.reads - start_reads != 4 - k)
        tb_error($sformatf("a miss on the top page made %0d walk reads, its own walk needs %0d",
                           u_walk.reads - start_reads, 4 - k));
    end
    check_all_records();
  endtask

  // 256-beat bursts, passing and faulting, with translation and with it disabled
  task automatic test_probe_long_bursts();
    u64_t base;
    short_latency();
    u_axi.r_backpressure = 20;
    u_axi.b_backpressure = 20;
    u_slave.r_gap = 10;
    probe_s1(0, 0, plan_va(0, 0), plan_pa(0, 1), 64'h8000);
    for (int k = 0; k < 3; k++) begin
      if (k != 1) begin
        // The third pass sends W data ahead of its AW and keeps reads behind older writes
        set_ctrl(1, k == 2);
        u_axi.w_early = (k == 2);
        base = plan_va(0, 0) + ((k == 2) ? 64'h8000_0000 : 64'h0);
        if (k == 2) begin
          probe_s1(0, 0, base, plan_pa(0, 3), 64'h8000);
          cold();
        end
      end else begin
        set_ctrl(0);
        base = plan_pa(0, 2);
      end
      axi_read(1, base, 255, 4, 1, 3'b011, 0);
      axi_write(2, base + 64'h1000, 255, 4, 1, 3'b011, 0, 1);
      axi_read(3, base + 64'h2100, 255, 0, 1, 3'b011, 0);
      axi_write(4, base + 64'h2300, 255, 0, 1, 3'b011, 0, 0);
      axi_read(7, base + 64'h3FE0, 15, MAX_SIZE, 2, 3'b011, 0);
      axi_write(7, base + 64'h3F00, 15, MAX_SIZE, 2, 3'b011, 0, 1);
      axi_read(8, base + 64'h3E00, 15, 0, 0, 3'b011, 0);
      axi_write(9, base + 64'h5000, 15, MAX_SIZE, 0, 3'b011, 0, 1);

      // Faulting 256-beat bursts, then passing ones on the same IDs
      if (k != 1) begin
        axi_read(5, base + 64'h10000, 255, 4, 1, 3'b011, 0);
        axi_write(6, base + 64'h11000, 255, 4, 1, 3'b011, 0);
      end else begin
        axi_read(5, 64'h0100_0000_0000 | base, 255, 4, 1, 3'b011, 0);
        axi_write(6, 64'h0100_0000_1000 | base, 255, 4, 1, 3'b011, 0);
      end
      rd(5, base + 64'h6000, 2);
      wr(6, base + 64'h6800, 2);
      wait_idle();
      progress($sformatf("256-beat bursts with translation %s%s", k == 1 ? "disabled" : "enabled",
                         k == 2 ? ", W ahead of AW and AR_AFTER_AW set" : ""));
      check_all_records();
    end
  endtask

  // IDs that differ only in their upper bits, read and write on one ID value, faults back to back on one ID
  task automatic test_probe_id_values();
    bit [7:0] ids[10] = '{8'h05, 8'h85, 8'h45, 8'hC5, 8'h0A, 8'h8A, 8'hFF, 8'h7F, 8'h80, 8'h00};
    u64_t va;
    u64_t bad;
    short_latency();
    u_axi.r_backpressure = 50;
    u_axi.b_backpressure = 50;
    u_walk.lat_min = 10;
    u_walk.lat_max = 60;
    set_ctrl(1);
    va = plan_va(0, 0);
    bad = va + 64'h10000;
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h8000);

    // One fault, on a high ID, recorded exactly
    axi_read(8'hA5, bad, 1, MAX_SIZE, 1, 3'b011, 0);
    wait_idle();
    check_record(0, 1);

    // Back-to-back faults and passes on one ID value, on both channels at once
    for (int i = 0; i < 10; i++) begin
      int id;
      id = int'(ids[i]);
      rd(id, bad + u64_t'(i) * 64'h40, 1, 5);
      rd(id, bad + u64_t'(i) * 64'h40, 1);
      rd(id, va + u64_t'(i) * 64'h100, 2);
      rd(id, bad + u64_t'(i) * 64'h1000, 1);
      wr(id, bad + u64_t'(i) * 64'h40, 1, 5);
      wr(id, va + 64'h2000 + u64_t'(i) * 64'h100, 2);
      wr(id, bad + u64_t'(i) * 64'h1000, 1);
      wr(id, va + 64'h2000 + u64_t'(i) * 64'h100 + 64'h80, 2);
    end
    wait_idle();
    progress("faults back to back on ten IDs");
    check_all_records();

    // Random traffic on the ten IDs, each ID writing its own slot of a page
    for (int n = 0; n < 300; n++) begin
      int k;
      int len;
      int size;
      int burst;
      u64_t a;
      k = int'($urandom % 10);
      a = (($urandom % 5) == 0) ? bad : va + u64_t'($urandom % 8) * 64'h1000;
      if ($urandom % 2) begin
        a = a + u64_t'(k) * 64'h100;
        axi_write(int'(ids[k]), a, int'($urandom % 4), MAX_SIZE > 3 ? 3 : MAX_SIZE, 1, 3'b011, 0, 1);
      end else begin
        a = a + u64_t'($urandom % 64) * 64'h40;
        rand_burst(len, size, burst, a);
        axi_read(int'(ids[k]), a, len, size, burst, 3'b011, ($urandom % 8) == 0 ? 5 : 0);
      end
      throttle(16);
    end
    wait_idle();
    progress("random traffic on ten IDs");
    check_all_records();
  endtask

  // With AR_AFTER_AW set, a read waits for an older write that faults until that write's walk has ended
  task automatic test_probe_ar_after_aw_faulting_write();
    u64_t va;
    set_ctrl(1, 1);
    va = plan_va(0, 0);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h3000);
    pt.map_s1(0, va + 64'h3000, plan_pa(0, 1) + 64'h3000, PAGE_4K, 2'b11);
    probe_walk_latency(10);
    rd(1, va, 1);
    rd(1, va + 64'h3000, 1);
    wait_idle();
    probe_walk_latency(150);
    for (int round = 0; round < 6; round++) begin
      longint walk_end;
      longint ar_at;
      u64_t wva;
      case (round % 3)
        0: wva = va + 64'h10000 + u64_t'(round) * 64'h1000;
        1: wva = va + 64'h3000 + u64_t'(round) * 64'h40;
        default: wva = va + u64_t'(round) * 64'h40;
      endcase
      if (round % 3 == 1) invalidate(INV_VA, 0, va + 64'h3000);
      probe_down_ar_cycle.delete();
      axi_write(2, wva, 1, MAX_SIZE, 1, 3'b011, (round % 3 == 2) ? 5 : 0);
      probe_wait_accepted();
      rd(1, va + 64'h800 + u64_t'(round) * 64'h40, 1);
      wait_idle();
      walk_end = probe_walk_r_cycle;
      ar_at = probe_down_ar_cycle.exists(1) ? probe_down_ar_cycle[1] : -1;
      $display("[%0d] older write %s: last walk R at %0d, read issued at %0d", cycle,
               round % 3 == 0 ? "with a translation fault" : round % 3 == 1 ? "with a permission fault" : "with a stream fault",
               walk_end, ar_at);
      if (round % 3 != 2 && ar_at <= walk_end)
        tb_error($sformatf("the read was issued at %0d, before the older faulting write's walk ended at %0d", ar_at,
                           walk_end));
      check_all_records();
    end
  endtask

  // VA and IPA invalidations given the last page of a block still remove every entry of the block
  task automatic test_probe_inv_block_boundaries();
    u64_t va;
    u64_t ipa;
    u64_t offs[4] = '{64'h0, 64'h1000, 64'h10_0000, 64'h1F_F000};
    short_latency();
    set_ctrl(1);

    // Nested, a 2 MB stage-1 block over 4 KB stage-2 pages
    va = plan_va(0, 1);
    probe_nested(0, 0, va, plan_ipa(0, 1), plan_pa(0, 1), 64'h20_0000, PAGE_2M, PAGE_4K);
    map_window(0, va, plan_ipa(0, 2), plan_pa(0, 2), 64'h20_0000, PAGE_2M, PAGE_4K);
    pt.map_s1(0, va, plan_ipa(0, 1), PAGE_2M);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 4; i++) rd(i, va + offs[i], 1);
      wait_idle();
      model.begin_change();
      pt.map_s1(0, va, plan_ipa(0, (round % 2) ? 1 : 2), PAGE_2M);
      invalidate(INV_VA, 0, va + ((round == 0) ? 64'h1F_F000 : 64'h13_5000));
      sync_wait();
      for (int i = 0; i < 4; i++) rd(i, va + offs[i] + 64'h40, 1);
      wait_idle();
    end
    progress("2 MB stage-1 block invalidated at its last and a middle page");

    // Stage 1 with a 1 GB block, invalidated at its last page
    va = plan_va(1, 2);
    pt.tables[1] = '{default: 0};
    void'(pt.new_s1(1, 16));
    pt.map_s1(1, va, plan_pa(1, 1), PAGE_1G);
    set_ctx(1);
    set_stream(1, 1, 1);
    rd(0, va, 1, 1);
    rd(1, va + 64'h2000_0000, 1, 1);
    rd(2, va + 64'h3FFF_F000, 1, 1);
    wait_idle();
    model.begin_change();
    pt.map_s1(1, va, plan_pa(1, 2), PAGE_1G);
    invalidate(INV_VA, 1, va + 64'h3FFF_F000);
    sync_wait();
    rd(0, va + 64'h40, 1, 1);
    rd(1, va + 64'h2000_0040, 1, 1);
    rd(2, va + 64'h3FFF_F040, 1, 1);
    wait_idle();
    progress("1 GB stage-1 block invalidated at its last page");

    // Stage 2 alone with 2 MB and 1 GB blocks, invalidated by IPA at their last page
    pt.tables[2] = '{default: 0};
    void'(pt.new_s2(2, 24, 1));
    ipa = plan_va(2, 0);
    pt.map_s2(2, ipa, plan_pa(2, 1), PAGE_2M);
    pt.map_s2(2, ipa + 64'h4000_0000, plan_pa(2, 2), PAGE_1G);
    set_ctx(2);
    set_stream(2, 1, 2);
    for (int i = 0; i < 4; i++) rd(i, ipa + offs[i], 1, 2);
    rd(4, ipa + 64'h4000_0000, 1, 2);
    rd(5, ipa + 64'h7FFF_F000, 1, 2);
    wait_idle();
    model.begin_change();
    pt.map_s2(2, ipa, plan_pa(2, 3), PAGE_2M);
    pt.map_s2(2, ipa + 64'h4000_0000, plan_pa(2, 4), PAGE_1G);
    invalidate(INV_IPA, 2, ipa + 64'h1F_F000);
    invalidate(INV_IPA, 2, ipa + 64'h7FFF_F000);
    sync_wait();
    for (int i = 0; i < 4; i++) rd(i, ipa + offs[i] + 64'h40, 1, 2);
    rd(4, ipa + 64'h4000_0040, 1, 2);
    rd(5, ipa + 64'h7FFF_F040, 1, 2);
    wait_idle();
    progress("stage-2 2 MB and 1 GB blocks invalidated by IPA at their last page");

    // Nested, a cached 2 MB stage-2 leaf under 4 KB stage-1 pages, invalidated by IPA at its last page
    va = plan_va(3, 0);
    ipa = plan_ipa(3, 0);
    probe_nested(3, 3, va, ipa, plan_pa(3, 1), 64'h4000, PAGE_4K, PAGE_2M);
    pt.map_s1(3, va + 64'h4000, ipa + 64'h1F_F000, PAGE_4K);
    rd(0, va, 1, 3);
    rd(1, va + 64'h1000, 1, 3);
    wait_idle();
    model.begin_change();
    pt.map_s2(3, ipa, plan_pa(3, 2), PAGE_2M);
    invalidate(INV_IPA, 3, ipa + 64'h1F_F000);
    sync_wait();
    rd(0, va + 64'h40, 1, 3);
    rd(1, va + 64'h1040, 1, 3);
    rd(2, va + 64'h2040, 1, 3);
    rd(3, va + 64'h4040, 1, 3);
    wait_idle();
    progress("2 MB stage-2 leaf invalidated by IPA at its last page");

    // Nested, a 1 GB stage-1 block over 2 MB stage-2 blocks, invalidated by VA at its last page
    va = plan_va(5, 0);
    probe_nested(5, 5, va, plan_ipa(5, 0), plan_pa(5, 0), 64'h4000_0000, PAGE_1G, PAGE_2M);
    map_window(5, va, plan_ipa(5, 1), plan_pa(5, 1), 64'h4000_0000, PAGE_1G, PAGE_2M);
    pt.map_s1(5, va, plan_ipa(5, 0), PAGE_1G);
    rd(0, va, 1, 5);
    rd(1, va + 64'h20_0000, 1, 5);
    rd(2, va + 64'h3FE0_0000, 1, 5);
    wait_idle();
    model.begin_change();
    pt.map_s1(5, va, plan_ipa(5, 1), PAGE_1G);
    invalidate(INV_VA, 5, va + 64'h3FFF_F000);
    sync_wait();
    rd(0, va + 64'h40, 1, 5);
    rd(1, va + 64'h20_0040, 1, 5);
    rd(2, va + 64'h3FE0_0040, 1, 5);
    wait_idle();
    progress("1 GB stage-1 block over 2 MB stage-2 blocks invalidated by VA at its last page");

    // Nested, a cached 1 GB stage-2 leaf under 4 KB stage-1 pages, invalidated by IPA at its last page
    va = plan_va(6, 0);
    ipa = plan_ipa(6, 0);
    probe_nested(6, 6, va, ipa, plan_pa(6, 0), 64'h4000, PAGE_4K, PAGE_1G);
    rd(0, va, 1, 6);
    rd(1, va + 64'h1000, 1, 6);
    wait_idle();
    model.begin_change();
    pt.map_s2(6, ipa, plan_pa(6, 1), PAGE_1G);
    invalidate(INV_IPA, 6, ipa + 64'h3FFF_F000);
    sync_wait();
    for (int p = 0; p < 4; p++) rd(p, va + u64_t'(p) * 64'h1000 + 64'h40, 1, 6);
    wait_idle();
    progress("1 GB stage-2 leaf invalidated by IPA at its last page");

    // Context 7 at the top of a 48-bit VA with a 2 MB block invalidated at the last page of the range
    va = 64'hFFFF_FFE0_0000;
    pt.tables[7] = '{default: 0};
    void'(pt.new_s1(7, 16));
    pt.map_s1(7, va, plan_pa(4, 0), PAGE_2M);
    set_ctx(7);
    set_stream(7, 1, 7);
    rd(0, va, 1, 7);
    rd(1, va + 64'h1F_F000, 1, 7);
    wait_idle();
    model.begin_change();
    pt.map_s1(7, va, plan_pa(4, 1), PAGE_2M);
    invalidate(INV_VA, 7, 64'hFFFF_FFFF_F000);
    sync_wait();
    rd(0, va + 64'h40, 1, 7);
    rd(1, va + 64'h1F_F040, 1, 7);
    wait_idle();
    progress("2 MB block at the top of the 48-bit VA range");
    check_all_records();
  endtask

  // T0SZ and VT0SZ outside their ranges are clamped, reserved CFG bits are ignored, and the bottom, the top
  // and the first address past the top of each clamped range behave accordingly
  task automatic test_probe_size_clamps();
    int t0[4] = '{0, 15, 40, 63};
    int vt0[4] = '{0, 23, 40, 63};
    int sl0[4] = '{1, 1, 0, 0};
    short_latency();
    set_ctrl(1);
    for (int k = 0; k < 4; k++) begin
      u64_t top;
      int va_bits;
      int ipa_bits;
      va_bits = 64 - clamp(t0[k], 16, 39);
      ipa_bits = 64 - clamp(vt0[k], 24, 39);

      // Stage 1 alone
      pt.tables[0] = '{default: 0};
      void'(pt.new_s1(0, t0[k]));
      top = (u64_t'(1) << va_bits) - 64'h1000;
      pt.map_s1(0, 64'h0, plan_pa(0, 1), PAGE_4K);
      pt.map_s1(0, top, plan_pa(0, 1) + 64'h1000, PAGE_4K);
      set_ctx(0);
      reg_write(ctx_reg(0, 0), model.r_ctx[0][0] | 32'hFCC0_C0E0);
      set_stream(0, 1, 0);

      // Stage 2 alone
      pt.tables[1] = '{default: 0};
      void'(pt.new_s2(1, vt0[k], sl0[k]));
      pt.map_s2(1, 64'h0, plan_pa(1, 1), PAGE_4K);
      pt.map_s2(1, (u64_t'(1) << ipa_bits) - 64'h1000, plan_pa(1, 1) + 64'h1000, PAGE_4K);
      set_ctx(1);
      reg_write(ctx_reg(1, 0), model.r_ctx[1][0] | 32'hFCC0_C0E0);
      set_stream(1, 1, 1);
      reg_check(ctx_reg(0, 0), 0);
      reg_check(ctx_reg(1, 0), 0);
      cold();
      for (int s = 0; s < 2; s++) begin
        top = (u64_t'(1) << (s ? ipa_bits : va_bits)) - 64'h1000;
        rd(1, 64'h40, 2, s);
        wr(2, 64'h400 + u64_t'(s) * 64'h400, 2, s);
        rd(3, top + 64'h40, 2, s);
        wr(4, top + 64'h800 + u64_t'(s) * 64'h400, 2, s);
        if ((s ? ipa_bits : va_bits) < 48) begin
          rd(5, top + 64'h1000, 2, s);
          wr(6, top + 64'h1400, 2, s);
        end
      end
      wait_idle();
      progress($sformatf("T0SZ %0d and VT0SZ %0d with SL0 %0d", t0[k], vt0[k], sl0[k]));
      check_all_records();
    end
  endtask

  // An EXOKAY answer to a walk read is not an error
  task automatic test_probe_walk_exokay();
    u64_t va;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h4000);
    for (int level = 0; level <= 3; level++) begin
      mem.walk_err[pt.s1_slot(0, va + u64_t'(level) * 64'h1000, level, 0) >> 3] = 2'b01;
      cold();
      rd(1, va + u64_t'(level) * 64'h1000, 2);
      wr(2, va + u64_t'(level) * 64'h1000 + 64'h400, 2);
      wait_idle();
      mem.walk_err.delete();
    end
    check_all_records();
  endtask

  // Every channel held for a long time under traffic, one at a time
  task automatic test_probe_long_stalls();
    string names[11] = '{"upstream R ready", "upstream B ready", "downstream AW ready", "downstream W ready",
                         "downstream AR ready", "walk AR ready", "walk R", "downstream R", "downstream B",
                         "upstream W", "upstream AW and AR"};
    set_ctrl(1);
    wins.delete();
    short_latency();
    setup_mode(MODE_NESTED, 0, 0, 1, 1, 1);
    for (int ch = 0; ch < 11; ch++) begin
      fork
        random_traffic(80, 12, 50, 0);
      join_none
      repeat (40) @(posedge clk);
      case (ch)
        0: u_axi.r_backpressure = 100;
        1: u_axi.b_backpressure = 100;
        2: u_slave.aw_stall = 100;
        3: u_slave.w_stall = 100;
        4: u_slave.ar_stall = 100;
        5: u_walk.ar_stall = 100;
        6: u_walk.r_gap = 100;
        7: u_slave.r_gap = 100;
        8: u_slave.b_gap = 100;
        9: u_axi.hold_w = 1;
        default: begin
          u_axi.hold_aw = 1;
          u_axi.hold_ar = 1;
        end
      endcase
      repeat (600) @(posedge clk);
      progress($sformatf("%s held for 600 cycles, %0d bursts open", names[ch], open_count));
      u_axi.r_backpressure = 0;
      u_axi.b_backpressure = 0;
      u_slave.aw_stall = 0;
      u_slave.w_stall = 0;
      u_slave.ar_stall = 0;
      u_walk.ar_stall = 0;
      u_walk.r_gap = 0;
      u_slave.r_gap = 0;
      u_slave.b_gap = 0;
      u_axi.hold_w = 0;
      u_axi.hold_aw = 0;
      u_axi.hold_ar = 0;
      wait fork;
      wait_idle();
    end
    check_all_records();
  endtask

  // SYNC covers every burst accepted up to and in the cycle of its write, and a pending SYNC every burst
  // accepted until the first one ends
  task automatic test_probe_sync_cover();
    set_ctrl(1);
    wins.delete();
    setup_mode(MODE_NESTED, 0, 0, 1, 1, 0);
    u_axi.r_backpressure = 60;
    u_axi.b_backpressure = 60;
    for (int n = 0; n < 6; n++) begin
      bit [31:0] v;
      longint first;
      longint mark;
      longint q;
      int polls;
      fork
        random_traffic(60, 8, 40, 0);
      join_none
      repeat (50 + $urandom % 150) @(posedge clk);

      // Requests held at the master and let go as the SYNC is written, so that some are accepted in its cycle
      u_axi.hold_ar = 1;
      u_axi.hold_aw = 1;
      for (int i = 0; i < 24; i++) begin
        rd(8 + i % 4, wins[0].va + u64_t'(i) * 64'h40, 1);
        if (i % 2) wr(12 + i % 4, wins[0].va + 64'h1000 + u64_t'(i) * 64'h40, 1);
      end
      repeat (20) @(posedge clk);
      u_axi.hold_ar = 0;
      u_axi.hold_aw = 0;
      reg_write(12'h004, 32'h1);
      first = probe_sync_cycle;
      mark = first;
      if (n % 3 != 0) begin
        reg_write(12'h004, 32'h1);
        mark = probe_sync_cycle;
      end
      if (n % 3 == 2) reg_write(12'h004, 32'h1);
      polls = 0;
      do begin
        reg_read(12'h008, v);
        q = probe_apb_cycle;
        polls++;
        if (v[1] && !v[0]) tb_error($sformatf("SYNC_STATUS %0h: PENDING without ACTIVE", v));
        // PRDATA may show the state a cycle or two before the access, so a poll that still reads PENDING
        // proves the first SYNC open only up to two cycles earlier
        if (v[1] && q - 2 > mark) mark = q - 2;
      end while (v[0] && polls < 20000);
      if (v[0]) tb_error("SYNC did not end");
      foreach (rd_open[id])
        for (int i = 0; i < rd_open[id].size(); i++)
          if (rd_open[id][i].accept_cycle <= mark)
            tb_error($sformatf("SYNC read idle at %0d with %s, accepted at %0d, still open", q, txn_str(rd_open[id][i]),
                               rd_open[id][i].accept_cycle));
      foreach (wr_open[id])
        for (int i = 0; i < wr_open[id].size(); i++)
          if (wr_open[id][i].accept_cycle <= mark)
            tb_error($sformatf("SYNC read idle at %0d with %s, accepted at %0d, still open", q, txn_str(wr_open[id][i]),
                               wr_open[id][i].accept_cycle));
      if (u_walk.pending_before(first) != 0)
        tb_error($sformatf("SYNC read idle with %0d walk reads from before its write outstanding",
                           u_walk.pending_before(first)));
      $display("[%0d] SYNC %0d written at %0d, covering up to %0d, idle at %0d after %0d polls", cycle, n, first, mark,
               q, polls);
      wait fork;
    end
    wait_idle();
    $display("[%0d] %0d bursts were accepted in the cycle of a SYNC write", cycle, probe_sync_exact);
    if (probe_sync_exact == 0) tb_error("no burst was accepted in the cycle of a SYNC write");
  endtask

  // Stage-1 table pages that stage 2 makes read-only and execute-never serve every access, writes and
  // instruction fetches included, because table reads are privileged data reads
  task automatic test_probe_nested_readonly_tables();
    u64_t va;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 24, 1));
    void'(pt.new_s1(0, 16));
    map_window(0, va, plan_ipa(0, 0), plan_pa(0, 0), 64'h4000, PAGE_4K, PAGE_4K);
    for (int level = 0; level <= 3; level++) begin
      u64_t block;
      block = pt.s1_slot_ipa(0, va, level) & ~u64_t'(64'h1F_FFFF);
      pt.map_s2(0, block, pt.s1_table_pa(0, block), PAGE_2M, 2'b01, 1);
    end
    set_ctx(0);
    set_stream(0, 1, 0);
    for (int p = 0; p < 4; p++) begin
      cold();
      wr(1, va + u64_t'(p) * 64'h1000, 4);
      rd(2, va + u64_t'(p) * 64'h1000 + 64'h800, 4);
      axi_write(3, va + u64_t'(p) * 64'h1000 + 64'h400, 1, MAX_SIZE, 1, 3'b101, 0);
      axi_read(4, va + u64_t'(p) * 64'h1000 + 64'hC00, 1, MAX_SIZE, 1, 3'b100, 0);
      wait_idle();
    end
    check_all_records();
  endtask

  // Instruction writes are refused under PXN, UXN and stage-2 XN like instruction reads
  task automatic test_probe_instruction_write_xn();
    u64_t va;
    u64_t ipa;
    short_latency();
    set_ctrl(1);

    // Stage 1
    va = plan_va(0, 0);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s1(0, 16));
    map_pass_page(0);
    pt.map_s1(0, va, plan_pa(0, 1), PAGE_4K, 2'b01, 1, 0);
    pt.map_s1(0, va + 64'h1000, plan_pa(0, 1) + 64'h1000, PAGE_4K, 2'b01, 0, 1);
    pt.map_s1(0, va + 64'h20_0000, plan_pa(0, 2), PAGE_2M, 2'b01, 1, 1);
    set_ctx(0);
    set_stream(0, 1, 0);
    fault_case("privileged instruction write under PXN", 0, 0, va, 1, 3'b101, FAULT_PERMISSION, 0, 3);
    fault_case("unprivileged instruction write under UXN", 0, 0, va + 64'h1000, 1, 3'b100, FAULT_PERMISSION, 0, 3);
    fault_case("privileged instruction write under PXN, 2 MB block", 0, 0, va + 64'h20_0000, 1, 3'b101,
               FAULT_PERMISSION, 0, 2);
    axi_write(1, va + 64'h400, 1, MAX_SIZE, 1, 3'b100, 0);
    axi_write(2, va + 64'h1400, 1, MAX_SIZE, 1, 3'b101, 0);
    axi_write(3, va + 64'h800, 1, MAX_SIZE, 1, 3'b001, 0);
    wait_idle();

    // Stage 2 alone and nested
    ipa = plan_va(1, 0);
    pt.tables[1] = '{default: 0};
    void'(pt.new_s2(1, 24, 1));
    map_pass_page(1);
    pt.map_s2(1, ipa, plan_pa(1, 1), PAGE_4K, 2'b11, 1);
    set_ctx(1);
    set_stream(1, 1, 1);
    fault_case("instruction write under stage-2 XN", 1, 1, ipa, 1, 3'b101, FAULT_PERMISSION, 1, 3);
    fault_case("unprivileged instruction write under stage-2 XN", 1, 1, ipa + 64'h100, 1, 3'b100,
               FAULT_PERMISSION, 1, 3);
    axi_write(3, ipa + 64'h800, 1, MAX_SIZE, 1, 3'b001, 1);
    wait_idle();
    va = plan_va(2, 0);
    ipa = plan_ipa(2, 0);
    probe_nested(2, 2, va, ipa, plan_pa(2, 1), 64'h1000, PAGE_4K, PAGE_4K);
    map_pass_page(2);
    pt.map_s2(2, ipa, plan_pa(2, 1), PAGE_4K, 2'b11, 1);
    fault_case("nested instruction write under stage-2 XN", 2, 2, va, 1, 3'b101, FAULT_PERMISSION, 1, 3);
    pt.map_s1(2, va, ipa, PAGE_4K, 2'b01, 1, 0);
    fault_case("nested instruction write under PXN and XN", 2, 2, va + 64'h200, 1, 3'b101, FAULT_PERMISSION, 0, 3);
    check_all_records();
  endtask

  // Reset from several busy states drops o_irq, clears SYNC_STATUS and the records, and traffic runs after
  task automatic test_probe_reset_states();
    for (int r = 0; r < 4; r++) begin
      bit [31:0] v;
      set_ctrl(1, 0, 1);
      wins.delete();
      short_latency();
      setup_mode(MODE_NESTED, 0, 0, 1, 1, 1);

      // A pending global record keeps o_irq high
      rd(1, plan_pa(0, 0), 1, 5);
      wait_idle();
      repeat (2) @(posedge clk);
      if (!irq) tb_error("o_irq low with the global record pending and enabled");
      case (r)
        0: begin
          fork
            random_traffic(80, 8, 50, 0);
          join_none
          repeat (150) @(posedge clk);
          reg_write(12'h004, 32'h1);
          reg_write(12'h004, 32'h1);
          reg_read(12'h008, v);
          progress($sformatf("SYNC_STATUS %0h before the reset", v));
        end
        1: begin
          u_walk.ar_stall = 100;
          fork
            random_traffic(40, 8, 50, 0);
          join_none
          repeat (200) @(posedge clk);
        end
        2: begin
          u_axi.w_gap = 80;
          wr(3, plan_va(0, 6), 16);
          wr(4, plan_va(0, 0) + 64'h400, 16);
          repeat (30) @(posedge clk);
        end
        default: begin
          probe_walk_latency(200);
          rd(2, plan_va(0, 0) + 64'h8000, 1);
          rd(2, plan_va(0, 1) + 64'h3000, 1);
          repeat (50) @(posedge clk);
        end
      endcase
      progress($sformatf("reset %0d with %0d bursts open", r, open_count));
      disable fork;

      // Hold reset for three cycles and look at o_irq in its last one
      @(negedge clk);
      rst_n = 1'b0;
      u_axi.flush();
      repeat (3) @(negedge clk);
      if (irq) tb_error("o_irq high in the third cycle of reset");
      u_axi.flush();
      slave_flush();
      model.reset();
      sb_reset();
      u_walk.ar_stall = 0;
      u_axi.w_gap = 0;
      probe_walk_latency(10);
      rst_n = 1'b1;
      walk_ns_set = 0;
      @(negedge clk);
      if (irq) tb_error("o_irq high after reset");
      reg_read(12'h008, v);
      if (v != 0) tb_error($sformatf("SYNC_STATUS %0h after reset", v));
      check_all_records();

      // Traffic again
      set_ctrl(1);
      wins.delete();
      setup_mode(MODE_NESTED, 0, 0, 1, 1, 1);
      random_traffic(60, 8, 50, 0);
      wait_idle();
      check_all_records();
    end
  endtask

  // Byte strobes and reserved bits on every register kind, fault record clears and reads by both worlds,
  // and interrupt enables changed while a record is pending
  task automatic test_probe_reg_strobes_reserved();
    bit slverr;
    bit [31:0] v;
    bit [31:0] fsr;
    u64_t va;
    bit [39:0] ipa;
    bit [31:0] old_words[5];
    bit [31:0] new_words[5];

    // Strobes on configuration registers
    apb_write(12'h010, 32'hFFFF_FFFF, 4'b0100, 0, slverr);
    reg_check(12'h010, 0);
    apb_write(12'h014, 32'hFFFF_FFFF, 4'b0010, 0, slverr);
    reg_check(12'h014, 0);
    apb_write(12'h000, 32'h0000_0007, 4'b0000, 0, slverr);
    reg_check(12'h000, 0);
    apb_write(12'h000, 32'h0000_0707, 4'b0010, 0, slverr);
    reg_check(12'h000, 0);
    apb_write(ctx_reg(2, 4), 32'hFFFF_FFFF, 4'b1001, 0, slverr);
    reg_check(ctx_reg(2, 4), 0);
    apb_write(ctx_reg(2, 8), 32'hFFFF_FFFF, 4'b0010, 0, slverr);
    reg_check(ctx_reg(2, 8), 0);
    apb_write(ctx_reg(2, 16), 32'hFFFF_FFFF, 4'b0001, 0, slverr);
    reg_check(ctx_reg(2, 16), 0);
    apb_write(ctx_reg(2, 0), 32'hFFFF_FFFF, 4'b0100, 0, slverr);
    reg_check(ctx_reg(2, 0), 0);
    apb_write(12'h05C, 32'hFFFF_FFF1, 4'b0001, 0, slverr);
    reg_check(12'h05C, 0);
    for (int c = 0; c < 8; c++) for (int r = 0; r < 5; r++) reg_write(ctx_reg(c, 4 * r), 32'h0);
    for (int s = 0; s < 8; s++) reg_write(12'(12'h040 + 4 * s), 32'h0);

    // Unlisted addresses read zero and ignore writes
    for (int a = 12'h01C; a < 12'h100; a += 4) begin
      if ((a >= 12'h040 && a < 12'h060) || (a >= 12'h080 && a < 12'h094)) continue;
      apb_write(12'(a), 32'hFFFF_FFFF, 4'hF, 0, slverr);
      reg_read(12'(a), v);
      if (v != 0) tb_error($sformatf("unlisted register %03h reads %08h after a write", a, v));
    end
    for (int a = 12'h060; a < 12'h080; a += 4) begin
      apb_write(12'(a), 32'hFFFF_FFFF, 4'hF, 1, slverr);
      apb_read(12'(a), 1, v);
      if (v != 0) tb_error($sformatf("unlisted register %03h reads %08h after a non-secure write", a, v));
    end
    for (int c = 0; c < 8; c++)
      for (int o = 12'h14; o < 12'h40; o += 4) begin
        if (o >= 12'h20 && o < 12'h34) continue;
        apb_write(ctx_reg(c, o), 32'hFFFF_FFFF, 4'hF, 0, slverr);
        reg_read(ctx_reg(c, o), v);
        if (v != 0) tb_error($sformatf("unlisted register %03h reads %08h after a write", ctx_reg(c, o), v));
      end

    // A pending global record survives a clear without byte 0 and writes to its address fields
    set_ctrl(1, 0, 1);
    rd(1, plan_pa(0, 0) + 64'h1240, 1, 5);
    wait_idle();
    probe_read_record(8, 0, old_words[0], va, ipa);
    old_words[1] = va[31:0];
    old_words[2] = 32'(va[47:32]);
    old_words[3] = ipa[31:0];
    old_words[4] = 32'(ipa[39:32]);
    apb_write(12'h080, 32'h0000_0001, 4'b1110, 0, slverr);
    apb_write(12'h080, 32'hFFFF_FFFE, 4'hF, 0, slverr);
    for (int r = 1; r < 5; r++) apb_write(12'(12'h080 + 4 * r), 32'hFFFF_FFFF, 4'hF, 0, slverr);
    apb_write(12'h018, 32'h0, 4'hF, 0, slverr);
    probe_read_record(8, 0, new_words[0], va, ipa);
    new_words[1] = va[31:0];
    new_words[2] = 32'(va[47:32]);
    new_words[3] = ipa[31:0];
    new_words[4] = 32'(ipa[39:32]);
    for (int r = 0; r < 5; r++)
      if (new_words[r] != old_words[r])
        tb_error($sformatf("global record word %0d changed from %08h to %08h by writes that do not clear it", r,
                           old_words[r], new_words[r]));
    if (!old_words[0][0]) tb_error("the stream fault left no record");
    @(posedge clk);
    if (!irq) tb_error("o_irq low with the global record pending");

    // CTRL.GFAULT_IRQ_EN gates o_irq while the record stays pending
    set_ctrl(1, 0, 0);
    repeat (2) @(posedge clk);
    reg_read(12'h018, v);
    if (irq || v[8]) tb_error($sformatf("o_irq %0b, IRQ_STATUS %03h with GFAULT_IRQ_EN clear", irq, v));
    set_ctrl(1, 0, 1);
    repeat (2) @(posedge clk);
    reg_read(12'h018, v);
    if (!irq || !v[8]) tb_error($sformatf("o_irq %0b, IRQ_STATUS %03h with GFAULT_IRQ_EN set again", irq, v));

    // Non-secure clear of the global record
    apb_write(12'h080, 32'h1, 4'h1, 1, slverr);
    rec_faults[8].delete();
    reg_read(12'h080, v);
    if (v[0]) tb_error("a non-secure clear left the global record pending");

    // Context 4 secure, context 5 non-secure, both in bypass with IRQ_EN clear
    pt.tables[4] = '{default: 0};
    pt.tables[5] = '{default: 0};
    set_ctx(4, 0, 0, 0);
    set_ctx(5, 1, 0, 0);
    set_stream(3, 1, 4);
    set_stream(4, 1, 5);
    rd(2, 64'h8000_0000_3000, 1, 3);
    rd(3, 64'h8000_0000_4000, 1, 4);
    wait_idle();
    repeat (2) @(posedge clk);
    reg_read(12'h018, v);
    if (irq || v[8:0] != 0) tb_error($sformatf("o_irq %0b, IRQ_STATUS %03h with IRQ_EN clear", irq, v));
    apb_write(ctx_reg(5, 0), model.r_ctx[5][0] | 32'h10, 4'hF, 1, slverr);
    repeat (2) @(posedge clk);
    reg_read(12'h018, v);
    if (!irq || v[8:0] != 9'h020) tb_error($sformatf("o_irq %0b, IRQ_STATUS %03h with context 5 IRQ_EN set", irq, v));

    // Non-secure reads of a secure context's record give zero, and its clear is refused
    probe_read_record(4, 1, fsr, va, ipa);
    if (fsr != 0 || va != 0 || ipa != 0)
      tb_error($sformatf("non-secure read of the secure context's record: FSR %08h VA %012h IPA %010h", fsr, va, ipa));
    apb_write(probe_rec_base(4), 32'h1, 4'hF, 1, slverr);
    probe_read_record(4, 0, fsr, va, ipa);
    if (!fsr[0] || va != 64'h8000_0000_3000) tb_error($sformatf("secure context's record after a non-secure clear: FSR %08h", fsr));
    check_record(4, 1);
    probe_read_record(5, 1, fsr, va, ipa);
    if (!fsr[0] || va != 64'h8000_0000_4000)
      tb_error($sformatf("non-secure read of the non-secure context's record: FSR %08h VA %012h", fsr, va));
    apb_write(probe_rec_base(5), 32'h1, 4'h1, 1, slverr);
    rec_faults[5].delete();
    repeat (2) @(posedge clk);
    if (irq) tb_error("o_irq high after every record was cleared");

    // Reserved bits in INV_CMD and stream entries are ignored
    va = plan_va(0, 0);
    probe_s1(3, 0, va, plan_pa(3, 1), 64'h4000);
    probe_s1(1, 1, va, plan_pa(1, 1), 64'h4000);
    reg_write(12'h040, 32'hFFFF_FF8F | 32'h30);
    reg_check(12'h040, 0);
    for (int kind = 0; kind < 4; kind++) begin
      rd(1, va, 1);
      wait_idle();
      model.begin_change();
      pt.map_s1(3, va, plan_pa(3, 2) + u64_t'(kind) * 64'h1000, PAGE_4K);
      reg_write(12'h010, 32'(va) & 32'hFFFF_F000);
      reg_write(12'h014, 32'(va >> 32));
      reg_write(12'h00C, 32'hFFFF_FF8C | 32'h30 | 32'(kind));
      sync_wait();
      rd(1, va + 64'h40, 1);
      wait_idle();
    end
    reg_write(12'h040, 32'hFFFF_FF8F | 32'h10);
    rd(2, va + 64'h80, 1);
    wait_idle();
    check_all_records();
  endtask

  // Each permission bit is checked on a TLB hit. An allowed access fills the entry, a refused one on the
  // same page faults with its stage and level, and an allowed one hits again.
  task automatic test_probe_perm_on_hit_each_bit();
    u64_t va;
    short_latency();
    set_ctrl(1);

    // Stage 1 PXN, UXN and privileged only
    va = plan_va(0, 0);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s1(0, 16));
    map_pass_page(0);
    pt.map_s1(0, va, plan_pa(0, 1), PAGE_4K, 2'b01, 1, 0);
    pt.map_s1(0, va + 64'h1000, plan_pa(0, 1) + 64'h1000, PAGE_4K, 2'b01, 0, 1);
    pt.map_s1(0, va + 64'h2000, plan_pa(0, 1) + 64'h2000, PAGE_4K, 2'b00);
    pt.map_s1(0, va + 64'h20_0000, plan_pa(0, 2), PAGE_2M, 2'b01, 1, 1);
    set_ctx(0);
    set_stream(0, 1, 0);
    axi_read(2, va, 1, MAX_SIZE, 1, 3'b001, 0);
    axi_read(2, va + 64'h1000, 1, MAX_SIZE, 1, 3'b000, 0);
    axi_read(2, va + 64'h2000, 1, MAX_SIZE, 1, 3'b001, 0);
    axi_read(2, va + 64'h20_0000, 1, MAX_SIZE, 1, 3'b001, 0);
    wait_idle();
    fault_case("privileged instruction read under PXN on a hit", 0, 0, va + 64'h40, 0, 3'b101, FAULT_PERMISSION, 0, 3);
    fault_case("unprivileged instruction read under UXN on a hit", 0, 0, va + 64'h1040, 0, 3'b100, FAULT_PERMISSION,
               0, 3);
    fault_case("unprivileged read of a privileged page on a hit", 0, 0, va + 64'h2040, 0, 3'b000, FAULT_PERMISSION,
               0, 3);
    fault_case("unprivileged write to a privileged page on a hit", 0, 0, va + 64'h2080, 1, 3'b010, FAULT_PERMISSION,
               0, 3);
    fault_case("instruction read under PXN on a 2 MB block hit", 0, 0, va + 64'h20_1040, 0, 3'b101, FAULT_PERMISSION,
               0, 2);
    axi_read(2, va + 64'h80, 1, MAX_SIZE, 1, 3'b100, 0);
    axi_read(2, va + 64'h1080, 1, MAX_SIZE, 1, 3'b101, 0);
    axi_write(3, va + 64'h2400, 1, MAX_SIZE, 1, 3'b001, 0);
    wait_idle();

    // Stage 2 alone with XN, read-only and write-only
    va = plan_va(1, 0);
    pt.tables[1] = '{default: 0};
    void'(pt.new_s2(1, 24, 1));
    map_pass_page(1);
    pt.map_s2(1, va, plan_pa(1, 1), PAGE_4K, 2'b11, 1);
    pt.map_s2(1, va + 64'h1000, plan_pa(1, 1) + 64'h1000, PAGE_4K, 2'b01);
    pt.map_s2(1, va + 64'h2000, plan_pa(1, 1) + 64'h2000, PAGE_4K, 2'b10);
    set_ctx(1);
    set_stream(1, 1, 1);
    axi_read(2, va, 1, MAX_SIZE, 1, 3'b001, 1);
    axi_read(2, va + 64'h1000, 1, MAX_SIZE, 1, 3'b001, 1);
    axi_write(3, va + 64'h2000, 1, MAX_SIZE, 1, 3'b001, 1);
    wait_idle();
    fault_case("instruction read under stage-2 XN on a hit", 1, 1, va + 64'h40, 0, 3'b101, FAULT_PERMISSION, 1, 3);
    fault_case("write to a stage-2 read-only page on a hit", 1, 1, va + 64'h1400, 1, 3'b001, FAULT_PERMISSION, 1, 3);
    fault_case("read of a stage-2 write-only page on a hit", 1, 1, va + 64'h2040, 0, 3'b001, FAULT_PERMISSION, 1, 3);
    axi_read(2, va + 64'h1080, 1, MAX_SIZE, 1, 3'b001, 1);
    axi_write(3, va + 64'h2400, 1, MAX_SIZE, 1, 3'b001, 1);
    wait_idle();
    check_all_records();
  endtask

  // OR a mask into every stage-2 descriptor on the path of an IPA, one mask for tables and one for the leaf
  function automatic void probe_mark_s2_path(int c, u64_t ipa, u64_t table_bits, u64_t leaf_bits);
    for (int level = 2 - pt.tables[c].sl0; level <= 3; level++) begin
      u64_t daddr;
      u64_t desc;
      daddr = pt.s2_slot(c, ipa, level, 0);
      if (daddr == 0) return;
      desc = mem.peek(daddr);
      if (level < 3 && desc[1:0] == 2'b11) begin
        mem.poke(daddr, desc | table_bits);
      end else begin
        mem.poke(daddr, desc | leaf_bits);
        return;
      end
    end
  endfunction

  // Hierarchical attributes and ignored bits of table descriptors, and the attribute, shareability,
  // contiguous and software bits of leaves, change nothing
  task automatic test_probe_ignored_descriptor_bits();
    localparam u64_t TABLE_BITS = 64'hFFF0_0000_0000_0FFC;
    localparam u64_t S1_LEAF_BITS = 64'h0790_0000_0000_0B1C;
    localparam u64_t S2_LEAF_BITS = 64'h0790_0000_0000_033C;
    u64_t va[2];
    short_latency();
    set_ctrl(1);
    va[0] = plan_va(0, 0);
    va[1] = plan_va(1, 0);
    probe_s1(0, 0, va[0], plan_pa(0, 1), 64'h4000);
    pt.tables[1] = '{default: 0};
    void'(pt.new_s2(1, 24, 1));
    void'(pt.new_s1(1, 16));
    map_window(1, va[1], plan_ipa(1, 0), plan_pa(1, 1), 64'h4000, PAGE_4K, PAGE_4K);
    map_window(1, va[1] + 64'h20_0000, plan_ipa(1, 1), plan_pa(1, 2), 64'h20_0000, PAGE_2M, PAGE_2M);
    set_ctx(1);
    set_stream(1, 1, 1);

    // Mark every descriptor on the paths
    for (int c = 0; c < 2; c++)
      for (int p = 0; p < 5; p++) begin
        u64_t a;
        a = (p < 4) ? va[c] + u64_t'(p) * 64'h1000 : va[c] + 64'h20_0000;
        if (c == 1 && p == 4) begin
          probe_mark_s2_path(1, plan_ipa(1, 1), TABLE_BITS, S2_LEAF_BITS);
        end else if (c == 1) begin
          probe_mark_s2_path(1, plan_ipa(1, 0) + u64_t'(p) * 64'h1000, TABLE_BITS, S2_LEAF_BITS);
        end
        if (c == 0 && p == 4) continue;
        for (int level = 0; level <= 3; level++) begin
          u64_t daddr;
          u64_t desc;
          daddr = pt.s1_slot(c, a, level, 0);
          if (daddr == 0) break;
          if (c == 1) probe_mark_s2_path(1, pt.s1_slot_ipa(1, a, level), TABLE_BITS, S2_LEAF_BITS);
          desc = mem.peek(daddr);
          if (level < 3 && desc[1:0] == 2'b11) begin
            mem.poke(daddr, desc | TABLE_BITS);
          end else begin
            mem.poke(daddr, desc | S1_LEAF_BITS);
            break;
          end
        end
      end
    cold();
    for (int c = 0; c < 2; c++)
      for (int p = 0; p < 4; p++) begin
        wr(1, va[c] + u64_t'(p) * 64'h1000 + 64'h200, 2, c, 3'b010);
        rd(2, va[c] + u64_t'(p) * 64'h1000 + 64'h40, 2, c, 3'b000);
        axi_read(3, va[c] + u64_t'(p) * 64'h1000 + 64'h800, 1, MAX_SIZE, 1, 3'b100, c);
        axi_write(4, va[c] + u64_t'(p) * 64'h1000 + 64'hC00, 1, MAX_SIZE, 1, 3'b101, c);
      end
    rd(5, va[1] + 64'h20_0040, 2, 1);
    wr(6, va[1] + 64'h3F_F000, 2, 1);
    wait_idle();
    check_all_records();
  endtask

  // Nested IPA beyond VT0SZ, on the final IPA and on the first stage-1 table read
  task automatic test_probe_nested_ipa_size_faults();
    u64_t va;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 32, 1));
    void'(pt.new_s1(0, 16));
    map_window(0, va, 64'h8000_0000, plan_pa(0, 1), 64'h2000, PAGE_4K, PAGE_4K);
    pass_va[0] = va;
    pt.map_s1(0, va + 64'h2000, 64'h1_0000_2000, PAGE_4K);
    pt.map_s1(0, va + 64'h20_0000, 64'hF_C000_0000, PAGE_2M);
    set_ctx(0);
    set_stream(0, 1, 0);
    fault_both("nested final IPA beyond a 32-bit IPA", 0, 0, va + 64'h2340, 3'b011, FAULT_ADDR_SIZE, 1, 0);
    fault_both("nested final IPA beyond a 32-bit IPA, 2 MB block", 0, 0, va + 64'h21_2340, 3'b011, FAULT_ADDR_SIZE, 1,
               0);

    // The same tables under a stage-1 base beyond the IPA size
    pt.tables[1] = pt.tables[0];
    pt.tables[1].ttbr = 40'h2_0000_0000;
    set_ctx(1);
    set_stream(1, 1, 1);
    fault_both("nested stage-1 base beyond a 32-bit IPA", 0, 1, va + 64'h40, 3'b011, FAULT_ADDR_SIZE, 1, 0, 1, 0);
    check_all_records();
  endtask

  // Hits held behind misses are looked up again after every kind of invalidation, keep their order, and
  // after the SYNC use only the new tables
  task automatic test_probe_inv_requeues_held_hits();
    u64_t va;
    u64_t ipa;
    set_ctrl(1);
    short_latency();
    va = plan_va(0, 0);
    ipa = plan_ipa(0, 0);
    probe_nested(0, 0, va, ipa, plan_pa(0, 1), 64'h10000, PAGE_4K, PAGE_4K);
    map_window(0, va, plan_ipa(0, 1), plan_pa(0, 2), 64'h4000, PAGE_4K, PAGE_4K);
    map_window(0, va, ipa, plan_pa(0, 1), 64'h4000, PAGE_4K, PAGE_4K);
    for (int round = 0; round < 4; round++) begin
      int kind;
      u64_t miss;
      int q;
      txn_c held[$];
      kind = round % 4;
      q = round % 4;
      probe_walk_latency(10);
      for (int p = 0; p < 4; p++) rd(0, va + u64_t'(p) * 64'h1000, 1);
      wait_idle();

      // A long miss at the head of each channel with hits behind it
      probe_walk_latency(200);
      miss = va + u64_t'(8 + round) * 64'h1000;
      rd(1, miss, 1);
      wr(3, miss + 64'h800, 1);
      for (int i = 0; i < 6; i++) begin
        rd(1, va + u64_t'(i % 4) * 64'h1000 + u64_t'(i) * 64'h40 + 64'h400, 2);
        wr(4 + i % 2, va + u64_t'(i % 4) * 64'h1000 + u64_t'(i) * 64'h40 + 64'h800, 2);
      end
      rd(2, va + 64'h3000 + 64'h40, 1);
      probe_wait_accepted();
      repeat (10) @(posedge clk);

      // Move page q to the other IPA range and invalidate
      model.begin_change();
      pt.map_s1(0, va + u64_t'(q) * 64'h1000, plan_ipa(0, 1) + u64_t'(q) * 64'h1000, PAGE_4K);
      case (kind)
        0: invalidate(INV_VA, 0, va + u64_t'(q) * 64'h1000);
        1: invalidate(INV_CTX, 0);
        2: invalidate(INV_ALL);
        default: invalidate(INV_IPA, 0, ipa + u64_t'(q) * 64'h1000);
      endcase

      // Hits of page q still held two cycles after the command are looked up again
      repeat (2) @(posedge clk);
      held.delete();
      foreach (rd_open[id])
        for (int i = 0; i < rd_open[id].size(); i++)
          if (!rd_open[id][i].issued && (rd_open[id][i].va >> 12) == ((va >> 12) + u64_t'(q))) held.push_back(rd_open[id][i]);
      foreach (wr_open[id])
        for (int i = 0; i < wr_open[id].size(); i++)
          if (!wr_open[id][i].issued && (wr_open[id][i].va >> 12) == ((va >> 12) + u64_t'(q))) held.push_back(wr_open[id][i]);
      if (held.size() == 0) tb_error($sformatf("round %0d: no hit of page %0d was held at the invalidation", round, q));
      sync_wait();
      probe_expect_current(held, "hit held across an invalidation");
      probe_walk_latency(10);
      for (int p = 0; p < 4; p++) begin
        rd(6, va + u64_t'(p) * 64'h1000 + 64'hC0, 1);
        wr(7, va + u64_t'(p) * 64'h1000 + 64'hE00, 1);
      end
      wait_idle();
      progress($sformatf("round %0d, %s invalidation with hits held", round,
                         kind == 0 ? "VA" : kind == 1 ? "CTX" : kind == 2 ? "ALL" : "IPA"));
    end
  endtask

  // Traffic never waits on a SYNC, so hits and misses go downstream while a SYNC is held open
  task automatic test_probe_traffic_during_sync();
    u64_t va;
    bit [31:0] v;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h4000);
    rd(0, va, 1);
    wait_idle();
    for (int round = 0; round < 3; round++) begin
      longint start;
      int waited;
      u_axi.r_backpressure = 100;
      rd(1, va + 64'h100, 4);
      rd(2, va + 64'h200, 4);
      probe_wait_accepted();
      repeat (30) @(posedge clk);
      reg_write(12'h004, 32'h1);
      reg_read(12'h008, v);
      if (!v[0]) tb_error($sformatf("SYNC_STATUS %0h with two reads held upstream", v));
      probe_down_ar_cycle.delete();
      probe_down_aw_cycle.delete();
      start = cycle;
      rd(3, va + 64'h300, 1);
      wr(4, va + 64'h400 + u64_t'(round) * 64'h40, 1);
      rd(5, va + u64_t'(1 + round) * 64'h1000, 1);
      waited = 0;
      while (!(probe_down_ar_cycle.exists(3) && probe_down_aw_cycle.exists(4) && probe_down_ar_cycle.exists(5)) &&
             waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 200) tb_error("bursts written after a SYNC were not issued while it was active");
      reg_read(12'h008, v);
      $display("[%0d] SYNC held open: hit issued after %0d cycles, miss after %0d, SYNC_STATUS %0h", cycle,
               probe_down_ar_cycle.exists(3) ? probe_down_ar_cycle[3] - start : -1,
               probe_down_ar_cycle.exists(5) ? probe_down_ar_cycle[5] - start : -1, v);
      if (!v[0]) tb_error("SYNC ended while reads accepted before it had not answered");
      u_axi.r_backpressure = 0;
      wait_idle();
      reg_read(12'h008, v);
      if (v != 0) tb_error($sformatf("SYNC_STATUS %0h with the MMU idle", v));
    end
  endtask

  // A context's table base switched under traffic, with an invalidation of the context and a SYNC
  task automatic test_probe_ttbr_switch_in_use();
    u64_t va;
    bit [39:0] base[2];
    random_knobs();
    u_slave.err_pct = 0;
    set_ctrl(1);
    wins.delete();
    va = plan_va(0, 0);
    pt.tables[6] = '{default: 0};
    void'(pt.new_s1(6, 16));
    map_window(6, va, plan_pa(6, 1), 0, 64'h10000, PAGE_4K, PAGE_4K);
    set_ctx(6);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h10000, 1);
    base[0] = pt.tables[0].ttbr;
    base[1] = pt.tables[6].ttbr;
    if (base[0][39:32] != base[1][39:32]) tb_error("the two table bases differ above bit 31");
    add_window(va, 64'h10000, 0);
    for (int round = 0; round < 5; round++) begin
      fork
        random_traffic(60, 8, 40, 0);
      join_none
      repeat ($urandom % 200) @(posedge clk);
      model.begin_change();
      reg_write(ctx_reg(0, 4), base[(round + 1) % 2][31:0]);
      invalidate(INV_CTX, 0);
      sync_wait();
      wait fork;
      progress($sformatf("round %0d, table base %010h", round, base[(round + 1) % 2]));
    end
    wait_idle();
    check_all_records();
  endtask

  // Translated reads of different IDs leave oldest first once the downstream AR channel opens, and writes
  // leave in AW order. A filler burst is placed in each output register first, because a request once
  // presented is held there until it is taken.
  task automatic test_probe_issue_order();
    u64_t va;
    int hits;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    hits = (NUM_AR - 4 < 8) ? NUM_AR - 4 : 8;
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h10000);
    for (int p = 0; p < 4; p++) rd(0, va + u64_t'(p) * 64'h1000, 1);
    wait_idle();
    for (int round = 0; round < 4; round++) begin
      u64_t expect_rd[$];
      u64_t expect_wr[$];
      u64_t miss;
      bit slow;
      slow = round % 2;
      miss = va + u64_t'(4 + round) * 64'h1000;
      probe_walk_latency(slow ? 150 : 20);
      u_slave.ar_stall = 100;
      u_slave.aw_stall = 100;
      probe_ar_log.delete();
      probe_aw_log.delete();
      probe_log_on = 1;
      rd(10, va + 64'h3F00, 1);
      wr(10, va + 64'h3E00, 1);
      while (!(d_arvalid && d_awvalid)) @(posedge clk);

      // A miss on ID 1, hits on further IDs, then a hit on ID 1 behind its miss
      expect_rd.delete();
      expect_wr.delete();
      expect_rd.push_back(va + 64'h3F00);
      expect_wr.push_back(va + 64'h3E00);
      rd(1, miss, 1);
      if (!slow) expect_rd.push_back(miss);
      for (int i = 2; i < 2 + hits; i++) begin
        u64_t a;
        a = va + u64_t'(i % 4) * 64'h1000 + u64_t'(i) * 64'h40 + u64_t'(round) * 64'h400;
        rd(i, a, 1);
        expect_rd.push_back(a);
      end
      if (slow) expect_rd.push_back(miss);
      rd(1, va + 64'h80 + u64_t'(round) * 64'h400, 1);
      expect_rd.push_back(va + 64'h80 + u64_t'(round) * 64'h400);
      wr(2, va + u64_t'(8 + round) * 64'h1000, 1);
      expect_wr.push_back(va + u64_t'(8 + round) * 64'h1000);
      for (int i = 3; i < 7; i++) begin
        u64_t a;
        a = va + u64_t'(i % 4) * 64'h1000 + u64_t'(i) * 64'h40 + 64'h200;
        wr(i, a, 1);
        expect_wr.push_back(a);
      end
      probe_wait_accepted();
      repeat (60) @(posedge clk);
      foreach (expect_rd[i]) expect_rd[i] = u64_t'(model.translate(expect_rd[i], 3'b011, 0, 0, 0).pa);
      foreach (expect_wr[i]) expect_wr[i] = u64_t'(model.translate(expect_wr[i], 3'b011, 1, 0, 0).pa);
      u_slave.ar_stall = 0;
      u_slave.aw_stall = 0;
      wait_idle();
      probe_log_on = 0;
      if (probe_ar_log.size() != expect_rd.size() || probe_aw_log.size() != expect_wr.size())
        tb_error($sformatf("round %0d: %0d reads and %0d writes issued, expected %0d and %0d", round,
                           probe_ar_log.size(), probe_aw_log.size(), expect_rd.size(), expect_wr.size()));
      foreach (expect_rd[i])
        if (i < probe_ar_log.size() && probe_ar_log[i] != expect_rd[i])
          tb_error($sformatf("round %0d: read %0d issued was PA %010h, expected %010h (%s miss)", round, i,
                             probe_ar_log[i], expect_rd[i], slow ? "slow" : "fast"));
      foreach (expect_wr[i])
        if (i < probe_aw_log.size() && probe_aw_log[i] != expect_wr[i])
          tb_error($sformatf("round %0d: write %0d issued was PA %010h, expected %010h", round, i, probe_aw_log[i],
                             expect_wr[i]));
      progress($sformatf("round %0d, issue order with a %s miss", round, slow ? "slow" : "fast"));
    end
  endtask

  // Downstream EXOKAY and DECERR answers pass upstream unchanged on R and B
  task automatic test_probe_resp_codes_pass();
    u64_t va;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h4000);
    track_written = 0;
    for (int k = 0; k < 3; k++) begin
      logic [1:0] code;
      code = (k == 0) ? 2'b01 : (k == 1) ? 2'b11 : 2'b10;
      force d_rresp = code;
      force d_bresp = code;
      for (int i = 0; i < 4; i++) begin
        rd(i, va + u64_t'(i) * 64'h1000 + u64_t'(k) * 64'h100, 4);
        wr(i + 4, va + u64_t'(i) * 64'h1000 + u64_t'(k) * 64'h100 + 64'h800, 2);
      end
      axi_read(8, va + 64'h10000, 1, MAX_SIZE, 1, 3'b011, 0);
      wait_idle();
      release d_rresp;
      release d_bresp;
      progress($sformatf("downstream answers forced to %0d", code));
    end
    check_all_records();
  endtask

  // A burst behind a faulting burst of its ID is not issued downstream until the fault's response has gone
  task automatic test_probe_same_id_waits_for_fault();
    u64_t va;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h4000);
    rd(0, va, 1);
    wr(0, va + 64'h1000, 1);
    wait_idle();
    for (int round = 0; round < 4; round++) begin
      txn_c later_rd;
      txn_c later_wr;
      txn_c other_rd;
      u64_t bad;
      int stream;
      stream = (round % 2) ? 5 : 0;
      bad = va + 64'h10000 + u64_t'(round) * 64'h1000;
      u_axi.r_backpressure = 100;
      u_axi.b_backpressure = 100;
      axi_read(1, bad, 3, MAX_SIZE, 1, 3'b011, stream);
      rd(1, va + 64'h40 + u64_t'(round) * 64'h40, 1);
      rd(2, va + 64'h800 + u64_t'(round) * 64'h40, 1);
      axi_write(3, bad + 64'h400, 1, MAX_SIZE, 1, 3'b011, stream);
      wr(3, va + 64'h1400 + u64_t'(round) * 64'h40, 1);
      probe_wait_accepted();
      repeat (200) @(posedge clk);
      later_rd = probe_find(0, 1, va + 64'h40 + u64_t'(round) * 64'h40);
      later_wr = probe_find(1, 3, va + 64'h1400 + u64_t'(round) * 64'h40);
      other_rd = probe_find(0, 2, va + 64'h800 + u64_t'(round) * 64'h40);
      $display("[%0d] %s fault held upstream: later read issued %0b, later write issued %0b, other ID issued %0b", cycle,
               stream ? "stream" : "translation", later_rd.issued, later_wr.issued, other_rd.issued);
      if (later_rd.issued)
        tb_error($sformatf("%s issued downstream while the older faulting read of its ID waits to answer",
                           txn_str(later_rd)));
      if (later_wr.issued)
        tb_error($sformatf("%s issued downstream while the older faulting write of its ID waits to answer",
                           txn_str(later_wr)));
      if (!other_rd.issued) tb_error($sformatf("%s on another ID was held behind the fault", txn_str(other_rd)));
      u_axi.r_backpressure = 0;
      u_axi.b_backpressure = 0;
      wait_idle();
      check_all_records();
    end
  endtask

  // A prefetch walk in flight keeps a SYNC active, and one that an invalidation made stale fills nothing
  task automatic test_probe_prefetch_sync_and_inv();
    u64_t va;
    u64_t warm;
    set_ctrl(1);
    va = plan_va(0, 0);
    warm = va + 64'h1F_0000;
    pt.tables[0] = '{default: 0};
    void'(pt.new_s1(0, 16));
    pt.map_s1(0, warm, plan_pa(0, 1), PAGE_4K);
    for (int p = 0; p < 20; p++) pt.map_s1(0, va + u64_t'(p) * 64'h1000, plan_pa(0, 1) + u64_t'(p + 1) * 64'h1000,
                                          PAGE_4K);
    set_ctx(0, 1, 0);
    set_stream(0, 1, 0);
    for (int round = 0; round < 6; round++) begin
      u64_t page;
      page = va + u64_t'(3 * round) * 64'h1000;
      probe_walk_latency(10);
      set_ctx(0, 1, 0);
      cold();
      rd(0, warm, 1);
      wait_idle();
      set_ctx(0, 1, 1);

      // A miss prefetches the next page, whose first hit prefetches the one after, and a SYNC is written while
      // that prefetch is in flight
      probe_walk_latency(300);
      rd(1, page, 1);
      wait_idle();
      rd(1, page + 64'h1000, 1);
      repeat (20) @(posedge clk);
      if (round % 2) begin
        model.begin_change();
        pt.map_s1(0, page + 64'h2000, plan_pa(0, 2) + u64_t'(round) * 64'h1000, PAGE_4K);
        invalidate((round % 4 == 1) ? INV_VA : INV_CTX, 0, page + 64'h2000);
      end
      progress($sformatf("round %0d, %0d walk reads outstanding at the SYNC", round, u_walk.pending.size()));
      if (u_walk.pending.size() == 0) tb_error("no prefetch was in flight at the SYNC");
      sync_wait();
      probe_walk_latency(10);
      rd(2, page + 64'h2040, 1);
      wr(3, page + 64'h2800, 1);
      wait_idle();
    end
  endtask

  // A second SYNC written at each cycle around the end of the first still covers the bursts accepted
  // between the two writes
  task automatic test_probe_sync_at_sync_end();
    u64_t va;
    longint offset;
    set_ctrl(1);
    va = plan_va(0, 0);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h4000);
    rd(0, va, 1);
    wait_idle();
    offset = -1;
    for (int d = -1; d < 24; d++) begin
      bit [31:0] v;
      longint first;
      longint second;
      longint r1_end;
      int polls;
      probe_up_r_cycle.delete();

      // One read open at the first SYNC, and a longer one accepted after it
      u_slave.lat_min = 60;
      u_slave.lat_max = 60;
      probe_down_ar_cycle.delete();
      rd(1, va + 64'h40, 1);
      while (!probe_down_ar_cycle.exists(1)) @(posedge clk);
      reg_write(12'h004, 32'h1);
      first = probe_sync_cycle;
      u_slave.lat_min = 300;
      u_slave.lat_max = 300;
      rd(2, va + 64'h80, 1);

      // The first round measures when the first SYNC ends, and the rest place the second SYNC around it
      if (d < 0) begin
        do begin
          reg_read(12'h008, v);
        end while (v[0]);
        offset = probe_apb_cycle - first;
        $display("[%0d] a lone SYNC reads idle %0d cycles after its write", cycle, offset);
        wait_idle();
        continue;
      end
      while (cycle < first + offset - 12 + d) @(posedge clk);
      reg_write(12'h004, 32'h1);
      second = probe_sync_cycle;
      polls = 0;
      do begin
        reg_read(12'h008, v);
        polls++;
        if (v[1] && !v[0]) tb_error($sformatf("SYNC_STATUS %0h: PENDING without ACTIVE", v));
      end while (v[0] && polls < 2000);
      r1_end = probe_up_r_cycle.exists(1) ? probe_up_r_cycle[1] : -1;
      if (rd_open.exists(2) && rd_open[2].size() != 0)
        tb_error($sformatf("second SYNC written %0d cycles after the first read answered ended before the read accepted between the SYNCs",
                           second - r1_end));
      $display("[%0d] second SYNC %0d cycles after the first read answered: idle after %0d polls", cycle,
               second - r1_end, polls);
      wait_idle();
    end
  endtask

  // Start tables smaller than a page sit at the base's own alignment. Base bits below the table's size are
  // ignored, and bits between its size and 4 KB are not.
  task automatic test_probe_small_start_table_base();
    u64_t page;
    short_latency();
    set_ctrl(1);

    // Stage 1 with a 36-bit VA and a 512-byte start table at offset 0x200 of its page
    pt.tables[0] = '{default: 0};
    page = pt.alloc_pa(4096, 0);
    pt.tables[0].s1_en = 1;
    pt.tables[0].t0sz = 28;
    pt.tables[0].ttbr = 40'(page + 64'h200);
    pt.map_s1(0, 64'h0, plan_pa(0, 1), PAGE_4K);
    pt.map_s1(0, 64'hF_FFFF_F000, plan_pa(0, 1) + 64'h1000, PAGE_4K);
    pt.map_s1(0, 64'h8_0000_0000, plan_pa(0, 1) + 64'h2000, PAGE_4K);
    set_ctx(0);
    set_stream(0, 1, 0);

    // Stage 2 with a 25-bit IPA from level 2 and a 128-byte start table at offset 0x80
    pt.tables[1] = '{default: 0};
    page = pt.alloc_pa(4096, 1);
    pt.tables[1].s2_en = 1;
    pt.tables[1].vt0sz = 39;
    pt.tables[1].sl0 = 0;
    pt.tables[1].vttbr = 40'(page + 64'h80);
    pt.map_s2(1, 64'h0, plan_pa(1, 1), PAGE_4K);
    pt.map_s2(1, 64'h1FF_F000, plan_pa(1, 1) + 64'h1000, PAGE_4K);
    set_ctx(1);
    set_stream(1, 1, 1);

    // Stage 2 with a 34-bit IPA from level 2 and sixteen concatenated start tables
    pt.tables[2] = '{default: 0};
    void'(pt.new_s2(2, 30, 0));
    pt.map_s2(2, 64'h0, plan_pa(2, 1), PAGE_4K);
    pt.map_s2(2, 64'h3_FFFF_F000, plan_pa(2, 1) + 64'h1000, PAGE_4K);
    pt.map_s2(2, 64'h2_0000_0000, plan_pa(2, 1) + 64'h2000, PAGE_4K);
    set_ctx(2);
    set_stream(2, 1, 2);
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        reg_write(ctx_reg(0, 4), pt.tables[0].ttbr[31:0] | 32'h1F8);
        reg_write(ctx_reg(1, 12), pt.tables[1].vttbr[31:0] | 32'h78);
        reg_write(ctx_reg(2, 12), pt.tables[2].vttbr[31:0] | 32'hFFF8);
      end
      cold();
      rd(1, 64'h40, 2, 0);
      rd(1, 64'hF_FFFF_F040, 2, 0);
      wr(2, 64'h8_0000_0400 + u64_t'(round) * 64'h100, 2, 0);
      rd(3, 64'h40, 2, 1);
      wr(4, 64'h1FF_F400 + u64_t'(round) * 64'h100, 2, 1);
      rd(5, 64'h40, 2, 2);
      rd(5, 64'h3_FFFF_F040, 2, 2);
      wr(6, 64'h2_0000_0400 + u64_t'(round) * 64'h100, 2, 2);
      wait_idle();
      progress($sformatf("small start tables, base %s", round ? "with low bits set" : "as placed"));
    end
    check_all_records();
  endtask

  // A stage-2 start level above the top of the IPA needs no index bits there. Only SL0 = 3 and pairs that
  // need more than 16 start tables are bad pairs, so every access walks from entry 0 of the start table.
  // The tables are built for a larger IPA whose start table holds that entry.
  task automatic test_probe_s2_start_level_above_ipa();
    int real_vt0sz[4] = '{34, 39, 39, 35};
    int sl0[4] = '{1, 1, 2, 2};
    int proxy_vt0sz[4] = '{33, 33, 24, 24};
    int walked;
    int faulted;
    short_latency();
    set_ctrl(1);
    for (int k = 0; k < 4; k++) begin
      u64_t top;
      top = (u64_t'(1) << (64 - real_vt0sz[k])) - 64'h1000;
      pt.tables[k] = '{default: 0};
      void'(pt.new_s2(k, proxy_vt0sz[k], sl0[k]));
      pt.map_s2(k, 64'h0, plan_pa(k, 1), PAGE_4K);
      pt.map_s2(k, top, plan_pa(k, 1) + 64'h1000, PAGE_4K);
      pt.tables[k].vt0sz = real_vt0sz[k];
      set_ctx(k);
      set_stream(k, 1, k);
    end
    cold();
    walked = 0;
    faulted = 0;
    for (int k = 0; k < 4; k++) begin
      u64_t top;
      top = (u64_t'(1) << (64 - real_vt0sz[k])) - 64'h1000;
      for (int n = 0; n < 2; n++) begin
        txn_c t;
        u64_t a;
        a = n ? top + 64'h40 : 64'h40;
        rd(1, a, 1, k);
        probe_wait_accepted();
        t = probe_find(0, 1, a);
        if (t == null) begin
          tb_error("a read of the probe was not found open");
          continue;
        end
        wait_idle();
        if (t.issued) walked++;
        else faulted++;
        $display("[%0d] VT0SZ %0d with SL0 %0d, IPA %010h: %s", cycle, real_vt0sz[k], sl0[k], a,
                 t.issued ? "walked from entry 0" : "stage-2 fault");
      end
    end
    $display("[%0d] start level above the IPA: %0d accesses walked, %0d faulted", cycle, walked, faulted);
    if (walked != 8) tb_error($sformatf("%0d of 8 accesses with a start level above the IPA faulted", faulted));
    check_all_records();
  endtask

  // APB transfers back to back, each setup phase right after the previous access phase
  task automatic probe_apb_back_to_back(input bit [11:0] addr[$], input bit [31:0] data[$], input bit write[$]);
    @(negedge clk);
    foreach (addr[i]) begin
      bit refused;
      refused = 0;
      if (write[i]) refused = model.reg_write(addr[i], data[i], 4'hF, 0);
      u_apb.o_psel = 1'b1;
      u_apb.o_penable = 1'b0;
      u_apb.o_pwrite = write[i];
      u_apb.o_paddr = addr[i];
      u_apb.o_pwdata = write[i] ? data[i] : 32'h0;
      u_apb.o_pstrb = write[i] ? 4'hF : 4'h0;
      u_apb.o_pprot = APB_SEC;
      @(negedge clk);
      u_apb.o_penable = 1'b1;
      @(negedge clk);
      if (!u_apb.done) tb_error($sformatf("back-to-back APB access to %03h got no PREADY", addr[i]));
      if (u_apb.done_slverr != refused)
        tb_error($sformatf("back-to-back APB access to %03h: PSLVERR %0b", addr[i], u_apb.done_slverr));
      if (!write[i] && (u_apb.done_rdata & model.reg_mask(addr[i])) != model.reg_read(addr[i], 0) &&
          addr[i] != 12'h008 && addr[i] != 12'h018)
        tb_error($sformatf("back-to-back APB read of %03h: %08h, expected %08h", addr[i],
                           u_apb.done_rdata & model.reg_mask(addr[i]), model.reg_read(addr[i], 0)));
    end
    u_apb.o_psel = 1'b0;
    u_apb.o_penable = 1'b0;
  endtask

  // Register writes and reads with no idle cycle between them, then an invalidation and a SYNC issued the
  // same way
  task automatic test_probe_apb_back_to_back();
    bit [11:0] a[$];
    bit [31:0] d[$];
    bit w[$];
    u64_t va;
    bit [31:0] v;
    short_latency();
    va = plan_va(0, 0);
    a = '{12'h010, 12'h014, 12'h010, 12'h014, 12'h040, 12'h044, 12'h040, 12'h044, 12'h14C, 12'h150, 12'h14C,
          12'h150, 12'h000, 12'h000};
    d = '{32'h1234_5000, 32'h0000_ABCD, 0, 0, 32'h31, 32'h51, 0, 0, 32'h8765_4000, 32'h12, 0, 0, 32'h3, 0};
    w = '{1, 1, 0, 0, 1, 1, 0, 0, 1, 1, 0, 0, 1, 0};
    probe_apb_back_to_back(a, d, w);
    reg_write(12'h040, 32'h0);
    reg_write(12'h044, 32'h0);
    set_ctrl(1);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h4000);
    for (int round = 0; round < 4; round++) begin
      int polls;
      rd(1, va + u64_t'(round) * 64'h1000, 1);
      wait_idle();
      model.begin_change();
      pt.map_s1(0, va + u64_t'(round) * 64'h1000, plan_pa(0, 2) + u64_t'(round) * 64'h1000, PAGE_4K);
      a = '{12'h010, 12'h014, 12'h00C, 12'h004, 12'h008};
      d = '{32'(va + u64_t'(round) * 64'h1000) & 32'hFFFF_F000, 32'(va >> 32), 32'(round % 2 ? 2 : 1), 32'h1, 0};
      w = '{1, 1, 1, 1, 0};
      probe_apb_back_to_back(a, d, w);
      polls = 0;
      do begin
        reg_read(12'h008, v);
        polls++;
      end while (v[0] && polls < 1000);
      if (v[0]) tb_error("SYNC written back to back did not end");
      model.end_change();
      rd(1, va + u64_t'(round) * 64'h1000 + 64'h40, 1);
      wr(2, va + u64_t'(round) * 64'h1000 + 64'h400, 1);
      wait_idle();
    end
  endtask

  // A prefetch starts only with two walk slots free. How many candidates were queued or dropped cannot be
  // told apart at the ports, so the count of prefetches is printed and not checked.
  task automatic test_probe_prefetch_slot_rule();
    u64_t va;
    u64_t pf_slot[$];
    int demands;
    int pf_reads;
    set_ctrl(1);
    va = plan_va(0, 0);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s1(0, 16));
    for (int p = 0; p < 64; p++) pt.map_s1(0, va + u64_t'(p) * 64'h1000, plan_pa(0, 1) + u64_t'(p) * 64'h1000, PAGE_4K);
    set_ctx(0, 1, 0);
    set_stream(0, 1, 0);
    demands = NUM_WALK + 2;
    for (int round = 0; round < 3; round++) begin
      probe_walk_latency(10);
      set_ctx(0, 1, 0);
      cold();
      rd(0, va + 64'h3F000, 1);
      wait_idle();
      set_ctx(0, 1, 1);
      probe_walk_latency(150 + 50 * round);
      pf_slot.delete();
      for (int i = 0; i < demands; i++) pf_slot.push_back(pt.s1_slot(0, va + u64_t'(4 * i + 1) * 64'h1000, 3, 0));
      probe_walk_log.delete();
      probe_walk_log_on = 1;

      // Demand misses on pages 4i, each making page 4i + 1 a prefetch candidate
      for (int i = 0; i < demands; i++) rd(i, va + u64_t'(4 * i) * 64'h1000, 1);
      wait_idle();
      repeat (600) @(posedge clk);
      probe_walk_log_on = 0;
      pf_reads = 0;
      foreach (probe_walk_log[n])
        if (probe_walk_log[n].addr inside {pf_slot}) begin
          pf_reads++;
          if (probe_walk_log[n].busy > NUM_WALK - 2)
            tb_error($sformatf("prefetch read %010h issued with %0d other walk reads outstanding, NUM_WALK %0d",
                               probe_walk_log[n].addr, probe_walk_log[n].busy, NUM_WALK));
        end
      $display("[%0d] round %0d: %0d demand misses, %0d prefetch walks of the next pages", cycle, round, demands,
               pf_reads);
      if (pf_reads == 0) tb_error("no prefetch ran");
    end
  endtask

  // A hit refused by its permissions is walked again while the tables are being changed, so the TLB can
  // hold the old and the new translation of one page until the invalidation. Every lookup in between
  // must give one of the two, never a mixture.
  task automatic test_probe_refused_hit_refill();
    u64_t va;
    u64_t ipa;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s1(0, 16));
    for (int p = 0; p < 4; p++) pt.map_s1(0, va + u64_t'(p) * 64'h1000, plan_pa(0, 1) + 64'h1000, PAGE_4K, 2'b11);
    set_ctx(0);
    set_stream(0, 1, 0);
    for (int p = 0; p < 4; p++) begin
      u64_t page;
      page = va + u64_t'(p) * 64'h1000;
      rd(1, page, 1);
      wait_idle();
      model.begin_change();
      pt.map_s1(0, page, plan_pa(0, 1) + 64'h2000 + u64_t'(p) * 64'h4000, PAGE_4K, 2'b01);
      wr(2, page + 64'h100, 1);
      wait_idle();
      for (int i = 0; i < 4; i++) begin
        rd(3, page + u64_t'(i) * 64'h40, 1);
        wr(4, page + 64'h200 + u64_t'(i) * 64'h40, 1);
      end
      wait_idle();
      invalidate(INV_VA, 0, page);
      sync_wait();
      rd(5, page + 64'h300, 1);
      wr(6, page + 64'h400, 1);
      wait_idle();
      progress($sformatf("stage-1 page %0d made writable at a new PA", p));
    end

    // The same through a stage-2 permission in a nested context
    va = plan_va(1, 0);
    ipa = plan_ipa(1, 0);
    probe_nested(1, 1, va, ipa, plan_pa(1, 1), 64'h4000, PAGE_4K, PAGE_4K);
    for (int p = 0; p < 4; p++) pt.map_s2(1, ipa + u64_t'(p) * 64'h1000, plan_pa(1, 1) + 64'h1000, PAGE_4K, 2'b01);
    for (int p = 0; p < 4; p++) begin
      u64_t page;
      page = va + u64_t'(p) * 64'h1000;
      cold();
      rd(1, page, 1, 1);
      wait_idle();
      model.begin_change();
      pt.map_s2(1, ipa + u64_t'(p) * 64'h1000, plan_pa(1, 1) + 64'h2000 + u64_t'(p) * 64'h4000, PAGE_4K, 2'b11);
      wr(2, page + 64'h100, 1, 1);
      wait_idle();
      for (int i = 0; i < 4; i++) begin
        rd(3, page + u64_t'(i) * 64'h40, 1, 1);
        wr(4, page + 64'h200 + u64_t'(i) * 64'h40, 1, 1);
      end
      wait_idle();
      invalidate(INV_IPA, 1, ipa + u64_t'(p) * 64'h1000);
      sync_wait();
      rd(5, page + 64'h300, 1, 1);
      wr(6, page + 64'h400, 1, 1);
      wait_idle();
      progress($sformatf("stage-2 page %0d made writable at a new PA", p));
    end
    check_all_records();
  endtask

  // Every readable register is zero after reset, from a random initial state and from a busy one
  task automatic probe_check_reset_values(string when);
    bit [11:0] regs[$];
    bit [31:0] v;
    int bad;
    regs = '{12'h000, 12'h008, 12'h010, 12'h014, 12'h018};
    for (int s = 0; s < 8; s++) regs.push_back(12'(12'h040 + 4 * s));
    for (int r = 0; r < 5; r++) regs.push_back(12'(12'h080 + 4 * r));
    for (int c = 0; c < 8; c++) begin
      for (int r = 0; r < 5; r++) regs.push_back(ctx_reg(c, 4 * r));
      for (int r = 0; r < 5; r++) regs.push_back(ctx_reg(c, 12'h20 + 4 * r));
    end
    bad = 0;
    foreach (regs[i]) begin
      reg_read(regs[i], v);
      if (v != 0) begin
        bad++;
        tb_error($sformatf("register %03h reads %08h %s", regs[i], v, when));
      end
    end
    if (irq) tb_error($sformatf("o_irq high %s", when));
    $display("[%0d] %0d registers read %s, %0d not zero", cycle, regs.size(), when, bad);
  endtask

  task automatic test_probe_reset_values();
    probe_check_reset_values("after the first reset");

    // Translation from the reset TLB and walk cache
    set_ctrl(1);
    wins.delete();
    short_latency();
    setup_mode(MODE_NESTED, 0, 0, 1, 1, 1);
    random_traffic(80, 8, 50, 0);
    wait_idle();
    check_all_records();

    // Every register written, records pending, then reset
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < 8; c++) begin
        pt.tables[c] = '{default: 0};
        set_ctx(c, 1, 1, 1);
        reg_write(ctx_reg(c, 4), 32'hFFFF_F000);
        reg_write(ctx_reg(c, 8), 32'hFF);
        reg_write(ctx_reg(c, 12), 32'hFFFF_F000);
        reg_write(ctx_reg(c, 16), 32'hFF);
        set_stream(c, 1, c);
      end
      reg_write(12'h010, 32'hFFFF_F000);
      reg_write(12'h014, 32'hFFFF);
      set_ctrl(1, 1, 1);
      set_stream(5, 0, 0);
      for (int c = 0; c < 8; c++) if (c != 5) rd(1, 64'h8000_0000_0000 + u64_t'(c) * 64'h1000, 1, c);
      rd(2, 64'h1000, 1, 5);
      wait_idle();
      reg_write(12'h004, 32'h1);
      if (!irq) tb_error("o_irq low with every record pending");
      do_reset(1 + 2 * r);
      walk_ns_set = 0;
      repeat (2) @(posedge clk);
      probe_check_reset_values($sformatf("after a reset of %0d cycles from a busy state", 1 + 2 * r));
    end
  endtask

  // The NS bit is read when a burst is accepted, so downstream AxPROT[1] follows it on TLB hits made under
  // the other value
  task automatic test_probe_ns_change_on_hits();
    u64_t va;
    short_latency();
    set_ctrl(1);
    va = plan_va(0, 0);
    probe_s1(0, 0, va, plan_pa(0, 1), 64'h4000);
    for (int p = 0; p < 4; p++) axi_read(1, va + u64_t'(p) * 64'h1000, 0, MAX_SIZE, 1, 3'b001, 0);
    wait_idle();
    u_walk.expect_ns = -1;
    for (int round = 0; round < 4; round++) begin
      bit ns;
      ns = round % 2;
      reg_write(ctx_reg(0, 0), (model.r_ctx[0][0] & ~32'h4) | (32'(ns) << 2));
      for (int p = 0; p < 4; p++) begin
        axi_read(2, va + u64_t'(p) * 64'h1000 + 64'h40, 1, MAX_SIZE, 1, 3'b001, 0);
        axi_write(3, va + u64_t'(p) * 64'h1000 + 64'h400 + u64_t'(round) * 64'h80, 1, MAX_SIZE, 1, 3'b000, 0);
        axi_read(4, va + u64_t'(p) * 64'h1000 + 64'h80, 1, MAX_SIZE, 1, 3'b011, 0);
      end
      wait_idle();
      progress($sformatf("context NS %0b on hits", ns));
    end
  endtask

  // A few hot pages hit from many IDs on both channels, with walks of one to three cycles, while pages are
  // moved, unmapped and mapped again under invalidations of every kind and SYNCs
  task automatic test_probe_hot_page_storm(int rounds);
    u64_t va[2];
    u64_t ipa;
    random_knobs();
    u_slave.err_pct = 0;
    u_axi.r_backpressure = u_axi.r_backpressure / 2;
    u_axi.b_backpressure = u_axi.b_backpressure / 2;
    u_walk.lat_min = 1;
    u_walk.lat_max = 3;
    u_walk.ar_stall = 0;
    u_walk.r_gap = 0;
    u_slave.lat_min = 1;
    u_slave.lat_max = 4;
    set_ctrl(1, $urandom % 2);
    wins.delete();
    va[0] = plan_va(0, 0);
    va[1] = plan_va(1, 0);
    ipa = plan_ipa(0, 0);
    probe_nested(0, 0, va[0], ipa, plan_pa(0, 1), 64'h4000, PAGE_4K, PAGE_4K);
    set_ctx(0, 1, 1);
    probe_s1(1, 1, va[1], plan_pa(1, 1), 64'h4000, 1);
    add_window(va[0], 64'h4000, 0);
    add_window(va[1], 64'h4000, 1);
    for (int round = 0; round < rounds; round++) begin
      int c;
      int p;
      int change;
      c = int'($urandom % 2);
      p = int'($urandom % 4);
      change = int'($urandom % 3);
      fork
        random_traffic(40, 16, 50, 1);
      join_none
      repeat ($urandom % 40) @(posedge clk);
      model.begin_change();
      if (c == 0 && change == 1) begin
        if ($urandom % 2) mem.poke(pt.s2_slot(0, ipa + u64_t'(p) * 64'h1000, 3, 0), 0);
        else pt.map_s2(0, ipa + u64_t'(p) * 64'h1000, plan_pa(0, 1) + u64_t'($urandom % 8) * 64'h1000, PAGE_4K);
        case ($urandom % 3)
          0: invalidate(INV_IPA, 0, ipa + u64_t'(p) * 64'h1000);
          1: invalidate(INV_CTX, 0);
          default: invalidate(INV_ALL);
        endcase
      end else begin
        u64_t page;
        page = va[c] + u64_t'(p) * 64'h1000;
        if (change == 0) mem.poke(pt.s1_slot(c, page, 3, 0), 0);
        else pt.map_s1(c, page, (c ? plan_pa(1, 1) : ipa) + u64_t'($urandom % 4) * 64'h1000, PAGE_4K,
                       ($urandom % 4 == 0) ? 2'b11 : 2'b01);
        case ($urandom % 4)
          0: invalidate(INV_VA, c, page);
          1: invalidate(INV_CTX, c);
          2: invalidate(INV_ALL);
          default: invalidate(INV_IPA, c, ipa);
        endcase
      end
      if ($urandom % 3 == 0) reg_write(12'h004, 32'h1);
      sync_wait();
      wait fork;
      if (round % 10 == 9) progress($sformatf("round %0d", round));
    end
    wait_idle();
    check_all_records();
  endtask

  task automatic run_probe_test(input string name, output bit found);
    found = 1;
    case (name)
      "mmu_probe_stream_switch_at_accept": test_probe_stream_switch_at_accept();
      "mmu_probe_fault_record_clear_race": test_probe_fault_record_clear_race();
      "mmu_probe_join_at_walk_end": test_probe_join_at_walk_end();
      "mmu_probe_inv_at_walk_end": test_probe_inv_at_walk_end();
      "mmu_probe_fault_not_cached": test_probe_fault_not_cached();
      "mmu_probe_prefetch_join_fault": test_probe_prefetch_join_fault();
      "mmu_probe_long_bursts": test_probe_long_bursts();
      "mmu_probe_id_values": test_probe_id_values();
      "mmu_probe_ar_after_aw_faulting_write": test_probe_ar_after_aw_faulting_write();
      "mmu_probe_inv_block_boundaries": test_probe_inv_block_boundaries();
      "mmu_probe_size_clamps": test_probe_size_clamps();
      "mmu_probe_walk_exokay": test_probe_walk_exokay();
      "mmu_probe_long_stalls": test_probe_long_stalls();
      "mmu_probe_sync_cover": test_probe_sync_cover();
      "mmu_probe_nested_readonly_tables": test_probe_nested_readonly_tables();
      "mmu_probe_instruction_write_xn": test_probe_instruction_write_xn();
      "mmu_probe_reset_states": test_probe_reset_states();
      "mmu_probe_reg_strobes_reserved": test_probe_reg_strobes_reserved();
      "mmu_probe_perm_on_hit_each_bit": test_probe_perm_on_hit_each_bit();
      "mmu_probe_ignored_descriptor_bits": test_probe_ignored_descriptor_bits();
      "mmu_probe_nested_ipa_size_faults": test_probe_nested_ipa_size_faults();
      "mmu_probe_inv_requeues_held_hits": test_probe_inv_requeues_held_hits();
      "mmu_probe_traffic_during_sync": test_probe_traffic_during_sync();
      "mmu_probe_ttbr_switch_in_use": test_probe_ttbr_switch_in_use();
      "mmu_probe_issue_order": test_probe_issue_order();
      "mmu_probe_resp_codes_pass": test_probe_resp_codes_pass();
      "mmu_probe_same_id_waits_for_fault": test_probe_same_id_waits_for_fault();
      "mmu_probe_prefetch_sync_and_inv": test_probe_prefetch_sync_and_inv();
      "mmu_probe_sync_at_sync_end": test_probe_sync_at_sync_end();
      "mmu_probe_small_start_table_base": test_probe_small_start_table_base();
      "mmu_probe_s2_start_level_above_ipa": test_probe_s2_start_level_above_ipa();
      "mmu_probe_apb_back_to_back": test_probe_apb_back_to_back();
      "mmu_probe_prefetch_slot_rule": test_probe_prefetch_slot_rule();
      "mmu_probe_refused_hit_refill": test_probe_refused_hit_refill();
      "mmu_probe_reset_values": test_probe_reset_values();
      "mmu_probe_ns_change_on_hits": test_probe_ns_change_on_hits();
      "mmu_probe_hot_page_storm": test_probe_hot_page_storm(16);
      default: found = 0;
    endcase
  endtask

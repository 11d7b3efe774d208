// Directed tests

  // Pages that always translate, one per context, used as passing traffic beside a fault
  u64_t pass_va[8];

  task automatic map_pass_page(int c);
    pass_va[c] = 64'h0000_0F00_0000 + u64_t'(c) * 64'h10_0000;
    map_window(c, pass_va[c], plan_ipa(c, 7), plan_pa(c, 7), 64'h1000, PAGE_4K, PAGE_4K);
  endtask

  // Check the model against the case's intent, then run the fault beside passing traffic
  task automatic fault_case(string what, int c, int stream, u64_t va, bit write, bit [2:0] prot, fault_e fault,
                            bit stage2, int level, bit s1walk = 0, int pass_stream = -1);
    outcome_t o;
    int rec;
    if (pass_stream < 0) pass_stream = stream;
    o = model.translate(va, prot, write, stream, 0);
    if (o.fault != fault || o.stage2 != stage2 || o.level != level || o.s1walk != s1walk)
      tb_error($sformatf("case %s: the model predicts %s", what, outcome_str(o)));
    rec = o.global_rec ? 8 : o.ctx;
    rd(1, pass_va[c], 2, pass_stream);
    wr(2, pass_va[c] + 64'h200, 2, pass_stream);
    if (write) axi_write(1, va, 1, MAX_SIZE, 1, prot, stream, 0);
    else axi_read(1, va, 1, MAX_SIZE, 1, prot, stream);
    rd(1, pass_va[c] + 64'h40, 2, pass_stream);
    rd(3, pass_va[c] + 64'h80, 4, pass_stream);
    wait_idle();
    if (rec_faults[rec].size() != 1)
      tb_error($sformatf("case %s: %0d faults seen in record %0d, expected 1", what, rec_faults[rec].size(), rec));
    $display("[%0d] case %s %s", cycle, what, write ? "write" : "read");
    check_record(rec, 1);
  endtask

  task automatic fault_both(string what, int c, int stream, u64_t va, bit [2:0] prot, fault_e fault, bit stage2,
                            int level, bit s1walk = 0, int pass_stream = -1);
    fault_case(what, c, stream, va, 0, prot, fault, stage2, level, s1walk, pass_stream);
    fault_case(what, c, stream, va, 1, prot, fault, stage2, level, s1walk, pass_stream);
  endtask

  // Cold caches before a case that depends on walk reads
  task automatic cold();
    invalidate(INV_ALL);
    sync_wait();
  endtask

  // Walk-port error on one descriptor, as SLVERR or DECERR
  task automatic walk_error_case(string what, int c, int stream, u64_t va, u64_t desc_pa, bit stage2, int level,
                                 bit s1walk, logic [1:0] resp);
    mem.walk_err[desc_pa >> 3] = resp;
    cold();
    fault_case(what, c, stream, va, 0, 3'b011, FAULT_EXTERNAL, stage2, level, s1walk);
    cold();
    fault_case(what, c, stream, va, 1, 3'b011, FAULT_EXTERNAL, stage2, level, s1walk);
    mem.walk_err.delete(desc_pa >> 3);
  endtask

  function automatic u64_t s1_desc(u64_t oa, int level, bit tbl, bit af = 1, bit [1:0] ap = 2'b01, bit pxn = 0,
                                   bit uxn = 0);
    u64_t d;
    d = tbl ? pt.table_desc(oa) : pt.s1_leaf(oa, level, ap, pxn, uxn, af);
    return d;
  endfunction

  // Stage-1 fault of every type at every level
  task automatic test_faults_s1();
    u64_t f;
    u64_t oa_high;
    short_latency();
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s1(0, 16));
    map_pass_page(0);
    f = 64'h0000_2000_0000;
    pt.map_s1(0, f, plan_pa(0, 1), PAGE_4K);
    pt.map_s1(0, 64'h0300_0000_0000, plan_pa(0, 2), PAGE_4K);
    set_ctx(0);
    set_stream(0, 1, 0);
    pt.tables[1] = '{default: 0};
    void'(pt.new_s1(1, 25));
    map_pass_page(1);
    set_ctx(1, 1, 0, 0);
    set_stream(1, 1, 1);
    oa_high = 64'h0100_0000_0000;

    // Translation faults
    fault_both("s1 translation L3", 0, 0, f + 64'h1000, 3'b011, FAULT_TRANSLATION, 0, 3);
    fault_both("s1 translation L2", 0, 0, f + 64'h20_0000, 3'b011, FAULT_TRANSLATION, 0, 2);
    fault_both("s1 translation L1", 0, 0, f + 64'h4000_0000, 3'b011, FAULT_TRANSLATION, 0, 1);
    fault_both("s1 translation L0", 0, 0, f + 64'h80_0000_0000, 3'b011, FAULT_TRANSLATION, 0, 0);
    mem.poke(pt.s1_slot(0, 64'h0100_0000_0000, 0, 0), 64'h401);
    fault_both("s1 block at L0", 0, 0, 64'h0100_0000_0000, 3'b011, FAULT_TRANSLATION, 0, 0);
    mem.poke(pt.s1_slot(0, f + 64'h2000, 3, 0), 64'h401 | plan_pa(0, 1));
    fault_both("s1 L3 with bit 1 clear", 0, 0, f + 64'h2000, 3'b011, FAULT_TRANSLATION, 0, 3);

    // Address size faults
    fault_both("s1 VA beyond T0SZ", 1, 1, 64'h80_0000_1000, 3'b011, FAULT_ADDR_SIZE, 0, 0);
    mem.poke(pt.s1_slot(0, 64'h0180_0000_0000, 0, 0), pt.table_desc(plan_pa(0, 3)) | oa_high);
    fault_both("s1 table OA high L0", 0, 0, 64'h0180_0000_0000, 3'b011, FAULT_ADDR_SIZE, 0, 0);
    mem.poke(pt.s1_slot(0, f + 64'h8000_0000, 1, 0), s1_desc(oa_high, 1, 0));
    fault_both("s1 block OA high L1", 0, 0, f + 64'h8000_0000, 3'b011, FAULT_ADDR_SIZE, 0, 1);
    mem.poke(pt.s1_slot(0, f + 64'h40_0000, 2, 0), s1_desc(oa_high, 2, 0));
    fault_both("s1 block OA high L2", 0, 0, f + 64'h40_0000, 3'b011, FAULT_ADDR_SIZE, 0, 2);
    mem.poke(pt.s1_slot(0, f + 64'h3000, 3, 0), s1_desc(oa_high, 3, 0));
    fault_both("s1 page OA high L3", 0, 0, f + 64'h3000, 3'b011, FAULT_ADDR_SIZE, 0, 3);

    // Access flag faults
    mem.poke(pt.s1_slot(0, f + 64'hC000_0000, 1, 0), s1_desc(plan_pa(0, 4), 1, 0, 0));
    fault_both("s1 access flag L1", 0, 0, f + 64'hC000_0000, 3'b011, FAULT_ACCESS, 0, 1);
    mem.poke(pt.s1_slot(0, f + 64'h60_0000, 2, 0), s1_desc(plan_pa(0, 4), 2, 0, 0));
    fault_both("s1 access flag L2", 0, 0, f + 64'h60_0000, 3'b011, FAULT_ACCESS, 0, 2);
    mem.poke(pt.s1_slot(0, f + 64'h4000, 3, 0), s1_desc(plan_pa(0, 4), 3, 0, 0));
    fault_both("s1 access flag L3", 0, 0, f + 64'h4000, 3'b011, FAULT_ACCESS, 0, 3);

    // Permission faults
    mem.poke(pt.s1_slot(0, f + 64'h5000, 3, 0), s1_desc(plan_pa(0, 4), 3, 0, 1, 2'b11));
    fault_case("s1 write to read-only L3", 0, 0, f + 64'h5000, 1, 3'b011, FAULT_PERMISSION, 0, 3);
    fault_case("s1 unprivileged write to read-only L3", 0, 0, f + 64'h5000, 1, 3'b010, FAULT_PERMISSION, 0, 3);
    mem.poke(pt.s1_slot(0, f + 64'h80_0000, 2, 0), s1_desc(plan_pa(0, 4), 2, 0, 1, 2'b00));
    fault_both("s1 unprivileged access to privileged L2", 0, 0, f + 64'h80_0000, 3'b010, FAULT_PERMISSION, 0, 2);
    mem.poke(pt.s1_slot(0, f + 64'h1_0000_0000, 1, 0), s1_desc(plan_pa(0, 4), 1, 0, 1, 2'b01, 1, 0));
    fault_case("s1 privileged instruction under PXN L1", 0, 0, f + 64'h1_0000_0000, 0, 3'b101, FAULT_PERMISSION, 0, 1);
    mem.poke(pt.s1_slot(0, f + 64'h6000, 3, 0), s1_desc(plan_pa(0, 4), 3, 0, 1, 2'b01, 0, 1));
    fault_case("s1 unprivileged instruction under UXN L3", 0, 0, f + 64'h6000, 0, 3'b100, FAULT_PERMISSION, 0, 3);

    // Walk-port errors at each level
    for (int level = 0; level <= 3; level++)
      walk_error_case($sformatf("s1 walk error L%0d", level), 0, 0, 64'h0300_0000_0000,
                      pt.s1_slot(0, 64'h0300_0000_0000, level, 0), 0, level, 0, level % 2 ? 2'b11 : 2'b10);
  endtask

  // Stage-2 faults, alone and under a nested walk
  task automatic test_faults_s2();
    u64_t f;
    u64_t oa_high;
    short_latency();
    set_ctrl(1);
    oa_high = 64'h0100_0000_0000;

    // Stage 2 alone, start level 1
    pt.tables[2] = '{default: 0};
    void'(pt.new_s2(2, 24, 1));
    map_pass_page(2);
    f = 64'h0020_0000_0000;
    pt.map_s2(2, f, plan_pa(2, 1), PAGE_4K);
    pt.map_s2(2, 64'h0030_0000_0000, plan_pa(2, 2), PAGE_4K);
    set_ctx(2);
    set_stream(2, 1, 2);
    fault_both("s2 translation L3", 2, 2, f + 64'h1000, 3'b011, FAULT_TRANSLATION, 1, 3);
    fault_both("s2 translation L2", 2, 2, f + 64'h20_0000, 3'b011, FAULT_TRANSLATION, 1, 2);
    fault_both("s2 translation L1", 2, 2, f + 64'h4000_0000, 3'b011, FAULT_TRANSLATION, 1, 1);
    mem.poke(pt.s2_slot(2, f + 64'h8000_0000, 1, 0), pt.table_desc(plan_pa(2, 3)) | oa_high);
    fault_both("s2 table OA high L1", 2, 2, f + 64'h8000_0000, 3'b011, FAULT_ADDR_SIZE, 1, 1);
    mem.poke(pt.s2_slot(2, f + 64'h40_0000, 2, 0), pt.s2_leaf(oa_high, 2, 2'b11, 0, 1));
    fault_both("s2 block OA high L2", 2, 2, f + 64'h40_0000, 3'b011, FAULT_ADDR_SIZE, 1, 2);
    mem.poke(pt.s2_slot(2, f + 64'h3000, 3, 0), pt.s2_leaf(oa_high, 3, 2'b11, 0, 1));
    fault_both("s2 page OA high L3", 2, 2, f + 64'h3000, 3'b011, FAULT_ADDR_SIZE, 1, 3);
    mem.poke(pt.s2_slot(2, f + 64'hC000_0000, 1, 0), pt.s2_leaf(plan_pa(2, 4), 1, 2'b11, 0, 0));
    fault_both("s2 access flag L1", 2, 2, f + 64'hC000_0000, 3'b011, FAULT_ACCESS, 1, 1);
    mem.poke(pt.s2_slot(2, f + 64'h60_0000, 2, 0), pt.s2_leaf(plan_pa(2, 4), 2, 2'b11, 0, 0));
    fault_both("s2 access flag L2", 2, 2, f + 64'h60_0000, 3'b011, FAULT_ACCESS, 1, 2);
    mem.poke(pt.s2_slot(2, f + 64'h4000, 3, 0), pt.s2_leaf(plan_pa(2, 4), 3, 2'b11, 0, 0));
    fault_both("s2 access flag L3", 2, 2, f + 64'h4000, 3'b011, FAULT_ACCESS, 1, 3);
    mem.poke(pt.s2_slot(2, f + 64'h5000, 3, 0), pt.s2_leaf(plan_pa(2, 4), 3, 2'b01, 0, 1));
    fault_case("s2 write to read-only L3", 2, 2, f + 64'h5000, 1, 3'b011, FAULT_PERMISSION, 1, 3);
    mem.poke(pt.s2_slot(2, f + 64'h80_0000, 2, 0), pt.s2_leaf(plan_pa(2, 4), 2, 2'b10, 0, 1));
    fault_case("s2 read of write-only L2", 2, 2, f + 64'h80_0000, 0, 3'b011, FAULT_PERMISSION, 1, 2);
    mem.poke(pt.s2_slot(2, f + 64'h1_0000_0000, 1, 0), pt.s2_leaf(plan_pa(2, 5), 1, 2'b11, 1, 1));
    fault_case("s2 instruction under XN L1", 2, 2, f + 64'h1_0000_0000, 0, 3'b101, FAULT_PERMISSION, 1, 1);
    for (int level = 1; level <= 3; level++)
      walk_error_case($sformatf("s2 walk error L%0d", level), 2, 2, 64'h0030_0000_0000,
                      pt.s2_slot(2, 64'h0030_0000_0000, level, 0), 1, level, 0, level % 2 ? 2'b10 : 2'b11);

    // Start level 0, a bad SL0, too many start tables and an IPA beyond VT0SZ
    pt.tables[3] = '{default: 0};
    void'(pt.new_s2(3, 24, 2));
    map_pass_page(3);
    set_ctx(3);
    set_stream(3, 1, 3);
    fault_both("s2 translation L0", 3, 3, 64'h80_0000_0000, 3'b011, FAULT_TRANSLATION, 1, 0);
    pt.map_s2(3, 64'h80_3000_0000, plan_pa(3, 2), PAGE_4K);
    walk_error_case("s2 walk error L0", 3, 3, 64'h80_3000_0000, pt.s2_slot(3, 64'h80_3000_0000, 0, 0), 1, 0, 0,
                    2'b10);
    pt.tables[4] = pt.tables[3];
    pt.tables[4].sl0 = 3;
    set_ctx(4);
    set_stream(4, 1, 4);
    fault_both("s2 SL0 of 3", 3, 4, 64'h0030_0000_0000, 3'b011, FAULT_TRANSLATION, 1, 0, 0, 3);
    pt.tables[4].sl0 = 0;
    set_ctx(4);
    fault_both("s2 more than 16 start tables", 3, 4, 64'h0030_0000_0000, 3'b011, FAULT_TRANSLATION, 1, 0, 0, 3);
    pt.tables[5] = '{default: 0};
    void'(pt.new_s2(5, 32, 1));
    map_pass_page(5);
    set_ctx(5);
    set_stream(5, 1, 5);
    fault_both("s2 IPA beyond VT0SZ", 5, 5, 64'h2_0000_0000, 3'b011, FAULT_ADDR_SIZE, 1, 0);

    // Nested: stage-2 faults on stage-1 table reads, and on the final IPA
    begin
      u64_t v;
      u64_t table_ipa;
      u64_t leaf_pa;
      u64_t good;
      pt.tables[6] = '{default: 0};
      pt.tbl_block = 0;
      void'(pt.new_s2(6, 24, 1));
      void'(pt.new_s1(6, 16));
      map_pass_page(6);
      v = 64'h0000_4000_0000;
      map_window(6, v, plan_ipa(6, 1), plan_pa(6, 1), 64'h1000, PAGE_4K, PAGE_4K);
      pt.map_s1(6, v + 64'h1000, plan_ipa(6, 1) + 64'h1000, PAGE_4K);
      pt.tbl_block = 1;
      set_ctx(6);
      set_stream(6, 1, 6);
      fault_both("nested s2 translation on the final IPA", 6, 6, v + 64'h1000, 3'b011, FAULT_TRANSLATION, 1, 3);

      // A walk fault on the final IPA comes before the stage-1 permission check
      pt.map_s1(6, v + 64'h2000, plan_ipa(6, 1) + 64'h2000, PAGE_4K, 2'b11);
      fault_case("nested s2 translation before the stage-1 permission", 6, 6, v + 64'h2000, 1, 3'b011,
                 FAULT_TRANSLATION, 1, 3);
      pt.map_s2(6, plan_ipa(6, 1) + 64'h2000, plan_pa(6, 1) + 64'h2000, PAGE_4K, 2'b01);
      fault_case("nested stage-1 permission before the stage-2 permission", 6, 6, v + 64'h2000, 1, 3'b011,
                 FAULT_PERMISSION, 0, 3);
      table_ipa = pt.s1_slot_ipa(6, v, 3);
      leaf_pa = pt.s2_slot(6, table_ipa, 3, 0);
      good = mem.peek(leaf_pa);
      mem.poke(leaf_pa, 0);
      cold();
      fault_both("nested s2 translation on a stage-1 table", 6, 6, v, 3'b011, FAULT_TRANSLATION, 1, 3, 1);
      mem.poke(leaf_pa, good & ~u64_t'(64'h400));
      cold();
      fault_both("nested s2 access flag on a stage-1 table", 6, 6, v, 3'b011, FAULT_ACCESS, 1, 3, 1);
      mem.poke(leaf_pa, (good & ~u64_t'(64'hC0)) | 64'h80);
      cold();
      fault_both("nested s2 permission on a stage-1 table", 6, 6, v, 3'b011, FAULT_PERMISSION, 1, 3, 1);
      mem.poke(leaf_pa, good);
      walk_error_case("nested s2 walk error on a stage-1 table", 6, 6, v, leaf_pa, 1, 3, 1, 2'b10);
    end
  endtask

  // Stream faults and address size faults of bypass
  task automatic test_stream_faults();
    short_latency();
    pass_va[0] = plan_pa(0, 0);
    pass_va[7] = plan_pa(0, 0);
    fault_both("address size with translation disabled", 7, 7, 64'h0100_0000_2000, 3'b011, FAULT_ADDR_SIZE, 0, 0);
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    set_ctx(0);
    set_stream(0, 1, 0);
    fault_both("address size in context bypass", 0, 0, 64'h8000_0000_2000, 3'b011, FAULT_ADDR_SIZE, 0, 0);
    set_stream(7, 1, 0);
    set_stream(3, 0, 0);
    for (int id = 0; id < 4; id++) begin
      rd(id, plan_pa(0, 0) + u64_t'(id) * 64'h1000, 4, 7);
      rd(id, plan_pa(0, 0) + u64_t'(id) * 64'h1000, 4, 3);
      wr(id + 4, plan_pa(0, 0) + u64_t'(id) * 64'h1000 + 64'h400, 4, 3);
      wr(id + 4, plan_pa(0, 0) + u64_t'(id) * 64'h1000 + 64'h800, 4, 7);
    end
    wait_idle();
    if (rec_faults[8].size() != 8) tb_error($sformatf("%0d stream faults recorded, expected 8", rec_faults[8].size()));
    check_record(8);
    fault_both("stream fault", 7, 3, plan_pa(0, 0), 3'b011, FAULT_STREAM, 0, 0, 0, 7);

    // Dropped W beats are taken at full rate
    begin
      longint first;
      longint last;
      int beats;
      wr(9, plan_pa(0, 0), 16, 3);
      beats = 0;
      while (beats < 16) begin
        @(posedge clk);
        if (m_wvalid && s_wready) begin
          if (beats == 0) first = cycle;
          last = cycle;
          beats++;
        end
      end
      wait_idle();
      $display("[%0d] 16 dropped W beats taken in %0d cycles", cycle, last - first + 1);
      if (last - first + 1 != 16) tb_error($sformatf("16 dropped W beats took %0d cycles", last - first + 1));
      check_record(8);
    end
  endtask

  // Several misses to one page make one walk
  task automatic test_walk_merge();
    int start_reads;
    int levels;
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s1(0, 16));
    map_window(0, plan_va(0, 0), plan_pa(0, 0), 0, 64'h4000, PAGE_4K, PAGE_4K);
    set_ctx(0);
    set_stream(0, 1, 0);
    for (int round = 0; round < 3; round++) begin
      cold();
      start_reads = u_walk.reads;
      for (int id = 0; id < 8; id++) begin
        rd(id, plan_va(0, 0) + u64_t'(round) * 64'h1000 + u64_t'(id) * 64'h40, 2);
        if (id % 3 == 0) wr(id, plan_va(0, 0) + u64_t'(round) * 64'h1000 + 64'h800 + u64_t'(id) * 64'h40, 2);
      end
      wait_idle();
      levels = u_walk.reads - start_reads;
      $display("[%0d] round %0d: 8 reads and 3 writes to one page made %0d walk reads", cycle, round, levels);
      if (levels > 4) tb_error($sformatf("misses to one page made %0d walk reads, one walk needs 4", levels));
    end
  endtask

  // Cycles from the upstream AR handshake to the downstream one, for a lone read
  task automatic timed_read(int id, u64_t va, output int cycles);
    longint start;
    rd(id, va, 4);
    while (!(m_arvalid && s_arready)) @(posedge clk);
    start = cycle;
    while (!(d_arvalid && d_arready)) @(posedge clk);
    cycles = int'(cycle - start);
    wait_idle();
  endtask

  // Prefetch of the next page, and a prefetch that faults
  task automatic test_prefetch();
    int cycles;
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 24, 1));
    void'(pt.new_s1(0, 16));
    map_pass_page(0);
    map_window(0, plan_va(0, 0), plan_ipa(0, 0), plan_pa(0, 0), 64'h3000, PAGE_4K, PAGE_2M);
    set_ctx(0, 1, 1);
    set_stream(0, 1, 0);
    cold();

    // A miss on page 0 prefetches page 1, whose first use prefetches page 2
    for (int p = 0; p < 3; p++) begin
      timed_read(0, plan_va(0, 0) + u64_t'(p) * 64'h1000, cycles);
      $display("[%0d] page %0d: %0d cycles from AR to downstream AR (NUM_WALK %0d)", cycle, p, cycles, NUM_WALK);
      if (p > 0 && NUM_WALK > 2 && cycles > 40) tb_error($sformatf("page %0d was not prefetched", p));
      repeat (1200) @(posedge clk);
    end

    // The prefetch of page 3 faulted and left no record
    check_record(0);
    fault_case("demand access after a faulting prefetch", 0, 0, plan_va(0, 0) + 64'h3000, 0, 3'b011, FAULT_TRANSLATION,
               0, 3);

    // No prefetch past the top of a 25-bit VA range
    begin
      int start_reads;
      pt.tables[1] = '{default: 0};
      void'(pt.new_s1(1, 39));
      pt.map_s1(1, 64'h1FF_F000, plan_pa(1, 0), PAGE_4K);
      pt.map_s1(1, 64'h1FF_E000, plan_pa(1, 0) + 64'h1000, PAGE_4K);
      set_ctx(1, 1, 1);
      set_stream(1, 1, 1);
      cold();
      start_reads = u_walk.reads;
      rd(0, 64'h1FF_F000, 2, 1);
      wait_idle();
      repeat (400) @(posedge clk);
      $display("[%0d] top page of a 25-bit VA range: %0d walk reads", cycle, u_walk.reads - start_reads);
      if (u_walk.reads - start_reads != 2)
        tb_error($sformatf("a miss on the top page made %0d walk reads, its own walk needs 2", u_walk.reads - start_reads));
      check_record(1);
    end
  endtask

  // Table changes with invalidations of every kind, while traffic runs
  task automatic test_inv_race(int rounds);
    u64_t page;
    u64_t ipa_page;
    random_knobs();
    set_ctrl(1);
    wins.delete();
    setup_mode(MODE_NESTED, 0, 0, 1, 1, 0);
    setup_mode(MODE_NESTED, 1, 1, 1, 0, 0);
    for (int round = 0; round < rounds; round++) begin
      int kind;
      int c;
      fork
        random_traffic(40, 8, 30, 0);
      join_none
      repeat ($urandom % 200) @(posedge clk);
      c = int'($urandom % 2);
      kind = int'($urandom % 4);
      page = plan_va(c, 0) + u64_t'($urandom % 16) * 64'h1000;
      ipa_page = plan_ipa(c, 0) + u64_t'($urandom % 16) * 64'h1000;
      model.begin_change();
      case (kind)
        0: pt.map_s1(c, page, plan_ipa(c, 0) + u64_t'($urandom % 16) * 64'h1000, PAGE_4K);
        1: pt.map_s2(c, ipa_page, plan_pa(c, 0) + u64_t'($urandom % 16) * 64'h1000, PAGE_4K);
        default: pt.map_s1(c, page, plan_ipa(c, 0) + u64_t'($urandom % 16) * 64'h1000, PAGE_4K);
      endcase
      case (kind)
        0: invalidate(INV_VA, c, page);
        1: invalidate(INV_IPA, c, ipa_page);
        2: invalidate(INV_CTX, c);
        default: invalidate(INV_ALL);
      endcase
      sync_wait();
      wait fork;
      progress($sformatf("round %0d, %s", round, kind == 0 ? "VA" : kind == 1 ? "IPA" : kind == 2 ? "CTX" : "ALL"));
    end
    wait_idle();
    check_all_records();
  endtask

  // Two SYNCs back to back under streaming traffic
  task automatic test_sync_pair(int pairs);
    set_ctrl(1);
    wins.delete();
    setup_mode(MODE_NESTED, 0, 0, 1, 1, 0);
    for (int p = 0; p < pairs; p++) begin
      bit [31:0] v;
      int seq_mark;
      int first_mark;
      int polls;
      bit pending_seen;
      fork
        random_traffic(120, 8, 40, 0);
      join_none
      repeat (100 + $urandom % 100) @(posedge clk);
      first_mark = txn_seq;
      reg_write(12'h004, 32'h1);
      seq_mark = txn_seq;
      reg_write(12'h004, 32'h1);
      if (p % 2) reg_write(12'h004, 32'h1);
      reg_read(12'h008, v);
      pending_seen = v[1];
      if (v[0] != 1'b1) tb_error($sformatf("SYNC_STATUS %0h right after two SYNC writes under traffic", v));

      // The first SYNC cannot have ended while a burst accepted before it is still open
      begin
        bit older_open;
        older_open = 0;
        foreach (rd_open[id]) if (rd_open[id].size() != 0 && rd_open[id][0].seq < first_mark) older_open = 1;
        foreach (wr_open[id]) if (wr_open[id].size() != 0 && wr_open[id][0].seq < first_mark) older_open = 1;
        if (older_open && !v[1]) tb_error("SYNC_STATUS.PENDING clear after a second SYNC while the first was active");
      end
      polls = 0;
      do begin
        reg_read(12'h008, v);
        polls++;
      end while (v[0] && polls < 20000);
      if (v[0] || v[1]) tb_error($sformatf("SYNC_STATUS %0h after %0d polls under traffic", v, polls));
      foreach (rd_open[id])
        for (int i = 0; i < rd_open[id].size(); i++)
          if (rd_open[id][i].seq < seq_mark) tb_error($sformatf("SYNC ended before %s responded", txn_str(rd_open[id][i])));
      foreach (wr_open[id])
        for (int i = 0; i < wr_open[id].size(); i++)
          if (wr_open[id][i].seq < seq_mark) tb_error($sformatf("SYNC ended before %s responded", txn_str(wr_open[id][i])));
      $display("[%0d] SYNC pair %0d: PENDING seen %0b, ended after %0d polls with %0d bursts open", cycle, p,
               pending_seen, polls, open_count);
      wait fork;
    end
    wait_idle();
  endtask

  // Register writes and reads while traffic runs
  task automatic test_reg_traffic();
    random_knobs();
    set_ctrl(1);
    wins.delete();
    setup_mode(MODE_S1, 0, 0, 1, 0, 0);
    setup_mode(MODE_NESTED, 1, 1, 1, 1, 0);
    set_stream(2, 1, 0);
    add_window(plan_va(0, 0), 64'h1000, 2);
    fork
      random_traffic(400, 16, 40);
    join_none
    for (int i = 0; i < 30; i++) begin
      int c;
      c = 4 + int'($urandom % 4);
      reg_write(ctx_reg(c, 4 * int'($urandom % 5)), $urandom);
      reg_write(12'(12'h040 + 4 * (6 + int'($urandom % 2))), {25'h0, 3'(c), 4'h0});
      reg_write(12'h010 + 12'(4 * ($urandom % 2)), $urandom);
      reg_check(ctx_reg(c, 0), 0);
      reg_check(ctx_reg(0, 4), 0);
      reg_check(12'h000, 0);
      reg_check(12'h040, 0);
      if (i % 10 == 5) begin
        model.begin_change();
        set_stream(2, 1, ($urandom % 2) ? 0 : 1);
        sync_wait();
      end

      // Turn translation off and on again under traffic
      if (i % 10 == 8) begin
        model.begin_change();
        set_ctrl(0);
        sync_wait();
        model.begin_change();
        set_ctrl(1);
        sync_wait();
      end
    end
    wait fork;
    wait_idle();
    check_all_records();
  endtask

  // Secure and non-secure APB accesses
  task automatic test_apb_secure();
    bit slverr;
    bit [31:0] v;

    // Context 1 non-secure, context 0 secure
    reg_write(ctx_reg(1, 0), 32'h4);
    reg_write(ctx_reg(0, 4), 32'h1000);
    apb_write(12'h000, 32'h1, 4'hF, 1, slverr);
    reg_check(12'h000, 0);
    reg_check(12'h000, 1);
    apb_write(ctx_reg(0, 0), 32'h4, 4'hF, 1, slverr);
    apb_write(ctx_reg(0, 4), 32'h2000, 4'hF, 1, slverr);
    apb_write(ctx_reg(0, 16), 32'h1, 4'hF, 1, slverr);
    apb_write(ctx_reg(0, 32), 32'h1, 4'hF, 1, slverr);
    reg_check(ctx_reg(0, 4), 0);
    reg_check(ctx_reg(0, 4), 1);
    reg_check(ctx_reg(0, 0), 1);
    apb_write(ctx_reg(1, 0), 32'h0, 4'hF, 1, slverr);
    apb_write(ctx_reg(1, 0), 32'h0, 4'h1, 1, slverr);
    apb_write(ctx_reg(1, 0), 32'h0000_1900, 4'h2, 1, slverr);
    apb_write(ctx_reg(1, 0), 32'h0000_190F, 4'hF, 1, slverr);
    apb_write(ctx_reg(1, 4), 32'h3000, 4'hF, 1, slverr);
    reg_check(ctx_reg(1, 0), 1);
    reg_check(ctx_reg(1, 4), 1);

    // Stream entries: old and new context both count
    apb_write(12'h040, 32'h11, 4'hF, 1, slverr);
    reg_write(12'h044, 32'h11);
    apb_write(12'h044, 32'h01, 4'hF, 1, slverr);
    apb_write(12'h044, 32'h10, 4'hF, 1, slverr);
    apb_write(12'h044, 32'h00, 4'h2, 1, slverr);
    apb_write(12'h044, 32'h00, 4'h1, 1, slverr);
    reg_check(12'h044, 1);
    reg_check(12'h040, 1);

    // Open registers
    apb_write(12'h010, 32'h1234_5000, 4'hF, 1, slverr);
    apb_write(12'h014, 32'hABCD, 4'hF, 1, slverr);
    reg_check(12'h010, 1);
    reg_check(12'h014, 0);
    apb_write(12'h004, 32'h1, 4'hF, 1, slverr);
    apb_write(12'h00C, 32'h0, 4'hF, 1, slverr);
    apb_write(12'h080, 32'h1, 4'hF, 1, slverr);
    apb_read(12'h008, 1, v);
    apb_read(12'h018, 1, v);

    // A secure write makes the context secure, after which its registers read zero to non-secure reads
    reg_write(ctx_reg(1, 0), 32'h0);
    apb_write(ctx_reg(1, 4), 32'h4000, 4'hF, 1, slverr);
    reg_check(ctx_reg(1, 4), 1);
    reg_check(ctx_reg(1, 4), 0);
    apb_write(12'h044, 32'h00, 4'hF, 1, slverr);

    // Contexts past NUM_CTX and unmapped addresses
    apb_read(12'h0FC, 0, v);
    if (v != 0) tb_error($sformatf("unmapped register 0FC reads %08h", v));
    apb_write(12'h0FC, 32'hFFFF_FFFF, 4'hF, 0, slverr);
    repeat (20) @(posedge clk);
  endtask

  // Reset in mid-traffic with the partners reset in the same cycles
  task automatic test_reset_mid_traffic(int resets);
    for (int r = 0; r < resets; r++) begin
      random_knobs();
      u_axi.w_gap = 60;
      set_ctrl(1);
      wins.delete();
      setup_mode(MODE_NESTED, 0, 0, 1, 1, 0);
      setup_mode(MODE_S2, 1, 1, 1, 0, 0);
      fork
        random_traffic(200, 8, 50, 0);
      join_none
      repeat (300 + $urandom % 600) @(posedge clk);
      reg_write(12'h004, 32'h1);
      progress($sformatf("reset %0d with %0d bursts open and %0d walk reads pending", r, open_count,
                         u_walk.pending.size()));
      disable fork;
      do_reset(1 + r % 3);

      // An access in the first cycle after reset, with translation disabled
      u_axi.aw_gap = 0;
      u_axi.ar_gap = 0;
      u_axi.w_gap = 0;
      rd(3, plan_pa(0, 0) + 64'h100, 2);
      wr(4, plan_pa(0, 0) + 64'h600, 2);
      @(posedge clk);
      @(negedge clk);
      if (!m_arvalid || !m_awvalid) tb_error("the first access after reset was not presented");
      wait_idle();
      walk_ns_set = 0;

      // Registers, SYNC and fault records are back at their reset values
      begin
        bit [31:0] v;
        reg_read(12'h008, v);
        if (v != 0) tb_error($sformatf("SYNC_STATUS %0h after reset", v));
        reg_check(12'h000, 0);
        reg_check(12'h040, 0);
        reg_check(ctx_reg(0, 0), 0);
        reg_check(ctx_reg(1, 12), 0);
        check_all_records();
      end
    end
    set_ctrl(1);
    wins.delete();
    setup_mode(MODE_NESTED, 0, 0, 1, 1, 0);
    random_traffic(100, 8, 50, 0);
    wait_idle();
    check_all_records();
  endtask

  // Reset while a write burst is half way downstream and walk reads are outstanding
  task automatic test_reset_mid_burst(int rounds);
    for (int r = 0; r < rounds; r++) begin
      int w_seen;
      set_ctrl(1);
      wins.delete();
      setup_mode(MODE_NESTED, 0, 0, 1, 0, 0);
      wr(0, plan_va(0, 0), 1);
      wait_idle();
      cold();
      wr(0, plan_va(0, 0) + 64'h800, 1);
      wait_idle();
      u_axi.w_gap = 80;
      wr(1, plan_va(0, 0) + 64'h400, 16);
      w_seen = 0;
      while (w_seen < 3) begin
        @(posedge clk);
        if (d_wvalid && d_wready) w_seen++;
      end
      rd(2, plan_va(0, 1) + u64_t'(r) * 64'h1000, 4);
      while (u_walk.pending.size() == 0) begin
        @(posedge clk);
        if (d_wvalid && d_wready) w_seen++;
      end
      if (w_seen >= 16) tb_error("the write burst ended before the reset");
      progress($sformatf("reset after %0d of 16 W beats, %0d walk reads outstanding", w_seen, u_walk.pending.size()));
      do_reset(1 + r);

      // The first access after reset, then the same translation again
      u_axi.w_gap = 0;
      rd(3, plan_pa(0, 0) + 64'h100, 2);
      wr(3, plan_pa(0, 0) + 64'h600, 2);
      @(posedge clk);
      @(negedge clk);
      if (!m_arvalid || !m_awvalid) tb_error("the first access after reset was not presented");
      wait_idle();
      walk_ns_set = 0;
    end
    set_ctrl(1);
    setup_mode(MODE_NESTED, 0, 0, 1, 0, 0);
    wr(1, plan_va(0, 0) + 64'h400, 16);
    rd(2, plan_va(0, 1), 4);
    wait_idle();
    check_all_records();
  endtask

  // A VA invalidation removes every TLB entry cut from one stage-1 block
  task automatic test_va_inv_split_block();
    u64_t va;
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 24, 1));
    void'(pt.new_s1(0, 16));
    va = plan_va(0, 1);
    map_window(0, va, plan_ipa(0, 1), plan_pa(0, 1), 64'h4000, PAGE_2M, PAGE_4K);
    map_window(0, va, plan_ipa(0, 2), plan_pa(0, 2), 64'h4000, PAGE_2M, PAGE_4K);
    map_window(0, va, plan_ipa(0, 1), plan_pa(0, 1), 64'h4000, PAGE_2M, PAGE_4K);
    set_ctx(0);
    set_stream(0, 1, 0);
    for (int p = 0; p < 4; p++) rd(p, va + u64_t'(p) * 64'h1000, 2);
    wait_idle();
    model.begin_change();
    pt.map_s1(0, va, plan_ipa(0, 2), PAGE_2M);
    invalidate(INV_VA, 0, va);
    sync_wait();
    for (int p = 3; p >= 0; p--) begin
      rd(p, va + u64_t'(p) * 64'h1000 + 64'h100, 2);
      wr(p + 4, va + u64_t'(p) * 64'h1000 + 64'h200, 2);
    end
    wait_idle();
  endtask

  // An IPA invalidation drops stage-1 walk cache entries built through the old stage-2 block
  task automatic test_ipa_inv_s1_walk_cache();
    u64_t va;
    u64_t old_block;
    u64_t new_block;
    u64_t table_ipa;
    u64_t leaf_old;
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 24, 1));
    void'(pt.new_s1(0, 16));
    va = plan_va(0, 0);
    map_window(0, va, plan_ipa(0, 0), plan_pa(0, 0), 64'h4000, PAGE_4K, PAGE_4K);
    map_window(0, va + 64'h10_0000, plan_ipa(0, 1), plan_pa(0, 1), 64'h4000, PAGE_4K, PAGE_4K);
    set_ctx(0);
    set_stream(0, 1, 0);
    rd(0, va, 2);
    rd(1, va + 64'h1000, 2);
    wait_idle();

    // Move the table block to a new PA and point the copy at other data
    table_ipa = pt.s1_slot_ipa(0, va, 3) & ~u64_t'(64'h1F_FFFF);
    old_block = pt.s1_table_pa(0, table_ipa);
    leaf_old = pt.s1_slot(0, va, 3, 0);
    pt.next_pa = (pt.next_pa + 64'h3F_FFFF) & ~u64_t'(64'h1F_FFFF);
    new_block = pt.next_pa;
    pt.next_pa += 64'h20_0000;
    for (u64_t o = 0; o < 64'h20_0000; o += 8)
      if (mem.words.exists((old_block + o) >> 3)) mem.poke(new_block + o, mem.peek(old_block + o));
    model.begin_change();
    pt.map_s2(0, table_ipa, new_block, PAGE_2M);
    pt.map_s1(0, va, plan_ipa(0, 1), PAGE_4K);
    pt.map_s1(0, va + 64'h1000, plan_ipa(0, 1) + 64'h1000, PAGE_4K);
    invalidate(INV_IPA, 0, table_ipa);
    sync_wait();

    // The old block now belongs to someone else
    mem.poke(leaf_old, pt.s1_leaf(plan_ipa(0, 0) + 64'h3000, 3, 2'b01, 0, 0, 1));
    mem.poke(leaf_old + 8, pt.s1_leaf(plan_ipa(0, 0) + 64'h3000, 3, 2'b01, 0, 0, 1));
    rd(2, va + 64'h40, 2);
    rd(3, va + 64'h1040, 2);
    wr(4, va + 64'h800, 2);
    wait_idle();
  endtask

  // A permission fault on a TLB hit still reports its stage, level and IPA
  task automatic test_perm_fault_on_hit();
    u64_t va;
    short_latency();
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 24, 1));
    void'(pt.new_s1(0, 16));
    map_pass_page(0);
    va = plan_va(0, 1);
    map_window(0, va, plan_ipa(0, 1), plan_pa(0, 1), 64'h1000, PAGE_4K, PAGE_2M, 2'b11, 2'b11);
    map_window(0, va + 64'h20_0000, plan_ipa(0, 2), plan_pa(0, 2), 64'h1000, PAGE_4K, PAGE_2M, 2'b01, 2'b01);
    set_ctx(0);
    set_stream(0, 1, 0);
    rd(5, va, 2);
    rd(5, va + 64'h20_0000, 2);
    wait_idle();
    fault_case("stage-1 write refused on a hit", 0, 0, va + 64'h340, 1, 3'b011, FAULT_PERMISSION, 0, 3);
    fault_case("stage-2 write refused on a hit", 0, 0, va + 64'h20_0340, 1, 3'b011, FAULT_PERMISSION, 1, 2);
    fault_case("stage-1 unprivileged write refused on a hit", 0, 0, va + 64'h380, 1, 3'b010, FAULT_PERMISSION, 0, 3);
  endtask

  // With AR_AFTER_AW a hit read waits for an older write that misses
  task automatic test_read_after_write_order();
    u64_t va;
    set_ctrl(1, 1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 24, 1));
    void'(pt.new_s1(0, 16));
    va = plan_va(0, 0);
    map_window(0, va, plan_ipa(0, 0), plan_pa(0, 0), 64'h8000, PAGE_4K, PAGE_4K);
    set_ctx(0);
    set_stream(0, 1, 0);
    for (int round = 0; round < 6; round++) begin
      longint aw_cycle;
      longint ar_cycle;
      if (round == 3) set_ctrl(1, 0);
      rd(1, va + 64'h1000, 2);
      wait_idle();
      cold();
      rd(1, va + 64'h1000, 2);
      wait_idle();
      invalidate(INV_VA, 0, va + u64_t'(round + 2) * 64'h1000);
      wr(2, va + u64_t'(round + 2) * 64'h1000, 2);
      while (u_axi.aw_q.size() != 0) @(posedge clk);
      @(posedge clk);
      rd(1, va + 64'h1000, 2);
      aw_cycle = 0;
      ar_cycle = 0;
      fork
        begin
          while (!(d_awvalid && d_awready)) @(posedge clk);
          aw_cycle = cycle;
        end
        begin
          while (!(d_arvalid && d_arready)) @(posedge clk);
          ar_cycle = cycle;
        end
      join
      wait_idle();
      $display("[%0d] AR_AFTER_AW %0b: write issued at %0d, read at %0d", cycle, round < 3, aw_cycle, ar_cycle);
      if (round < 3 && ar_cycle < aw_cycle) tb_error("the read passed the older write with AR_AFTER_AW set");
    end
  endtask

  // Each mapping size once per mode, reads and writes
  task automatic test_sizes(int mode);
    short_latency();
    set_ctrl(1);
    wins.delete();
    setup_mode(mode, 0, 0, 1, 0, 0);
    setup_mode(mode, 1, 1, 0, 0, 0);

    // Table base bits below the start table's alignment are ignored
    if (pt.tables[0].s1_en) reg_write(ctx_reg(0, 4), pt.tables[0].ttbr[31:0] | 32'hFF8);
    if (pt.tables[0].s2_en) reg_write(ctx_reg(0, 12), pt.tables[0].vttbr[31:0] | 32'h1FF8);
    foreach (wins[w]) begin
      for (int id = 0; id < 4; id++) begin
        u64_t a;
        a = wins[w].va + ((u64_t'(id) * 64'h5_3000) % wins[w].bytes);
        rd(id, a, 4, wins[w].stream);
        wr(id + 4, (a & ~u64_t'(64'hFFF)) + u64_t'(id) * 64'h200, 4, wins[w].stream);
        rd(id + 8, wins[w].va + wins[w].bytes - 64'h80, 4, wins[w].stream);
      end
    end
    wait_idle();
    check_all_records();
  endtask

  // A non-secure write can neither clear a context's NS bit nor point a stream at a secure context
  task automatic test_ns_cannot_make_secure();
    bit slverr;
    reg_write(ctx_reg(2, 0), 32'h0000_1907);
    reg_write(ctx_reg(3, 0), 32'h0000_1903);
    reg_write(12'h048, 32'h21);
    apb_write(ctx_reg(2, 0), 32'h0000_1903, 4'hF, 1, slverr);
    apb_write(ctx_reg(2, 0), 32'h0000_0003, 4'h1, 1, slverr);
    reg_check(ctx_reg(2, 0), 0);
    apb_write(12'h048, 32'h31, 4'hF, 1, slverr);
    apb_write(12'h04C, 32'h31, 4'hF, 1, slverr);
    reg_check(12'h048, 0);
    reg_check(12'h04C, 0);
    apb_write(12'h000, 32'h0000_0001, 4'hF, 1, slverr);
    reg_check(12'h000, 0);
    apb_write(12'h048, 32'h20, 4'hF, 1, slverr);
    reg_check(12'h048, 1);
    apb_write(ctx_reg(3, 0), 32'h0000_1907, 4'hF, 1, slverr);
    apb_write(ctx_reg(3, 4), 32'h0000_8000, 4'hF, 1, slverr);
    reg_check(ctx_reg(3, 4), 0);
  endtask

  // Start levels, partial start tables and concatenated stage-2 tables across input sizes
  task automatic test_table_geometry();
    int t0sz[6] = '{16, 20, 25, 28, 34, 39};
    int vt0sz[6] = '{24, 24, 30, 31, 39, 25};
    int sl0[6] = '{1, 2, 0, 1, 0, 1};
    short_latency();
    set_ctrl(1);
    for (int k = 0; k < 6; k++) begin
      u64_t top;
      u64_t pa;
      wins.delete();

      // Stage 1 alone, pages at the bottom and the top of the VA range
      pt.tables[0] = '{default: 0};
      void'(pt.new_s1(0, t0sz[k]));
      top = (u64_t'(1) << (64 - t0sz[k])) - 64'h1000;
      pa = plan_pa(0, k);
      pt.map_s1(0, 64'h0, pa, PAGE_4K);
      pt.map_s1(0, top, pa + 64'h1000, PAGE_4K);
      pt.map_s1(0, top & ~u64_t'(64'h1F_FFFF), pa + 64'h20_0000, PAGE_2M);
      set_ctx(0);
      set_stream(0, 1, 0);

      // Stage 2 alone
      pt.tables[1] = '{default: 0};
      void'(pt.new_s2(1, vt0sz[k], sl0[k]));
      top = (u64_t'(1) << (64 - vt0sz[k])) - 64'h1000;
      pa = plan_pa(1, k);
      pt.map_s2(1, 64'h0, pa, PAGE_4K);
      pt.map_s2(1, top, pa + 64'h1000, PAGE_4K);
      pt.map_s2(1, (top >> 1) & ~u64_t'(64'h1F_FFFF), pa + 64'h20_0000, PAGE_2M);
      set_ctx(1);
      set_stream(1, 1, 1);
      cold();
      for (int id = 0; id < 4; id++) begin
        u64_t va_top;
        va_top = (u64_t'(1) << (64 - t0sz[k])) - 64'h1000;
        rd(id, 64'h40 * id, 2, 0);
        rd(id, va_top + 64'h40 * id, 2, 0);
        wr(id + 4, (va_top & ~u64_t'(64'h1F_FFFF)) + 64'h200 * id, 2, 0);
        rd(id, va_top + 64'h1000, 2, 0);
        va_top = (u64_t'(1) << (64 - vt0sz[k])) - 64'h1000;
        rd(id + 8, 64'h80 * id, 2, 1);
        wr(id + 12, va_top + 64'h200 * id, 2, 1);
        rd(id + 8, ((va_top >> 1) & ~u64_t'(64'h1F_FFFF)) + 64'h1000 * id, 2, 1);
        if (vt0sz[k] > 24) rd(id + 8, va_top + 64'h1000, 2, 1);
      end
      wait_idle();
      progress($sformatf("T0SZ %0d, VT0SZ %0d with SL0 %0d", t0sz[k], vt0sz[k], sl0[k]));
      check_all_records();
    end
  endtask

  // A stage-2-only context takes a VA above 40 bits as an IPA beyond its size
  task automatic test_s2_input_beyond_40_bits();
    short_latency();
    set_ctrl(1);
    pt.tables[1] = '{default: 0};
    void'(pt.new_s2(1, 24, 1));
    map_pass_page(1);
    set_ctx(1);
    set_stream(1, 1, 1);
    fault_both("s2 IPA of 41 bits", 1, 1, 64'h0100_0000_0000, 3'b011, FAULT_ADDR_SIZE, 1, 0);
    fault_both("s2 IPA of 48 bits", 1, 1, 64'h8000_0000_1040, 3'b011, FAULT_ADDR_SIZE, 1, 0);
  endtask

  // A walk in flight when an invalidation is written fills neither the TLB nor the walk cache
  task automatic test_stale_walk(int rounds);
    u64_t va;
    u_walk.lat_min = 150;
    u_walk.lat_max = 200;
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 24, 1));
    void'(pt.new_s1(0, 16));
    va = plan_va(0, 0);
    map_window(0, va, plan_ipa(0, 0), plan_pa(0, 0), 64'h10000, PAGE_4K, PAGE_4K);
    set_ctx(0);
    set_stream(0, 1, 0);
    for (int r = 0; r < rounds; r++) begin
      int start_reads;
      u64_t page;
      u64_t target;
      page = va + u64_t'(r % 16) * 64'h1000;
      target = plan_ipa(0, 0) + u64_t'((r * 7 + 3) % 16) * 64'h1000;
      cold();
      start_reads = u_walk.reads;
      rd(0, page + 64'h40, 2);
      while (u_walk.reads < start_reads + 1 + r % 3) @(posedge clk);
      model.begin_change();
      if (r % 2) begin
        pt.map_s1(0, page, target, PAGE_4K);
      end else begin
        u64_t old_table;
        u64_t new_table;
        u64_t slot;
        slot = pt.s1_slot(0, page, 2, 0);
        old_table = mem.peek(slot) & 64'h0000_00FF_FFFF_F000;
        new_table = pt.alloc_s1_table(0);
        for (int i = 0; i < 512; i++)
          mem.poke(pt.s1_table_pa(0, new_table) + u64_t'(8 * i), mem.peek(old_table + u64_t'(8 * i)));
        mem.poke(pt.s1_table_pa(0, new_table) + ((page >> 12) & 64'h1FF) * 8, pt.s1_leaf(target, 3, 2'b01, 0, 0, 1));
        mem.poke(slot, pt.table_desc(new_table));
      end
      case (r % 4)
        0: invalidate(INV_VA, 0, page);
        1: invalidate(INV_IPA, 0, target);
        2: invalidate(INV_CTX, 0);
        default: invalidate(INV_ALL);
      endcase
      rd(2, page + 64'h80, 2);
      sync_wait();
      rd(1, page + 64'h100, 2);
      wr(3, page + 64'h300, 2);
      wait_idle();
      progress($sformatf("round %0d, %s change", r, (r % 2) ? "leaf" : "table"));
    end
  endtask

  // Invalidations while translated writes wait for their W data, in both SYNC generations
  task automatic test_sync_after_inv_with_w_held(int rounds);
    // An idle MMU has nothing left to wait for, so its SYNC must end within a few polls
    localparam int SYNC_POLLS = 32;
    u64_t base;
    int count;
    int ids;
    short_latency();
    set_ctrl(1);
    wins.delete();
    setup_mode(MODE_NESTED, 0, 0, 1, 0, 0);
    base = plan_va(0, 0);
    count = 2 * NUM_AW + 8;
    ids = 3;

    // Flip the generation once before any traffic
    sync_wait(SYNC_POLLS);

    for (int round = 0; round < rounds; round++) begin
      int accepted;
      int stable;
      int seq_first;

      // Warm the TLB on every page the round writes
      for (int n = 0; n < count; n += 16) rd(n % ids, base + u64_t'(n / 16) * 64'h1000, 1);
      wait_idle();

      // Queue the bursts with every W beat held back
      u_axi.hold_w = 1;
      seq_first = txn_seq;
      for (int n = 0; n < count; n++)
        wr(n % ids, base + u64_t'(n / 16) * 64'h1000 + u64_t'(n % 16) * 64'h100, 4);

      // Wait until the MMU stops taking AWs
      accepted = -1;
      stable = 0;
      while (stable < 64) begin
        @(posedge clk);
        if (int'(u_axi.aw_accepted) == accepted) stable++;
        else stable = 0;
        accepted = int'(u_axi.aw_accepted);
      end
      progress($sformatf("round %0d, %0d of %0d AWs accepted with W held, %0d still at the master", round,
                         txn_seq - seq_first, count, u_axi.aw_q.size()));

      // Invalidate under the pile-up, then let the data go
      if (round % 2 == 0) invalidate(INV_ALL);
      else invalidate(INV_CTX, 0);
      repeat (50) @(posedge clk);
      u_axi.hold_w = 0;
      wait_idle();
      progress($sformatf("round %0d, %s drained", round, (round % 2 == 0) ? "ALL" : "CTX"));

      // Close the generation on an idle MMU
      sync_wait(SYNC_POLLS);
    end

    wait_idle();
  endtask

  task automatic run_dir_test(input string name, output bit found);
    found = 1;
    case (name)
      "mmu_sizes_s1": test_sizes(MODE_S1);
      "mmu_sizes_s2": test_sizes(MODE_S2);
      "mmu_sizes_nested": test_sizes(MODE_NESTED);
      "mmu_sizes_bypass": test_sizes(MODE_BYPASS);
      "mmu_table_geometry": test_table_geometry();
      "mmu_s2_input_beyond_40_bits": test_s2_input_beyond_40_bits();
      "mmu_faults_s1": test_faults_s1();
      "mmu_faults_s2": test_faults_s2();
      "mmu_stream_faults": test_stream_faults();
      "mmu_walk_merge": test_walk_merge();
      "mmu_prefetch": test_prefetch();
      "mmu_inv_race": test_inv_race(12);
      "mmu_stale_walk": test_stale_walk(8);
      "mmu_sync_pair": test_sync_pair(3);
      "mmu_reg_traffic": test_reg_traffic();
      "mmu_apb_secure": test_apb_secure();
      "mmu_reset_mid_traffic": test_reset_mid_traffic(3);
      "mmu_ipa_inv_drops_s1_walk_cache": test_ipa_inv_s1_walk_cache();
      "mmu_va_inv_covers_split_block": test_va_inv_split_block();
      "mmu_ns_write_cannot_make_secure": test_ns_cannot_make_secure();
      "mmu_second_sync_completes_under_traffic": test_sync_pair(2);
      "mmu_reset_with_partners_mid_burst": test_reset_mid_burst(3);
      "mmu_perm_fault_on_hit_reports_level": test_perm_fault_on_hit();
      "mmu_read_waits_for_older_write": test_read_after_write_order();
      "mmu_sync_after_inv_with_w_held": test_sync_after_inv_with_w_held(2);
      default: found = 0;
    endcase
  endtask

// Home node tests of the victim order and the memory write path

  // Print each snoop filter eviction as the model sees it end
  bit evict_trace_on;

  task automatic evict_trace();
    longint seen;
    seen = model.sf_evictions;
    while (evict_trace_on) begin
      @(negedge clk);
      if (model.sf_evictions != seen) $display("[%0d] eviction of line 0x%09h ended", cycle, model.last_evict_line);
      seen = model.sf_evictions;
    end
  endtask

  // Victim choice when the replacement order comes round to the ways that live reads keep
  task automatic test_victim_pointer_wrap();
    localparam int HOLD = 600;
    localparam int KEPT = 2;
    localparam int SET_S = 1700;
    localparam int SET_T = 1701;
    laddr_t kept[$];
    laddr_t z;
    clb_hn_creq qk[$];
    clb_hn_creq qz;
    clb_hn_ioreq q;
    bit [31:0] parks;
    bit [31:0] parked;
    longint evictions;
    longint reads;
    longint s;
    int held;
    wait_ready();

    // Fill every way of S and of T
    for (int i = 0; i < SF_WAYS; i++) begin
      cache_op(i % NUM_CPU, (i % 2) ? CREQ_READ_UNIQUE : CREQ_READ_SHARED, line_in_set(SET_S, i));
      cache_op((i + 1) % NUM_CPU, CREQ_READ_SHARED, line_in_set(SET_T, i));
    end
    quiet();
    if (model.sf_evictions != 0) tb_error($sformatf("%0d evictions while filling empty sets", model.sf_evictions));
    apb_read(REG_PARK_COUNT, parks);
    evictions = model.sf_evictions;
    $display("[%0d] sets %0d and %0d full, %0d ways each", cycle, SET_S, SET_T, SF_WAYS);
    evict_trace_on = 1;
    fork
      evict_trace();
    join_none

    // Reads of new lines of S that allocate and wait for memory, the first one X
    slave.rd_min = HOLD;
    slave.rd_max = HOLD;
    for (int i = 0; i < KEPT; i++) begin
      kept.push_back(line_in_set(SET_S, SF_WAYS + i));
      watch(kept[i]);
      reads = slave.ar_count;
      qk.push_back(caches[(i + 1) % NUM_CPU].issue(CREQ_READ_SHARED, kept[i]));
      cex_wait_reads(reads + 1, "held ReadShared");
    end
    slave.rd_min = 2;
    slave.rd_max = 12;

    // Allocate new lines of T one after the other
    for (int i = 0; i < SF_WAYS - 1; i++) cache_op(i % NUM_CPU, CREQ_READ_SHARED, line_in_set(SET_T, SF_WAYS + i));
    foreach (qk[i]) if (qk[i].rbeats != 0) tb_error("a held read had its data before the allocations in T were done");
    $display("[%0d] %0d allocations in set %0d done while %0d reads of set %0d wait", cycle, SF_WAYS - 1, SET_T, KEPT,
             SET_S);

    // Z allocates in S, still while the held reads wait
    z = line_in_set(SET_S, SF_WAYS + KEPT);
    cache_do(0, CREQ_READ_SHARED, z, qz);
    foreach (qk[i])
      if (qk[i].rbeats != 0) tb_error("a held read had its data before Z completed, so Z was not decided beside it");
    if (qz.rbeats != BEATS || qz.granted != CS_UC)
      tb_error($sformatf("Z answered with %0d data flits and %s, expected CompData with UC", qz.rbeats,
                         state_name(qz.granted)));
    expect_state(0, z, CS_UC, "ReadShared Z");
    foreach (qk[i]) wait_creq(qk[i], 3 * HOLD);
    quiet();
    evict_trace_on = 0;

    // One eviction for each held read, each allocation in T and Z
    if (model.sf_evictions != evictions + KEPT + SF_WAYS)
      tb_error($sformatf("%0d evictions, expected %0d", model.sf_evictions - evictions, KEPT + SF_WAYS));
    held = 0;
    for (int i = 0; i < SF_WAYS; i++)
      foreach (caches[c]) if (caches[c].state(line_in_set(SET_S, i)) != CS_I) held++;
    if (held != SF_WAYS - KEPT - 1)
      tb_error($sformatf("%0d of the lines that filled S are still cached, expected %0d", held, SF_WAYS - KEPT - 1));
    expect_reg(REG_PARK_COUNT, parks, "PARK_COUNT after allocations that each had a usable victim");
    apb_read(REG_PARK_COUNT, parked);

    // Check that the snoop filter still lists the holder of each held read
    foreach (kept[i]) begin
      int c;
      c = (i + 1) % NUM_CPU;
      if (qk[i].rbeats != BEATS || qk[i].granted != CS_UC)
        tb_error($sformatf("held read %0d answered with %0d data flits and %s, expected CompData with UC", i,
                           qk[i].rbeats, state_name(qk[i].granted)));
      expect_state(c, kept[i], CS_UC, "held ReadShared after Z");
      if (caches[c].state(kept[i]) != CS_UC) continue;
      caches[c].store(kept[i]);
      s = model.snoops;
      io_do(0, OP_READ_ONCE, kept[i], q);
      expect_snoops(s, 1, "ReadOnce of a held read's line");
      if (q.rdata != caches[c].data[kept[i]]) tb_error("ReadOnce of a held read's line did not return the holder's store");
      $display("[%0d] ReadOnce of line 0x%09h snooped its holder, cache %0d", cycle, kept[i], c);
    end
    $display("[%0d] PARK_COUNT %0d", cycle, parked);
    finish_test();
  endtask

  // Writes to memory while AWREADY is held low
  task automatic test_mem_aw_stall();
    localparam int HOLD = 300;
    localparam int PER_KIND = 6;
    localparam int PER_CACHE = 4;
    clb_hn_ioreq writes[$];
    clb_hn_creq wbs[$];
    laddr_t lines[$];
    line_t expected[laddr_t];
    longint aws;
    longint start;
    int n;
    int comps;
    int bad;
    wait_ready();

    // Dirty lines for the WriteBacks, each in a set of its own
    for (int c = 0; c < NUM_CPU; c++)
      for (int i = 0; i < PER_CACHE; i++) make_dirty(c, line_in_set(1800 + PER_CACHE * c + i, 0));
    quiet();

    // Hold AWREADY low
    aws = slave.aw_count;
    slave.aw_hold = 1;
    start = cycle;

    // Send I/O writes and WriteBacks to distinct lines
    n = 0;
    foreach (ios[p]) begin
      for (int i = 0; i < PER_KIND; i++) begin
        laddr_t l;
        line_t d;
        lmask_t m;
        l = nsline(200 + PER_KIND * p + i);
        d = random_line();
        m = random_mask(50);
        expected[l] = merge(mem.peek(l), d, m);
        lines.push_back(l);
        writes.push_back(ios[p].push(OP_WRITE_NO_SNOOP, l, d, m));
        l = line_in_set(1900 + PER_KIND * p + i, 1);
        watch(l);
        d = random_line();
        expected[l] = d;
        lines.push_back(l);
        writes.push_back(ios[p].push(OP_WRITE_UNIQUE_FULL, l, d, ALL_BYTES));
        n += 2;
      end
    end
    foreach (caches[c]) begin
      for (int i = 0; i < PER_CACHE; i++) begin
        laddr_t l;
        l = line_in_set(1800 + PER_CACHE * c + i, 0);
        expected[l] = caches[c].data[l];
        lines.push_back(l);
        wbs.push_back(caches[c].issue(CREQ_WRITE_BACK, l));
        n++;
      end
    end
    $display("[%0d] %0d writes sent with AWREADY low", cycle, n);

    // Release AWREADY after the hold
    while (cycle - start < HOLD) @(negedge clk);
    comps = 0;
    foreach (writes[i]) if (writes[i].comp) comps++;
    foreach (wbs[i]) if (wbs[i].done) comps++;
    $display("[%0d] %0d of %0d writes had their Comp while AWREADY was low", cycle, comps, n);
    if (slave.aw_count != aws) tb_error($sformatf("%0d AW handshakes while AWREADY was low", slave.aw_count - aws));
    slave.aw_hold = 0;

    // Check that every write completes and reaches memory once
    foreach (writes[i]) wait_io(writes[i], 5000);
    foreach (wbs[i]) wait_creq(wbs[i], 5000);
    start = cycle;
    while (slave.aw_count - aws < n && cycle - start < 2000) @(negedge clk);
    if (slave.aw_count - aws < n)
      tb_error($sformatf("%0d of %0d writes reached memory in %0d cycles after the release", slave.aw_count - aws, n,
                         cycle - start));
    quiet();
    foreach (wbs[i]) expect_state(i / PER_CACHE, wbs[i].line, CS_I, "WriteBack");
    if (slave.aw_count - aws != n)
      tb_error($sformatf("%0d memory writes after the release, expected %0d", slave.aw_count - aws, n));
    bad = 0;
    foreach (lines[i]) begin
      if (mem.peek(lines[i]) != expected[lines[i]]) begin
        bad++;
        if (bad <= 8)
          tb_error($sformatf("line 0x%09h: %s", lines[i], model.first_diff(mem.peek(lines[i]), expected[lines[i]], '1)));
      end
    end
    $display("[%0d] %0d written lines checked, %0d differ", cycle, lines.size(), bad);
    finish_test();
  endtask

  task automatic run_mut_test(input string name, output bit found);
    found = 1;
    case (name)
      "hn_victim_pointer_wrap": test_victim_pointer_wrap();
      "hn_mem_aw_stall": test_mem_aw_stall();
      default: found = 0;
    endcase
  endtask

// Home node main-path tests

  // Lines of the directed tests, each in a set of its own
  function automatic laddr_t dline(int n);
    return line_in_set(16 + 5 * n, n % 3);
  endfunction

  // Lines that only non-snooped requests use
  function automatic laddr_t nsline(int n);
    return laddr_t'(64'h80_0000) + laddr_t'(n * 3);
  endfunction

  task automatic expect_state(input int c, input laddr_t l, input cache_state_e s, input string what);
    if (caches[c].state(l) != s)
      tb_error($sformatf("%s: cache %0d holds line 0x%09h %s, expected %s", what, c, l,
                         state_name(caches[c].state(l)), state_name(s)));
  endtask

  task automatic expect_snoops(input longint start, input longint count, input string what);
    if (model.snoops - start != count)
      tb_error($sformatf("%s: %0d snoops, expected %0d", what, model.snoops - start, count));
  endtask

  // Memory once every write in flight has its B
  task automatic quiet();
    drain();
    model.settle(0);
  endtask

  // A dirty line in one cache
  task automatic make_dirty(input int c, input laddr_t l);
    cache_op(c, CREQ_READ_UNIQUE, l);
    caches[c].store(l);
  endtask

  task automatic test_smoke();
    wait_ready();
    test_smoke_body();
    finish_test();
  endtask

  task automatic test_smoke_body();
    clb_hn_ioreq q;
    io_do(0, OP_READ_ONCE, dline(0), q);
    cache_op(0, CREQ_READ_SHARED, dline(1));
    cache_op(NUM_CPU - 1, CREQ_READ_UNIQUE, dline(2));
    io_do(0, OP_WRITE_UNIQUE_FULL, dline(3), q, random_line());
    io_do(NUM_IO - 1, OP_WRITE_NO_SNOOP, nsline(0), q, random_line(), random_mask(50));
    io_do(0, OP_READ_NO_SNOOP, nsline(0), q);
    io_do(0, OP_READ_ONCE, dline(1), q);
  endtask

  task automatic test_io_read_once();
    clb_hn_ioreq q;
    longint s;
    line_t held;
    wait_ready();

    // Miss: memory, no snoop
    s = model.snoops;
    io_do(0, OP_READ_ONCE, dline(0), q);
    expect_snoops(s, 0, "ReadOnce miss");
    if (q.rdata != mem.peek(dline(0))) tb_error("ReadOnce miss: data differs from memory");

    // Unique dirty holder: SnpOnce, the holder keeps UD, memory is not written
    make_dirty(0, dline(1));
    held = caches[0].data[dline(1)];
    s = model.snoops;
    io_do(NUM_IO - 1, OP_READ_ONCE, dline(1), q);
    expect_snoops(s, 1, "ReadOnce of a UD line");
    expect_state(0, dline(1), CS_UD, "ReadOnce of a UD line");
    if (q.rdata != held) tb_error("ReadOnce of a UD line: data is not the dirty line");
    quiet();
    if (mem.peek(dline(1)) == held) tb_error("ReadOnce of a UD line: memory was written");

    // Unique clean holder, with and without clean data in the snoop response
    for (int k = 0; k < 2; k++) begin
      caches[NUM_CPU - 1].clean_data_pct = k * 100;
      cache_op(NUM_CPU - 1, CREQ_READ_SHARED, dline(2 + k));
      expect_state(NUM_CPU - 1, dline(2 + k), CS_UC, "ReadShared alone");
      s = model.snoops;
      io_do(0, OP_READ_ONCE, dline(2 + k), q);
      expect_snoops(s, 1, "ReadOnce of a UC line");
      expect_state(NUM_CPU - 1, dline(2 + k), CS_UC, "ReadOnce of a UC line");
    end
    caches[NUM_CPU - 1].clean_data_pct = 30;

    // Shared holders: memory is current, no snoop
    cache_op(0, CREQ_READ_SHARED, dline(4));
    cache_op(1, CREQ_READ_SHARED, dline(4));
    s = model.snoops;
    io_do(0, OP_READ_ONCE, dline(4), q);
    expect_snoops(s, 0, "ReadOnce of a shared line");

    // Silent drop: the stale presence bit costs a snoop answered with I
    cache_op(1, CREQ_READ_SHARED, dline(5));
    caches[1].st[dline(5)] = CS_I;
    s = model.snoops;
    io_do(0, OP_READ_ONCE, dline(5), q);
    expect_snoops(s, 1, "ReadOnce after a silent drop");
    finish_test();
  endtask

  task automatic test_io_read_no_snoop();
    clb_hn_ioreq q;
    clb_hn_creq c;
    longint s;
    wait_ready();
    for (int i = 0; i < 4; i++) io_do(i % NUM_IO, OP_READ_NO_SNOOP, nsline(i), q);

    // A cached line is neither snooped nor changed
    make_dirty(0, dline(0));
    s = model.snoops;
    io_do(0, OP_READ_NO_SNOOP, dline(0), q);
    expect_snoops(s, 0, "ReadNoSnoop of a UD line");
    expect_state(0, dline(0), CS_UD, "ReadNoSnoop of a UD line");
    if (q.rdata != mem.peek(dline(0))) tb_error("ReadNoSnoop of a UD line: data is not memory's");

    // From a cache port: CompData with I and a CompAck
    cache_do(1, CREQ_READ_NO_SNOOP, nsline(1), c);
    if (c.granted != CS_I) tb_error("ReadNoSnoop from a cache: state is not I");
    finish_test();
  endtask

  task automatic test_io_write_unique(input bit full);
    clb_hn_ioreq q;
    line_t d;
    line_t dirty;
    lmask_t be;
    longint s;
    req_op_e op;
    op = full ? OP_WRITE_UNIQUE_FULL : OP_WRITE_UNIQUE_PTL;
    wait_ready();

    // No holder
    d = random_line();
    be = full ? ALL_BYTES : random_mask(50);
    s = model.snoops;
    io_do(0, op, dline(0), q, d, be);
    expect_snoops(s, 0, "write with no holder");

    // Shared holders are invalidated
    for (int c = 0; c < NUM_CPU; c++) cache_op(c, CREQ_READ_SHARED, dline(1));
    s = model.snoops;
    d = random_line();
    be = full ? ALL_BYTES : random_mask(50);
    io_do(NUM_IO - 1, op, dline(1), q, d, be);
    expect_snoops(s, NUM_CPU, "write over shared holders");
    for (int c = 0; c < NUM_CPU; c++) expect_state(c, dline(1), CS_I, "write over shared holders");

    // A dirty holder: merged under a partial write, discarded under a full one
    make_dirty(1, dline(2));
    dirty = caches[1].data[dline(2)];
    d = random_line();
    be = full ? ALL_BYTES : random_mask(40);
    io_do(0, op, dline(2), q, d, be);
    expect_state(1, dline(2), CS_I, "write over a UD line");
    quiet();
    if (mem.peek(dline(2)) != merge(dirty, d, be)) tb_error("write over a UD line: memory is not the merged line");

    // A partial write that enables no byte still goes to memory
    if (!full) begin
      make_dirty(0, dline(3));
      dirty = caches[0].data[dline(3)];
      io_do(0, op, dline(3), q, random_line(), '0);
      quiet();
      if (mem.peek(dline(3)) != dirty) tb_error("empty partial write over a UD line: memory is not the dirty line");
      io_do(0, op, dline(4), q, random_line(), '0);
    end

    // Unique clean holder
    cache_op(NUM_CPU - 1, CREQ_READ_SHARED, dline(5));
    io_do(0, op, dline(5), q, random_line(), full ? ALL_BYTES : random_mask(50));
    expect_state(NUM_CPU - 1, dline(5), CS_I, "write over a UC line");
    finish_test();
  endtask

  task automatic test_io_write_no_snoop();
    clb_hn_ioreq q;
    clb_hn_ioreq qs[$];
    clb_hn_creq c;
    wait_ready();
    for (int i = 0; i < 6; i++) io_do(i % NUM_IO, OP_WRITE_NO_SNOOP, nsline(i), q, random_line(), random_mask(50));

    // A chain of writes to one line leaves the youngest bytes
    for (int i = 0; i < 6; i++) qs.push_back(ios[0].push(OP_WRITE_NO_SNOOP, nsline(7), random_line(),
                                                         random_mask(40), 3));
    foreach (qs[i]) wait_io(qs[i]);
    cache_do(0, CREQ_WRITE_NO_SNOOP, nsline(8), c);
    for (int i = 0; i < 9; i++) io_do(0, OP_READ_NO_SNOOP, nsline(i), q);
    finish_test(0);
  endtask

  task automatic test_cpu_read_shared();
    clb_hn_creq q;
    longint s;
    wait_ready();

    // Alone: UC; a second reader: SnpShared to the unique holder, both SC
    cache_do(0, CREQ_READ_SHARED, dline(0), q);
    if (q.granted != CS_UC) tb_error("first ReadShared not granted UC");
    s = model.snoops;
    cache_do(1, CREQ_READ_SHARED, dline(0), q);
    if (q.granted != CS_SC) tb_error("second ReadShared not granted SC");
    expect_snoops(s, 1, "ReadShared of a UC line");
    expect_state(0, dline(0), CS_SC, "ReadShared of a UC line");

    // No unique holder: no snoop
    if (NUM_CPU > 2) begin
      s = model.snoops;
      cache_do(2, CREQ_READ_SHARED, dline(0), q);
      expect_snoops(s, 0, "ReadShared of a shared line");
    end

    // Dirty holder: the line is shared and written to memory
    make_dirty(1, dline(1));
    cache_do(0, CREQ_READ_SHARED, dline(1), q);
    expect_state(1, dline(1), CS_SC, "ReadShared of a UD line");
    quiet();
    if (mem.peek(dline(1)) != caches[1].data[dline(1)]) tb_error("ReadShared of a UD line: memory not written");

    // The unique holder dropped the line silently: the requester still gets SC
    cache_op(0, CREQ_READ_SHARED, dline(2));
    caches[0].st[dline(2)] = CS_I;
    cache_do(1, CREQ_READ_SHARED, dline(2), q);
    if (q.granted != CS_SC) tb_error("ReadShared behind a silent drop not granted SC");

    // The requester's own stale unique entry is not snooped
    cache_op(0, CREQ_READ_SHARED, dline(3));
    caches[0].st[dline(3)] = CS_I;
    s = model.snoops;
    cache_do(0, CREQ_READ_SHARED, dline(3), q);
    expect_snoops(s, 0, "ReadShared over the requester's own entry");
    finish_test();
  endtask

  task automatic test_cpu_read_unique();
    clb_hn_creq q;
    wait_ready();
    cache_do(0, CREQ_READ_UNIQUE, dline(0), q);
    if (q.granted != CS_UC) tb_error("ReadUnique miss not granted UC");

    // From SC with other sharers
    for (int c = 0; c < NUM_CPU; c++) cache_op(c, CREQ_READ_SHARED, dline(1));
    cache_do(1, CREQ_READ_UNIQUE, dline(1), q);
    for (int c = 0; c < NUM_CPU; c++) expect_state(c, dline(1), (c == 1) ? CS_UC : CS_I, "ReadUnique from SC");

    // Dirty holder passes the line as UD
    make_dirty(0, dline(2));
    cache_do(1, CREQ_READ_UNIQUE, dline(2), q);
    if (q.granted != CS_UD) tb_error("ReadUnique of a UD line not granted UD");
    expect_state(0, dline(2), CS_I, "ReadUnique of a UD line");

    // Clean unique holder
    cache_op(0, CREQ_READ_SHARED, dline(3));
    cache_do(1, CREQ_READ_UNIQUE, dline(3), q);
    if (q.granted != CS_UC) tb_error("ReadUnique of a UC line not granted UC");
    finish_test();
  endtask

  task automatic test_cpu_clean_unique();
    clb_hn_creq q;
    clb_hn_creq a;
    clb_hn_creq b;
    int lost;
    int kept;
    wait_ready();

    // Still present: Comp with UC, the other sharers snooped
    cache_op(0, CREQ_READ_SHARED, dline(0));
    cache_op(1, CREQ_READ_SHARED, dline(0));
    cache_do(0, CREQ_CLEAN_UNIQUE, dline(0), q);
    if (q.rbeats != 0 || q.granted == CS_UD) tb_error("CleanUnique of a present line did not end in Comp");
    expect_state(0, dline(0), CS_UC, "CleanUnique");
    expect_state(1, dline(0), CS_I, "CleanUnique of another cache");

    // Two sharers upgrade together: one keeps its copy, the other loses it to the snoop and gets data
    lost = 0;
    kept = 0;
    for (int i = 1; i < 9; i++) begin
      cache_op(0, CREQ_READ_SHARED, dline(i));
      cache_op(1, CREQ_READ_SHARED, dline(i));
      repeat (i % 3) @(negedge clk);
      a = caches[0].issue(CREQ_CLEAN_UNIQUE, dline(i));
      repeat (i % 2) @(negedge clk);
      b = caches[1].issue(CREQ_CLEAN_UNIQUE, dline(i));
      wait_creq(a);
      wait_creq(b);
      lost += (a.rbeats != 0) + (b.rbeats != 0);
      kept += (a.rbeats == 0) + (b.rbeats == 0);
      if ((a.rbeats != 0) == (b.rbeats != 0)) tb_error("two CleanUniques of one line both ended the same way");
    end
    $display("[%0d] CleanUnique races: %0d kept the copy, %0d lost it", cycle, kept, lost);
    if (lost == 0) tb_error("no CleanUnique lost its copy");
    finish_test();
  endtask

  task automatic test_cpu_write_back();
    clb_hn_creq q;
    clb_hn_creq a;
    clb_hn_creq b;
    int cancelled;
    wait_ready();

    // Normal: the line goes to memory
    make_dirty(0, dline(0));
    cache_op(0, CREQ_WRITE_BACK, dline(0));
    quiet();
    if (mem.peek(dline(0)) != caches[0].data[dline(0)]) tb_error("WriteBack: memory not written");

    // Crossing a ReadUnique or a ReadShared of another cache, with the snoop looked up first
    cancelled = 0;
    for (int i = 1; i < 11; i++) begin
      make_dirty(0, dline(i));
      b = caches[1].issue((i % 2) ? CREQ_READ_UNIQUE : CREQ_READ_SHARED, dline(i));
      repeat (i % 4) @(negedge clk);
      a = caches[0].issue(CREQ_WRITE_BACK, dline(i));
      wait_creq(a);
      wait_creq(b);
      if (caches[0].evb_taken.exists(dline(i)) && caches[0].evb_taken[dline(i)]) cancelled++;
    end
    $display("[%0d] WriteBacks cancelled by a snoop: %0d of 10", cycle, cancelled);
    if (cancelled == 0) tb_error("no WriteBack was cancelled");

    // Crossing a SnpOnce: the data is written
    make_dirty(0, dline(12));
    void'(ios[0].push(OP_READ_ONCE, dline(12)));
    repeat (2) @(negedge clk);
    cache_op(0, CREQ_WRITE_BACK, dline(12));
    finish_test();
  endtask

  task automatic test_cpu_evict();
    clb_hn_creq a;
    clb_hn_creq b;
    longint s;
    wait_ready();
    cache_op(0, CREQ_READ_SHARED, dline(0));
    cache_op(0, CREQ_EVICT, dline(0));
    s = model.snoops;
    cache_op(1, CREQ_READ_UNIQUE, dline(0));
    expect_snoops(s, 0, "ReadUnique after Evict");

    cache_op(0, CREQ_READ_SHARED, dline(1));
    cache_op(1, CREQ_READ_SHARED, dline(1));
    cache_op(1, CREQ_EVICT, dline(1));

    // Evict crossing a snoop
    for (int i = 2; i < 8; i++) begin
      cache_op(0, CREQ_READ_SHARED, dline(i));
      b = caches[1].issue(CREQ_READ_UNIQUE, dline(i));
      repeat (i % 3) @(negedge clk);
      a = caches[0].issue(CREQ_EVICT, dline(i));
      wait_creq(a);
      wait_creq(b);
    end
    finish_test();
  endtask

  // Allocations into one full set, with clean or dirty victims
  task automatic test_sf_full_set(input bit dirty);
    longint start;
    int n;
    wait_ready();
    n = SF_WAYS + 6;
    start = model.sf_evictions;
    for (int i = 0; i < n; i++) begin
      cache_op(i % NUM_CPU, CREQ_READ_UNIQUE, line_in_set(77, i));
      if (dirty) caches[i % NUM_CPU].store(line_in_set(77, i));
    end
    for (int i = 0; i < 4; i++) cache_op((i + 1) % NUM_CPU, CREQ_READ_SHARED, line_in_set(77, i));
    $display("[%0d] %0d snoop filter evictions for %0d lines in one set of %0d ways", cycle,
             model.sf_evictions - start, n, SF_WAYS);
    if (model.sf_evictions - start < n - SF_WAYS) tb_error("fewer snoop filter evictions than lines beyond the ways");
    finish_test();
  endtask

  // Random traffic of caches and I/O ports on a few lines
  task automatic test_random(input int cycles, input int lines, input bit pressure, input bit one_set,
                             input int chain_pct);
    laddr_t ls[$];
    wait_ready();
    for (int i = 0; i < lines; i++) ls.push_back(one_set ? line_in_set(301, i) : dline(i));
    for (int i = 0; i < 4; i++) ns_lines.push_back(nsline(i));
    if (pressure) heavy_backpressure();
    io_lines = ls;
    io_traffic_pct = pressure ? 20 : 10;
    io_chain_pct = chain_pct;
    io_max_out = 12;
    io_traffic_on = 1;
    foreach (caches[c]) caches[c].ns_pct = 5;
    start_cache_traffic(ls, pressure ? 30 : 20, 4);
    fork
      io_traffic();
    join_none
    for (int i = 0; i < cycles / 1000; i++) begin
      repeat (1000) @(negedge clk);
      $display("[%0d] %0d cache requests and %0d I/O requests done, %0d snoops, %0d evictions", cycle,
               total_cache_done(), total_io_done(), model.snoops, model.sf_evictions);
    end
    io_traffic_on = 0;
    finish_test();
  endtask

  // Every tracker busy: slow memory, many I/O requests, and cache reads that evict, together
  task automatic test_random_full(input int cycles);
    laddr_t ls[$];
    int peak;
    wait_ready();
    for (int i = 0; i < SF_WAYS + 3; i++) ls.push_back(line_in_set(433, i));
    for (int i = 0; i < 6; i++) ls.push_back(dline(i));
    for (int i = 0; i < 4; i++) ns_lines.push_back(nsline(i));
    slave.rd_min = 150;
    slave.rd_max = 400;
    slave.wr_min = 50;
    slave.wr_max = 150;
    io_lines = ls;
    io_traffic_pct = 60;
    io_chain_pct = 40;
    io_max_out = 100;
    io_traffic_on = 1;
    start_cache_traffic(ls, 40, 8);
    fork
      io_traffic();
    join_none
    peak = 0;
    for (int i = 0; i < cycles; i++) begin
      int sent;
      @(negedge clk);
      sent = 0;
      foreach (ios[p]) sent += ios[p].live.size();
      foreach (caches[c]) sent += caches[c].outstanding() - caches[c].req_q.size();
      if (sent > peak) peak = sent;
      if (i % 1000 == 999)
        $display("[%0d] %0d cache requests and %0d I/O requests done, %0d requests sent and not done at most", cycle,
                 total_cache_done(), total_io_done(), peak);
    end
    io_traffic_on = 0;
    if (peak < NUM_HT - NUM_EVT) tb_error($sformatf("at most %0d requests in flight, so the trackers never filled", peak));
    slave.rd_min = 2;
    slave.rd_max = 12;
    slave.wr_min = 2;
    slave.wr_max = 10;
    finish_test();
  endtask

  function automatic longint total_cache_done();
    longint n;
    n = 0;
    foreach (caches[c]) n += caches[c].completed;
    return n;
  endfunction

  function automatic longint total_io_done();
    longint n;
    n = 0;
    foreach (ios[p]) n += ios[p].completed;
    return n;
  endfunction

  // Memory errors on reads and writes
  task automatic test_mem_errors();
    clb_hn_ioreq q;
    clb_hn_creq c;
    bit [31:0] v;
    longint evictions;
    wait_ready();
    mem.read_err[dline(0)] = RESP_SLVERR;
    mem.read_err[dline(1)] = RESP_DECERR;
    mem.read_err[nsline(0)] = RESP_SLVERR;
    io_do(0, OP_READ_ONCE, dline(0), q);
    if (!q.rerr) tb_error("ReadOnce of a SLVERR line without err");
    io_do(0, OP_READ_NO_SNOOP, nsline(0), q);
    if (!q.rerr) tb_error("ReadNoSnoop of a SLVERR line without err");
    cache_do(0, CREQ_READ_SHARED, dline(1), c);
    if (!c.rerr) tb_error("ReadShared of a DECERR line without err");
    io_do(0, OP_READ_ONCE, dline(2), q);
    if (q.rerr) tb_error("ReadOnce of a good line with err");

    // A failed memory write is recorded, and raises the interrupt when enabled
    expect_mem_err = 1;
    expect_reg(REG_ERR_INFO, 0, "ERR_INFO.VALID before any memory error", 32'h1);
    mem.write_err[dline(3)] = RESP_SLVERR;
    io_do(0, OP_WRITE_UNIQUE_FULL, dline(3), q, random_line());
    repeat (20) @(negedge clk);
    apb_read(REG_ERR_INFO, v);
    if (v[0] != 1 || v[7:4] != ERR_MEM_WRITE || v[10:8] != 3'b000 || v[14:12] != CH_MEM_B || v[23:16] != q.dbid)
      tb_error($sformatf("ERR_INFO 0x%08h after a failed memory write of I/O port 0 with BID %0d", v, q.dbid));
    expect_reg(REG_ERR_ADDR_LO, {dline(3)[25:0], 6'b0}, "ERR_ADDR_LO");
    expect_reg(REG_ERR_ADDR_HI, 32'(dline(3)[33:26]), "ERR_ADDR_HI");
    expect_reg(REG_STATUS, 32'h3, "STATUS after a failed memory write", 32'h3);
    if (irq) tb_error("interrupt while CTRL.IRQ_EN is clear");
    apb_write(REG_CTRL, 1);
    @(negedge clk);
    if (!irq) tb_error("no interrupt with an error recorded and CTRL.IRQ_EN set");

    // A second error leaves the record; clearing re-arms it
    mem.write_err[dline(4)] = RESP_DECERR;
    make_dirty(1, dline(4));
    cache_op(1, CREQ_WRITE_BACK, dline(4));
    repeat (20) @(negedge clk);
    expect_reg(REG_ERR_ADDR_LO, {dline(3)[25:0], 6'b0}, "ERR_ADDR_LO after a second error");
    apb_write(REG_ERR_INFO, 1);
    @(negedge clk);
    if (irq) tb_error("interrupt after the record was cleared");
    apb_write(REG_STATUS, 32'h2);
    expect_reg(REG_STATUS, 32'h1, "STATUS after MEM_ERR was cleared", 32'h3);
    mem.write_err[dline(5)] = RESP_SLVERR;
    make_dirty(NUM_CPU - 1, dline(5));
    cache_do(NUM_CPU - 1, CREQ_WRITE_BACK, dline(5), c);
    repeat (20) @(negedge clk);
    apb_read(REG_ERR_INFO, v);
    if (v[0] != 1 || v[7:4] != ERR_MEM_WRITE || v[10:8] != {1'b1, 2'(NUM_CPU - 1)} || v[14:12] != CH_MEM_B ||
        v[23:16] != c.dbid)
      tb_error($sformatf("ERR_INFO 0x%08h after a failed WriteBack of cache %0d with BID %0d", v, NUM_CPU - 1, c.dbid));
    expect_reg(REG_ERR_ADDR_LO, {dline(5)[25:0], 6'b0}, "ERR_ADDR_LO after the record was re-armed");
    if (!irq) tb_error("no interrupt for the re-armed record");
    apb_write(REG_ERR_INFO, 1);

    // A failed write of an eviction's dirty line names cache port 0 and the eviction's tracker
    for (int i = 0; i <= SF_WAYS; i++) mem.write_err[line_in_set(78, i)] = RESP_SLVERR;
    for (int i = 0; i < SF_WAYS; i++) make_dirty(i % NUM_CPU, line_in_set(78, i));
    evictions = model.sf_evictions;
    cache_op(0, CREQ_READ_UNIQUE, line_in_set(78, SF_WAYS));
    quiet();
    if (model.sf_evictions != evictions + 1) tb_error("no eviction from the full set");
    repeat (20) @(negedge clk);
    apb_read(REG_ERR_INFO, v);
    if (v[0] != 1 || v[7:4] != ERR_MEM_WRITE || v[10:8] != 3'b100 || v[14:12] != CH_MEM_B ||
        v[23:16] != model.last_evict_htid)
      tb_error($sformatf("ERR_INFO 0x%08h after a failed eviction write by tracker %0d", v, model.last_evict_htid));
    expect_reg(REG_ERR_ADDR_LO, {model.last_evict_line[25:0], 6'b0}, "ERR_ADDR_LO of the eviction's line");
    apb_write(REG_ERR_INFO, 1);
    apb_write(REG_CTRL, 0);
    mem.read_err.delete();
    finish_test();
    mem.write_err.delete();
    apb_write(REG_STATUS, 32'h2);
    apb_write(REG_ERR_INFO, 1);
    expect_mem_err = 0;
  endtask

  // Register reset values, read during the sweep
  task automatic test_regs_reset();
    expect_reg(REG_CTRL, 0, "CTRL reset value");
    expect_reg(REG_STATUS, 0, "STATUS during the sweep");
    expect_reg(REG_ERR_INFO, 0, "ERR_INFO reset value");
    expect_reg(REG_ERR_ADDR_LO, 0, "ERR_ADDR_LO reset value");
    expect_reg(REG_ERR_ADDR_HI, 0, "ERR_ADDR_HI reset value");
    expect_reg(REG_SNP_COUNT, 0, "SNP_COUNT reset value");
    expect_reg(REG_SF_EVICT_COUNT, 0, "SF_EVICT_COUNT reset value");
    expect_reg(REG_PARK_COUNT, 0, "PARK_COUNT reset value");
    if (first_credit >= 0) tb_error("the sweep ended before the reset values were read");
  endtask

  // Register access rules
  task automatic test_regs();
    bit [31:0] v;
    bit [31:0] lo;
    wait_ready();
    expect_reg(REG_CTRL, 0, "CTRL");
    expect_reg(REG_STATUS, 1, "STATUS after the sweep", 32'hffff_fffd);

    // CTRL with byte strobes
    apb_write(REG_CTRL, 32'hffff_ffff, 4'b1110);
    expect_reg(REG_CTRL, 0, "CTRL after a write without byte 0");
    apb_write(REG_CTRL, 32'hffff_ffff, 4'b0001);
    expect_reg(REG_CTRL, 1, "CTRL after a write of byte 0");
    apb_write(REG_CTRL, 0);

    // Counters and read-only fields ignore writes
    make_dirty(0, dline(0));
    cache_op(1, CREQ_READ_SHARED, dline(0));
    apb_write(REG_SNP_COUNT, 32'h1234_5678);
    expect_reg(REG_SNP_COUNT, 32'(model.snoops), "SNP_COUNT after a write");
    apb_write(REG_PARK_COUNT, 32'h1234_5678);
    apb_read(REG_PARK_COUNT, v);
    if (v == 32'h1234_5678) tb_error("PARK_COUNT took a write");
    apb_write(REG_STATUS, 32'hffff_fffc & ~STATUS_ERR_BITS);
    expect_reg(REG_STATUS, 1, "STATUS after writing 1 to every bit that is not a sticky error", 32'hffff_fffd);
    apb_read(REG_ERR_ADDR_LO, lo);
    apb_write(REG_ERR_ADDR_LO, ~lo);
    expect_reg(REG_ERR_ADDR_LO, lo, "ERR_ADDR_LO after a write");

    // Unmapped addresses read 0 with PSLVERR and ignore writes
    for (int a = 12'h020; a < 12'h100; a += 12'h24) begin
      apb_read(12'(a), v, 1);
      if (v != 0) tb_error($sformatf("unmapped 0x%03h read 0x%08h", a, v));
      apb_write(12'(a), 32'hffff_ffff, 4'hf, 1);
    end
    apb_read(12'hffc, v, 1);
    expect_reg(REG_CTRL, 0, "CTRL after writes to unmapped addresses");
    finish_test();
  endtask

  // Reset of the whole system in mid-traffic, with an I/O request and an APB read in the first cycle after it
  task automatic test_reset_mid_traffic();
    laddr_t ls[$];
    clb_hn_ioreq q;
    bit [31:0] status;
    bit slverr;
    bit timeout;
    longint t0;
    wait_ready();
    for (int i = 0; i < 8; i++) ls.push_back(dline(i));
    for (int i = 0; i < 4; i++) ns_lines.push_back(nsline(i));
    io_lines = ls;
    io_traffic_pct = 15;
    io_chain_pct = 30;
    io_max_out = 10;
    io_traffic_on = 1;
    start_cache_traffic(ls, 25, 4);
    fork
      io_traffic();
    join_none
    repeat (1500 + $urandom % 500) @(negedge clk);
    io_traffic_on = 0;
    $display("[%0d] reset in mid-traffic: %0d transactions open, %0d requests waiting", cycle, model.open_heads(),
             model.waiting_requests());
    system_reset();
    foreach (caches[c]) caches[c].traffic = 0;

    // Release reset with a request queued and an APB read starting in the same cycle
    fork
      u_apb.transfer(0, REG_STATUS, 32'h0, 4'h0, 3'b000, status, slverr, timeout);
    join_none
    release_reset();
    q = ios[0].push(OP_READ_ONCE, ls[0]);
    t0 = cycle;
    wait fork;
    if (timeout || slverr) tb_error("APB read in the first cycle after reset failed");
    if (status[0]) tb_error("STATUS.SWEEP_DONE set right after reset");
    do begin
      apb_read(REG_STATUS, status);
    end while (!status[0] && cycle - t0 < SF_SETS + 100);
    $display("[%0d] SWEEP_DONE seen %0d cycles after reset", cycle, cycle - t0);
    if (cycle - t0 > SF_SETS + 4 + 8) tb_error("SWEEP_DONE later than SF_SETS + 4 cycles after reset");
    wait_io(q, SF_SETS + 2000);
    if (q.sent_cycle - reset_end < SF_SETS) tb_error("request sent before the sweep could end");
    expect_reg(REG_SNP_COUNT, 0, "SNP_COUNT after reset");

    // Traffic again on the same lines
    io_traffic_on = 1;
    start_cache_traffic(ls, 25, 4);
    fork
      io_traffic();
    join_none
    repeat (2000) @(negedge clk);
    io_traffic_on = 0;
    finish_test();
  endtask

  // One unexpected flit: the error record, the port's sticky bit, and the record cleared again
  task automatic expect_error(input hn_err_kind_e kind, input bit cpu, input int port, input hn_chan_e chan,
                              input bit [7:0] id, input bit check_addr, input laddr_t l, input string what);
    bit [31:0] v;
    bit [31:0] bit_mask;
    repeat (20) @(negedge clk);
    apb_read(REG_ERR_INFO, v);
    if (v[0] != 1 || v[7:4] != kind || v[10:8] != {cpu, 2'(port)} || v[14:12] != chan || v[23:16] != id)
      tb_error($sformatf("%s: ERR_INFO 0x%08h, expected kind %0d port %0d chan %0d id 0x%02h", what, v, kind,
                         {cpu, 2'(port)}, chan, id));
    if (!check_addr) l = '0;
    expect_reg(REG_ERR_ADDR_LO, {l[25:0], 6'b0}, {what, ": ERR_ADDR_LO"});
    expect_reg(REG_ERR_ADDR_HI, 32'(l[33:26]), {what, ": ERR_ADDR_HI"});
    bit_mask = cpu ? (32'h1000 << port) : (32'h100 << port);
    apb_read(REG_STATUS, v);
    if ((v & STATUS_ERR_BITS) != bit_mask) tb_error($sformatf("%s: STATUS 0x%08h", what, v));
    apb_write(REG_ERR_INFO, 1);
    apb_write(REG_STATUS, bit_mask);
    expect_reg(REG_ERR_INFO, 0, {what, ": ERR_INFO after clearing"}, 32'h1);
    expect_reg(REG_STATUS, 0, {what, ": STATUS after clearing"}, STATUS_ERR_BITS);
  endtask

  // A request flit during the sweep, before the port holds any credit
  task automatic test_no_credit();
    txreq_t ir;
    ir = '{op: OP_READ_ONCE, txn_id: 8'h05, line: dline(0), tag: 3'd1, master: 3'd2, non_secure: 1'b1,
           allow_retry: 1'b1};

    // Turn the home's assertions off while the flit is on the port, because the bound checks take the
    // partners' credit rule as given
    $assertoff(0, u_dut);
    ios[0].raw_req.push_back(ir);
    repeat (4) @(negedge clk);
    $asserton(0, u_dut);
    expect_error(ERR_NO_CREDIT, 0, 0, CH_TXREQ, 8'h05, 1, dline(0), "request without a credit");
    if (first_credit >= 0) tb_error("the sweep ended before the flit without a credit was checked");
  endtask

  task automatic test_bad_flits();
    creq_t cr;
    crsp_t rs;
    cdat_t cd;
    txrsp_t ia;
    int held;
    wait_ready();

    // A cache request with no opcode
    cr = '{op: CREQ_NONE, txn_id: 8'h33, line: dline(1), tag: 3'd0, non_secure: 1'b0};
    held = caches[0].cr_req.held;
    caches[0].raw_req.push_back(cr);
    expect_error(ERR_BAD_OP, 1, 0, CH_TXREQ, 8'h33, 1, dline(1), "cache request with no opcode");
    if (caches[0].cr_req.held != held) tb_error("the credit of a dropped request was not returned");

    // A CompAck that no transaction waits for
    ia.dbid = 8'd3;
    ios[NUM_IO - 1].raw_rsp.push_back(ia);
    expect_error(ERR_NO_WAITER, 0, NUM_IO - 1, CH_TXRSP, 8'd3, 0, '0, "CompAck nobody waits for");
    rs = '{kind: CRSP_COMP_ACK, id: 8'd5, state: CS_I, data: 1'b0};
    caches[NUM_CPU - 1].raw_rsp.push_back(rs);
    expect_error(ERR_NO_WAITER, 1, NUM_CPU - 1, CH_TXRSP, 8'd5, 0, '0, "cache CompAck nobody waits for");

    // A snoop response and snoop data for snoops that are not outstanding
    rs = '{kind: CRSP_SNP_RESP, id: 8'd9, state: CS_I, data: 1'b0};
    caches[NUM_CPU - 1].raw_rsp.push_back(rs);
    expect_error(ERR_NO_WAITER, 1, NUM_CPU - 1, CH_TXRSP, 8'd9, 0, '0, "snoop response for no snoop");
    rs = '{kind: CRSP_COMP_ACK, id: 8'(NUM_HT + 3), state: CS_I, data: 1'b0};
    caches[0].raw_rsp.push_back(rs);
    expect_error(ERR_BAD_ID, 1, 0, CH_TXRSP, 8'(NUM_HT + 3), 0, '0, "CompAck to a dbid beyond NUM_HT");
    cd = '{kind: CDAT_SNOOP, id: 8'd7, beat: '0, last: 1'b0, dirty: 1'b1, cancel: 1'b0};
    caches[1].raw_dat.push_back(cd);
    expect_error(ERR_BAD_ID, 1, 1, CH_TXDAT, 8'd7, 0, '0, "snoop data for no snoop");
    cd = '{kind: CDAT_WRITE, id: 8'(NUM_HT + 5), beat: '0, last: 1'b0, dirty: 1'b0, cancel: 1'b0};
    caches[0].raw_dat.push_back(cd);
    expect_error(ERR_BAD_ID, 1, 0, CH_TXDAT, 8'(NUM_HT + 5), 0, '0, "write data to a dbid beyond NUM_HT");

    // Traffic goes on
    test_smoke_body();
    finish_test();
  endtask

  task automatic run_test(input string name, output bit found);
    found = 1;
    case (name)
      "hn_smoke": test_smoke();
      "hn_io_reads": begin
        test_io_read_once();
        test_io_read_no_snoop();
      end
      "hn_io_writes": begin
        test_io_write_unique(1);
        test_io_write_unique(0);
        test_io_write_no_snoop();
      end
      "hn_cpu_reads": begin
        test_cpu_read_shared();
        test_cpu_read_unique();
        test_cpu_clean_unique();
      end
      "hn_cpu_write_backs": begin
        test_cpu_write_back();
        test_cpu_evict();
      end
      "hn_sf_full_sets": begin
        test_sf_full_set(0);
        test_sf_full_set(1);
      end
      "hn_errors_regs": begin
        test_regs_reset();
        test_no_credit();
        test_regs();
        test_bad_flits();
        test_mem_errors();
      end
      "hn_io_read_once": test_io_read_once();
      "hn_io_read_no_snoop": test_io_read_no_snoop();
      "hn_io_write_unique_full": test_io_write_unique(1);
      "hn_io_write_unique_ptl": test_io_write_unique(0);
      "hn_io_write_no_snoop": test_io_write_no_snoop();
      "hn_cpu_read_shared": test_cpu_read_shared();
      "hn_cpu_read_unique": test_cpu_read_unique();
      "hn_cpu_clean_unique": test_cpu_clean_unique();
      "hn_cpu_write_back": test_cpu_write_back();
      "hn_cpu_evict": test_cpu_evict();
      "hn_sf_full_set_clean": test_sf_full_set(0);
      "hn_sf_full_set_dirty": test_sf_full_set(1);
      "hn_mem_errors": test_mem_errors();
      "hn_regs": begin
        test_regs_reset();
        test_regs();
      end
      "hn_bad_flits": begin
        test_no_credit();
        test_bad_flits();
      end
      "hn_rand_mix": test_random(rand_cycles(), 10, 0, 0, 30);
      "hn_rand_backpressure": test_random(rand_cycles(), 8, 1, 0, 30);
      "hn_rand_one_set": test_random(rand_cycles(), SF_WAYS + 4, 1, 1, 20);
      "hn_rand_chains": test_random(rand_cycles(), 6, 0, 0, 90);
      "hn_rand_full": test_random_full(rand_cycles());
      "hn_reset_mid_traffic": test_reset_mid_traffic();
      default: found = 0;
    endcase
  endtask

  // The large build costs about six times the small one per cycle, so it runs shorter random traffic
  function automatic int rand_cycles();
    int n;
    if (!$value$plusargs("CYCLES=%d", n)) n = (NUM_CPU == 4) ? 3000 : 10000;
    return n;
  endfunction

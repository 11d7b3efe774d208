// Home node tests of the protocol models' counterexamples

  // Timing of the partners back to the defaults of build_env
  task automatic cex_default_timing();
    slave.rd_min = 2;
    slave.rd_max = 12;
    foreach (caches[c]) begin
      caches[c].answer_min = 0;
      caches[c].answer_max = 4;
      caches[c].clean_data_pct = 30;
    end
  endtask

  task automatic cex_cache_timing(input int c, input int answer_min, input int answer_max);
    caches[c].answer_min = answer_min;
    caches[c].answer_max = answer_max;
  endtask

  // Wait until memory has taken a number of reads, so that every request behind them has been looked up
  task automatic cex_wait_reads(input longint count, input string what);
    longint start;
    start = cycle;
    while (slave.ar_count < count && cycle - start < 1000) @(negedge clk);
    if (slave.ar_count < count) tb_error($sformatf("%s: memory saw %0d reads of %0d", what, slave.ar_count, count));
  endtask

  task automatic cex_wait_sent_io(input clb_hn_ioreq q);
    longint start;
    start = cycle;
    while (!q.sent && cycle - start < 200) @(negedge clk);
    if (!q.sent) tb_error($sformatf("I/O request to line 0x%09h never sent", q.line));
  endtask

  task automatic cex_wait_sent_cache(input clb_hn_creq q);
    longint start;
    start = cycle;
    while (!q.sent && cycle - start < 200) @(negedge clk);
    if (!q.sent) tb_error($sformatf("cache request to line 0x%09h never sent", q.line));
  endtask

  function automatic bit cex_either(line_t got, line_t a, line_t b);
    return got == a || got == b;
  endfunction

  // CleanUnique of a listed cache behind the ReadShared that made it SC (M1)
  task automatic test_cex_cu_silent_drop();
    wait_ready();
    slave.rd_min = 40;
    slave.rd_max = 40;

    // C0 holds its CompAck long enough for the CleanUnique to be looked up behind the ReadShared
    cex_cache_timing(0, 20, 20);
    cex_cache_timing(1, 2, 4);
    for (int i = 0; i < 4; i++) begin
      laddr_t x;
      clb_hn_creq ru;
      clb_hn_creq rs;
      clb_hn_creq cu;
      clb_hn_ioreq q;
      longint start;
      longint s;
      int lost;
      x = line_in_set(1100 + i, 2);
      watch(x);
      caches[1].clean_data_pct = (i % 2) ? 100 : 0;

      // C1 ReadUnique X, then C0 ReadShared X
      ru = caches[1].issue(CREQ_READ_UNIQUE, x);
      repeat (2) @(negedge clk);
      rs = caches[0].issue(CREQ_READ_SHARED, x);
      wait_creq(ru, 2000);

      // Upgrade as soon as the SnpShared has taken C1 to SC
      start = cycle;
      while (caches[1].state(x) != CS_SC && cycle - start < 2000) @(negedge clk);
      if (caches[1].state(x) != CS_SC) begin
        tb_error($sformatf("round %0d: C1 never reached SC on line 0x%09h", i, x));
        break;
      end
      cu = caches[1].issue(CREQ_CLEAN_UNIQUE, x);

      // Watch the SC copy until the Comp arrives
      lost = 0;
      while (!cu.done && cycle - start < 4000) begin
        @(negedge clk);
        if (cu.rbeats == 0 && caches[1].state(x) == CS_I) lost++;
      end
      wait_creq(cu, 100);
      wait_creq(rs, 2000);
      if (lost != 0) tb_error($sformatf("round %0d: C1 held no copy for %0d cycles of its CleanUnique", i, lost));

      // The sequence of the counterexample
      if (ru.rbeats != BEATS || ru.granted != CS_UC)
        tb_error($sformatf("round %0d: ReadUnique granted %s", i, state_name(ru.granted)));
      if (rs.granted != CS_SC)
        tb_error($sformatf("round %0d: ReadShared granted %s, so it was not looked up behind the ReadUnique", i,
                           state_name(rs.granted)));
      if (cu.sent_cycle >= rs.done_cycle)
        tb_error($sformatf("round %0d: CleanUnique sent at %0d, after the ReadShared's CompAck at %0d", i,
                           cu.sent_cycle, rs.done_cycle));

      // Check Comp with UC and no data
      if (cu.rbeats != 0) tb_error($sformatf("round %0d: CleanUnique of a listed cache answered with CompData", i));
      expect_state(1, x, CS_UC, "CleanUnique of a listed cache");
      expect_state(0, x, CS_I, "sharer behind a CleanUnique");
      quiet();
      if (caches[1].data[x] != mem.peek(x) || caches[1].data[x] != model.image(x))
        tb_error($sformatf("round %0d: C1's UC line is %s", i, model.first_diff(caches[1].data[x], mem.peek(x), '1)));

      // Check that a store of C1 is seen through SnpOnce
      caches[1].store(x);
      s = model.snoops;
      io_do(0, OP_READ_ONCE, x, q);
      expect_snoops(s, 1, "ReadOnce after the upgrade");
      if (q.rdata != caches[1].data[x]) tb_error($sformatf("round %0d: ReadOnce did not return C1's store", i));
      $display("[%0d] round %0d: CleanUnique sent %0d cycles before the ReadShared's CompAck, ended in Comp with UC",
               cycle, i, rs.done_cycle - cu.sent_cycle);
    end
    cex_default_timing();
    finish_test();
  endtask

  // Evict or WriteBack looked up after the ReadUnique that snooped its eviction buffer (M2)
  task automatic cex_evict_after_snoop_case(input int i, input bit write_back, input bit io_read);
    laddr_t x;
    line_t old;
    line_t dirty;
    line_t mine;
    clb_hn_creq rs;
    clb_hn_creq ru;
    clb_hn_creq ev;
    clb_hn_creq r;
    clb_hn_ioreq q;
    longint start;
    longint s;
    x = line_in_set(1150 + i, 3);
    watch(x);
    old = mem.peek(x);

    // C0 ReadShared X, then C1 ReadUnique X
    rs = caches[0].issue(CREQ_READ_SHARED, x);
    repeat (2) @(negedge clk);
    ru = caches[1].issue(CREQ_READ_UNIQUE, x);

    // Dirty the line as it arrives, and give it up after the CompAck
    start = cycle;
    while (!rs.done && cycle - start < 2000) begin
      @(negedge clk);
      if (write_back && caches[0].state(x) == CS_UC) caches[0].store(x);
    end
    if (!rs.done) begin
      tb_error($sformatf("case %0d: ReadShared not done", i));
      return;
    end
    dirty = caches[0].data.exists(x) ? caches[0].data[x] : '0;
    case (caches[0].state(x))
      CS_UD: ev = caches[0].issue(CREQ_WRITE_BACK, x);
      CS_UC, CS_SC: ev = caches[0].issue(CREQ_EVICT, x);
      default: begin
        tb_error($sformatf("case %0d: C0 lost the line before it could give it up", i));
        return;
      end
    endcase
    wait_creq(ev, 2000);
    wait_creq(ru, 2000);

    // The sequence of the counterexample
    if (rs.granted != CS_UC)
      tb_error($sformatf("case %0d: ReadShared granted %s, so it was not looked up first", i, state_name(rs.granted)));
    if (ev.op != (write_back ? CREQ_WRITE_BACK : CREQ_EVICT))
      tb_error($sformatf("case %0d: C0 sent request %0d instead of the one the case needs", i, ev.op));
    if (!caches[0].evb_taken.exists(x) || !caches[0].evb_taken[x])
      tb_error($sformatf("case %0d: the ReadUnique's snoop did not find the line in C0's eviction buffer", i));

    // Check C1 unique with the line the snoop took
    expect_state(1, x, write_back ? CS_UD : CS_UC, "ReadUnique that took an eviction buffer's line");
    if (write_back && caches[1].data[x] != dirty) tb_error($sformatf("case %0d: C1 did not get C0's dirty line", i));
    quiet();
    if (write_back && mem.peek(x) != old) tb_error($sformatf("case %0d: the cancelled WriteBack wrote memory", i));

    // Store in C1 and read the line back
    caches[1].store(x);
    mine = caches[1].data[x];
    s = model.snoops;
    if (io_read) begin
      io_do(NUM_IO - 1, OP_READ_ONCE, x, q);
      if (q.rdata != mine) tb_error($sformatf("case %0d: ReadOnce %s", i, model.first_diff(q.rdata, mine, '1)));
      expect_state(1, x, CS_UD, "ReadOnce of C1's line");
    end else begin
      cache_do(0, CREQ_READ_SHARED, x, r);
      if (r.rbuf != mine) tb_error($sformatf("case %0d: ReadShared %s", i, model.first_diff(r.rbuf, mine, '1)));
      if (r.granted != CS_SC) tb_error($sformatf("case %0d: ReadShared granted %s", i, state_name(r.granted)));
      expect_state(1, x, CS_SC, "ReadShared of C1's line");
      quiet();
      if (mem.peek(x) != mine) tb_error($sformatf("case %0d: C1's dirty line not written to memory", i));
    end
    expect_snoops(s, 1, "read after C1's store");
    $display("[%0d] case %0d: %s after the ReadUnique's snoop, then %s returned C1's store", cycle, i,
             write_back ? "WriteBack" : "Evict", io_read ? "ReadOnce" : "ReadShared");
  endtask

  task automatic test_cex_evict_after_snoop();
    wait_ready();
    slave.rd_min = 40;
    slave.rd_max = 40;

    // C0 answers snoops late enough to have sent its Evict or WriteBack
    cex_cache_timing(0, 6, 6);
    for (int i = 0; i < 8; i++) cex_evict_after_snoop_case(i, i % 2, (i / 2) % 2);
    cex_default_timing();
    finish_test();
  endtask

  // Non-snooped request next to a lookup of the same line on one port (P2)
  line_t cex_expect_mem[laddr_t];

  task automatic cex_same_port(input int p, input int kind, input int gap, input int n);
    laddr_t x;
    line_t old;
    line_t d;
    line_t d2;
    lmask_t m;
    clb_hn_ioreq a;
    clb_hn_ioreq b;
    x = line_in_set(1200 + n % 200, 1 + n / 200);
    watch(x);
    old = mem.peek(x);
    d = random_line();
    d2 = random_line();
    m = random_mask(50);
    case (kind)
      0: a = ios[p].push(OP_WRITE_UNIQUE_FULL, x, d, ALL_BYTES);
      1: a = ios[p].push(OP_READ_NO_SNOOP, x);
      2: a = ios[p].push(OP_WRITE_NO_SNOOP, x, d, m);
      3: a = ios[p].push(OP_READ_ONCE, x);
      4: a = ios[p].push(OP_WRITE_UNIQUE_FULL, x, d, ALL_BYTES);
      default: a = ios[p].push(OP_WRITE_NO_SNOOP, x, d2, m);
    endcase
    repeat (gap) @(negedge clk);
    case (kind)
      0: b = ios[p].push(OP_READ_NO_SNOOP, x);
      1: b = ios[p].push(OP_WRITE_UNIQUE_FULL, x, d, ALL_BYTES);
      2: b = ios[p].push(OP_READ_ONCE, x);
      3: b = ios[p].push(OP_WRITE_NO_SNOOP, x, d, m);
      4: b = ios[p].push(OP_WRITE_NO_SNOOP, x, d2, m);
      default: b = ios[p].push(OP_WRITE_UNIQUE_FULL, x, d, ALL_BYTES);
    endcase
    wait_io(a, 3000);
    wait_io(b, 3000);
    if (b.sent_cycle - a.sent_cycle != gap)
      tb_error($sformatf("I/O %0d kind %0d: requests sent %0d cycles apart, expected %0d", p, kind,
                         b.sent_cycle - a.sent_cycle, gap));

    // Check send order
    case (kind)
      0: if (b.rdata != d) tb_error($sformatf("ReadNoSnoop behind WriteUniqueFull on I/O %0d, gap %0d: %s", p, gap,
                                              model.first_diff(b.rdata, d, '1)));
      1: if (a.rdata != old) tb_error($sformatf("ReadNoSnoop ahead of WriteUniqueFull on I/O %0d, gap %0d: %s", p, gap,
                                                model.first_diff(a.rdata, old, '1)));
      2: if (b.rdata != merge(old, d, m))
        tb_error($sformatf("ReadOnce behind WriteNoSnoop on I/O %0d, gap %0d: %s", p, gap,
                           model.first_diff(b.rdata, merge(old, d, m), '1)));
      3: if (a.rdata != old) tb_error($sformatf("ReadOnce ahead of WriteNoSnoop on I/O %0d, gap %0d: %s", p, gap,
                                                model.first_diff(a.rdata, old, '1)));
      4: cex_expect_mem[x] = merge(d, d2, m);
      default: cex_expect_mem[x] = d;
    endcase
  endtask

  // Two ports in consecutive cycles, which may be taken in either order
  task automatic cex_two_ports(input int kind, input int gap, input int n, ref int later);
    laddr_t x;
    line_t old;
    line_t d;
    line_t got;
    line_t written;
    clb_hn_ioreq a;
    clb_hn_ioreq b;
    clb_hn_creq c;
    x = line_in_set(1200 + n % 200, 1 + n / 200);
    watch(x);
    old = mem.peek(x);
    d = random_line();
    case (kind)
      0: a = ios[0].push(OP_WRITE_UNIQUE_FULL, x, d, ALL_BYTES);
      1: a = ios[0].push(OP_READ_NO_SNOOP, x);
      2: a = ios[0].push(OP_WRITE_UNIQUE_FULL, x, d, ALL_BYTES);
      default: c = caches[0].issue(CREQ_WRITE_NO_SNOOP, x);
    endcase
    repeat (gap) @(negedge clk);
    case (kind)
      0: b = ios[NUM_IO - 1].push(OP_READ_NO_SNOOP, x);
      1: b = ios[NUM_IO - 1].push(OP_WRITE_UNIQUE_FULL, x, d, ALL_BYTES);
      2: c = caches[0].issue(CREQ_READ_NO_SNOOP, x);
      default: b = ios[0].push(OP_READ_ONCE, x);
    endcase
    if (kind != 3) wait_io(a, 3000);
    if (kind != 2) wait_io(b, 3000);
    if (kind >= 2) wait_creq(c, 3000);
    case (kind)
      0: got = b.rdata;
      1: got = a.rdata;
      2: got = c.rbuf;
      default: got = b.rdata;
    endcase
    written = (kind == 3) ? merge(old, c.wdata, c.wbe) : d;
    if (!cex_either(got, old, written))
      tb_error($sformatf("two-port case %0d gap %0d: read data is neither the old line nor the written one", kind, gap));
    else if ((kind == 1) ? (got == written) : (got == old)) later++;
  endtask

  // An allocating read that must evict V, whose other ways live reads keep, with non-snooped requests beside it
  task automatic cex_nosnoop_on_victim(input int set, input bit write);
    laddr_t v;
    laddr_t other;
    line_t old;
    line_t dirty;
    line_t d;
    lmask_t m;
    clb_hn_creq keep[$];
    clb_hn_creq z;
    clb_hn_creq u;
    clb_hn_ioreq ns;
    longint evictions;
    longint reads;
    v = line_in_set(set, 0);
    other = line_in_set(set, SF_WAYS + 1);
    watch(other);
    make_dirty(0, v);
    quiet();
    old = mem.peek(v);
    dirty = caches[0].data[v];

    // Every other way held by a read in progress
    slave.rd_min = 200;
    slave.rd_max = 200;
    reads = slave.ar_count;
    for (int i = 1; i < SF_WAYS; i++) begin
      watch(line_in_set(set, i));
      keep.push_back(caches[i % NUM_CPU].issue(CREQ_READ_SHARED, line_in_set(set, i)));
    end
    cex_wait_reads(reads + SF_WAYS - 1, "reads that keep their ways");
    slave.rd_min = 2;
    slave.rd_max = 12;

    // Evict V, with the non-snooped requests a cycle later
    evictions = model.sf_evictions;
    watch(line_in_set(set, SF_WAYS));
    z = caches[1].issue(CREQ_READ_SHARED, line_in_set(set, SF_WAYS));
    @(negedge clk);
    d = random_line();
    m = random_mask(50);
    ns = write ? ios[0].push(OP_WRITE_NO_SNOOP, v, d, m) : ios[0].push(OP_READ_NO_SNOOP, v);
    u = caches[0].issue(CREQ_READ_NO_SNOOP, other);
    wait_io(ns, 3000);
    wait_creq(u, 3000);
    wait_creq(z, 3000);
    if (keep[0].done) tb_error("a read that keeps its way ended before the eviction was decided");
    foreach (keep[i]) wait_creq(keep[i], 3000);
    quiet();
    if (model.sf_evictions != evictions + 1 || model.last_evict_line != v)
      tb_error($sformatf("%0d evictions, last of line 0x%09h; expected one of V 0x%09h", model.sf_evictions - evictions,
                         model.last_evict_line, v));
    if (u.rbuf != mem.peek(other)) tb_error("ReadNoSnoop of an uncached line of the set: data differs from memory");
    if (write) begin
      if (!cex_either(mem.peek(v), dirty, merge(dirty, d, m)))
        tb_error("WriteNoSnoop to the victim: memory is neither the victim's line nor the write over it");
      $display("[%0d] WriteNoSnoop to the victim ordered %s the eviction", cycle,
               (mem.peek(v) == dirty) ? "ahead of" : "behind");
    end else begin
      if (!cex_either(ns.rdata, old, dirty))
        tb_error("ReadNoSnoop of the victim: data is neither memory's nor the dirty line");
      $display("[%0d] ReadNoSnoop of the victim ordered %s the eviction", cycle, (ns.rdata == old) ? "ahead of" : "behind");
    end
  endtask

  task automatic test_cex_nosnoop_behind_lookup();
    int n;
    int later;
    int cases;
    wait_ready();
    n = 0;

    // One port, back to back and a few cycles apart, both orders
    for (int p = 0; p < NUM_IO; p++) begin
      fork
        automatic int port = p;
        for (int kind = 0; kind < 6; kind++)
          for (int gap = 1; gap <= 4; gap++) cex_same_port(port, kind, gap, 100 * port + 4 * kind + gap);
      join_none
    end
    wait fork;
    n = 200;
    $display("[%0d] %0d one-port cases done", cycle, 24 * NUM_IO);

    // Two ports, or an I/O port and a cache port, in consecutive cycles
    later = 0;
    cases = 0;
    for (int kind = 0; kind < 4; kind++) begin
      if (NUM_IO == 1 && kind < 2) continue;
      for (int gap = 1; gap < 4; gap++) begin
        cex_two_ports(kind, gap, n++, later);
        cases++;
      end
    end
    $display("[%0d] %0d two-port cases done, the second request ordered first in %0d", cycle, cases, later);

    quiet();
    foreach (cex_expect_mem[l])
      if (mem.peek(l) != cex_expect_mem[l])
        tb_error($sformatf("line 0x%09h after a write pair on one port: %s", l,
                           model.first_diff(mem.peek(l), cex_expect_mem[l], '1)));

    // Victims of an allocating read
    cex_nosnoop_on_victim(1290, 0);
    cex_nosnoop_on_victim(1291, 1);
    finish_test();
  endtask

  // Second request to X around the cycle the ReadOnce of X ends (P3)
  task automatic test_cex_end_in_tc();
    localparam int LATENCY = 10;
    localparam int WINDOW = 6;
    clb_hn_ioreq q;
    int hits[3][2 * WINDOW + 1];
    int worst[3];
    longint length;
    int run;
    bit hung;
    wait_ready();
    slave.rd_min = LATENCY;
    slave.rd_max = LATENCY;

    // C1 makes unrelated reads whose trackers stay busy for its slow CompAck
    cex_cache_timing(1, 150, 150);

    // Measure a ReadOnce miss
    io_do(0, OP_READ_ONCE, line_in_set(1400, 0), q);
    length = q.last_data - q.sent_cycle;
    $display("[%0d] ReadOnce miss: %0d cycles from request to last data flit", cycle, length);

    foreach (hits[k, o]) hits[k][o] = 0;
    worst = '{0, 0, 0};
    run = 0;
    hung = 0;
    for (int kind = 0; kind < 3 && !hung; kind++) begin
      for (int offset = -WINDOW; offset <= WINDOW && !hung; offset++) begin
        laddr_t x;
        clb_hn_ioreq first;
        clb_hn_ioreq second;
        clb_hn_creq cs;
        clb_hn_creq reuser;
        longint target;
        longint sent;
        longint from;
        longint done_at;
        int seen;
        x = line_in_set(1401 + run, 1);
        watch(x);
        first = ios[0].push(OP_READ_ONCE, x);
        cex_wait_sent_io(first);

        // Send the second request offset cycles after the first one's last data flit
        target = first.sent_cycle + length + offset;
        while (cycle < target - 1) @(negedge clk);
        case (kind)
          0: second = ios[NUM_IO - 1].push(OP_READ_ONCE, x);
          1: cs = caches[0].issue(CREQ_READ_SHARED, x);
          default: second = ios[NUM_IO - 1].push(OP_WRITE_UNIQUE_FULL, x, random_line(), ALL_BYTES);
        endcase
        if (run % 2) begin
          watch(line_in_set(1460 + run, 2));
          reuser = caches[1].issue(CREQ_READ_SHARED, line_in_set(1460 + run, 2));
        end
        wait_io(first, 3000);
        if (kind == 1) begin
          wait_creq(cs, 3000);
          hung = !cs.done;
          sent = cs.sent_cycle;
          done_at = cs.last_data;
        end else begin
          wait_io(second, 3000);
          hung = !second.done;
          sent = second.sent_cycle;
          done_at = (kind == 0) ? second.last_data : second.grant_cycle;
        end
        if (hung || !first.done) begin
          tb_error($sformatf("run %0d, offset %0d: the second request to line 0x%09h never completed", run, offset, x));
          hung = 1;
          break;
        end

        // Offset seen at the ports and the wait after the first one's end
        seen = int'(sent - first.last_data);
        if (seen >= -WINDOW && seen <= WINDOW) hits[kind][seen + WINDOW]++;
        from = (sent > first.last_data) ? sent : first.last_data;
        if (done_at - from > worst[kind]) worst[kind] = int'(done_at - from);
        if (done_at - from > ((kind == 2) ? 40 : LATENCY + 50))
          tb_error($sformatf("run %0d, offset %0d: the second request took %0d cycles after the first one ended", run,
                             seen, done_at - from));
        run++;
      end
    end

    // Check that every offset was reached
    for (int kind = 0; kind < 3; kind++)
      for (int o = 0; o <= 2 * WINDOW; o++)
        if (hits[kind][o] == 0 && !hung)
          tb_error($sformatf("kind %0d: no run with the second request at offset %0d", kind, o - WINDOW));
    $display("[%0d] %0d runs; longest wait after the first one's end: ReadOnce %0d, ReadShared %0d, WriteGrant %0d cycles",
             cycle, run, worst[0], worst[1], worst[2]);
    cex_default_timing();
    finish_test();
  endtask

  // Victim choice beside a live cache read, and parking when every way is kept (P4)
  task automatic test_cex_victim_recorded();
    localparam int HOLD = 300;
    laddr_t x;
    laddr_t y;
    laddr_t z;
    laddr_t lines[$];
    clb_hn_creq qx;
    clb_hn_creq qz;
    clb_hn_creq qs[$];
    clb_hn_ioreq q;
    bit [31:0] parks;
    bit [31:0] parked;
    longint evictions;
    longint reads;
    longint s;
    longint first_end;
    bit x_live;
    bit found;
    wait_ready();

    // Fill all but two ways of set 1500, then Y
    for (int i = 0; i < SF_WAYS - 2; i++) cache_op(i % NUM_CPU, CREQ_READ_SHARED, line_in_set(1500, i));
    y = line_in_set(1500, SF_WAYS - 2);
    x = line_in_set(1500, SF_WAYS - 1);
    z = line_in_set(1500, SF_WAYS);
    cache_op(0, CREQ_READ_SHARED, y);
    quiet();
    apb_read(REG_PARK_COUNT, parks);

    // X allocates the last way and waits for memory
    slave.rd_min = HOLD;
    slave.rd_max = HOLD;
    reads = slave.ar_count;
    watch(x);
    qx = caches[1].issue(CREQ_READ_SHARED, x);
    cex_wait_reads(reads + 1, "ReadShared X");
    slave.rd_min = 2;
    slave.rd_max = 12;

    // Allocate Z, which must not evict X
    evictions = model.sf_evictions;
    cache_op(0, CREQ_READ_SHARED, z);
    x_live = qx.rbeats == 0;
    if (!x_live) tb_error("X had its data before Z completed, so Z was not decided while X was live");
    wait_creq(qx, 3 * HOLD);
    quiet();
    found = 0;
    for (int i = 0; i < SF_WAYS - 1; i++) if (model.last_evict_line == line_in_set(1500, i)) found = 1;
    if (model.sf_evictions != evictions + 1 || !found)
      tb_error($sformatf("%0d evictions for Z, last of line 0x%09h, expected one of Y or the ways filled before it",
                         model.sf_evictions - evictions, model.last_evict_line));
    $display("[%0d] Z evicted line 0x%09h (Y 0x%09h, X 0x%09h)", cycle, model.last_evict_line, y, x);
    expect_reg(REG_PARK_COUNT, parks, "PARK_COUNT after an allocation with a usable victim");

    // Check that X's entry survived
    expect_state(1, x, CS_UC, "ReadShared X alone");
    caches[1].store(x);
    s = model.snoops;
    io_do(0, OP_READ_ONCE, x, q);
    expect_snoops(s, 1, "ReadOnce of X");
    if (q.rdata != caches[1].data[x]) tb_error("ReadOnce of X did not return C1's store");

    // Keep every way of set 1501 with live reads. Z parks once, and the first read to end leaves it a victim.
    quiet();
    apb_read(REG_PARK_COUNT, parks);
    slave.rd_min = HOLD;
    slave.rd_max = HOLD;
    reads = slave.ar_count;
    for (int i = 0; i < SF_WAYS; i++) begin
      lines.push_back(line_in_set(1501, i));
      watch(lines[i]);
      qs.push_back(caches[i % NUM_CPU].issue(CREQ_READ_SHARED, lines[i]));
    end
    cex_wait_reads(reads + SF_WAYS, "reads that keep every way");
    slave.rd_min = 2;
    slave.rd_max = 12;
    evictions = model.sf_evictions;
    z = line_in_set(1501, SF_WAYS);
    watch(z);
    qz = caches[SF_WAYS % NUM_CPU].issue(CREQ_READ_SHARED, z);
    repeat (100) @(negedge clk);
    if (qz.done || qz.rbeats != 0) tb_error("a read into a set whose every way is kept completed at once");
    foreach (qs[i]) if (qs[i].done) tb_error("a read that keeps its way ended before the parking was read");
    apb_read(REG_PARK_COUNT, parked);
    $display("[%0d] PARK_COUNT %0d to %0d while every way is kept", cycle, parks, parked);
    if (parked != parks + 1) tb_error($sformatf("PARK_COUNT rose by %0d while Z waited, expected 1", parked - parks));
    wait_creq(qz, 3 * HOLD);
    foreach (qs[i]) wait_creq(qs[i], 3 * HOLD);
    first_end = qs[0].done_cycle;
    foreach (qs[i]) if (qs[i].done_cycle < first_end) first_end = qs[i].done_cycle;
    if (qz.rbeats != 0 && qz.last_data <= first_end) tb_error("Z had its data before any read of its set ended");
    quiet();
    found = 0;
    foreach (lines[i]) if (model.last_evict_line == lines[i]) found = 1;
    if (model.sf_evictions != evictions + 1 || !found)
      tb_error($sformatf("%0d evictions for the parked Z, last of line 0x%09h", model.sf_evictions - evictions,
                         model.last_evict_line));
    apb_read(REG_PARK_COUNT, parked);
    $display("[%0d] parked Z completed %0d cycles after the first read of its set ended; PARK_COUNT %0d", cycle,
             qz.last_data - first_end, parked);
    if (parked != parks + 1) tb_error($sformatf("PARK_COUNT rose by %0d for one parked read, expected 1",
                                                parked - parks));
    finish_test();
  endtask

  task automatic run_cex_test(input string name, output bit found);
    found = 1;
    case (name)
      "hn_cex_cu_silent_drop": test_cex_cu_silent_drop();
      "hn_cex_evict_after_snoop": test_cex_evict_after_snoop();
      "hn_cex_nosnoop_behind_lookup": test_cex_nosnoop_behind_lookup();
      "hn_cex_end_in_tc": test_cex_end_in_tc();
      "hn_cex_victim_recorded": test_cex_victim_recorded();
      default: found = 0;
    endcase
  endtask

// Home node tests of the plan review's cases and of the latency figures

  // Memory and cache timing of the specification's figures
  task automatic figure_conditions();
    slave.rd_min = 60;
    slave.rd_max = 140;
    slave.wr_min = 20;
    slave.wr_max = 60;
    foreach (caches[c]) begin
      caches[c].answer_min = 2;
      caches[c].answer_max = 8;
    end
  endtask

  // Two write chains that cross on lines A and B, sent while every tracker is busy with slow reads
  task automatic test_h1_crossing_chains();
    clb_hn_ioreq fill[$];
    clb_hn_ioreq w[$];
    int busy;
    int peak;
    int q_port;
    wait_ready();
    slave.rd_min = 500;
    slave.rd_max = 700;
    busy = NUM_HT - NUM_EVT;
    q_port = NUM_IO - 1;
    for (int round = 0; round < 2; round++) begin
      laddr_t a;
      laddr_t b;
      a = dline(2 * round);
      b = dline(2 * round + 1);
      watch(a);
      watch(b);
      fill.delete();
      w.delete();
      for (int i = 0; i < busy + 6; i++) fill.push_back(ios[0].push(OP_READ_ONCE, line_in_set(900 + i, round + 3)));
      peak = 0;
      repeat (300) begin
        @(negedge clk);
        if (model.open_heads() > peak) peak = model.open_heads();
      end
      $display("[%0d] round %0d: %0d reads in flight at most, %0d trackers open to requests", cycle, round, peak, busy);
      if (peak > busy) tb_error($sformatf("%0d requests in flight, beyond NUM_HT - NUM_EVT = %0d", peak, busy));

      // P writes A then B, Q writes B then A; with one I/O port both chains share it
      w.push_back(ios[0].push(OP_WRITE_UNIQUE_FULL, a, random_line(), ALL_BYTES, 10 + round));
      w.push_back(ios[q_port].push(OP_WRITE_UNIQUE_PTL, b, random_line(), random_mask(50), 20 + round));
      w.push_back(ios[0].push(OP_WRITE_UNIQUE_PTL, b, random_line(), random_mask(50), 10 + round));
      w.push_back(ios[q_port].push(OP_WRITE_UNIQUE_FULL, a, random_line(), ALL_BYTES, 20 + round));
      foreach (w[i]) wait_io(w[i], 10000);
      foreach (fill[i]) wait_io(fill[i], 10000);
      $display("[%0d] crossing chains round %0d done; writes granted at %0d %0d %0d %0d", cycle, round,
               w[0].grant_cycle, w[1].grant_cycle, w[2].grant_cycle, w[3].grant_cycle);
    end
    slave.rd_min = 2;
    slave.rd_max = 12;
    finish_test();
  endtask

  // ReadShared right behind a WriteUniqueFull that misses in the snoop filter
  task automatic test_h2_read_behind_write_miss();
    clb_hn_ioreq w;
    clb_hn_creq r;
    int behind;
    wait_ready();
    behind = 0;
    for (int i = 0; i < 16; i++) begin
      laddr_t l;
      line_t d;
      l = line_in_set(1200 + i, i % 2);
      watch(l);
      d = random_line();
      w = ios[i % NUM_IO].push(OP_WRITE_UNIQUE_FULL, l, d, ALL_BYTES);
      repeat (i % 4) @(negedge clk);
      r = caches[i % NUM_CPU].issue(CREQ_READ_SHARED, l);
      wait_io(w);
      wait_creq(r);
      model.settle(0);
      if (r.rbeats == BEATS && r.rbuf == d) begin
        behind++;
        if (r.granted != CS_UC) tb_error("ReadShared behind a WriteUniqueFull not granted UC");
      end
    end
    $display("[%0d] ReadShared ordered behind the write in %0d of 16 cases", cycle, behind);
    if (behind == 0) tb_error("no ReadShared was ordered behind its WriteUniqueFull");
    finish_test();
  endtask

  // Make each line dirty as it arrives, so that every later victim is dirty
  function automatic void make_arrivals_dirty(ref clb_hn_creq live[$]);
    for (int i = live.size() - 1; i >= 0; i--) begin
      if (live[i].done) begin
        for (int k = 0; k < NUM_CPU; k++)
          if (caches[k].state(live[i].line) inside {CS_UC, CS_UD}) caches[k].store(live[i].line);
        live.delete(i);
      end
    end
  endfunction

  // Allocating misses into full sets whose victims are all dirty, from warm caches
  task automatic test_h3_full_sets_dirty_victims();
    localparam int SETS = 16;
    localparam int WAIT_BOUND = 1000;
    int per_cache;
    int interval;
    int next_index[NUM_CPU];
    int issued;
    int served;
    longint start;
    longint window_end;
    longint worst;
    clb_hn_creq live[$];
    real ratio;
    wait_ready();
    figure_conditions();
    foreach (caches[c]) caches[c].max_out = 16;

    // Warm: every way of every set held dirty
    for (int s = 0; s < SETS; s++) begin
      clb_hn_creq qs[$];
      for (int i = 0; i < SF_WAYS; i++) begin
        qs.push_back(caches[i % NUM_CPU].issue(CREQ_READ_UNIQUE, line_in_set(600 + s, i)));
        if (s < 2) watch(line_in_set(600 + s, i));
      end
      foreach (qs[i]) begin
        wait_creq(qs[i]);
        caches[i % NUM_CPU].store(qs[i].line);
      end
    end
    $display("[%0d] %0d sets warm with dirty lines, %0d evictions so far", cycle, SETS, model.sf_evictions);

    // Offer one allocating read every 4 cycles over all caches, each line new to its set. The small build
    // has no rate target and half the trackers, so it is offered half the rate, which it can carry, and
    // only the wait bound is checked there.
    interval = (NUM_CPU == 4) ? 4 : 8;
    per_cache = (NUM_CPU == 4) ? 150 : 100;
    foreach (next_index[c]) next_index[c] = SF_WAYS + c;
    issued = 0;
    start = cycle;
    while (issued < per_cache * NUM_CPU) begin
      int c;
      laddr_t l;
      c = issued % NUM_CPU;
      l = line_in_set(600 + issued % SETS, next_index[c]);
      next_index[c] += NUM_CPU;
      live.push_back(caches[c].issue((issued % 3 == 0) ? CREQ_READ_SHARED : CREQ_READ_UNIQUE, l));
      issued++;
      repeat (interval) @(negedge clk);

      make_arrivals_dirty(live);
    end
    window_end = cycle;
    while (live.size() != 0 && cycle - window_end < 20000) begin
      @(negedge clk);
      make_arrivals_dirty(live);
    end
    if (live.size() != 0) tb_error($sformatf("%0d allocating reads never completed", live.size()));

    // Every request's wait and the rate served while requests were offered
    worst = 0;
    foreach (caches[c]) if (caches[c].wait_max > worst) worst = caches[c].wait_max;
    served = 0;
    foreach (caches[c]) served += caches[c].done_in(start + 200, window_end + 200);
    ratio = 100.0 * real'(served) / (real'(window_end - start) / real'(interval));
    $display("FIGURE allocating misses into full dirty sets: %0.1f%% of the offered rate (%0d served in %0d cycles, one offered every %0d cycles over %0d caches), longest wait %0d cycles, bound %0d, %0d evictions of which %0d dirty, seed %0d",
             ratio, served, window_end - start, interval, NUM_CPU, worst, WAIT_BOUND, model.sf_evictions,
             model.dirty_evictions, seed);
    if (model.dirty_evictions < model.sf_evictions * 9 / 10)
      tb_error("fewer than 90% of the evictions had a dirty victim, so the test missed its condition");
    begin
      int hist[5];
      hist = '{0, 0, 0, 0, 0};
      foreach (caches[c])
        foreach (caches[c].read_wait[i])
          if (caches[c].read_done[i] >= start) hist[(caches[c].read_wait[i] >= 1000) ? 4 : caches[c].read_wait[i] / 250]++;
      $display("[%0d] waits of the offered reads: %0d under 250 cycles, %0d under 500, %0d under 750, %0d under 1000, %0d longer",
               cycle, hist[0], hist[1], hist[2], hist[3], hist[4]);
    end
    if (worst > WAIT_BOUND) tb_error($sformatf("a request waited %0d cycles, beyond the bound of %0d", worst,
                                               WAIT_BOUND));
    if (NUM_CPU == 4 && ratio < 90.0) tb_error($sformatf("allocating misses at %0.1f%% of the offered rate, target 90%%",
                                                         ratio));
    begin
      bit [31:0] parked;
      apb_read(REG_PARK_COUNT, parked);
      $display("[%0d] PARK_COUNT %0d", cycle, parked);
    end
    finish_test(0);
  endtask

  // Memory RLAST to the requester's last data flit at zero load
  task automatic test_h4_rlast_to_last_flit();
    clb_hn_ioreq q;
    clb_hn_creq c;
    longint worst;
    longint n;
    wait_ready();
    worst = 0;
    for (int i = 0; i < 6; i++) begin
      io_do(i % NUM_IO, (i % 2) ? OP_READ_NO_SNOOP : OP_READ_ONCE, (i % 2) ? nsline(i) : dline(i), q);
      n = q.last_data - slave.last_rlast;
      $display("[%0d] I/O %s: RLAST to last data flit %0d cycles", cycle, (i % 2) ? "ReadNoSnoop" : "ReadOnce", n);
      if (n > worst) worst = n;
      repeat (20) @(negedge clk);
      cache_do(i % NUM_CPU, (i % 2) ? CREQ_READ_UNIQUE : CREQ_READ_SHARED, dline(10 + i), c);
      n = c.last_data - slave.last_rlast;
      $display("[%0d] cache %0d: RLAST to last data flit %0d cycles", cycle, i % NUM_CPU, n);
      if (n > worst) worst = n;
      repeat (20) @(negedge clk);
    end
    $display("FIGURE memory RLAST to the requester's last data flit: %0d cycles at zero load, target at most 6", worst);
    if (worst > 6) tb_error($sformatf("RLAST to the last data flit took %0d cycles, target 6", worst));
    finish_test();
  endtask

  // Zero-load latencies of the specification's figures
  longint arvalid_seen;

  always @(posedge clk) if (env_ready && rst_n && m_arvalid && arvalid_seen < 0) arvalid_seen = cycle;

  task automatic test_perf_latency();
    clb_hn_ioreq q;
    clb_hn_creq c;
    longint n;
    longint worst[3];
    wait_ready();
    worst = '{0, 0, 0};
    for (int i = 0; i < 4; i++) begin
      arvalid_seen = -1;
      io_do(i % NUM_IO, OP_READ_ONCE, dline(i), q);
      n = arvalid_seen - q.sent_cycle;
      if (n > worst[0]) worst[0] = n;
      repeat (20) @(negedge clk);

      io_do(i % NUM_IO, OP_WRITE_UNIQUE_FULL, dline(8 + i), q, random_line());
      n = q.grant_cycle - q.sent_cycle;
      if (n > worst[1]) worst[1] = n;
      repeat (20) @(negedge clk);

      cache_op(i % NUM_CPU, CREQ_READ_UNIQUE, dline(16 + i));
      repeat (20) @(negedge clk);
      caches[i % NUM_CPU].last_snoop = -1;
      cache_do((i + 1) % NUM_CPU, CREQ_READ_SHARED, dline(16 + i), c);
      n = caches[i % NUM_CPU].last_snoop - c.sent_cycle;
      if (n > worst[2]) worst[2] = n;
      repeat (20) @(negedge clk);
    end
    $display("FIGURE ReadOnce miss, request flit to ARVALID: %0d cycles, target at most 8", worst[0]);
    $display("FIGURE WriteUniqueFull miss, request flit to WriteGrant: %0d cycles, target at most 8", worst[1]);
    $display("FIGURE ReadShared on a unique holder, request flit to snoop flit: %0d cycles, target at most 8", worst[2]);
    foreach (worst[k]) if (worst[k] > 8 || worst[k] <= 0) tb_error($sformatf("latency figure %0d is %0d cycles", k,
                                                                             worst[k]));
    finish_test();
  endtask

  task automatic run_review_test(input string name, output bit found);
    found = 1;
    case (name)
      "hn_h1_crossing_chains": test_h1_crossing_chains();
      "hn_h2_read_behind_write_miss": test_h2_read_behind_write_miss();
      "hn_h3_full_sets_dirty_victims": test_h3_full_sets_dirty_victims();
      "hn_h4_rlast_to_last_flit": test_h4_rlast_to_last_flit();
      "hn_perf_latency": test_perf_latency();
      default: found = 0;
    endcase
  endtask

// Measured figures

  // Print a figure with its conditions and fail the test when it misses its target
  function automatic void figure(string name, real value, string unit, real target, bit at_least, string cond);
    bit met;
    met = at_least ? (value >= target) : (value <= target);
    $display("FIGURE %s %0.3f %s (target %s %0.2f) %s, build DATA_W %0d NUM_WALK %0d NUM_AR %0d NUM_AW %0d, seed %0d: %s",
             name, value, unit, at_least ? "at least" : "at most", target, cond, DATA_W, NUM_WALK, NUM_AR, NUM_AW,
             seed, met ? "met" : "MISSED");
    if (!met) tb_error($sformatf("figure %s missed its target", name));
  endfunction

  // Nested context with 4 KB stage-1 pages over 2 MB stage-2 blocks
  task automatic perf_context(int c, u64_t va, u64_t bytes, bit pf_en);
    pt.tables[c] = '{default: 0};
    void'(pt.new_s2(c, 24, 1));
    void'(pt.new_s1(c, 16));
    map_window(c, va, plan_ipa(c, 0), plan_pa(c, 0), bytes, PAGE_4K, PAGE_2M);
    set_ctx(c, 1, pf_en);
    set_stream(c, 1, c);
  endtask

  // Cycles from AxVALID rising upstream to AxVALID rising downstream
  task automatic hit_latency(bit write, u64_t va, output int cycles);
    longint start;
    if (write) wr(1, va, 1);
    else rd(1, va, 1);
    do @(posedge clk); while (!(write ? m_awvalid : m_arvalid));
    start = cycle;
    do @(posedge clk); while (!(write ? d_awvalid : d_arvalid));
    cycles = int'(cycle - start);
    wait_idle();
  endtask

  task automatic test_hit_latency();
    int cycles;
    int worst_ar;
    int worst_aw;
    u_slave.lat_min = 1;
    u_slave.lat_max = 1;
    set_ctrl(1);
    perf_context(0, plan_va(0, 0), 64'h4000, 0);
    rd(0, plan_va(0, 0), 1);
    wr(0, plan_va(0, 0) + 64'h1000, 1);
    wait_idle();
    worst_ar = 0;
    worst_aw = 0;
    for (int i = 0; i < 8; i++) begin
      hit_latency(0, plan_va(0, 0) + u64_t'(i) * 64'h40, cycles);
      if (cycles > worst_ar) worst_ar = cycles;
      hit_latency(1, plan_va(0, 0) + 64'h1000 + u64_t'(i) * 64'h40, cycles);
      if (cycles > worst_aw) worst_aw = cycles;
    end
    figure("hit_latency_ar", worst_ar, "cycles", 4, 0, "AR on a TLB hit, nested context, zero load, worst of 8");
    figure("hit_latency_aw", worst_aw, "cycles", 4, 0, "AW on a TLB hit, nested context, zero load, worst of 8");
  endtask

  // One burst a cycle on each channel while every lookup hits
  task automatic test_hit_rate();
    longint first_ar;
    longint last_ar;
    longint first_aw;
    longint last_aw;
    int n_ar;
    int n_aw;
    int bursts;
    bursts = 256;
    u_slave.lat_min = 4;
    u_slave.lat_max = 8;
    set_ctrl(1);
    perf_context(0, plan_va(0, 0), 64'h8000, 0);
    for (int p = 0; p < 8; p++) begin
      rd(p, plan_va(0, 0) + u64_t'(p) * 64'h1000, 1);
      wr(p, plan_va(0, 0) + u64_t'(p) * 64'h1000 + 64'h800, 1);
    end
    wait_idle();
    u_axi.hold_ar = 1;
    u_axi.hold_aw = 1;
    for (int i = 0; i < bursts; i++) begin
      rd(i % 4, plan_va(0, 0) + u64_t'(i % 8) * 64'h1000 + u64_t'((i / 8) % 16) * 64'h20, 1);
      wr(4 + i % 4, plan_va(0, 0) + u64_t'(i % 8) * 64'h1000 + 64'h800 + u64_t'((i / 8) % 32) * 64'h20, 1);
    end
    n_ar = 0;
    n_aw = 0;
    u_axi.hold_ar = 0;
    u_axi.hold_aw = 0;
    fork
      while (n_ar < bursts) begin
        @(posedge clk);
        if (d_arvalid && d_arready) begin
          if (n_ar == 0) first_ar = cycle;
          last_ar = cycle;
          n_ar++;
        end
      end
      while (n_aw < bursts) begin
        @(posedge clk);
        if (d_awvalid && d_awready) begin
          if (n_aw == 0) first_aw = cycle;
          last_aw = cycle;
          n_aw++;
        end
      end
    join
    wait_idle();
    figure("hit_rate_ar", real'(bursts - 1) / real'(last_ar - first_ar), "bursts/cycle", 1.0, 1,
           "256 single-beat reads on 4 IDs, every lookup a hit, no back-pressure");
    figure("hit_rate_aw", real'(bursts - 1) / real'(last_aw - first_aw), "bursts/cycle", 1.0, 1,
           "256 single-beat writes on 4 IDs, every lookup a hit, no back-pressure");
  endtask

  // Eight streams read their own buffers linearly with aligned INCR16
  task automatic test_read_bw(int pages, int contexts);
    longint start;
    longint first;
    longint last;
    longint beats;
    int bursts_per_page;
    bursts_per_page = 4096 / (16 * DATA_BYTES);
    set_ctrl(1);
    for (int c = 0; c < contexts; c++) perf_context(c, plan_va(c, 0), u64_t'(pages) * 64'h1000, 1);
    for (int c = contexts; c < 8; c++) begin
      map_window(0, plan_va(c, 0), plan_ipa(c, 0), plan_pa(c, 0), u64_t'(pages) * 64'h1000, PAGE_4K, PAGE_2M);
      set_stream(c, 1, 0);
    end
    cold();
    for (int p = 0; p < pages; p++)
      for (int b = 0; b < bursts_per_page; b++)
        for (int c = 0; c < 8; c++)
          rd(c, plan_va(c, 0) + u64_t'(p) * 64'h1000 + u64_t'(b * 16 * DATA_BYTES), 16, c);
    start = cycle;
    beats = 0;
    while (beats < longint'(pages) * bursts_per_page * 8 * 16) begin
      @(posedge clk);
      if (s_rvalid && m_rready) begin
        if (beats == 0) first = cycle;
        last = cycle;
        beats++;
      end
      if ((beats % 4096) == 0 && s_rvalid && m_rready) progress($sformatf("%0d read beats", beats));
    end
    wait_idle();
    $display("[%0d] read: %0d beats, first R beat %0d cycles after the first AR was presented, %0.2f%% of peak from there",
             cycle, beats, first - start, 100.0 * real'(beats) / real'(last - start + 1));
    figure("read_bandwidth", 100.0 * real'(beats) / real'(last - first + 1), "% of port peak", 95.0, 1,
           $sformatf("8 IDs on 8 streams in %0d context%s, %0d KB each read linearly with aligned INCR16, nested 4 KB over 2 MB, prefetch on, cold start, walk and downstream latency 60 to 140, measured from the first to the last R beat",
                     contexts, contexts > 1 ? "s" : "", pages * 4));
  endtask

  // One ID writes linearly with aligned INCR16
  task automatic test_write_bw(int pages);
    longint start;
    longint first;
    longint last;
    longint beats;
    int bursts_per_page;
    bursts_per_page = 4096 / (16 * DATA_BYTES);
    set_ctrl(1);
    perf_context(0, plan_va(0, 0), u64_t'(pages) * 64'h1000, 1);
    cold();
    for (int p = 0; p < pages; p++)
      for (int b = 0; b < bursts_per_page; b++)
        wr(3, plan_va(0, 0) + u64_t'(p) * 64'h1000 + u64_t'(b * 16 * DATA_BYTES), 16, 0);
    start = cycle;
    beats = 0;
    while (beats < longint'(pages) * bursts_per_page * 16) begin
      @(posedge clk);
      if (m_wvalid && s_wready) begin
        if (beats == 0) first = cycle;
        last = cycle;
        beats++;
      end
    end
    wait_idle();
    $display("[%0d] write: %0d beats, first W beat %0d cycles after the first AW was presented, %0.2f%% of peak from there",
             cycle, beats, first - start, 100.0 * real'(beats) / real'(last - start + 1));
    figure("write_bandwidth", 100.0 * real'(beats) / real'(last - first + 1), "% of port peak", 90.0, 1,
           $sformatf("one ID writing %0d KB linearly with aligned INCR16, nested 4 KB over 2 MB, prefetch on, cold start, walk and downstream latency 60 to 140, measured from the first to the last W beat",
                     pages * 4));
  endtask

  task automatic run_perf_test(input string name, output bit found);
    found = 1;
    case (name)
      "mmu_perf_hit_latency": test_hit_latency();
      "mmu_perf_hit_rate": test_hit_rate();
      "mmu_perf_read_bw": test_read_bw(32, 1);
      "mmu_perf_read_bw_ctx8": test_read_bw(32, 8);
      "mmu_perf_write_bw": test_write_bw(64);
      default: found = 0;
    endcase
  endtask

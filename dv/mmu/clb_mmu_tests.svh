// Translation modes and random traffic

  typedef struct {
    u64_t va;
    u64_t bytes;
    int   stream;
  } window_t;

  window_t wins[$];

  // Translation modes
  localparam int MODE_OFF = 0;
  localparam int MODE_BYPASS = 1;
  localparam int MODE_S1 = 2;
  localparam int MODE_S2 = 3;
  localparam int MODE_NESTED = 4;

  // Address plan: each context and mapping kind gets its own VA, IPA and PA range
  function automatic u64_t plan_va(int c, int kind);
    return u64_t'(kind + 1) * 64'h1_0000_0000 + u64_t'(c) * 64'h4000_0000;
  endfunction

  function automatic u64_t plan_ipa(int c, int kind);
    return 64'h10_0000_0000 + u64_t'(c) * 64'h2_0000_0000 + u64_t'(kind) * 64'h4000_0000;
  endfunction

  function automatic u64_t plan_pa(int c, int kind);
    return 64'h01_0000_0000 + u64_t'(c) * 64'h2_0000_0000 + u64_t'(kind) * 64'h4000_0000;
  endfunction

  function automatic u64_t size_bytes(page_size_e s);
    return (s == PAGE_1G) ? 64'h4000_0000 : (s == PAGE_2M) ? 64'h20_0000 : 64'h1000;
  endfunction

  // Map [va, va + bytes) through both stages with the given leaf sizes
  task automatic map_window(int c, u64_t va, u64_t ipa, u64_t pa, u64_t bytes, page_size_e s1, page_size_e s2,
                            bit [1:0] s1_ap = 2'b01, bit [1:0] s2_ap = 2'b11);
    if (pt.tables[c].s1_en) begin
      u64_t step;
      step = size_bytes(s1);
      for (u64_t o = 0; o < bytes; o += step) pt.map_s1(c, va + o, ipa + o, s1, s1_ap);
    end else begin
      ipa = va;
    end
    if (pt.tables[c].s2_en) begin
      u64_t step;
      step = size_bytes(s2);
      for (u64_t o = 0; o < bytes; o += step) pt.map_s2(c, ipa + o, pa + o, s2, s2_ap);
    end
  endtask

  function automatic void add_window(u64_t va, u64_t bytes, int stream);
    window_t w;
    w.va = va;
    w.bytes = bytes;
    w.stream = stream;
    wins.push_back(w);
  endfunction

  // One context of a mode on one stream, with its windows
  task automatic setup_mode(int mode, int c, int stream, bit ns = 1, bit pf_en = 0, bit faults = 1);
    page_size_e s1k[5] = '{PAGE_4K, PAGE_2M, PAGE_1G, PAGE_4K, PAGE_2M};
    page_size_e s2k[5] = '{PAGE_4K, PAGE_4K, PAGE_2M, PAGE_2M, PAGE_1G};
    u64_t bytes_k[5] = '{64'h1_0000, 64'h1_0000, 64'h40_0000, 64'h1_0000, 64'h40_0000};
    pt.tables[c] = '{default: 0};
    case (mode)
      MODE_OFF: begin
        add_window(plan_pa(c, 0), 64'h1_0000, stream);
        add_window(plan_pa(c, 1) + 64'h1234_5000, 64'h8000, stream);
        if (faults) add_window(64'h0100_0000_0000 | plan_pa(c, 0), 64'h2000, stream);
        return;
      end
      MODE_BYPASS: begin
        add_window(plan_pa(c, 0), 64'h1_0000, stream);
        add_window(plan_pa(c, 2) + 64'h77_0000, 64'h8000, stream);
        if (faults) add_window(64'h0200_0000_0000 | plan_pa(c, 0), 64'h2000, stream);
      end
      MODE_S1: begin
        void'(pt.new_s1(c, 16));
        for (int k = 0; k < 3; k++) begin
          map_window(c, plan_va(c, k), plan_pa(c, k), 0, bytes_k[k] > 64'h40_0000 ? 64'h40_0000 : bytes_k[k],
                     s1k[k], PAGE_4K);
          add_window(plan_va(c, k), bytes_k[k], stream);
        end
        if (faults) begin
          map_window(c, plan_va(c, 3), plan_pa(c, 3), 0, 64'h4000, PAGE_4K, PAGE_4K, 2'b11);
          add_window(plan_va(c, 3), 64'h4000, stream);
          add_window(plan_va(c, 4), 64'h4000, stream);
        end
      end
      MODE_S2: begin
        void'(pt.new_s2(c, 24, 1));
        for (int k = 0; k < 3; k++) begin
          map_window(c, plan_va(c, k), 0, plan_pa(c, k), bytes_k[k], PAGE_4K, s1k[k]);
          add_window(plan_va(c, k), bytes_k[k], stream);
        end
        if (faults) begin
          map_window(c, plan_va(c, 3), 0, plan_pa(c, 3), 64'h4000, PAGE_4K, PAGE_4K, 2'b01, 2'b01);
          add_window(plan_va(c, 3), 64'h4000, stream);
          add_window(plan_va(c, 4), 64'h4000, stream);
        end
      end
      default: begin
        void'(pt.new_s2(c, 24, 1));
        void'(pt.new_s1(c, 16));
        for (int k = 0; k < 5; k++) begin
          map_window(c, plan_va(c, k), plan_ipa(c, k), plan_pa(c, k), bytes_k[k], s1k[k], s2k[k]);
          add_window(plan_va(c, k), bytes_k[k], stream);
        end
        if (faults) begin
          map_window(c, plan_va(c, 5), plan_ipa(c, 5), plan_pa(c, 5), 64'h4000, PAGE_4K, PAGE_4K, 2'b01, 2'b01);
          add_window(plan_va(c, 5), 64'h4000, stream);
          add_window(plan_va(c, 6), 64'h4000, stream);
        end
      end
    endcase
    set_ctx(c, ns, pf_en);
    set_stream(stream, 1, c);
  endtask

  // A random burst in a window. Writes use IDs 0 to 15, each in its own 256-byte slot of a page, so that no
  // two IDs write one byte and the final image does not depend on the order between IDs.
  task automatic random_access(int ids, int write_pct, bit vary_prot = 1);
    window_t w;
    u64_t va;
    int id;
    int len;
    int size;
    int burst;
    bit [2:0] prot;
    w = wins[$urandom % wins.size()];
    id = int'($urandom % ids);
    va = w.va + ((u64_t'($urandom) << 6) % w.bytes);
    prot = vary_prot ? 3'($urandom % 4) : 3'b011;
    if (vary_prot && ($urandom % 16) == 0) prot[2] = 1'b1;
    if (($urandom % 100) < write_pct) begin
      u64_t slot;
      u64_t span;
      id = id % 16;
      slot = (va & ~u64_t'(64'hFFF)) + u64_t'(id * 256);
      va = slot + u64_t'($urandom % 256);
      rand_burst(len, size, burst, va);
      while (((len + 1) << size) > 256) len = (len == 15 && burst == 2) ? 7 : len / 2;
      if (burst == 2 && !(len inside {1, 3, 7, 15})) len = 1;
      span = u64_t'((len + 1) << size);
      if (burst == 1 && (va - slot) + span > 256) va = slot + 256 - span;
      if (burst == 2) va = slot + ((va - slot) & ~(span - 1));
      if (burst == 0) va = slot + ((va - slot) % (256 - (u64_t'(1) << size) + 1));
      axi_write(id, va, len, size, burst, prot, w.stream, 1, int'($urandom % 8));
    end else begin
      rand_burst(len, size, burst, va);
      axi_read(id, va, len, size, burst, prot, w.stream, int'($urandom % 8));
    end
  endtask

  // Keep the master's queues short so that random events meet traffic in flight
  task automatic throttle(int depth = 24);
    while (u_axi.ar_q.size() + u_axi.aw_q.size() > depth) @(posedge clk);
  endtask

  task automatic random_traffic(int count, int ids, int write_pct, bit vary_prot = 1);
    for (int i = 0; i < count; i++) begin
      random_access(ids, write_pct, vary_prot);
      throttle();
      if (i % 200 == 199) progress($sformatf("%0d of %0d bursts queued", i + 1, count));
    end
  endtask

  // Random valid gaps and back-pressure on every channel
  task automatic random_knobs();
    u_axi.aw_gap = int'($urandom % 40);
    u_axi.w_gap = int'($urandom % 40);
    u_axi.ar_gap = int'($urandom % 40);
    u_axi.r_backpressure = int'($urandom % 40);
    u_axi.b_backpressure = int'($urandom % 40);
    u_axi.w_early = ($urandom % 3) == 0;
    u_walk.ar_stall = int'($urandom % 40);
    u_walk.r_gap = int'($urandom % 30);
`ifndef CLB_MMU_CHAIN
    u_slave.aw_stall = int'($urandom % 40);
    u_slave.w_stall = int'($urandom % 40);
    u_slave.ar_stall = int'($urandom % 40);
    u_slave.r_gap = int'($urandom % 30);
    u_slave.b_gap = int'($urandom % 30);
    u_slave.err_pct = int'($urandom % 4);
    $display("[%0d] knobs: master gaps %0d/%0d/%0d ready %0d/%0d, slave stalls %0d/%0d/%0d gaps %0d/%0d, walk %0d/%0d",
             cycle, u_axi.aw_gap, u_axi.w_gap, u_axi.ar_gap, u_axi.r_backpressure, u_axi.b_backpressure,
             u_slave.aw_stall, u_slave.w_stall, u_slave.ar_stall, u_slave.r_gap, u_slave.b_gap, u_walk.ar_stall,
             u_walk.r_gap);
`endif
  endtask

  function automatic void short_latency();
`ifndef CLB_MMU_CHAIN
    u_slave.lat_min = 4;
    u_slave.lat_max = 20;
`endif
    u_walk.lat_min = 4;
    u_walk.lat_max = 20;
  endfunction

  // Change one mapping of a random context the way software does: tables, invalidation, SYNC
  task automatic random_remap(int mode, int contexts);
    int c;
    u64_t page;
    c = int'($urandom % contexts);
    page = u64_t'($urandom % 16) * 64'h1000;
    model.begin_change();
    case (mode)
      MODE_S1: begin
        pt.map_s1(c, plan_va(c, 0) + page, plan_pa(c, 0) + u64_t'($urandom % 16) * 64'h1000, PAGE_4K);
        invalidate(INV_VA, c, plan_va(c, 0) + page);
      end
      MODE_S2: begin
        pt.map_s2(c, plan_va(c, 0) + page, plan_pa(c, 0) + u64_t'($urandom % 16) * 64'h1000, PAGE_4K);
        invalidate(INV_IPA, c, plan_va(c, 0) + page);
      end
      MODE_NESTED: begin
        if ($urandom % 2) begin
          pt.map_s1(c, plan_va(c, 0) + page, plan_ipa(c, 0) + u64_t'($urandom % 16) * 64'h1000, PAGE_4K);
          invalidate(($urandom % 2) ? INV_VA : INV_CTX, c, plan_va(c, 0) + page);
        end else begin
          pt.map_s2(c, plan_ipa(c, 0) + page, plan_pa(c, 0) + u64_t'($urandom % 16) * 64'h1000, PAGE_4K);
          invalidate(($urandom % 2) ? INV_IPA : INV_ALL, c, plan_ipa(c, 0) + page);
        end
      end
      default: begin
        set_stream(c, 1, ($urandom % 2) ? c : 0);
      end
    endcase
    sync_wait();
  endtask

  // Random test of one mode: traffic on several contexts, table changes, invalidations and SYNCs
  task automatic test_random_mode(int mode, int count);
    int contexts;
    wins.delete();
    contexts = (mode == MODE_OFF) ? 1 : 3;
    random_knobs();
    if ($urandom % 2) short_latency();
    if (mode != MODE_OFF) set_ctrl(1, $urandom % 2);
    for (int c = 0; c < contexts; c++) setup_mode(mode, c, c, c != 2, c == 1);
    if (mode != MODE_OFF) add_window(plan_va(0, 0), 64'h1000, 5);
    for (int round = 0; round < 4; round++) begin
      fork
        random_traffic(count / 4, 24, 40);
      join_none
      repeat ($urandom % 400) @(posedge clk);
      if (mode != MODE_OFF) random_remap(mode, contexts);
      case ($urandom % 4)
        0: invalidate(INV_ALL);
        1: invalidate(INV_CTX, $urandom % contexts);
        2: invalidate(INV_VA, $urandom % contexts, wins[$urandom % wins.size()].va);
        default: invalidate(INV_IPA, $urandom % contexts, plan_ipa($urandom % contexts, $urandom % 5));
      endcase
      sync_wait();
      wait fork;
    end
    wait_idle();
    check_all_records();
  endtask

  // Short latencies and frequent table changes, to make walks, fills and invalidations meet
  task automatic test_stress(int mode, int rounds);
    wins.delete();
    random_knobs();
    u_walk.lat_min = 1;
    u_walk.lat_max = 6;
`ifndef CLB_MMU_CHAIN
    u_slave.lat_min = 1;
    u_slave.lat_max = 10;
`endif
    set_ctrl(1, $urandom % 2);
    for (int c = 0; c < 3; c++) setup_mode(mode, c, c, 1, 1);
    for (int round = 0; round < rounds; round++) begin
      fork
        random_traffic(60, 24, 50);
      join_none
      repeat ($urandom % 60) @(posedge clk);
      random_remap(mode, 3);
      wait fork;
    end
    wait_idle();
    check_all_records();
  endtask

  task automatic test_smoke();
    short_latency();
    for (int i = 0; i < 8; i++) begin
      wr(i, plan_pa(0, 0) + u64_t'(i) * 64'h200, 4);
      rd(i + 8, plan_pa(0, 0) + u64_t'(i) * 64'h1000, 8);
    end
    wait_idle();
  endtask

  task automatic run_test(input string name, output bit found);
    found = 1;
    case (name)
      "mmu_smoke": test_smoke();
      "mmu_rand_off": test_random_mode(MODE_OFF, 600);
      "mmu_rand_bypass": test_random_mode(MODE_BYPASS, 600);
      "mmu_rand_s1": test_random_mode(MODE_S1, 600);
      "mmu_rand_s2": test_random_mode(MODE_S2, 600);
      "mmu_rand_nested": test_random_mode(MODE_NESTED, 600);
      "mmu_stress_nested": test_stress(MODE_NESTED, 16);
      "mmu_stress_s1": test_stress(MODE_S1, 16);
      "mmu_stress_s2": test_stress(MODE_S2, 16);
      default: found = 0;
    endcase
  endtask

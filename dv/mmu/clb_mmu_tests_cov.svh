// Tests for the cover points that the other lists leave unhit

  // Nested 1 GB stage-1 blocks through 1 GB stage-2 blocks give 1 GB TLB entries
  task automatic test_cov_nested_1g();
    u64_t va;
    int start_reads;
    short_latency();
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 24, 1));
    void'(pt.new_s1(0, 16));
    va = plan_va(0, 0);
    map_window(0, va, plan_ipa(0, 0), plan_pa(0, 0), 64'h4000_0000, PAGE_1G, PAGE_1G);
    set_ctx(0);
    set_stream(0, 1, 0);
    cold();

    // Walk once for the block
    rd(0, va + 64'h40, 2);
    wait_idle();
    progress("first access to the 1 GB block");

    // Spread hits over the block, which need no further walk
    start_reads = u_walk.reads;
    for (int n = 0; n < 8; n++) begin
      u64_t ofs;
      ofs = u64_t'(n) * 64'h0812_3000;
      rd(n, va + ofs, 4);
      wr(n + 8, va + ofs + 64'h800, 2);
    end
    wait_idle();
    progress("16 bursts across the block");
    if (u_walk.reads != start_reads)
      tb_error($sformatf("bursts inside one 1 GB translation made %0d walk reads", u_walk.reads - start_reads));
  endtask

  // Write one command a set number of cycles after a chosen walk-port beat of a lone walk, so that
  // the sweep of beats and delays meets the cache writes that follow the descriptors
  task automatic inv_after_walk_beat(inv_kind_e kind, int c, u64_t va, u64_t ipa, int beat, int delay);
    u64_t addr;
    int beats;
    int waited;
    addr = (kind == INV_IPA) ? ipa : va;
    reg_write(12'h010, 32'(addr) & 32'hFFFF_F000);
    reg_write(12'h014, 32'(addr >> 32) & 32'hFFFF);
    rd(0, va + 64'h40, 1, c);
    beats = 0;
    waited = 0;
    while (beats < beat && waited < 2000) begin
      @(posedge clk);
      if (w_rvalid && w_rready) beats++;
      waited++;
    end
    repeat (delay) @(posedge clk);
    reg_write(12'h00C, {25'h0, 3'(c), 2'h0, 2'(kind)});
    wait_idle();
  endtask

  // Sweep every command kind over the cache writes of nested walks, one fresh page a walk
  task automatic test_cov_inv_fill_sweep(int max_beat, int max_delay);
    string kinds[4] = '{"ALL", "CTX", "VA", "IPA"};
    u64_t va;
    u64_t ipa;
    int page;
    short_latency();
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s2(0, 24, 1));
    void'(pt.new_s1(0, 16));
    va = plan_va(0, 0);
    ipa = plan_ipa(0, 0);
    map_window(0, va, ipa, plan_pa(0, 0), u64_t'(4 * max_beat * max_delay) * 64'h1000, PAGE_4K, PAGE_4K);
    set_ctx(0);
    set_stream(0, 1, 0);
    page = 0;
    for (int kind = 0; kind < 4; kind++) begin
      cold();
      for (int beat = 1; beat <= max_beat; beat++) begin
        for (int delay = 0; delay < max_delay; delay++) begin
          inv_after_walk_beat(inv_kind_e'(kind), 0, va + u64_t'(page) * 64'h1000, ipa + u64_t'(page) * 64'h1000, beat,
                              delay);
          page++;
        end
      end
      sync_wait();
      progress($sformatf("%s commands swept over %0d beats and %0d delays", kinds[kind], max_beat, max_delay));
    end

    // Read every page again through the caches that the commands left
    for (int p = 0; p < page; p += 3) rd(p % 8, va + u64_t'(p) * 64'h1000 + 64'h80, 2);
    wait_idle();
    check_all_records();
  endtask

  // Every ID of the ID table outstanding on both channels, and one more of each waiting
  task automatic test_cov_idt_full();
    u_slave.lat_min = 300;
    u_slave.lat_max = 320;
    for (int id = 0; id <= NUM_IDT; id++) begin
      wr(id, plan_pa(0, 0) + u64_t'(id) * 64'h200, 2);
      rd(id + 64, plan_pa(0, 1) + u64_t'(id) * 64'h1000, 2);
    end
    wait_idle();
    progress($sformatf("%0d IDs a channel with NUM_IDT %0d", NUM_IDT + 1, NUM_IDT));
  endtask

  // Local error responses of NUM_AW IDs a channel held by upstream back-pressure
  task automatic test_cov_local_resp_full();
    int waited;
    short_latency();
    set_ctrl(1);
    u_axi.r_backpressure = 100;
    u_axi.b_backpressure = 100;
    for (int id = 0; id < NUM_AW; id++) begin
      rd(id, plan_pa(0, 0) + u64_t'(id) * 64'h1000, 4, 3);
      wr(id, plan_pa(0, 0) + u64_t'(id) * 64'h1000 + 64'h800, 4, 3);
    end

    // Hold R and B until the master has handed every burst over, then a while longer
    waited = 0;
    while ((u_axi.ar_q.size() != 0 || u_axi.aw_q.size() != 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    progress("stream faults held by upstream back-pressure");
    u_axi.r_backpressure = 0;
    u_axi.b_backpressure = 0;
    wait_idle();
    if (rec_faults[8].size() != 2 * NUM_AW)
      tb_error($sformatf("%0d stream faults recorded, expected %0d", rec_faults[8].size(), 2 * NUM_AW));
    check_record(8);
  endtask

  // Ready and valid outputs seen high in the first cycle of the power-up reset, which the harness's own
  // check leaves out
  string power_up_high;

  function automatic string high_outputs();
    string high;
    high = "";
    if (s_awready) high = {high, " AWREADY"};
    if (s_wready) high = {high, " WREADY"};
    if (s_arready) high = {high, " ARREADY"};
    if (s_bvalid) high = {high, " BVALID"};
    if (s_rvalid) high = {high, " RVALID"};
    if (d_awvalid) high = {high, " m_AWVALID"};
    if (d_wvalid) high = {high, " m_WVALID"};
    if (d_arvalid) high = {high, " m_ARVALID"};
    if (d_bready) high = {high, " m_BREADY"};
    if (d_rready) high = {high, " m_RREADY"};
    if (w_arvalid) high = {high, " walk_ARVALID"};
    if (w_rready) high = {high, " walk_RREADY"};
    return high;
  endfunction

  always @(posedge clk) if (cycle == 0 && !rst_n) power_up_high <= high_outputs();

  // Every ready and valid output low from the first cycle of reset, from a random start state
  task automatic test_cov_power_up_reset();
    if (power_up_high != "")
      tb_error($sformatf("high in the first cycle of reset:%s", power_up_high));
    else
      $display("[%0d] every ready and valid output low in the first cycle of reset", cycle);
    test_smoke();
  endtask

  task automatic run_cov_test(input string name, output bit found);
    found = 1;
    case (name)
      "mmu_cov_nested_1g": test_cov_nested_1g();
      "mmu_cov_inv_fill_sweep": test_cov_inv_fill_sweep(3, 8);
      "mmu_cov_idt_full": test_cov_idt_full();
      "mmu_cov_local_resp_full": test_cov_local_resp_full();
      "mmu_cov_power_up_reset": test_cov_power_up_reset();
      default: found = 0;
    endcase
  endtask

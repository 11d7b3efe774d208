// Tests for lines and branches that no other test reaches

  // A walk copies its context's registers when it starts. Misses accepted under stage 1 that wait
  // for a walk slot while their context is switched to bypass are walked as bypass: PA = VA, and
  // an address size fault at stage 1, level 0 for a VA with any of bits [47:40] set.
  task automatic test_walk_after_bypass();
    u64_t va[$];
    u64_t high_va;
    short_latency();
    u_walk.lat_min = 300;
    u_walk.lat_max = 300;
    set_ctrl(1);
    pt.tables[0] = '{default: 0};
    void'(pt.new_s1(0, 16));
    for (int i = 0; i <= NUM_WALK; i++) begin
      va.push_back(plan_va(0, 0) + u64_t'(i) * 64'h20_0000);
      pt.map_s1(0, va[i], plan_pa(0, 1) + u64_t'(i) * 64'h1000, PAGE_4K);
    end
    high_va = 64'h0100_0000_0000 + plan_va(0, 1);
    pt.map_s1(0, high_va, plan_pa(0, 2), PAGE_4K);
    set_ctx(0);
    set_stream(0, 1, 0);
    cold();

    // Fill every walk slot, and queue two more misses behind them
    for (int i = 0; i <= NUM_WALK; i++) rd(i, va[i], 1, 0);
    rd(NUM_WALK + 1, high_va, 1, 0);
    repeat (20) @(posedge clk);

    // Switch the context to bypass while the last two wait for a slot
    model.begin_change();
    pt.tables[0].s1_en = 0;
    set_ctx(0);
    wait_idle();
    if (rec_faults[0].size() != 1)
      tb_error($sformatf("%0d faults in record 0, expected the address size fault of the walk under bypass",
                         rec_faults[0].size()));
    check_record(0, 1);
    invalidate(INV_ALL);
    sync_wait();
    progress("misses walked after their context was switched to bypass");
  endtask

  // A prefetch walk that an invalidation makes stale while it reads a table ends without filling
  // the TLB, so the next access to its page takes the new mapping
  task automatic test_stale_prefetch_walk();
    u64_t va;
    u64_t next;
    short_latency();
    u_walk.lat_min = 200;
    u_walk.lat_max = 200;
    set_ctrl(1);
    pt.tables[1] = '{default: 0};
    void'(pt.new_s1(1, 16));

    // Put the next page under another level-3 table, so that its prefetch reads a table descriptor
    va = plan_va(1, 0) + 64'h1F_F000;
    next = va + 64'h1000;
    pt.map_s1(1, va, plan_pa(1, 1), PAGE_4K);
    pt.map_s1(1, next, plan_pa(1, 1) + 64'h1000, PAGE_4K);
    set_ctx(1, 1, 1);
    set_stream(1, 1, 1);
    cold();

    // Miss once, and change the next page while its prefetch walk reads a table. The prefetch
    // starts with the miss where two walk slots stay free beside the demand walk, else after it.
    rd(0, va, 1, 1);
    if (NUM_WALK < 3) while (u_axi.busy() || open_count != 0) @(posedge clk);
    for (int i = 0; i < 1000 && u_walk.idle(); i++) @(posedge clk);
    if (u_walk.idle()) tb_error("no walk read for the prefetch of the next page");
    repeat (10) @(posedge clk);
    model.begin_change();
    pt.map_s1(1, next, plan_pa(1, 2), PAGE_4K);
    invalidate(INV_VA, 1, next);
    sync_wait();
    rd(0, next, 1, 1);
    rd(1, next + 64'h40, 1, 1);
    wait_idle();
    progress("prefetch walk made stale in flight");
  endtask

  task automatic run_lines_test(input string name, output bit found);
    found = 1;
    case (name)
      "mmu_lines_walk_after_bypass": test_walk_after_bypass();
      "mmu_lines_stale_prefetch_walk": test_stale_prefetch_walk();
      default: found = 0;
    endcase
  endtask

// Coverage tests

  localparam bit [39:0] COV_BASE = 40'h00_3000_0000;

  // Fill every read tracker, then every write tracker, behind a slow home
  task automatic cov_trackers_full();
    u_home.set_trackers(NUM_RD + NUM_WR + 32);
    u_home.set_grant_latency(300, 400);
    u_home.set_comp_latency(1, 4);
    u_home.set_retry(0, 4, 12, 8, 24);

    // Issue more single-line reads than there are read trackers
    $display("[%0d] cov: %0d reads behind a 300 to 400 cycle home", cycle, NUM_RD + 16);
    for (int n = 0; n < NUM_RD + 16; n++) read_lines(8'(n % 8), COV_BASE + 40'(n) * 40'h40, 1, PROT_SEC, 6'h0);
    wait_idle();

    // Issue more single-line writes than there are write trackers
    $display("[%0d] cov: %0d writes behind a 300 to 400 cycle home", cycle, NUM_WR + 16);
    for (int n = 0; n < NUM_WR + 16; n++) write_lines(8'(n % 8), COV_BASE + 40'(n) * 40'h40, 1, PROT_SEC, 6'h0);
    wait_idle();

    // Read the written lines back
    home_fast();
    $display("[%0d] cov: read back", cycle);
    for (int n = 0; n < NUM_WR + 16; n++) read_lines(8'(n % 8), COV_BASE + 40'(n) * 40'h40, 1, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // Mixed traffic with one link credit per channel and ready held low most of the time. Each write
  // ID keeps to its own lines, and every read has lines of its own.
  task automatic cov_backpressure();
    u_home.set_trackers(16);
    u_home.set_grant_latency(5, 40);
    u_home.set_comp_latency(0, 8);
    u_home.set_retry(10, 2, 12, 2, 24);
    u_home.set_credits(1, 1, 1);
    set_backpressure(80, 80);
    $display("[%0d] cov: one link credit per channel, RREADY and BREADY low 80%% of cycles", cycle);
    for (int n = 0; n < 120; n++) begin
      int id;
      int line;
      id = $urandom_range(0, 3);
      line = id * 16 + $urandom_range(0, 15);
      if ($urandom_range(0, 1) == 0) begin
        write_rand(8'(id), COV_BASE + 40'h10_0000 + 40'(line) * 40'h40, BEATS_PER_LINE - 1, MAX_SIZE, 1, PROT_SEC,
                   6'h0, $urandom_range(0, 1));
      end else begin
        read_lines(8'(4 + id), COV_BASE + 40'h20_0000 + 40'(n) * 40'h80, 2, PROT_SEC, 6'h0);
      end
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 8)) @(posedge clk);
    end
    wait_idle();
    set_backpressure(0, 0);
    u_home.set_credits(8, 8, 8);
    home_fast();

    // Read back the lines that were written
    for (int line = 0; line < 64; line += 8) begin
      read_lines(8'h9, COV_BASE + 40'h10_0000 + 40'(line) * 40'h40, 8, PROT_SEC, 6'h0);
    end
    wait_idle();
  endtask

  // Oldest write of a chain retried only after three younger writes are granted. The younger
  // writes must still send their CompAcks after the oldest one.
  task automatic cov_oldest_retried_late();
    bit [39:0] a[4];
    u_home.set_trackers(16);
    u_home.set_grant_latency(2, 4);
    u_home.set_comp_latency(1, 2);
    u_home.set_retry(0, 40, 50, 8, 24);
    u_home.set_credits(8, 8, 8);
    foreach (a[k]) a[k] = COV_BASE + 40'h40_0000 + 40'(k) * 40'h40;
    u_home.force_retry(a[0], 1, 20);
    $display("[%0d] cov: four writes on id 1, the first retried 40 to 50 cycles after its request", cycle);
    foreach (a[k]) write_lines(8'h1, a[k], 1, PROT_SEC, 6'h0);
    wait_idle();
    if (link_req_cycle(a[0], 0) < 0) tb_error("the oldest write was never re-sent");
    for (int k = 1; k < 4; k++) begin
      link_expect_before($sformatf("CompAck of write %0d", k - 1), link_ack_cycle(a[k-1]),
                         $sformatf("CompAck of write %0d", k), link_ack_cycle(a[k]));
    end

    // Read the lines back
    foreach (a[k]) read_lines(8'h2, a[k], 1, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // WRAP bursts of 16 beats whose wrap block spans two regions in either build. Region 0 is snooped
  // with tag 0 and region 1 non-snooped with tag 2, so a tag 0 read fails only in region 1.
  task automatic cov_wrap_regions();
    bit [39:0] a;
    bit [39:0] half;
    a = COV_BASE + 40'h50_0000;
    half = 40'(8 * DATA_BYTES);
    home_fast();
    set_region(0, a, half, attr(0, 1, 0, 8'hFF));
    set_region(1, a + half, half, attr(0, 0, 2, 8'hFF));
    commit();
    $display("[%0d] cov: WRAP bursts across regions of %0d bytes", cycle, half);
    write_rand(8'h1, a + half + 40'h40, 15, MAX_SIZE, 2, PROT_SEC, user(0, 0), 0);
    write_rand(8'h1, a + 40'h40, 15, MAX_SIZE, 2, PROT_SEC, user(0, 0), 1);
    wait_idle();
    axi_read(8'h2, a + half + 40'h40, 15, MAX_SIZE, 2, PROT_SEC, user(0, 0));
    axi_read(8'h2, a + 40'h40, 15, MAX_SIZE, 2, PROT_SEC, user(0, 2));
    wait_idle();
  endtask

  // Many single-line reads with frequent, quick retries, so that both lanes carry a read Retry
  // in one cycle
  task automatic cov_read_retry_pairs();
    u_home.set_trackers(32);
    u_home.set_grant_latency(5, 20);
    u_home.set_comp_latency(1, 4);
    u_home.set_retry(60, 1, 2, 2, 8);
    $display("[%0d] cov: 200 reads, 60%% retried one or two cycles after the request", cycle);
    for (int n = 0; n < 200; n++) read_lines(8'(n % 8), COV_BASE + 40'h60_0000 + 40'(n) * 40'h40, 1, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // The same reads with two read Retries allowed in one cycle, the older on lane 0
  task automatic cov_read_retry_same_cycle();
    u_home.set_trackers(32);
    u_home.set_grant_latency(5, 20);
    u_home.set_comp_latency(1, 4);
    u_home.set_retry(60, 1, 2, 2, 8);
    u_home.set_read_retry_pairs(1'b1);
    $display("[%0d] cov: 300 reads, 60%% retried, two read Retries allowed in one cycle", cycle);
    for (int n = 0; n < 300; n++) read_lines(8'(n % 8), COV_BASE + 40'h70_0000 + 40'(n) * 40'h40, 1, PROT_SEC, 6'h0);
    wait_idle();
    u_home.set_read_retry_pairs(1'b0);
    $display("[%0d] cov: %0d cycles carried two read Retries", cycle, u_home.stat_read_retry_pairs);
    if (u_home.stat_read_retry_pairs == 0) tb_error("no cycle carried two read Retries");
  endtask

  // Enough failing lines to saturate FAULT_STATUS.COUNT. FIXED bursts of 16 one-byte beats make one
  // line each beat, and reads and writes run side by side to use both splitters.
  task automatic cov_fault_count_saturate();
    bit [39:0] base;
    bit [31:0] status;
    int bursts;
    longint faults;
    longint expected;
    base = COV_BASE + 40'h80_0000;
    bursts = 2060;
    u_home.set_trackers(32);
    home_fast();
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);
    set_region(0, base, 40'h1000, attr(1, 1, 0, 8'hFF));
    commit();
    $display("[%0d] cov: %0d non-secure FIXED reads and writes of 16 beats to a secure region", cycle, bursts);
    for (int n = 0; n < bursts; n++) begin
      bit [DATA_W-1:0] data[$];
      bit [STRB_W-1:0] strb[$];
      for (int k = 0; k < 16; k++) begin
        data.push_back(DATA_W'(n * 16 + k));
        strb.push_back(STRB_W'(1));
      end
      axi_read(8'(n % 4), base + 40'((n % 32) * 64), 15, 0, 0, PROT_NS, user(1, 0));
      axi_write(8'(4 + n % 4), base + 40'((n % 32) * 64 + 32), 15, 0, 0, PROT_NS, user(2, 0), data, strb);
    end
    wait_idle();

    // COUNT holds the later faults and stops at 0xFFFF
    reg_read(12'h020, status);
    faults = model.faults.size();
    expected = (faults - 1 > 64'hFFFF) ? 64'hFFFF : faults - 1;
    $display("[%0d] cov: %0d failing lines, FAULT_STATUS %08h, expected COUNT %0d", cycle, faults, status,
             expected);
    if (faults - 1 <= 64'hFFFF) tb_error($sformatf("only %0d failing lines, too few to saturate COUNT", faults));
    if (!status[0] || longint'(status[31:16]) != expected)
      tb_error($sformatf("FAULT_STATUS %08h, expected VALID and COUNT %0d", status, expected));
  endtask

  task automatic run_cov_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "cov_trackers_full": cov_trackers_full();
      "cov_backpressure": cov_backpressure();
      "cov_oldest_retried_late": cov_oldest_retried_late();
      "cov_wrap_regions": cov_wrap_regions();
      "cov_read_retry_pairs": cov_read_retry_pairs();
      "cov_read_retry_same_cycle": cov_read_retry_same_cycle();
      "cov_fault_count_saturate": cov_fault_count_saturate();
      default: found = 1'b0;
    endcase
  endtask

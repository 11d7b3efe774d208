// Further ordering, error and register tests

  localparam bit [1:0] EXT_OKAY = 2'b00;
  localparam bit [1:0] EXT_SLVERR = 2'b10;

  typedef struct {
    longint            cycle;
    bit [7:0]          id;
    bit [DATA_W-1:0]   data;
    bit [1:0]          resp;
    bit                last;
  } ext_r_rec_t;

  typedef struct {
    longint   cycle;
    bit [7:0] id;
    bit [1:0] resp;
  } ext_b_rec_t;

  typedef struct {
    longint    cycle;
    bit [7:0]  id;
    bit [39:0] addr;
  } ext_addr_rec_t;

  typedef struct {
    longint            cycle;
    bit [7:0]          dbid;
    int                beat;
    bit                last;
    bit [STRB_W-1:0]   be;
  } ext_dat_rec_t;

  typedef struct {
    longint    cycle;
    bit        access;
    bit        ready;
  } ext_apb_rec_t;

  // Port logs, kept only while an ext test runs
  bit            ext_active;
  ext_r_rec_t    ext_r_log[$];
  ext_b_rec_t    ext_b_log[$];
  ext_addr_rec_t ext_aw_log[$];
  ext_addr_rec_t ext_ar_log[$];
  ext_dat_rec_t  ext_dat_log[$];
  ext_apb_rec_t  ext_apb_log[$];
  longint        ext_w_count;
  longint        ext_first_cycle;
  longint        ext_irq_low_from;
  bit            ext_rst_seen;
  bit            ext_b_hold;
  bit [7:0]      ext_b_hold_id;
  bit [1:0]      ext_b_hold_resp;
  bit            ext_r_hold;
  bit [7:0]      ext_r_hold_id;
  bit [DATA_W-1:0] ext_r_hold_data;
  int            ext_stall_errors;
  int            ext_irq_errors;

  initial begin
    ext_active = 1'b0;
    ext_w_count = 0;
    ext_first_cycle = -1;
    ext_irq_low_from = -1;
    ext_rst_seen = 1'b0;
    ext_b_hold = 1'b0;
    ext_r_hold = 1'b0;
    ext_stall_errors = 0;
    ext_irq_errors = 0;
  end

  // Log the ports and check that a stalled B or R stays stable
  always @(posedge clk) begin
    if (ext_active) begin
      if (!rst_n) begin
        ext_rst_seen <= 1'b1;
        ext_b_hold <= 1'b0;
        ext_r_hold <= 1'b0;
      end else begin
        if (ext_rst_seen) ext_first_cycle <= cycle;
        ext_rst_seen <= 1'b0;
        if (awvalid && awready) ext_aw_log.push_back('{cycle, awid, awaddr});
        if (arvalid && arready) ext_ar_log.push_back('{cycle, arid, araddr});
        if (wvalid && wready) ext_w_count <= ext_w_count + 1;
        if (rvalid && rready) ext_r_log.push_back('{cycle, rid, rdata, rresp, rlast});
        if (bvalid && bready) ext_b_log.push_back('{cycle, bid, bresp});
        if (txdat_valid) ext_dat_log.push_back('{cycle, txdat.dbid, int'(txdat.beat), txdat.last, txdat_be});

        if (ext_b_hold && (!bvalid || bid != ext_b_hold_id || bresp != ext_b_hold_resp)) begin
          if (ext_stall_errors < 4)
            tb_error($sformatf("B changed while stalled: id %02h resp %0d became valid %0b id %02h resp %0d",
                               ext_b_hold_id, ext_b_hold_resp, bvalid, bid, bresp));
          ext_stall_errors++;
        end
        ext_b_hold <= bvalid && !bready;
        ext_b_hold_id <= bid;
        ext_b_hold_resp <= bresp;

        if (ext_r_hold && (!rvalid || rid != ext_r_hold_id || rdata != ext_r_hold_data)) begin
          if (ext_stall_errors < 4) tb_error($sformatf("R beat of id %02h changed while stalled", ext_r_hold_id));
          ext_stall_errors++;
        end
        ext_r_hold <= rvalid && !rready;
        ext_r_hold_id <= rid;
        ext_r_hold_data <= rdata;

        if (ext_irq_low_from >= 0 && cycle >= ext_irq_low_from && irq) begin
          if (ext_irq_errors < 4) tb_error("o_irq high while IRQ_EN or FAULT_STATUS.VALID is clear");
          ext_irq_errors++;
        end
      end

      // APB phases, also in reset
      if (psel) ext_apb_log.push_back('{cycle, penable, pready});
    end
  end

  function automatic bit [511:0] ext_rand_line();
    bit [511:0] v;
    for (int i = 0; i < 16; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  function automatic bit [511:0] ext_mem_line(bit [39:0] addr);
    bit [511:0] v;
    for (int b = 0; b < 64; b++) v[8*b+:8] = u_home.mem_peek({addr[39:6], 6'(b)});
    return v;
  endfunction

  // Write one aligned line at full width with the given byte enables
  task automatic ext_write_line(input bit [7:0] id, input bit [39:0] addr, input bit [511:0] value,
                                input bit [63:0] enables, input bit [2:0] prot, input bit [5:0] usr);
    bit [DATA_W-1:0] d[$];
    bit [STRB_W-1:0] s[$];
    for (int n = 0; n < BEATS_PER_LINE; n++) begin
      d.push_back(value[n*DATA_W+:DATA_W]);
      s.push_back(enables[n*STRB_W+:STRB_W]);
    end
    axi_write(id, addr, BEATS_PER_LINE - 1, MAX_SIZE, 1, prot, usr, d, s);
  endtask

  // Gather the beats of one single-line read of an ID, from log index first on
  function automatic int ext_read_line(int first, bit [7:0] id, output bit [511:0] value,
                                       output bit [1:0] resp);
    int beats;
    beats = 0;
    value = '0;
    resp = EXT_OKAY;
    for (int i = first; i < ext_r_log.size() && beats < BEATS_PER_LINE; i++) begin
      if (ext_r_log[i].id != id) continue;
      value[beats*DATA_W+:DATA_W] = ext_r_log[i].data;
      resp |= ext_r_log[i].resp;
      beats++;
    end
    return beats;
  endfunction

  // Wait until an address handshake of id and addr is logged, with a limit
  task automatic ext_wait_addr(input bit is_write, input bit [7:0] id, input bit [39:0] addr, input int limit,
                               output longint at);
    at = -1;
    for (int waited = 0; waited < limit && at < 0; waited++) begin
      @(posedge clk);
      if (is_write) begin
        foreach (ext_aw_log[i]) if (ext_aw_log[i].id == id && ext_aw_log[i].addr == addr) at = ext_aw_log[i].cycle;
      end else begin
        foreach (ext_ar_log[i]) if (ext_ar_log[i].id == id && ext_ar_log[i].addr == addr) at = ext_ar_log[i].cycle;
      end
    end
    if (at < 0) tb_error($sformatf("%s of id %02h to %010h not accepted within %0d cycles", is_write ? "AW" : "AR",
                                   id, addr, limit));
  endtask

  // Wait for every R beat of one single-line read, with a limit
  task automatic ext_wait_read(input int first, input bit [7:0] id, input int limit, output bit done,
                               output bit [511:0] value, output bit [1:0] resp);
    int waited;
    waited = 0;
    while (ext_read_line(first, id, value, resp) < BEATS_PER_LINE && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    done = ext_read_line(first, id, value, resp) == BEATS_PER_LINE;
  endtask

  // Wait for idle with a limit, so that a hang names its test
  task automatic ext_wait_idle(input int limit, input string what);
    int waited;
    waited = 0;
    while ((u_axi.busy() || model.outstanding != 0 || !u_home.idle()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      tb_error($sformatf("%s: not idle after %0d cycles (%0d bursts open, home idle %0b)", what, limit,
                         model.outstanding, u_home.idle()));
      u_home.dump();
    end
    repeat (4) @(posedge clk);
  endtask

  // Home log helpers
  function automatic int ext_first_req(bit [39:0] addr, bit is_write, longint after);
    foreach (u_home.req_log[i])
      if (u_home.req_log[i].line == addr[39:6] && op_is_write(u_home.req_log[i].op) == is_write &&
          u_home.req_log[i].allow_retry && u_home.req_log[i].cycle >= after)
        return i;
    return -1;
  endfunction

  function automatic longint ext_ack_cycle(bit [39:0] addr, longint after);
    foreach (u_home.ack_log[i])
      if (u_home.ack_log[i].line == addr[39:6] && u_home.ack_log[i].cycle >= after) return u_home.ack_log[i].cycle;
    return -1;
  endfunction

  function automatic int ext_ack_count(bit [39:0] addr, longint after);
    int n;
    n = 0;
    foreach (u_home.ack_log[i]) if (u_home.ack_log[i].line == addr[39:6] && u_home.ack_log[i].cycle >= after) n++;
    return n;
  endfunction

  function automatic bit ext_was_retried(bit [39:0] addr, longint after);
    int r;
    r = ext_first_req(addr, 1'b1, after);
    if (r < 0) return 0;
    return u_home.req_log[r].retried;
  endfunction

  function automatic void ext_expect_memory(bit [39:0] addr, bit [511:0] value, string what);
    bit [511:0] seen;
    seen = ext_mem_line(addr);
    if (seen != value) tb_error($sformatf("%s: home memory of line %010h is %0h, expected %0h", what, addr, seen,
                                          value));
  endfunction

  function automatic void ext_expect_order(string what, longint first, longint second);
    if (first < 0 || second < 0) tb_error($sformatf("%s: an event is missing (%0d, %0d)", what, first, second));
    else if (first >= second) tb_error($sformatf("%s: cycle %0d is not before cycle %0d", what, first, second));
  endfunction

  // Strong mode: a read that waits for a tracker behind an older write, and a younger write whose W data
  // waits for the read, returns the older write's data without a hang; a read older than a write whose
  // data waits for it is not held by that write
  task automatic test_strong_late_read();
    bit [39:0] l_addr;
    bit [39:0] m_addr;
    bit [511:0] v_value;
    bit [511:0] x_value;
    bit [511:0] old_value;
    bit [511:0] seen;
    bit [1:0] resp;
    bit done;
    int first;
    longint v_aw;
    longint r_ar;
    longint x_aw;
    l_addr = 40'h00_4100_0000;
    u_home.set_trackers(256);
    u_home.set_grant_latency(300, 400);
    u_home.set_comp_latency(1, 4);
    u_home.set_retry(0, 4, 12, 8, 24);
    set_strong(1);

    // Issue V and let all its W data in, with its grant pushed late by a retry
    $display("[%0d] strong read: write V, %0d slow reads, read R of the same line", cycle, NUM_RD);
    v_value = ext_rand_line();
    x_value = ext_rand_line();
    u_home.force_retry(l_addr, 1, 400);
    ext_write_line(8'h10, l_addr, v_value, '1, PROT_SEC, 6'h0);
    ext_wait_addr(1'b1, 8'h10, l_addr, 2000, v_aw);
    while (ext_w_count < BEATS_PER_LINE) @(posedge clk);

    // Fill every read tracker, then read L
    for (int i = 0; i < NUM_RD; i++) read_lines(8'(8'h20 + i % 4), l_addr + 40'h10000 + 40'(i) * 40'h40, 1,
                                                PROT_SEC, 6'h0);
    first = ext_r_log.size();
    read_lines(8'h30, l_addr, 1, PROT_SEC, 6'h0);
    ext_wait_addr(1'b0, 8'h30, l_addr, 5000, r_ar);

    // X is accepted after R and its W data waits for R's data
    u_axi.w_hold = 1;
    ext_write_line(8'h11, l_addr, x_value, '1, PROT_SEC, 6'h0);
    ext_wait_addr(1'b1, 8'h11, l_addr, 2000, x_aw);
    $display("[%0d] strong read: V AW at %0d, R AR at %0d, X AW at %0d, X data held", cycle, v_aw, r_ar, x_aw);
    ext_wait_read(first, 8'h30, 6000, done, seen, resp);
    if (!done) begin
      tb_error("strong read: R has no data 6000 cycles after X was accepted (hang while X's W data waits for R)");
      u_home.dump();
    end else begin
      $display("[%0d] strong read: R returned", cycle);
      if (resp != EXT_OKAY) tb_error($sformatf("strong read: R returned RRESP %0d", resp));
      if (seen == x_value) tb_error("strong read: R returned X's data, X is younger than R");
      else if (seen != v_value) tb_error($sformatf("strong read: R returned %0h, expected V's data %0h", seen, v_value));
    end
    u_axi.w_hold = 0;
    ext_wait_idle(20000, "strong read");
    ext_expect_memory(l_addr, x_value, "strong read, after X");

    // The case must have happened: no filler read back before R was accepted, V still open when X came
    if (ext_r_log.size() == 0 || ext_r_log[0].cycle <= r_ar)
      tb_error("strong read: a read tracker was free when R was accepted");
    if (ext_ack_cycle(l_addr, v_aw) <= x_aw) tb_error("strong read: V was already acknowledged when X was accepted");
    ext_expect_order("strong read: V's CompAck before R's request",
                     ext_ack_cycle(l_addr, v_aw),
                     (ext_first_req(l_addr, 1'b0, v_aw) >= 0) ? u_home.req_log[ext_first_req(l_addr, 1'b0, v_aw)].cycle
                                                               : -1);

    // Mirror with idle trackers: R before V, V's data waits for R
    m_addr = 40'h00_4100_4000;
    u_home.set_grant_latency(20, 40);
    for (int pass = 0; pass < 2; pass++) begin
      bit [39:0] a;
      a = m_addr + 40'(pass) * 40'h40;
      $display("[%0d] strong read: R before V, %s read trackers, V's data waits for R", cycle,
               pass ? "every" : "no");
      if (pass) begin
        u_home.set_grant_latency(300, 400);
        for (int i = 0; i < NUM_RD; i++) read_lines(8'(8'h20 + i % 4), a + 40'h20000 + 40'(i) * 40'h40, 1, PROT_SEC,
                                                    6'h0);
      end
      old_value = ext_mem_line(a);
      v_value = ext_rand_line();
      first = ext_r_log.size();
      read_lines(8'h31, a, 1, PROT_SEC, 6'h0);
      ext_wait_addr(1'b0, 8'h31, a, 5000, r_ar);
      u_axi.w_hold = 1;
      ext_write_line(8'h12, a, v_value, '1, PROT_SEC, 6'h0);
      ext_wait_addr(1'b1, 8'h12, a, 5000, v_aw);
      ext_wait_read(first, 8'h31, 6000, done, seen, resp);
      if (pass) begin
        int returned;
        returned = 0;
        for (int i = first; i < ext_r_log.size(); i++) if (ext_r_log[i].cycle <= r_ar && ext_r_log[i].id != 8'h31) returned++;
        if (returned != 0) tb_error("strong read mirror: a read tracker was free when R was accepted");
      end
      if (!done) begin
        tb_error($sformatf("strong read mirror %0d: R, accepted before V, has no data while V's W data waits", pass));
        u_home.dump();
      end else if (seen != old_value || resp != EXT_OKAY) begin
        tb_error($sformatf("strong read mirror %0d: R returned %0h resp %0d, expected the old data %0h", pass, seen,
                           resp, old_value));
      end
      u_axi.w_hold = 0;
      ext_wait_idle(20000, "strong read mirror");
      ext_expect_memory(a, v_value, "strong read mirror, after V");
    end
    set_strong(0);
  endtask

  // Per-ID B order: with BREADY low until both are done, burst A (a failing line) gives SLVERR before
  // burst B (passing) gives OKAY; then several IDs, random BREADY, weak and strong mode
  task automatic test_b_order();
    bit [39:0] s_addr;
    bit [1:0] expect_q[bit [7:0]][$];
    longint b_ack;
    int first;
    s_addr = 40'h00_4200_0000;
    home_fast();
    u_home.set_grant_latency(20, 60);
    set_region(0, s_addr, 40'h1000, attr(1, 1, 0, 8'hFF));
    commit();

    // A: one passing then one failing line, B: one passing line, BREADY low
    foreach (expect_q[i]) expect_q[i].delete();
    for (int round = 0; round < 2; round++) begin
      bit [39:0] a_addr;
      bit [39:0] b_addr;
      int n;
      a_addr = s_addr - 40'h40 + 40'(round) * 40'h80;
      b_addr = s_addr + 40'h4000 + 40'(round) * 40'h40;
      $display("[%0d] b order: round %0d, A %s, B passing, BREADY low", cycle, round,
               round ? "failing alone" : "passing and failing lines");
      set_backpressure(0, 100);
      first = ext_b_log.size();
      if (round == 0) write_lines(8'h3, a_addr, 2, PROT_NS, 6'h0);
      else write_lines(8'h3, s_addr + 40'h80, 1, PROT_NS, 6'h0);
      write_lines(8'h3, b_addr, 1, PROT_NS, 6'h0);

      // Wait for B's CompAck and every W beat, then longer
      b_ack = -1;
      for (int waited = 0; waited < 5000 && b_ack < 0; waited++) begin
        @(posedge clk);
        b_ack = ext_ack_cycle(b_addr, 0);
      end
      if (b_ack < 0) tb_error("b order: B's line was never acknowledged");
      while (u_axi.busy()) @(posedge clk);
      repeat (300) @(posedge clk);
      if (ext_b_log.size() != first) tb_error("b order: a B handshake with BREADY low");
      if (!bvalid) tb_error("b order: BVALID low with two bursts done");
      else if (bid != 8'h3 || bresp != EXT_SLVERR)
        tb_error($sformatf("b order: BREADY low shows id %02h resp %0d, expected A's SLVERR", bid, bresp));
      set_backpressure(0, 0);
      ext_wait_idle(5000, "b order");
      n = 0;
      for (int i = first; i < ext_b_log.size(); i++) begin
        if (ext_b_log[i].id != 8'h3) continue;
        if (ext_b_log[i].resp != (n == 0 ? EXT_SLVERR : EXT_OKAY))
          tb_error($sformatf("b order: response %0d of id 3 is %0d, expected %s", n, ext_b_log[i].resp,
                             n == 0 ? "SLVERR" : "OKAY"));
        n++;
      end
      if (n != 2) tb_error($sformatf("b order: %0d responses on id 3, expected 2", n));
    end

    // Several IDs, random pass and fail, random BREADY with held periods
    u_home.set_retry(20, 4, 12, 8, 24);
    for (int mode = 0; mode < 2; mode++) begin
      bit [7:0] ids[4] = '{8'h40, 8'h41, 8'h42, 8'h43};
      $display("[%0d] b order: 4 ids, random BREADY, %s mode", cycle, mode ? "strong" : "weak");
      if (mode) set_strong(1);
      foreach (ids[k]) expect_q[ids[k]] = {};
      first = ext_b_log.size();
      set_backpressure(0, 70);
      for (int n = 0; n < 60; n++) begin
        bit [7:0] id;
        bit fail;
        int lines;
        bit [39:0] a;
        id = ids[$urandom % 4];
        fail = ($urandom % 3) == 0;
        lines = 1 + $urandom % 3;
        a = fail ? s_addr + 40'(($urandom % 48) * 64) : s_addr + 40'h8000 + 40'(($urandom % 64) * 64);
        write_lines(id, a, lines, fail ? PROT_NS : PROT_SEC, 6'h0);
        expect_q[id].push_back(fail ? EXT_SLVERR : EXT_OKAY);
        if ($urandom % 8 == 0) begin
          set_backpressure(0, 100);
          repeat (100 + $urandom % 200) @(posedge clk);
          set_backpressure(0, 70);
        end
      end
      ext_wait_idle(40000, "b order, several ids");
      set_backpressure(0, 0);
      for (int i = first; i < ext_b_log.size(); i++) begin
        bit [7:0] id;
        id = ext_b_log[i].id;
        if (!expect_q.exists(id) || expect_q[id].size() == 0) begin
          tb_error($sformatf("b order: unexpected B on id %02h", id));
          continue;
        end
        if (ext_b_log[i].resp != expect_q[id][0])
          tb_error($sformatf("b order: id %02h response %0d, expected %0d in AW order", id, ext_b_log[i].resp,
                             expect_q[id][0]));
        void'(expect_q[id].pop_front());
      end
      foreach (ids[k]) if (expect_q[ids[k]].size() != 0)
        tb_error($sformatf("b order: id %02h lacks %0d responses", ids[k], expect_q[ids[k]].size()));
      if (mode) set_strong(0);
    end
  endtask

  // Check that CompAcks of one chain follow its issue order and each line is observed once
  function automatic void ext_chain_order(string what, bit [39:0] chain[$], longint after);
    longint prev;
    prev = -1;
    foreach (chain[k]) begin
      longint at;
      at = ext_ack_cycle(chain[k], after);
      if (ext_ack_count(chain[k], after) != 1)
        tb_error($sformatf("%s: line %010h observed %0d times", what, chain[k], ext_ack_count(chain[k], after)));
      if (at < 0) continue;
      if (at <= prev) tb_error($sformatf("%s: CompAck of write %0d at %0d is not after the previous at %0d", what, k,
                                         at, prev));
      prev = at;
    end
  endfunction

  // Weak mode on a 4-tracker home: chain B (N, O) allocated before chain A (E, T1, T2, T3), with E, N and O
  // retried and credits arriving between Retries; every write completes, in chain order, memory correct
  task automatic test_retry_order();
    bit [39:0] base;
    bit [39:0] n_addr;
    bit [39:0] o_addr;
    bit [39:0] e_addr;
    bit [39:0] t_addr[3];
    bit [511:0] values[6];
    bit [39:0] all_addr[6];
    bit [39:0] chain_b[$];
    bit [39:0] chain_a[$];
    longint start;
    int retries_w;
    int grants_between;
    longint first_retry;
    longint last_retry;
    base = 40'h00_4300_0000;
    n_addr = base;
    o_addr = base + 40'h40;
    e_addr = base + 40'h80;
    foreach (t_addr[k]) t_addr[k] = base + 40'hC0 + 40'(k) * 40'h40;
    all_addr = '{n_addr, o_addr, e_addr, t_addr[0], t_addr[1], t_addr[2]};
    u_home.set_trackers(4);
    u_home.set_grant_latency(10, 30);
    u_home.set_comp_latency(1, 6);
    u_home.set_retry(0, 4, 30, 8, 24);

    for (int round = 0; round < 3; round++) begin
      bit [39:0] order[6];
      start = cycle;
      $display("[%0d] retry order: round %0d, N and O on id 1, E and T1..T3 on id 2, E, N and O retried", cycle,
               round);

      // Early credit for N, late for O, in between for E
      u_home.force_retry(n_addr, 1, 1 + round);
      u_home.force_retry(o_addr, 1, 40 + 10 * round);
      u_home.force_retry(e_addr, 1, 3 + 5 * round);
      foreach (values[k]) values[k] = ext_rand_line();
      ext_write_line(8'h1, n_addr, values[0], '1, PROT_SEC, 6'h0);
      ext_write_line(8'h1, o_addr, values[1], '1, PROT_SEC, 6'h0);
      ext_write_line(8'h2, e_addr, values[2], '1, PROT_SEC, 6'h0);
      foreach (t_addr[k]) ext_write_line(8'h2, t_addr[k], values[3 + k], '1, PROT_SEC, 6'h0);
      ext_wait_idle(20000, "retry order");

      // The scenario must have happened
      if (!ext_was_retried(n_addr, start) || !ext_was_retried(o_addr, start) || !ext_was_retried(e_addr, start))
        tb_error($sformatf("retry order: N, O, E retried %0b %0b %0b, expected all three", ext_was_retried(n_addr, start),
                           ext_was_retried(o_addr, start), ext_was_retried(e_addr, start)));
      retries_w = 0;
      first_retry = -1;
      last_retry = -1;
      foreach (u_home.rsp_log[i]) if (u_home.rsp_log[i].cycle >= start && u_home.rsp_log[i].rsp.kind == RSP_RETRY &&
                                      u_home.rsp_log[i].rsp.cls == CLASS_WRITE) begin
        retries_w++;
        if (first_retry < 0) first_retry = u_home.rsp_log[i].cycle;
        last_retry = u_home.rsp_log[i].cycle;
      end

      // Count a grant on the other lane in the last Retry's cycle, which still precedes its re-send
      grants_between = 0;
      foreach (u_home.rsp_log[i]) if (u_home.rsp_log[i].rsp.kind == RSP_CREDIT_GRANT && u_home.rsp_log[i].rsp.cls == CLASS_WRITE &&
                                      u_home.rsp_log[i].cycle > first_retry && u_home.rsp_log[i].cycle <= last_retry)
        grants_between++;
      $display("[%0d] retry order: %0d write Retries from %0d to %0d, %0d CreditGrants after the first and by the last",
               cycle, retries_w, first_retry, last_retry, grants_between);
      if (grants_between == 0) tb_error("retry order: no CreditGrant arrived after the first Retry and by the last");

      // Chain order, memory and credit age
      chain_b = '{n_addr, o_addr};
      chain_a = '{e_addr, t_addr[0], t_addr[1], t_addr[2]};
      ext_chain_order("retry order chain B", chain_b, start);
      ext_chain_order("retry order chain A", chain_a, start);
      foreach (all_addr[k]) ext_expect_memory(all_addr[k], values[k], "retry order");
      ext_home_retry_order(start);
      order = all_addr;
      link_check_credit_age(order);
    end

    // Random retries on the same shape, new lines each round
    u_home.set_retry(40, 2, 20, 1, 30);
    for (int round = 0; round < 12; round++) begin
      bit [39:0] lines[6];
      bit [511:0] data[6];
      start = cycle;
      foreach (lines[k]) begin
        lines[k] = base + 40'h1000 + 40'(round) * 40'h200 + 40'(k) * 40'h40;
        data[k] = ext_rand_line();
      end
      ext_write_line(8'h1, lines[0], data[0], '1, PROT_SEC, 6'h0);
      ext_write_line(8'h1, lines[1], data[1], '1, PROT_SEC, 6'h0);
      for (int k = 2; k < 6; k++) ext_write_line(8'h2, lines[k], data[k], '1, PROT_SEC, 6'h0);
      ext_wait_idle(20000, "retry order, random");
      chain_b = '{lines[0], lines[1]};
      chain_a = '{lines[2], lines[3], lines[4], lines[5]};
      ext_chain_order("retry order random chain B", chain_b, start);
      ext_chain_order("retry order random chain A", chain_a, start);
      foreach (lines[k]) ext_expect_memory(lines[k], data[k], "retry order, random");
      ext_home_retry_order(start);
    end
    u_home.report();
  endtask

  // The home must return write Retries in the order of their requests
  function automatic void ext_home_retry_order(longint after);
    bit [7:0] requested[$];
    int next;
    foreach (u_home.req_log[i])
      if (u_home.req_log[i].cycle >= after && u_home.req_log[i].retried && op_is_write(u_home.req_log[i].op))
        requested.push_back(u_home.req_log[i].txn_id);
    next = 0;
    foreach (u_home.rsp_log[i]) begin
      if (u_home.rsp_log[i].cycle < after || u_home.rsp_log[i].rsp.kind != RSP_RETRY ||
          u_home.rsp_log[i].rsp.cls != CLASS_WRITE) continue;
      if (next >= requested.size() || u_home.rsp_log[i].rsp.txn_id != requested[next])
        tb_error($sformatf("home: write Retry %0d for txn %02h is out of request order", next,
                           u_home.rsp_log[i].rsp.txn_id));
      next++;
    end
  endfunction

  // Unexpected link responses are dropped and set STATUS.LINK_ERR, and traffic around them is unharmed
  localparam bit [39:0] LINK_ERR_BASE = 40'h00_4410_0000;
  localparam int LINK_ERR_LINES = 8;

  int link_err_injected;

  // Write the lines of one phase and read back those of the phase before
  task automatic link_err_traffic(input int phase);
    bit [39:0] base;
    base = LINK_ERR_BASE + 40'(phase) * 40'h1000;
    for (int i = 0; i < LINK_ERR_LINES; i++) begin
      write_lines(8'(i % 4), base + 40'(i) * 40'h40, 1, PROT_SEC, 6'h0);
      if (phase > 0) read_lines(8'(8'h10 + i % 4), base - 40'h1000 + 40'(i) * 40'h40, 1, PROT_SEC, 6'h0);
      read_lines(8'(8'h20 + i % 2), base + 40'(i) * 40'h40, 1, PROT_SEC, 6'h0);
    end
  endtask

  // Wait for a request of one class at or after log index first, and return its transaction ID
  task automatic link_err_live_txn(input bit is_write, input int first, output bit [7:0] txn_id);
    int waited;
    int hit;
    hit = -1;
    for (waited = 0; waited < 5000 && hit < 0; waited++) begin
      for (int i = first; i < u_home.req_log.size() && hit < 0; i++)
        if (op_is_write(u_home.req_log[i].op) == is_write) hit = i;
      if (hit < 0) @(posedge clk);
    end
    if (hit < 0) begin
      tb_error($sformatf("link err: no %s request reached the home", is_write ? "write" : "read"));
      txn_id = is_write ? 8'h80 : 8'h00;
    end else begin
      txn_id = u_home.req_log[hit].txn_id;
    end
  endtask

  // Inject one response, then check that LINK_ERR is set, clears on a write of 1 and that every link
  // credit comes back
  task automatic link_err_inject(input string what, input rsp_kind_e kind, input req_class_e cls,
                                 input bit [7:0] txn_id, input bit [7:0] dbid, input bit err);
    bit [31:0] v;
    bit slverr;
    int logged;
    int seen;
    $display("[%0d] link err: inject %s (%s class %0d txn 0x%02h dbid 0x%02h err %0b)", cycle, what,
             kind.name(), cls, txn_id, dbid, err);
    logged = u_home.rsp_log.size();
    u_home.inject_rsp(kind, cls, txn_id, dbid, err);
    link_err_injected++;

    // Check the flit is logged as injected
    seen = 0;
    for (int i = logged; i < u_home.rsp_log.size(); i++)
      if (u_home.rsp_log[i].injected) begin
        seen++;
        if (u_home.rsp_log[i].rsp.kind != kind || u_home.rsp_log[i].rsp.cls != cls ||
            u_home.rsp_log[i].rsp.txn_id != txn_id || u_home.rsp_log[i].rsp.dbid != dbid ||
            u_home.rsp_log[i].rsp.err != err)
          tb_error($sformatf("link err: %s: logged injected flit differs from the one asked for", what));
      end
    if (seen != 1) tb_error($sformatf("link err: %s: %0d injected flits logged, expected 1", what, seen));

    // Let the traffic around it drain
    repeat (16) @(posedge clk);
    ext_wait_idle(20000, what);

    // Check LINK_ERR and clear it
    reg_read(12'h010, v);
    if (!v[1]) tb_error($sformatf("link err: %s: STATUS %08h, LINK_ERR not set", what, v));
    apb_write(12'h010, 32'h2, PROT_SEC, slverr);
    if (slverr) tb_error($sformatf("link err: %s: write 1 to LINK_ERR returned PSLVERR", what));
    reg_read(12'h010, v);
    if (v[1]) tb_error($sformatf("link err: %s: STATUS %08h, LINK_ERR still set after write 1", what, v));

    // Check the dropped flit returned its credit
    for (int l = 0; l < RSP_LANES; l++)
      if (u_home.rx_rsp_crd[l] != RXRSP_CREDITS)
        tb_error($sformatf("link err: %s: home holds %0d RXRSP credits on lane %0d at idle, expected %0d", what,
                           u_home.rx_rsp_crd[l], l, RXRSP_CREDITS));
  endtask

  // Run the traffic after a case and check that it leaves LINK_ERR clear
  task automatic link_err_after(input string what, input int phase);
    bit [31:0] v;
    link_err_traffic(phase);
    ext_wait_idle(20000, what);
    reg_read(12'h010, v);
    if (v[1]) tb_error($sformatf("link err: %s: STATUS %08h, LINK_ERR set by the traffic after it", what, v));
  endtask

  // Count the R beats of one ID from log index first on
  function automatic int link_err_beats(int first, bit [7:0] id);
    int n;
    n = 0;
    for (int i = first; i < ext_r_log.size(); i++) if (ext_r_log[i].id == id) n++;
    return n;
  endfunction

  // The home interleaves the flits of two reads. The read whose flit comes first completes, the flits
  // of the other are dropped and set LINK_ERR, and that read stays open until reset.
  task automatic link_err_interleave(input int phase);
    bit [39:0] addr[2];
    bit [7:0] id[2];
    bit [511:0] value;
    bit [511:0] seen;
    bit [1:0] resp;
    bit [31:0] v;
    int first;
    int flits;
    int lead;
    int beats;
    int ready_seen;
    ext_wait_idle(20000, "link err interleave");
    addr[0] = LINK_ERR_BASE + 40'h8_0000;
    addr[1] = addr[0] + 40'h40;
    id = '{8'h38, 8'h39};
    $display("[%0d] link err: the home interleaves the flits of two reads (ids %02h and %02h)", cycle, id[0], id[1]);
    reg_read(12'h010, v);
    if (v[1]) tb_error($sformatf("link err interleave: STATUS %08h has LINK_ERR before the case", v));
    first = ext_r_log.size();
    flits = u_home.read_log.size();
    u_home.interleave_reads(1);
    foreach (addr[k]) read_lines(id[k], addr[k], 1, PROT_SEC, 6'h0);

    // Wait for both reads to leave the home, then for the bridge to settle
    for (int waited = 0; waited < 5000 && u_home.read_log.size() < flits + 2; waited++) @(posedge clk);
    if (u_home.read_log.size() < flits + 2) begin
      tb_error("link err interleave: the home never sent both reads");
      return;
    end
    repeat (200) @(posedge clk);
    lead = (u_home.read_log[flits].line == addr[1][39:6]) ? 1 : 0;
    $display("[%0d] link err interleave: id %02h leads at cycle %0d, id %02h follows", cycle, id[lead],
             u_home.read_log[flits].cycle, id[1 - lead]);

    // The leading read returns the line, the other returns nothing
    beats = link_err_beats(first, id[lead]);
    value = ext_mem_line(addr[lead]);
    void'(ext_read_line(first, id[lead], seen, resp));
    if (beats != BEATS_PER_LINE || resp != EXT_OKAY || seen != value)
      tb_error($sformatf("link err interleave: leading id %02h returned %0d beats %0h resp %0d, expected %0h", id[lead],
                         beats, seen, resp, value));
    beats = link_err_beats(first, id[1 - lead]);
    if (beats != 0) tb_error($sformatf("link err interleave: id %02h, whose flits were stray, returned %0d beats",
                                       id[1 - lead], beats));
    if (model.outstanding != 1)
      tb_error($sformatf("link err interleave: %0d reads open, expected 1", model.outstanding));

    // LINK_ERR is set and every RXDAT credit came back
    reg_read(12'h010, v);
    if (!v[1]) tb_error($sformatf("link err interleave: STATUS %08h, LINK_ERR not set", v));
    if (u_home.rx_dat_crd != RXDAT_CREDITS)
      tb_error($sformatf("link err interleave: home holds %0d RXDAT credits, expected %0d", u_home.rx_dat_crd,
                         RXDAT_CREDITS));

    // Reads still flow before the reset, on a third line and ID
    u_home.interleave_reads(0);
    first = ext_r_log.size();
    read_lines(8'h3a, addr[1] + 40'h40, 1, PROT_SEC, 6'h0);
    for (int waited = 0; waited < 5000 && link_err_beats(first, 8'h3a) < BEATS_PER_LINE; waited++) @(posedge clk);
    value = ext_mem_line(addr[1] + 40'h40);
    void'(ext_read_line(first, 8'h3a, seen, resp));
    if (link_err_beats(first, 8'h3a) != BEATS_PER_LINE || resp != EXT_OKAY || seen != value)
      tb_error($sformatf("link err interleave: read of id 3a after the stray flits returned %0d beats %0h resp %0d, expected %0h",
                         link_err_beats(first, 8'h3a), seen, resp, value));
    if (model.outstanding != 1)
      tb_error($sformatf("link err interleave: %0d reads open after the third read, expected 1", model.outstanding));

    // Reset clears the open read and LINK_ERR
    ext_reset(4, 1'b0, ready_seen);
    repeat (4) @(posedge clk);
    reg_read(12'h010, v);
    if (v != 0) tb_error($sformatf("link err interleave: STATUS %08h after reset", v));
    u_home.set_trackers(256);

    // Traffic after the reset runs normally, the two lines included
    first = ext_r_log.size();
    foreach (addr[k]) read_lines(id[k], addr[k], 1, PROT_SEC, 6'h0);
    link_err_after("interleaved reads", phase);
    foreach (id[k])
      if (link_err_beats(first, id[k]) != BEATS_PER_LINE)
        tb_error($sformatf("link err interleave: read of id %02h after reset has %0d beats", id[k],
                           link_err_beats(first, id[k])));
    link_err_traffic(phase + 1);
    ext_wait_idle(20000, "link err interleave, after reset");
  endtask

  task automatic test_link_err();
    bit [31:0] v;
    bit slverr;
    bit [7:0] txn_id;
    int phase;
    int first;
    int retries;
    int logged;
    link_err_injected = 0;
    u_home.set_grant_latency(5, 30);
    u_home.set_retry(20, 4, 12, 8, 24);
    $display("[%0d] link err: normal traffic with retries must leave LINK_ERR clear", cycle);
    for (int i = 0; i < 16; i++) begin
      write_lines(8'(i % 4), 40'h00_4400_0000 + 40'(i) * 40'h40, 1, PROT_SEC, 6'h0);
      read_lines(8'(8'h10 + i % 4), 40'h00_4400_0000 + 40'(i) * 40'h40, 1, PROT_SEC, 6'h0);
    end
    ext_wait_idle(20000, "link err");
    reg_read(12'h010, v);
    if (v[1]) tb_error($sformatf("link err: STATUS %08h has LINK_ERR after legal traffic", v));
    apb_write(12'h010, 32'h2, PROT_SEC, slverr);
    if (slverr) tb_error("link err: write 1 to STATUS.LINK_ERR returned PSLVERR");
    reg_read(12'h010, v);
    if (v[1]) tb_error("link err: LINK_ERR set after writing 1 to clear it");

    // Give the home a tracker for every bridge index, so that only the random rate retries
    u_home.set_trackers(256);
    phase = 0;

    // WriteGrant for a read that is in flight
    first = u_home.req_log.size();
    link_err_traffic(phase++);
    link_err_live_txn(1'b0, first, txn_id);
    link_err_inject("WriteGrant for a read", RSP_WRITE_GRANT, CLASS_WRITE, txn_id, 8'h5C, 1'b0);
    link_err_after("WriteGrant for a read", phase++);

    // Comp for a write index that is idle, once just freed and once unused
    link_err_traffic(phase++);
    ext_wait_idle(20000, "link err idle write");
    txn_id = 8'h80;
    for (int i = u_home.req_log.size() - 1; i >= 0; i--)
      if (op_is_write(u_home.req_log[i].op)) begin
        txn_id = u_home.req_log[i].txn_id;
        break;
      end
    link_err_inject("Comp for a freed write", RSP_COMP, CLASS_WRITE, txn_id, 8'h31, 1'b1);
    link_err_after("Comp for a freed write", phase++);
    link_err_traffic(phase++);
    ext_wait_idle(20000, "link err idle write");
    link_err_inject("Comp for an unused write", RSP_COMP, CLASS_WRITE, {1'b1, 7'(NUM_WR - 1)}, 8'h32, 1'b1);
    link_err_after("Comp for an unused write", phase++);

    // CreditGrant of each class with no Retry at all
    u_home.set_retry(0, 4, 12, 8, 24);
    for (int c = 0; c < 2; c++) begin
      string what;
      what = (c == 0) ? "read CreditGrant with no Retry" : "write CreditGrant with no Retry";
      retries = u_home.stat_retries;
      first = u_home.req_log.size();
      link_err_traffic(phase++);
      link_err_live_txn(c == 1, first, txn_id);
      link_err_inject(what, RSP_CREDIT_GRANT, req_class_e'(c), 8'h00, 8'h00, 1'b0);
      if (u_home.stat_retries != retries)
        tb_error($sformatf("link err: %s: the home retried %0d requests", what, u_home.stat_retries - retries));
      link_err_after(what, phase++);
    end

    // Retry of the other class than the write bit of the ID
    u_home.set_retry(20, 4, 12, 8, 24);
    first = u_home.req_log.size();
    link_err_traffic(phase++);
    link_err_live_txn(1'b1, first, txn_id);
    link_err_inject("read Retry for a write", RSP_RETRY, CLASS_READ, txn_id, 8'h00, 1'b0);
    link_err_after("read Retry for a write", phase++);
    first = u_home.req_log.size();
    link_err_traffic(phase++);
    link_err_live_txn(1'b0, first, txn_id);
    link_err_inject("write Retry for a read", RSP_RETRY, CLASS_WRITE, txn_id, 8'h00, 1'b0);
    link_err_after("write Retry for a read", phase++);

    // Indices out of range, the first past the end and the last, which alias to a real index if truncated
    link_err_traffic(phase++);
    link_err_inject("read index NUM_RD", RSP_RETRY, CLASS_READ, {1'b0, 7'(NUM_RD)}, 8'h00, 1'b0);
    link_err_after("read index NUM_RD", phase++);
    link_err_traffic(phase++);
    link_err_inject("read index 127", RSP_RETRY, CLASS_READ, 8'h7F, 8'h00, 1'b0);
    link_err_after("read index 127", phase++);
    link_err_traffic(phase++);
    link_err_inject("write index NUM_WR", RSP_WRITE_GRANT, CLASS_WRITE, {1'b1, 7'(NUM_WR)}, 8'h33, 1'b0);
    link_err_after("write index NUM_WR", phase++);
    link_err_traffic(phase++);
    link_err_inject("write index 127", RSP_COMP, CLASS_WRITE, 8'hFF, 8'h34, 1'b1);
    link_err_after("write index 127", phase++);

    // Check every case reached the link
    logged = 0;
    foreach (u_home.rsp_log[i]) if (u_home.rsp_log[i].injected) logged++;
    if (logged != link_err_injected)
      tb_error($sformatf("link err: %0d injected flits logged, expected %0d", logged, link_err_injected));
    $display("[%0d] link err: %0d unexpected responses injected over %0d traffic phases", cycle, link_err_injected,
             phase);
    u_home.set_trackers(16);
  endtask

  // Fault record: the first failing line is kept, later ones count, W1C to VALID re-arms; o_irq follows
  // VALID and IRQ_EN, and IRQ_EN applies without a commit
  task automatic ext_fault_expect(input string what, input bit valid, input int count, input bit [39:0] addr,
                                  input int master, input int tag, input bit is_write, input bit non_secure);
    bit [31:0] status;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] info;
    bit [31:0] expect_info;
    reg_read(12'h020, status);
    if (status != {16'(count), 15'h0, valid})
      tb_error($sformatf("%s: FAULT_STATUS %08h, expected VALID %0b COUNT %0d", what, status, valid, count));
    if (!valid) return;
    reg_read(12'h024, lo);
    reg_read(12'h028, hi);
    reg_read(12'h02C, info);
    expect_info = 32'(master) | (32'(tag) << 4) | (32'(is_write) << 8) | (32'(non_secure) << 9);
    if (lo != {addr[31:6], 6'h0} || hi != 32'(addr[39:32]) || info != expect_info)
      tb_error($sformatf("%s: fault record %08h_%08h info %08h, expected %08h_%08h info %08h", what, hi, lo, info,
                         32'(addr[39:32]), {addr[31:6], 6'h0}, expect_info));
  endtask

  task automatic ext_irq_expect(input string what, input bit level);
    repeat (2) @(posedge clk);
    if (irq !== level) tb_error($sformatf("%s: o_irq %b, expected %0b", what, irq, level));
  endtask

  task automatic test_fault_irq();
    bit [39:0] f_addr;
    bit [31:0] v;
    f_addr = 40'hA5_4500_0000;
    home_fast();
    set_region(0, f_addr, 40'h1000, attr(1, 1, 2, 8'h0F));
    commit();
    ext_fault_expect("fault at rest", 0, 0, 0, 0, 0, 0, 0);
    ext_irq_low_from = cycle + 2;
    if (irq !== 1'b0) tb_error("fault: o_irq high at rest");

    // First failure is recorded, no interrupt while IRQ_EN is clear
    $display("[%0d] fault: first failure, a non-secure write", cycle);
    write_lines(8'h1, f_addr + 40'h40, 1, PROT_NS, user(1, 1));
    ext_wait_idle(5000, "fault");
    ext_fault_expect("first failure", 1, 0, f_addr + 40'h40, 1, 1, 1, 1);
    ext_irq_expect("first failure, IRQ_EN clear", 0);

    // IRQ_EN takes effect without a commit
    ext_irq_low_from = -1;
    reg_write(12'h008, 32'h2);
    ext_irq_expect("IRQ_EN set", 1);
    reg_read(12'h010, v);
    if (v[0]) tb_error("fault: writing CTRL started a commit");

    // Later failures only count; a passing line changes nothing
    $display("[%0d] fault: four more failing lines and a passing one", cycle);
    read_lines(8'h2, f_addr + 40'h80, 1, PROT_SEC, user(5, 3));
    write_lines(8'h1, f_addr + 40'hC0, 1, PROT_SEC, user(0, 3));
    write_lines(8'h1, f_addr + 40'h100, 1, PROT_SEC, user(0, 2));
    read_lines(8'h2, f_addr + 40'h140, 2, PROT_SEC, user(2, 1));
    ext_wait_idle(5000, "fault");
    ext_fault_expect("five failures", 1, 4, f_addr + 40'h40, 1, 1, 1, 1);
    ext_irq_expect("five failures", 1);

    // IRQ_EN off and on again
    reg_write(12'h008, 32'h0);
    ext_irq_low_from = cycle + 2;
    ext_irq_expect("IRQ_EN cleared", 0);
    ext_irq_low_from = -1;
    reg_write(12'h008, 32'h2);
    ext_irq_expect("IRQ_EN set again", 1);

    // Writing 0 to VALID changes nothing, writing 1 clears VALID and COUNT
    reg_write(12'h020, 32'hFFFF_0000);
    ext_fault_expect("write of 0 to VALID", 1, 4, f_addr + 40'h40, 1, 1, 1, 1);
    ext_irq_expect("write of 0 to VALID", 1);
    reg_write(12'h020, 32'h1);
    ext_irq_low_from = cycle + 2;
    ext_fault_expect("VALID cleared", 0, 0, 0, 0, 0, 0, 0);
    ext_irq_expect("VALID cleared", 0);

    // The record is armed again
    ext_irq_low_from = -1;
    $display("[%0d] fault: failure after the clear, a secure read from a master outside the mask", cycle);
    read_lines(8'h3, f_addr + 40'h300, 1, PROT_SEC, user(6, 0));
    ext_wait_idle(5000, "fault");
    ext_irq_low_from = -1;
    ext_fault_expect("failure after the clear", 1, 0, f_addr + 40'h300, 6, 0, 0, 0);
    ext_irq_expect("failure after the clear", 1);
    write_lines(8'h1, f_addr + 40'h340, 1, PROT_NS, user(7, 7));
    ext_wait_idle(5000, "fault");
    ext_fault_expect("second failure after the clear", 1, 1, f_addr + 40'h300, 6, 0, 0, 0);

    // Leave the record clear
    reg_write(12'h008, 32'h0);
    ext_irq_low_from = cycle + 2;
    ext_irq_expect("IRQ_EN cleared at the end", 0);
    reg_write(12'h020, 32'h1);
    ext_fault_expect("cleared at the end", 0, 0, 0, 0, 0, 0, 0);
  endtask

  // Zero strobes: a zero beat inside a line and whole zero lines go out as partial writes with no byte
  // enabled there, complete with OKAY, and leave memory unchanged for those bytes; weak and strong mode
  task automatic ext_zero_line_check(string what, bit [39:0] addr, longint after, req_op_e op,
                                     bit [63:0] enables, bit [511:0] prior, bit [511:0] value);
    int r;
    int flits;
    longint grant_at;
    bit [7:0] dbid;
    bit [511:0] expect_value;

    // Request opcode
    r = ext_first_req(addr, 1'b1, after);
    if (r < 0) begin
      tb_error($sformatf("%s: no write request for line %010h", what, addr));
      return;
    end
    if (u_home.req_log[r].op != op)
      tb_error($sformatf("%s: line %010h sent as op %0d, expected %0d", what, addr, u_home.req_log[r].op, op));

    // Byte enables at the home and on every TXDAT flit
    grant_at = -1;
    foreach (u_home.grant_log[i]) if (grant_at < 0 && u_home.grant_log[i].line == addr[39:6] &&
                                      u_home.grant_log[i].cycle >= after) begin
      grant_at = u_home.grant_log[i].cycle;
      dbid = u_home.grant_log[i].dbid;
    end
    if (grant_at < 0) tb_error($sformatf("%s: line %010h never granted", what, addr));
    flits = 0;
    foreach (ext_dat_log[i]) if (grant_at >= 0 && ext_dat_log[i].cycle > grant_at && ext_dat_log[i].dbid == dbid &&
                                 flits < BEATS_PER_LINE) begin
      if (ext_dat_log[i].be != enables[flits*STRB_W+:STRB_W])
        tb_error($sformatf("%s: TXDAT beat %0d of line %010h has byte enables %0h, expected %0h", what, flits, addr,
                           ext_dat_log[i].be, enables[flits*STRB_W+:STRB_W]));
      flits++;
    end
    if (grant_at >= 0 && flits != BEATS_PER_LINE)
      tb_error($sformatf("%s: %0d TXDAT flits for line %010h, expected %0d", what, flits, addr, BEATS_PER_LINE));
    foreach (u_home.ack_log[i]) if (u_home.ack_log[i].line == addr[39:6] && u_home.ack_log[i].cycle >= after &&
                                    u_home.ack_log[i].be != enables)
      tb_error($sformatf("%s: observed byte enables %0h, expected %0h", what, u_home.ack_log[i].be, enables));

    // Memory
    for (int b = 0; b < 64; b++) expect_value[8*b+:8] = enables[b] ? value[8*b+:8] : prior[8*b+:8];
    ext_expect_memory(addr, expect_value, what);
  endtask

  task automatic test_zero_strobe();
    bit [39:0] base;
    bit [39:0] ns_addr;
    home_fast();
    base = 40'h00_4600_0000;
    ns_addr = base + 40'h8000;
    set_region(0, ns_addr, 40'h1000, attr(0, 0, 0, 8'hFF));
    commit();
    for (int mode = 0; mode < 2; mode++) begin
      bit [39:0] a[6];
      bit [511:0] prior[6];
      bit [511:0] value[6];
      bit [63:0] enables[6];
      bit [39:0] chain[$];
      int first_b;
      int first_r;
      longint start;
      $display("[%0d] zero strobe: %s mode", cycle, mode ? "strong" : "weak");
      if (mode) set_strong(1);
      foreach (a[k]) begin
        a[k] = base + 40'(mode) * 40'h1000 + 40'(k) * 40'h40;
        value[k] = ext_rand_line();
        enables[k] = '1;
      end
      a[2] = ns_addr + 40'(mode) * 40'h40;

      // One zero beat inside a line, a zero line, a zero non-snooped line
      enables[0][(BEATS_PER_LINE / 2)*STRB_W+:STRB_W] = '0;
      enables[1] = '0;
      enables[2] = '0;
      enables[4] = '0;
      foreach (a[k]) prior[k] = ext_mem_line(a[k]);
      start = cycle;
      first_b = ext_b_log.size();
      ext_write_line(8'h5, a[0], value[0], enables[0], PROT_SEC, 6'h0);
      ext_write_line(8'h5, a[1], value[1], enables[1], PROT_SEC, 6'h0);
      ext_write_line(8'h6, a[2], value[2], enables[2], PROT_SEC, 6'h0);

      // A zero line in the middle of a three-line burst, then a read of it
      begin
        bit [DATA_W-1:0] d[$];
        bit [STRB_W-1:0] s[$];
        for (int k = 3; k < 6; k++) for (int n = 0; n < BEATS_PER_LINE; n++) begin
          d.push_back(value[k][n*DATA_W+:DATA_W]);
          s.push_back(enables[k][n*STRB_W+:STRB_W]);
        end
        axi_write(8'h7, a[3], 3 * BEATS_PER_LINE - 1, MAX_SIZE, 1, PROT_SEC, 6'h0, d, s);
      end
      first_r = ext_r_log.size();
      read_lines(8'h8, a[4], 1, PROT_SEC, 6'h0);
      ext_wait_idle(10000, "zero strobe");

      ext_zero_line_check("zero beat in a line", a[0], start, clb_link_pkg::OP_WRITE_UNIQUE_PTL, enables[0], prior[0], value[0]);
      ext_zero_line_check("zero line", a[1], start, clb_link_pkg::OP_WRITE_UNIQUE_PTL, enables[1], prior[1], value[1]);
      ext_zero_line_check("zero non-snooped line", a[2], start, clb_link_pkg::OP_WRITE_NO_SNOOP, enables[2], prior[2], value[2]);
      ext_zero_line_check("burst, first line", a[3], start, clb_link_pkg::OP_WRITE_UNIQUE_FULL, enables[3], prior[3], value[3]);
      ext_zero_line_check("burst, zero middle line", a[4], start, clb_link_pkg::OP_WRITE_UNIQUE_PTL, enables[4], prior[4],
                          value[4]);
      ext_zero_line_check("burst, last line", a[5], start, clb_link_pkg::OP_WRITE_UNIQUE_FULL, enables[5], prior[5], value[5]);
      chain = '{a[3], a[4], a[5]};
      ext_chain_order("zero strobe burst", chain, start);

      // B responses are OKAY
      if (ext_b_log.size() - first_b != 4)
        tb_error($sformatf("zero strobe: %0d B responses, expected 4", ext_b_log.size() - first_b));
      for (int i = first_b; i < ext_b_log.size(); i++)
        if (ext_b_log[i].resp != EXT_OKAY)
          tb_error($sformatf("zero strobe: id %02h BRESP %0d, expected OKAY", ext_b_log[i].id, ext_b_log[i].resp));

      // A strong read of the zero line returns the bytes from before
      begin
        bit [511:0] seen;
        bit [1:0] resp;
        if (ext_read_line(first_r, 8'h8, seen, resp) != BEATS_PER_LINE) tb_error("zero strobe: read has no data");
        else if (mode && (seen != prior[4] || resp != EXT_OKAY))
          tb_error($sformatf("zero strobe: read of the zero line returned %0h resp %0d, expected %0h", seen, resp,
                             prior[4]));
      end
      if (mode) set_strong(0);
    end
  endtask

  // Drive one APB transfer from the next falling edge and log its setup cycle and wait states
  task automatic ext_apb(input bit write, input bit [11:0] addr, input bit [31:0] data, output bit [31:0] rdata,
                         output bit slverr, output longint setup_at, output int waits);
    bit timeout;
    int first;
    first = ext_apb_log.size();
    u_apb.transfer(write, addr, data, 4'hF, PROT_SEC, rdata, slverr, timeout);
    if (timeout) tb_error($sformatf("APB %s of %03h got no PREADY", write ? "write" : "read", addr));
    setup_at = -1;
    waits = -1;
    for (int i = first; i < ext_apb_log.size(); i++) begin
      if (!ext_apb_log[i].access && setup_at < 0) setup_at = ext_apb_log[i].cycle;
      if (ext_apb_log[i].access && ext_apb_log[i].ready && waits < 0 && setup_at >= 0)
        waits = int'(ext_apb_log[i].cycle - setup_at) - 1;
    end
  endtask

  // Hold reset for some cycles, with or without an APB access held open
  task automatic ext_reset(input int cycles, input bit hold_apb, output int ready_seen);
    @(posedge clk);
    rst_n <= 1'b0;
    u_axi.flush();
    ready_seen = 0;
    repeat (2) @(posedge clk);
    if (hold_apb) begin
      @(negedge clk);
      u_apb.o_psel = 1'b1;
      u_apb.o_penable = 1'b0;
      u_apb.o_pwrite = 1'b0;
      u_apb.o_paddr = 12'h000;
      u_apb.o_pprot = PROT_SEC;
      @(negedge clk);
      u_apb.o_penable = 1'b1;
    end
    repeat (cycles) begin
      @(posedge clk);
      if (hold_apb && psel && penable && pready) ready_seen++;
    end
    model.reset();
    sb_reset();
    rst_n <= 1'b1;
    $display("[%0d] reset released at %0t", cycle, $time);
    if (hold_apb) begin
      @(negedge clk);
      u_apb.o_psel = 1'b0;
      u_apb.o_penable = 1'b0;
    end
  endtask

  // APB in the first cycle after reset, and an access held through reset
  task automatic test_apb_reset();
    bit [31:0] v;
    bit slverr;
    longint setup_at;
    int waits;
    int ready_seen;
    home_fast();
    write_lines(8'h1, 40'h00_4700_0000, 4, PROT_SEC, 6'h0);
    repeat (20) @(posedge clk);

    // Access held in reset
    $display("[%0d] apb reset: read of ID held open through 8 reset cycles", cycle);
    ext_reset(8, 1'b1, ready_seen);
    if (ready_seen != 0) tb_error($sformatf("apb reset: PREADY high %0d times while in reset", ready_seen));
    repeat (10) @(posedge clk);

    // Read of ID whose setup phase is the first cycle after reset
    for (int round = 0; round < 2; round++) begin
      $display("[%0d] apb reset: %s as the first access after reset", cycle, round ? "CTRL write" : "ID read");
      fork
        ext_reset(4, 1'b0, ready_seen);
        begin
          @(negedge rst_n);
          @(posedge rst_n);
          if (round == 0) ext_apb(1'b0, 12'h000, 32'h0, v, slverr, setup_at, waits);
          else ext_apb(1'b1, 12'h008, 32'h3, v, slverr, setup_at, waits);
        end
      join
      if (setup_at != ext_first_cycle)
        tb_error($sformatf("apb reset: setup phase at %0d, the first cycle after reset is %0d", setup_at,
                           ext_first_cycle));
      if (waits != 0) tb_error($sformatf("apb reset: first access after reset took %0d wait states", waits));
      if (slverr) tb_error("apb reset: first access after reset returned PSLVERR");
      if (round == 0 && v != 32'hC1B0_0100) tb_error($sformatf("apb reset: ID reads %08h first after reset", v));

      // Write CTRL back to back, then read it back
      if (round == 0) begin
        ext_apb(1'b1, 12'h008, 32'h3, v, slverr, setup_at, waits);
        if (slverr || waits != 0) tb_error($sformatf("apb reset: CTRL write slverr %0b waits %0d", slverr, waits));
      end
      ext_apb(1'b0, 12'h008, 32'h0, v, slverr, setup_at, waits);
      if (v != 32'h3) tb_error($sformatf("apb reset: CTRL reads %08h after writing 3", v));
      ext_apb(1'b0, 12'h010, 32'h0, v, slverr, setup_at, waits);
      if (v != 32'h0) tb_error($sformatf("apb reset: STATUS reads %08h with no commit", v));
      reg_write(12'h008, 32'h0);
      reg_read(12'h008, v);
      if (v != 0) tb_error($sformatf("apb reset: CTRL reads %08h after writing 0", v));
    end

    // Traffic still works
    write_lines(8'h2, 40'h00_4700_1000, 2, PROT_SEC, 6'h0);
    ext_wait_idle(5000, "apb reset");
    read_lines(8'h3, 40'h00_4700_1000, 2, PROT_SEC, 6'h0);
    ext_wait_idle(5000, "apb reset");
  endtask

  task automatic run_ext_test(input string name, output bit found);
    found = 1'b1;
    ext_active = 1'b1;
    case (name)
      "test_strong_late_read": test_strong_late_read();
      "test_b_order": test_b_order();
      "test_retry_order": test_retry_order();
      "test_link_err": test_link_err();
      "test_link_err_interleave": begin
        u_home.set_grant_latency(5, 30);
        u_home.set_trackers(256);
        link_err_interleave(0);
      end
      "test_fault_irq": test_fault_irq();
      "test_zero_strobe": test_zero_strobe();
      "test_apb_reset": test_apb_reset();
      default: found = 1'b0;
    endcase
    ext_active = 1'b0;
  endtask

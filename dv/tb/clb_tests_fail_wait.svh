// Failing write wait tests

  // Bound on the wait of a failing burst of L lines, from the later of its last W beat and the CompAck of
  // the last older line of its chain to its B response: 14 + 10 x L cycles, and one more for each other
  // B response sent in that time
  localparam int FW_WAIT_BASE = 14;
  localparam int FW_WAIT_PER_LINE = 10;

  // Bound on a passing line's CompAck, from the later of its Comp and the CompAck of the last older line
  // of its chain, with the same home
  localparam int FW_ACK_BOUND = 14;
  localparam bit [39:0] FW_MASTER_BASE = 40'h00_5F00_0000;
  localparam bit [39:0] FW_TAG_BASE = 40'h00_5F01_0000;
  localparam int FW_REGION_LINES = 128;
  localparam int FW_KIND_BG = 0;
  localparam int FW_KIND_FAIL = 1;
  localparam int FW_KIND_YOUNGER = 2;

  bit            fw_on;
  int            fw_w_next;
  int            fw_kind[int];
  bit [7:0]      fw_id[int];
  bit [33:0]     fw_first_line[int];
  bit [33:0]     fw_last_line[int];
  int            fw_elder[int];
  longint        fw_wlast_at[int];
  longint        fw_b_at[int];
  int            fw_b_queue[bit [7:0]][$];
  bit [33:0]     fw_txn_line[256];
  bit [33:0]     fw_dbid_line[256];
  longint        fw_ack_at[bit [33:0]];
  longint        fw_comp_at[bit [33:0]];
  int            fw_chain_last[bit [7:0]];
  int            fw_dbid_tracker[256];
  longint        fw_ack_list_at[$];
  int            fw_ack_list_tracker[$];
  int            fw_ack_list_pos[bit [33:0]];

  // Record W ends, B responses and CompAcks at the ports
  always @(posedge clk) begin
    if (rst_n && fw_on) begin
      if (wvalid && wready && wlast) begin
        fw_wlast_at[fw_w_next] = cycle;
        fw_w_next++;
      end
      if (bvalid && bready) begin
        if (!fw_b_queue.exists(bid) || fw_b_queue[bid].size() == 0)
          tb_error($sformatf("fail wait: B on id %02h with no burst recorded", bid));
        else
          fw_b_at[fw_b_queue[bid].pop_front()] = cycle;
      end
      if (txreq_valid && op_is_write(txreq.op)) fw_txn_line[txreq.txn_id] = txreq.line;
      for (int l = 0; l < RSP_LANES; l++) begin
        if (rxrsp_valid[l] && rxrsp[l].kind == RSP_WRITE_GRANT) begin
          fw_dbid_line[rxrsp[l].dbid] = fw_txn_line[rxrsp[l].txn_id];
          fw_dbid_tracker[rxrsp[l].dbid] = int'(rxrsp[l].txn_id[TXN_IDX_W-1:0]);
        end
        if (rxrsp_valid[l] && rxrsp[l].kind == RSP_COMP) fw_comp_at[fw_txn_line[rxrsp[l].txn_id]] = cycle;
      end
      if (txrsp_valid) begin
        fw_ack_at[fw_dbid_line[txrsp.dbid]] = cycle;
        fw_ack_list_pos[fw_dbid_line[txrsp.dbid]] = fw_ack_list_at.size();
        fw_ack_list_at.push_back(cycle);
        fw_ack_list_tracker.push_back(fw_dbid_tracker[txrsp.dbid]);
      end
    end
  end

  // Queue one burst of whole lines, or of one beat, and note its place in its chain
  task automatic fw_push(int kind, bit [7:0] id, bit [39:0] addr, int lines, bit [5:0] axi_user, bit strong_mode,
                         bit one_beat = 1'b0);
    int handle;
    bit [7:0] chain;
    if (one_beat) begin
      bit [DATA_W-1:0] data[$];
      bit [STRB_W-1:0] strb[$];
      bit [DATA_W-1:0] beat;
      for (int k = 0; k < DATA_W / 32; k++) beat[32*k+:32] = $urandom;
      data.push_back(beat);
      strb.push_back('1);
      axi_write(id, addr, 0, LINK_SIZE, 1, 3'b000, axi_user, data, strb);
      lines = 1;
    end else begin
      link_write(id, addr, lines, 3'b000, axi_user);
    end
    handle = u_axi.last_write();
    chain = strong_mode ? 8'h00 : id;
    fw_kind[handle] = kind;
    fw_id[handle] = id;
    fw_first_line[handle] = link_line(addr);
    fw_last_line[handle] = link_line(addr) + 34'(lines - 1);
    fw_elder[handle] = fw_chain_last.exists(chain) ? fw_chain_last[chain] : -1;
    fw_chain_last[chain] = handle;
    fw_b_queue[id].push_back(handle);
  endtask

  function automatic bit fw_id_idle(bit [7:0] id);
    return !fw_b_queue.exists(id) || fw_b_queue[id].size() == 0;
  endfunction

  function automatic longint fw_ack(bit [33:0] line);
    return fw_ack_at.exists(line) ? fw_ack_at[line] : -1;
  endfunction

  // Check the round-robin order of the CompAcks on TXRSP after a line's due cycle, up to its own, and
  // return how many other CompAcks were sent, or -1 when the order is broken
  function automatic int fw_ack_order(bit [33:0] line, longint due, output string trail);
    int pos;
    int first;
    int last_step;
    pos = fw_ack_list_pos[line];
    first = pos;
    while (first > 0 && fw_ack_list_at[first - 1] > due) first--;
    trail = "";
    last_step = 0;
    for (int k = first; k <= pos; k++) begin
      int step;
      step = (fw_ack_list_tracker[k] - fw_ack_list_tracker[first] + NUM_WR) % NUM_WR;
      trail = {trail, $sformatf(" %0d@%0d", fw_ack_list_tracker[k], fw_ack_list_at[k])};
      if (k > first && step <= last_step) return -1;
      last_step = step;
    end
    return pos - first;
  endfunction

  // Set up the home, the regions and the mode. Region 0 refuses master 5, and region 1 holds tag 1, so
  // writes with tag 3 fail there.
  task automatic fw_setup(bit strong_mode, int credit_delay);
    u_home.set_trackers(128);
    u_home.set_grant_latency(4, 12);
    u_home.set_comp_latency(0, 2);
    u_home.set_retry(0, 4, 12, 8, 24);
    u_home.set_credits(15, 15, 15);
    u_home.set_txrsp_credit_on_empty(1'b1, credit_delay);
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);
    link_region(0, FW_MASTER_BASE, 40'(FW_REGION_LINES) * 40'd64, 32'h0000_DF75);
    link_region(1, FW_TAG_BASE, 40'(FW_REGION_LINES) * 40'd64, 32'h0000_FF15);
    link_commit(strong_mode);
    fw_w_next = u_axi.write_seq;
    fw_on = 1'b1;
  endtask

  // Run sustained writes on four IDs, with failing bursts on four IDs of their own. IDs 40 and 41 send only
  // failing bursts, and IDs 42 and 43 follow each failing burst with a passing write. IDs 40 and 42 send
  // single lines, IDs 41 and 43 two to four lines, or 16 lines up to a 256-beat burst when long_fail is set.
  task automatic fail_wait_run(bit strong_mode, int comp_batch, int run_cycles, bit with_fail, bit check_ack,
                               bit long_fail, int late_credit = -1);
    int bg_line;
    int bg_count;
    int fail_count;
    longint start;
    longint next_fail[4];
    longint next_report;
    int credit_delay;

    // Return the TXRSP credit a cycle late in the small build, where four data flits a line limit writes to
    // one line in four cycles, so that CompAcks still wait back to back. The CompAck bound is checked with
    // no delay, and the round-robin order test gives its own delay.
    if (!$value$plusargs("FW_CREDIT_DELAY=%d", credit_delay))
      credit_delay = (late_credit >= 0) ? late_credit : ((BEATS_PER_LINE > 2 && with_fail) ? 1 : 0);
    fw_setup(strong_mode, credit_delay);
    if (comp_batch > 0) u_home.set_comp_batch(comp_batch, 200);
    start = cycle;
    next_report = start + 1000;
    foreach (next_fail[k]) next_fail[k] = start + 40 + 25 * k;
    bg_line = 0;
    bg_count = 0;
    fail_count = 0;
    $display("[%0d] fail wait: %s mode, %0d cycles of writes on ids 20-23, %s, Comps %s, TXRSP credit only when the bridge holds none, %0d cycles late",
             cycle, strong_mode ? "strong" : "weak", run_cycles, with_fail ? "failing bursts on ids 40-43" : "no failing bursts",
             (comp_batch > 0) ? $sformatf("held and released %0d at a time", comp_batch) : "after 0 to 2 cycles",
             credit_delay);

    while (cycle < start + run_cycles) begin
      int lines;
      int pick;

      // Keep a few bursts ahead of the AW channel. Half of them are one beat, a partial line, so that lines
      // are split at full rate in the small build too.
      while (u_axi.write_seq - u_axi.aw_done >= 4) @(posedge clk);
      if ($urandom_range(0, 1) == 0) begin
        lines = 1;
        fw_push(FW_KIND_BG, 8'(8'h20 + bg_count % 4), link_addr(4096 + bg_line), 1, 6'd0, strong_mode, 1'b1);
      end else begin
        lines = $urandom_range(1, 4);
        fw_push(FW_KIND_BG, 8'(8'h20 + bg_count % 4), link_addr(4096 + bg_line), lines, 6'd0, strong_mode);
      end
      bg_line += lines;
      bg_count++;

      // Add one failing burst when its ID has nothing outstanding
      pick = -1;
      for (int k = 0; k < 4; k++) if (pick < 0 && cycle >= next_fail[k] && fw_id_idle(8'(8'h40 + k))) pick = k;
      if (pick >= 0 && with_fail) begin
        bit by_tag;
        bit [39:0] addr;
        int fail_lines;
        by_tag = $urandom_range(0, 1);
        if (pick % 2 == 0) fail_lines = 1;
        else if (long_fail) fail_lines = $urandom_range(16, 256 / BEATS_PER_LINE);
        else fail_lines = $urandom_range(2, 4);
        addr = (by_tag ? FW_TAG_BASE : FW_MASTER_BASE) + 40'($urandom_range(0, FW_REGION_LINES - fail_lines)) * 40'd64;
        fw_push(FW_KIND_FAIL, 8'(8'h40 + pick), addr, fail_lines, by_tag ? 6'o03 : 6'o50, strong_mode);
        if (pick >= 2) begin
          fw_push(FW_KIND_YOUNGER, 8'(8'h40 + pick), link_addr(4096 + bg_line), 1, 6'd0, strong_mode);
          bg_line++;
        end
        fail_count++;
        next_fail[pick] = cycle + $urandom_range(60, 160);
      end

      if (cycle >= next_report) begin
        $display("[%0d] fail wait: %0d passing and %0d failing bursts queued, %0d B responses", cycle, bg_count,
                 fail_count, fw_b_at.num());
        next_report += 1000;
      end
    end
    $display("[%0d] fail wait: traffic stopped after %0d passing and %0d failing bursts", cycle, bg_count, fail_count);
    wait_idle();
    fw_on = 1'b0;
    u_home.report();
    if (comp_batch > 0) $display("[%0d] fail wait: home released %0d batches of Comps", cycle, u_home.stat_comp_batches);
    fw_check(strong_mode, with_fail, check_ack);
  endtask

  // Check the wait of every failing burst, the younger writes behind them and the CompAck waits
  task automatic fw_check(bit strong_mode, bit with_fail, bit check_ack);
    longint waits[$];
    longint max_wait;
    longint sum_wait;
    int over;
    longint ack_max;
    longint ack_sum;
    int ack_lines;
    int ack_skipped;
    int ack_over;
    int order_max;
    int order_lines;
    int order_bad;

    // Measure the wait of every failing burst
    max_wait = -1;
    sum_wait = 0;
    over = 0;
    foreach (fw_kind[h]) begin
      longint from;
      longint elder_ack;
      longint wait_cycles;
      int other_b;
      int bound;
      int e;
      if (fw_kind[h] != FW_KIND_FAIL) continue;
      e = fw_elder[h];
      elder_ack = -1;
      if (e >= 0 && fw_kind[e] != FW_KIND_FAIL) begin
        elder_ack = fw_ack(fw_last_line[e]);
        if (elder_ack < 0) tb_error($sformatf("fail wait: elder of failing burst %0d has no CompAck", h));
      end else if (strong_mode && e >= 0) begin
        tb_error($sformatf("fail wait: failing burst %0d follows another failing burst in its chain", h));
      end
      if (!fw_wlast_at.exists(h) || !fw_b_at.exists(h)) begin
        tb_error($sformatf("fail wait: failing burst %0d on id %02h has no last W beat or no B", h, fw_id[h]));
        continue;
      end
      from = (elder_ack > fw_wlast_at[h]) ? elder_ack : fw_wlast_at[h];
      wait_cycles = fw_b_at[h] - from;

      // Allow a cycle for every other B response sent while this one waits
      other_b = 0;
      foreach (fw_b_at[g]) if ((g != h) && (fw_b_at[g] >= from) && (fw_b_at[g] < fw_b_at[h])) other_b++;
      bound = FW_WAIT_BASE + FW_WAIT_PER_LINE * int'(fw_last_line[h] - fw_first_line[h] + 1) + other_b;
      if (fw_b_at[h] < elder_ack)
        tb_error($sformatf("fail wait: B of failing burst %0d at %0d before the CompAck of its elder at %0d", h,
                           fw_b_at[h], elder_ack));
      if (wait_cycles > bound) begin
        over++;
        if (over <= 10)
          tb_error($sformatf("fail wait: burst %0d id %02h line %09h x%0d waited %0d cycles (last W %0d, elder CompAck %0d, B %0d), bound %0d",
                             h, fw_id[h], fw_first_line[h], fw_last_line[h] - fw_first_line[h] + 1, wait_cycles,
                             fw_wlast_at[h], elder_ack, fw_b_at[h], bound));
      end
      $display("[%0d] fail wait: burst %0d id %02h, %0d lines, last W %0d, elder CompAck %0d, B %0d, wait %0d", cycle, h,
               fw_id[h], fw_last_line[h] - fw_first_line[h] + 1, fw_wlast_at[h], elder_ack, fw_b_at[h], wait_cycles);
      waits.push_back(wait_cycles);
      sum_wait += wait_cycles;
      if (wait_cycles > max_wait) max_wait = wait_cycles;
    end
    if (over > 10) tb_error($sformatf("fail wait: %0d more failing bursts over the bound", over - 10));

    // Check that a younger passing write waits for the failing burst before it
    foreach (fw_kind[h]) begin
      int e;
      longint ack;
      if (fw_kind[h] != FW_KIND_YOUNGER) continue;
      e = fw_elder[h];
      ack = fw_ack(fw_first_line[h]);
      if (e < 0 || fw_kind[e] != FW_KIND_FAIL || !fw_wlast_at.exists(e)) begin
        tb_error($sformatf("fail wait: younger write %0d has no failing burst before it", h));
      end else if (ack < 0) begin
        tb_error($sformatf("fail wait: younger write %0d on id %02h has no CompAck", h, fw_id[h]));
      end else if (ack <= fw_wlast_at[e]) begin
        tb_error($sformatf("fail wait: CompAck of younger write %0d at %0d is not after the last W beat of failing burst %0d at %0d",
                           h, ack, e, fw_wlast_at[e]));
      end
    end

    // Measure the CompAck wait of every passing line whose elder passes or is absent
    ack_max = -1;
    ack_sum = 0;
    ack_lines = 0;
    ack_skipped = 0;
    ack_over = 0;
    order_max = -1;
    order_lines = 0;
    order_bad = 0;
    foreach (fw_kind[h]) begin
      if (fw_kind[h] == FW_KIND_FAIL) continue;
      for (bit [33:0] line = fw_first_line[h]; line <= fw_last_line[h]; line++) begin
        longint elder_ack;
        longint from;
        longint ack;
        longint wait_cycles;
        int e;
        elder_ack = -1;
        e = fw_elder[h];
        if (line > fw_first_line[h]) begin
          elder_ack = fw_ack(line - 1);
        end else if (e >= 0 && fw_kind[e] == FW_KIND_FAIL) begin
          ack_skipped++;
          continue;
        end else if (e >= 0) begin
          elder_ack = fw_ack(fw_last_line[e]);
        end
        ack = fw_ack(line);
        if (ack < 0 || !fw_comp_at.exists(line)) begin
          tb_error($sformatf("fail wait: line %09h of burst %0d has no Comp or no CompAck", line, h));
          continue;
        end
        from = (elder_ack > fw_comp_at[line]) ? elder_ack : fw_comp_at[line];
        wait_cycles = ack - from;
        if (check_ack && wait_cycles > FW_ACK_BOUND) begin
          ack_over++;
          if (ack_over <= 10)
            tb_error($sformatf("fail wait: CompAck of line %09h id %02h at %0d, %0d cycles after Comp %0d and elder CompAck %0d, bound %0d",
                               line, fw_id[h], ack, wait_cycles, fw_comp_at[line], elder_ack, FW_ACK_BOUND));
        end
        ack_lines++;
        ack_sum += wait_cycles;
        if (wait_cycles > ack_max) ack_max = wait_cycles;

        // Check the CompAcks sent while the line was due, counted from the cycle after its Comp reached the
        // bridge's RXRSP register
        begin
          longint due;
          int others;
          string trail;
          due = (elder_ack > fw_comp_at[line] + 1) ? elder_ack : fw_comp_at[line] + 1;
          others = fw_ack_order(line, due, trail);
          order_lines++;
          if (others < 0 || others > NUM_WR - 1) begin
            order_bad++;
            if (order_bad <= 10)
              tb_error($sformatf("fail wait: CompAcks after line %09h id %02h was due at %0d are out of round-robin order (tracker@cycle):%s",
                                 line, fw_id[h], due, trail));
          end else if (others > order_max) begin
            order_max = others;
          end
        end
      end
    end
    if (ack_over > 10) tb_error($sformatf("fail wait: %0d more CompAcks over the bound", ack_over - 10));
    if (order_bad > 10) tb_error($sformatf("fail wait: %0d more CompAck waits out of round-robin order", order_bad - 10));
    if (order_lines > 0)
      $display("[%0d] fail wait: %0d CompAck waits in round-robin order checked, at most %0d other CompAcks sent during one, bound %0d, %0d out of order",
               cycle, order_lines, order_max, NUM_WR - 1, order_bad);
    if (ack_lines == 0) tb_error("fail wait: no CompAck was measured");
    else
      $display("[%0d] fail wait: %0d passing lines, CompAck wait max %0d, mean %0.1f cycles, bound %0d %s, %0d lines behind a failing elder not measured",
               cycle, ack_lines, ack_max, real'(ack_sum) / real'(ack_lines), FW_ACK_BOUND,
               check_ack ? "checked" : "not checked", ack_skipped);

    if (!with_fail) begin
      if (waits.size() != 0) tb_error("fail wait: failing bursts were measured in a run without them");
    end else if (waits.size() == 0) begin
      tb_error("fail wait: no failing burst was measured");
    end else begin
      $display("[%0d] fail wait: %0d failing bursts, wait max %0d, mean %0.1f cycles, bound %0d + %0d per line, %0d over the bound",
               cycle, waits.size(), max_wait, real'(sum_wait) / real'(waits.size()), FW_WAIT_BASE, FW_WAIT_PER_LINE, over);
    end
  endtask

  // Hold a passing write back with a late CreditGrant, then send a failing burst on another ID that fits
  // in the write trackers. In strong mode all of the burst's W data are in long before the elder's
  // CompAck, which then releases every one of its lines.
  task automatic fail_wait_long_behind_elder(bit strong_mode);
    bit [39:0] elder;
    int lines;
    fw_setup(strong_mode, 0);
    elder = link_addr(4096);
    lines = NUM_WR - 2;
    if (lines > 256 / BEATS_PER_LINE) lines = 256 / BEATS_PER_LINE;
    u_home.force_retry(elder, 1, 400);
    $display("[%0d] fail wait: %s mode, write on id 30 retried with a late credit, then %0d failing lines on id 31",
             cycle, strong_mode ? "strong" : "weak", lines);
    fw_push(FW_KIND_BG, 8'h30, elder, 1, 6'd0, strong_mode);
    fw_push(FW_KIND_FAIL, 8'h31, FW_TAG_BASE, lines, 6'o03, strong_mode);
    fw_push(FW_KIND_YOUNGER, 8'h31, link_addr(4097), 1, 6'd0, strong_mode);
    wait_idle();
    fw_on = 1'b0;
    fw_check(strong_mode, 1'b1, 1'b0);
  endtask

  // Dispatcher
  task automatic run_fail_wait_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "test_fail_wait_beside_ack_stream":        fail_wait_run(1'b0, 0, 4000, 1'b1, 1'b0, 1'b0);
      "test_fail_wait_beside_ack_stream_strong": fail_wait_run(1'b1, 0, 4000, 1'b1, 1'b0, 1'b0);
      "test_fail_wait_comp_bursts":              fail_wait_run(1'b0, 16, 4000, 1'b1, 1'b0, 1'b0);
      "test_fail_wait_long_burst":               fail_wait_run(1'b0, 0, 4000, 1'b1, 1'b0, 1'b1);
      "test_fail_wait_long_burst_strong":        fail_wait_run(1'b1, 0, 4000, 1'b1, 1'b0, 1'b1);
      "test_ack_wait_credit_on_empty":           fail_wait_run(1'b0, 0, 4000, 1'b0, 1'b1, 1'b0);
      "test_ack_order_credit_on_empty":          fail_wait_run(1'b0, 0, 4000, 1'b0, 1'b0, 1'b0, (BEATS_PER_LINE > 2) ? 2 : 0);
      "test_fail_wait_long_behind_elder":        fail_wait_long_behind_elder(1'b1);
      default:                                   found = 1'b0;
    endcase
  endtask

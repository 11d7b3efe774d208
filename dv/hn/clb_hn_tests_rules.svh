// Home node tests of reset outputs, repeated and stray data and the parking pause

  // Outputs in the first reset cycle, at power-up and with reset asserted in mid-traffic
  task automatic test_reset_first_cycle();
    laddr_t ls[$];
    longint start;
    wait_ready();
    $display("[%0d] power-up reset: %0d cycles checked, %0d of them first cycles", cycle, reset_cycles_checked,
             reset_first_cycles_checked);
    if (reset_first_cycles_checked != 1) tb_error("the first cycle of the power-up reset was not checked");

    // Start traffic on both kinds of port
    for (int i = 0; i < 8; i++) ls.push_back(dline(i));
    io_lines = ls;
    io_traffic_pct = 20;
    io_chain_pct = 30;
    io_max_out = 10;
    io_traffic_on = 1;
    start_cache_traffic(ls, 25, 4);
    fork
      io_traffic();
    join_none
    repeat (300) @(negedge clk);

    // Assert reset at a falling edge where an I/O port presents a response or read data
    start = cycle;
    while (!(|io_rxrsp_valid || |io_rxdat_valid) && cycle - start < 5000) @(negedge clk);
    if (!(|io_rxrsp_valid || |io_rxdat_valid)) begin
      tb_error("no cycle with I/O RXRSP or RXDAT valid high to assert reset in");
      return;
    end
    $display("[%0d] reset asserted with I/O RXRSP valid %b and RXDAT valid %b; %0d transactions open", cycle,
             io_rxrsp_valid, io_rxdat_valid, model.open_heads());
    rst_n = 1'b0;
    io_traffic_on = 0;
    foreach (caches[c]) caches[c].traffic = 0;
    repeat (4) @(negedge clk);
    model.reset();
    model.resync_memory();
    first_credit = -1;
    release_reset();
    $display("[%0d] reset released: %0d cycles checked, %0d of them first cycles", cycle, reset_cycles_checked,
             reset_first_cycles_checked);
    if (reset_first_cycles_checked != 2) tb_error("the first cycle of the reset in mid-traffic was not checked");

    // Traffic after the reset
    wait_ready();
    test_smoke_body();
    finish_test();
  endtask

  // ERR_INFO as the register map lays it out
  function automatic bit [31:0] err_info_word(input hn_err_kind_e kind, input bit cpu, input int port,
                                              input hn_chan_e chan, input bit [7:0] id);
    return (32'(id) << 16) | (32'(chan) << 12) | (32'({cpu, 2'(port)}) << 8) | (32'(kind) << 4) | 32'h1;
  endfunction

  // The record and sticky bit of an unexpected flit, then clear both
  task automatic expect_record(input bit [31:0] word, input bit cpu, input int port, input string what);
    bit [31:0] v;
    bit [31:0] sticky;
    repeat (20) @(negedge clk);
    apb_read(REG_ERR_INFO, v);
    if (v != word)
      tb_error($sformatf("%s: ERR_INFO 0x%08h (kind %0d), expected 0x%08h (kind %0d)", what, v, v[7:4], word,
                         word[7:4]));
    else $display("[%0d] %s: ERR_INFO 0x%08h", cycle, what, v);
    expect_reg(REG_ERR_ADDR_LO, 0, {what, ": ERR_ADDR_LO"});
    expect_reg(REG_ERR_ADDR_HI, 0, {what, ": ERR_ADDR_HI"});
    sticky = cpu ? (32'h1000 << port) : (32'h100 << port);
    apb_read(REG_STATUS, v);
    if ((v & STATUS_ERR_BITS) != sticky)
      tb_error($sformatf("%s: STATUS 0x%08h, expected error bits 0x%08h", what, v, sticky));
    apb_write(REG_ERR_INFO, 1);
    apb_write(REG_STATUS, sticky);
    expect_reg(REG_ERR_INFO, 0, {what, ": ERR_INFO after clearing"}, 32'h1);
    expect_reg(REG_STATUS, 0, {what, ": STATUS after clearing"}, STATUS_ERR_BITS);
  endtask

  // A write's line sent a second time to its dbid, right after the first copy and after the Comp
  task automatic test_err_second_copy();
    clb_hn_ioreq q;
    clb_hn_creq w;
    line_t held;
    int first;
    int c;
    wait_ready();
    expect_reg(REG_ERR_INFO, 0, "ERR_INFO before the copies", 32'h1);

    // I/O write, copy in the cycle after the last beat
    watch(dline(0));
    q = ios[0].push(OP_WRITE_UNIQUE_FULL, dline(0), random_line());
    q.copy = COPY_AFTER_DATA;
    wait_io(q);
    $display("[%0d] I/O 0 sent the line of dbid %0d at %0d and again from %0d", cycle, q.dbid, q.data_cycle,
             q.copy_cycle);
    if (q.copy_cycle != q.data_cycle + 1) tb_error("testbench: the copy did not follow the line's last beat at once");
    expect_record(err_info_word(ERR_BAD_ID, 0, 0, CH_TXDAT, 8'(q.dbid)), 0, 0, "I/O copy right after the line");
    quiet();
    if (mem.peek(dline(0)) != q.wdata) tb_error("I/O copy right after the line: memory does not hold the first copy");

    // I/O write, copy after the Comp and before the CompAck
    watch(dline(1));
    q = ios[NUM_IO - 1].push(OP_WRITE_UNIQUE_FULL, dline(1), random_line());
    q.copy = COPY_AFTER_COMP;
    wait_io(q);
    $display("[%0d] I/O %0d had the Comp of dbid %0d at %0d and sent the line again from %0d", cycle, NUM_IO - 1,
             q.dbid, q.comp_cycle, q.copy_cycle);
    if (q.copy_cycle != q.comp_cycle + 1 || q.copy_cycle > q.done_cycle)
      tb_error("testbench: the copy did not fall between the Comp and the CompAck");
    expect_record(err_info_word(ERR_BAD_ID, 0, NUM_IO - 1, CH_TXDAT, 8'(q.dbid)), 0, NUM_IO - 1,
                  "I/O copy after the Comp");
    quiet();
    if (mem.peek(dline(1)) != q.wdata) tb_error("I/O copy after the Comp: memory does not hold the first copy");

    // WriteBack, copy of zeros in the cycle after the last beat
    c = NUM_CPU - 1;
    make_dirty(c, dline(2));
    held = caches[c].data[dline(2)];
    first = caches[c].raw_dat_cycle.size();
    w = caches[c].issue(CREQ_WRITE_BACK, dline(2));
    w.copy_data = 1;
    wait_creq(w);
    repeat (BEATS) @(negedge clk);
    if (caches[c].raw_dat_cycle.size() != first + BEATS) begin
      tb_error("testbench: the cache did not send the WriteBack's line again");
    end else begin
      $display("[%0d] cache %0d sent the WriteBack line of dbid %0d at %0d and again from %0d", cycle, c, w.dbid,
               w.data_cycle, caches[c].raw_dat_cycle[first]);
      if (caches[c].raw_dat_cycle[first] != w.data_cycle + 1)
        tb_error("testbench: the cache's copy did not follow the line's last beat at once");
    end
    expect_record(err_info_word(ERR_BAD_ID, 1, c, CH_TXDAT, 8'(w.dbid)), 1, c, "cache copy right after the line");
    quiet();
    if (mem.peek(dline(2)) != held) tb_error("cache copy right after the line: memory does not hold the WriteBack's line");

    // Every copy must have had its credits, or the home would record NO_CREDIT instead
    foreach (ios[p]) if (ios[p].raw_uncredited != 0) tb_error($sformatf("testbench: I/O %0d sent a copy without a credit", p));
    if (caches[c].raw_uncredited != 0) tb_error("testbench: the cache sent a copy without a credit");
    finish_test();
  endtask

  // ReadOnce misses from every I/O port, as fast as the credits allow
  bit park_stream_on;

  task automatic park_stream(input int first_set);
    int n;
    n = 0;
    while (park_stream_on) begin
      @(negedge clk);
      foreach (ios[p])
        while (park_stream_on && ios[p].send_q.size() < 2) begin
          void'(ios[p].push(OP_READ_ONCE, line_in_set(first_set + n % 256, 2)));
          n++;
        end
    end
  endtask

  // A parked read behind a stream of newer requests: new requests pause once it was taken 1,024 ago
  task automatic test_park_pause_bound();
    localparam int BOUND = 1024;
    localparam int SET_P = 1900;
    localparam int SET_STREAM = 1000;
    clb_hn_creq fill[$];
    clb_hn_creq parked;
    laddr_t l;
    bit [31:0] parks;
    bit [31:0] v;
    longint start;
    longint ar_start;
    longint served;
    longint taken;
    longint changed;
    longint after;
    longint credits[$];
    int answer[2];
    bit acked;
    int hold;
    wait_ready();

    // Hold the CompAcks long enough for the stream to pass the bound. Every tracker end wakes the parked
    // read, which is looked up ahead of new requests, so the home takes about one stream request in 5
    // cycles in the large build and one in 11 in the small one.
    hold = (NUM_CPU == 4) ? 6000 : 13000;

    // Fill every way of one set with ReadShared whose CompAcks are held back
    answer = '{caches[0].answer_min, caches[0].answer_max};
    foreach (caches[c]) begin
      caches[c].answer_min = hold;
      caches[c].answer_max = hold;
    end
    for (int i = 0; i < SF_WAYS; i++) begin
      watch(line_in_set(SET_P, i));
      fill.push_back(caches[i % NUM_CPU].issue(CREQ_READ_SHARED, line_in_set(SET_P, i)));
    end
    start = cycle;
    foreach (fill[i]) while (fill[i].rbeats != BEATS && cycle - start < 2000) @(negedge clk);
    foreach (caches[c]) begin
      caches[c].answer_min = answer[0];
      caches[c].answer_max = answer[1];
    end
    foreach (fill[i])
      if (fill[i].rbeats != BEATS) begin
        tb_error($sformatf("ReadShared %0d of the full set has no data after 2000 cycles", i));
        return;
      end
    $display("[%0d] %0d ways of set %0d filled, CompAcks held for %0d cycles", cycle, SF_WAYS, SET_P, hold);

    // A ReadUnique of another line of the set parks
    apb_read(REG_PARK_COUNT, parks);
    l = line_in_set(SET_P, SF_WAYS);
    watch(l);
    parked = caches[0].issue(CREQ_READ_UNIQUE, l);
    start = cycle;
    do apb_read(REG_PARK_COUNT, v); while (v == parks && cycle - start < 200);
    if (v == parks) begin
      tb_error("the ReadUnique into the full set did not park");
      return;
    end
    $display("[%0d] ReadUnique of line 0x%09h parked, PARK_COUNT %0d", cycle, l, v);

    // Stream newer requests until the home sees the first held CompAck.
    // Every stream request is sent after PARK_COUNT showed the park, so it is taken after the ReadUnique,
    // and each one misses and reads memory once. The ReadUnique cannot go through before a read that
    // fills the set has ended, which needs that read's CompAck. A memory read seen before the first
    // CompAck therefore belongs to a request taken while the ReadUnique was parked, so the count allows
    // no slack over 1,024, and a stream this long reaches exactly 1,024. The TXREQ credits returned
    // since the stream started count the same requests from their queues.
    ar_start = slave.ar_count;
    foreach (ios[p]) credits.push_back(ios[p].cr_req.pulses);
    park_stream_on = 1;
    fork
      park_stream(SET_STREAM);
    join_none
    served = 0;
    taken = 0;
    changed = cycle;
    acked = 0;
    while (!acked && cycle - start < hold + 1000) begin
      @(negedge clk);
      foreach (fill[i]) if (fill[i].done) acked = 1;
      if (acked) break;
      if (slave.ar_count - ar_start != served) changed = cycle;
      served = slave.ar_count - ar_start;
      taken = 0;
      foreach (ios[p]) taken += ios[p].cr_req.pulses - credits[p];
      if (cycle % 1000 == 0) $display("[%0d] %0d newer requests served while the ReadUnique is parked", cycle, served);
    end
    if (!acked) begin
      tb_error("no held CompAck was sent");
      park_stream_on = 0;
      return;
    end
    $display("[%0d] first held CompAck; before it %0d newer requests had their memory read and %0d TXREQ credits came back, the last read at %0d",
             cycle, served, taken, changed);
    if (parked.rbeats != 0) tb_error("the ReadUnique had data before any way of its set was released");
    if (served > BOUND || taken > BOUND)
      tb_error($sformatf("%0d requests newer than the parked ReadUnique were served (%0d credits returned) while it could not go through, bound %0d",
                         served, taken, BOUND));
    else if (served < BOUND && cycle - changed > 200)
      tb_error($sformatf("new requests paused after %0d newer requests (%0d credits returned), while the pause starts once %0d were taken",
                         served, taken, BOUND));
    else if (served < BOUND)
      tb_error($sformatf("testbench: the stream reached only %0d newer requests before the first CompAck, short of the bound of %0d",
                         served, BOUND));

    // The ReadUnique goes through, and new requests are taken again
    wait_creq(parked, 2000);
    after = slave.ar_count;
    start = cycle;
    while (slave.ar_count - after < 64 && cycle - start < 1000) @(negedge clk);
    if (slave.ar_count - after < 64) tb_error("new requests were not taken again after the ReadUnique went through");
    park_stream_on = 0;
    apb_read(REG_PARK_COUNT, v);
    $display("[%0d] ReadUnique done at %0d, PARK_COUNT %0d", cycle, parked.done_cycle, v);
    finish_test();
  endtask

  // Log one cache port's flits as the home samples them, from the partner process, while a test asks
  typedef struct {
    longint cycle;
    csnp_t  f;
  } logged_snp_t;

  typedef struct {
    longint cycle;
    crsp_t  f;
  } logged_rsp_t;

  typedef struct {
    longint cycle;
    cdat_t  f;
  } logged_dat_t;

  bit          flit_log_on;
  int          flit_log_port;
  logged_snp_t log_snp[$];
  logged_rsp_t log_rsp[$];
  logged_dat_t log_dat[$];
  longint      log_dat_credits;

  function automatic void note_cache_flits();
    int c;
    if (!flit_log_on) return;
    c = flit_log_port;
    if (cpu_rxsnp_valid[c] === 1'b1) log_snp.push_back('{cycle: cycle, f: cpu_rxsnp[c]});
    if (cpu_txrsp_valid[c] === 1'b1) log_rsp.push_back('{cycle: cycle, f: cpu_txrsp[c]});
    if (cpu_txdat_valid[c] === 1'b1) log_dat.push_back('{cycle: cycle, f: cpu_txdat[c]});
    if (cpu_txdat_lcrd[c] === 1'b1) log_dat_credits++;
  endfunction

  function automatic void start_flit_log(input int c);
    log_snp.delete();
    log_rsp.delete();
    log_dat.delete();
    log_dat_credits = 0;
    flit_log_port = c;
    flit_log_on = 1;
  endfunction

  // One case of snoop data after a SnpResp without data. Cache 0 holds X clean and unique and returns no
  // data, an I/O ReadOnce of X snoops it, and the cache follows its response with a line of snoop data
  // for that snoop, the first beat a given number of edges after the response. A WriteBack of the same
  // cache then sends a line on the same channel.
  task automatic snpdat_case(input int n, input int after, input laddr_t x, input laddr_t y, output int failed);
    clb_hn_ioreq q;
    clb_hn_creq w;
    line_t expected;
    line_t held;
    bit [31:0] v;
    longint start;
    longint writes;
    longint resp_edge;
    int first_errors;
    int clean_pct;
    int htid;
    int rsp_at;
    int stray[$];
    int wb[$];
    string edges;
    first_errors = errors;
    $display("[%0d] case %0d: snoop data from %0d edges after a SnpResp without data", cycle, n, after);

    // Make Y dirty and X unique and clean in cache 0, which returns no clean line
    clean_pct = caches[0].clean_data_pct;
    caches[0].clean_data_pct = 0;
    make_dirty(0, y);
    cache_op(0, CREQ_READ_SHARED, x);
    expect_state(0, x, CS_UC, $sformatf("case %0d: ReadShared of X", n));
    expected = model.image(x);
    if (caches[0].cr_dat.held != CPU_TXDAT_CREDITS)
      tb_error($sformatf("testbench: case %0d: cache 0 holds %0d TXDAT credits before the snoop", n,
                         caches[0].cr_dat.held));

    // Read X once from I/O 0 and let the cache send the stray line after its response
    start_flit_log(0);
    caches[0].stray_after = after;
    q = ios[0].push(OP_READ_ONCE, x);
    wait_io(q, 2000);
    start = cycle;
    while ((caches[0].stray_after >= 0 || caches[0].stray_q.size() != 0) && cycle - start < 200) @(negedge clk);
    if (caches[0].stray_after >= 0) begin
      tb_error($sformatf("testbench: case %0d: cache 0 sent no SnpResp without data for X", n));
      caches[0].stray_after = -1;
    end
    if (caches[0].stray_uncredited != 0) tb_error("testbench: cache 0 sent snoop data without a credit");

    // Measure the stimulus at the port
    htid = -1;
    foreach (log_snp[i]) if (log_snp[i].f.op == SNP_ONCE && log_snp[i].f.line == x) htid = log_snp[i].f.txn_id;
    rsp_at = -1;
    foreach (log_rsp[i])
      if (log_rsp[i].f.kind == CRSP_SNP_RESP && int'(log_rsp[i].f.id) == htid) begin
        if (rsp_at >= 0) tb_error($sformatf("testbench: case %0d: two SnpResp for tracker %0d", n, htid));
        rsp_at = i;
      end
    if (htid < 0 || rsp_at < 0) begin
      tb_error($sformatf("testbench: case %0d: no SnpOnce of X with its SnpResp on cache port 0", n));
      flit_log_on = 0;
      caches[0].clean_data_pct = clean_pct;
      failed = 1;
      return;
    end
    resp_edge = log_rsp[rsp_at].cycle;
    if (log_rsp[rsp_at].f.data) tb_error($sformatf("testbench: case %0d: the SnpResp announced data", n));
    foreach (log_dat[i]) if (log_dat[i].f.kind == CDAT_SNOOP) stray.push_back(i);
    edges = "";
    foreach (stray[b]) edges = {edges, $sformatf(" %0d", log_dat[stray[b]].cycle)};
    $display("[%0d] case %0d: SnpOnce tracker %0d, SnpResp without data sampled at %0d, snoop data sampled at%s", cycle,
             n, htid, resp_edge, edges);
    if (stray.size() != BEATS) begin
      tb_error($sformatf("testbench: case %0d: %0d snoop data flits, not one line of %0d", n, stray.size(), BEATS));
    end else begin
      foreach (stray[b]) begin
        logged_dat_t d;
        d = log_dat[stray[b]];
        if (d.cycle != resp_edge + after + b || int'(d.f.id) != htid || d.f.beat != b || d.f.last != (b == BEATS - 1))
          tb_error($sformatf("testbench: case %0d: snoop data beat %0d id %0d last %0d sampled at %0d, intended beat %0d id %0d at %0d",
                             n, d.f.beat, d.f.id, d.f.last, d.cycle, b, htid, resp_edge + after + b));
      end
    end
    if (log_dat.size() != stray.size()) tb_error($sformatf("testbench: case %0d: other data on cache port 0", n));

    // Check the ReadOnce against the model's line
    if (!q.done) begin
      tb_error($sformatf("case %0d: the ReadOnce of X did not complete", n));
    end else begin
      if (q.rerr) tb_error($sformatf("case %0d: the ReadOnce of X returned err", n));
      if (q.rdata != expected)
        tb_error($sformatf("case %0d: the ReadOnce of X returned %s line (%s)", n,
                           (q.rdata == caches[0].stray_line) ? "the stray" : "another",
                           model.first_diff(q.rdata, expected, '1)));
    end

    // Wait for the credit of every stray flit
    start = cycle;
    while (caches[0].cr_dat.held != CPU_TXDAT_CREDITS && cycle - start < 100) @(negedge clk);
    if (caches[0].cr_dat.held != CPU_TXDAT_CREDITS || log_dat_credits != log_dat.size())
      tb_error($sformatf("case %0d: %0d TXDAT credits returned for %0d flits, cache 0 holds %0d of %0d", n,
                         log_dat_credits, log_dat.size(), caches[0].cr_dat.held, CPU_TXDAT_CREDITS));

    // Check the record, which keeps the first stray flit as BAD_ID on cache port 0's TXDAT
    expect_record(err_info_word(ERR_BAD_ID, 1, 0, CH_TXDAT, 8'(htid)), 1, 0,
                  $sformatf("case %0d: snoop data after a SnpResp without data", n));
    if (mem.peek(x) != expected) tb_error($sformatf("case %0d: memory line X was written", n));

    // Write Y back and wait for its memory write
    held = caches[0].data[y];
    writes = slave.aw_count;
    log_dat.delete();
    w = caches[0].issue(CREQ_WRITE_BACK, y);
    start = cycle;
    while (!(w.done && slave.aw_count != writes && slave.idle()) && cycle - start < 2000) @(negedge clk);
    foreach (log_dat[i]) if (log_dat[i].f.kind == CDAT_WRITE) wb.push_back(i);
    if (wb.size() != 0)
      $display("[%0d] case %0d: WriteBack of Y, dbid %0d, data sampled from %0d to %0d", cycle, n, w.dbid,
               log_dat[wb[0]].cycle, log_dat[wb[$]].cycle);
    if (wb.size() != BEATS || log_dat.size() != BEATS)
      tb_error($sformatf("testbench: case %0d: %0d flits on cache port 0 TXDAT for the WriteBack, %0d of them write data",
                         n, log_dat.size(), wb.size()));

    // Check that Y reached memory whole and that nothing was recorded
    if (!w.done) tb_error($sformatf("case %0d: no Comp for the WriteBack of Y after 2000 cycles", n));
    if (slave.aw_count - writes != 1 || !slave.idle()) begin
      tb_error($sformatf("case %0d: %0d memory writes made and %0s for the WriteBack of Y", n, slave.aw_count - writes,
                         slave.idle() ? "all answered" : "some still open"));
    end else if (mem.peek(y) != held) begin
      tb_error($sformatf("case %0d: memory line Y after the WriteBack: %s", n, model.first_diff(mem.peek(y), held, '1)));
    end else begin
      $display("[%0d] case %0d: the WriteBack's line reached memory", cycle, n);
    end
    apb_read(REG_ERR_INFO, v);
    if (v[0])
      tb_error($sformatf("case %0d: ERR_INFO 0x%08h after the WriteBack (kind %0d, port %0d, chan %0d, id %0d)", n, v,
                         v[7:4], v[10:8], v[14:12], v[23:16]));
    apb_read(REG_STATUS, v);
    if ((v & STATUS_ERR_BITS) != 0) tb_error($sformatf("case %0d: STATUS 0x%08h after the WriteBack", n, v));

    flit_log_on = 0;
    caches[0].clean_data_pct = clean_pct;
    failed = errors != first_errors;
    $display("[%0d] case %0d: %s", cycle, n, failed ? $sformatf("FAIL (%0d errors)", errors - first_errors) : "pass");
  endtask

  // Snoop data one edge after, in the same edge as and two edges after a SnpResp without data.
  // Each case starts from reset, so that a line the home left open does not spill into the next.
  task automatic test_err_snpdat_no_data();
    int failed[3];
    int after[3];
    after = '{1, 0, 2};
    wait_ready();
    for (int k = 0; k < 3; k++) begin
      if (k != 0) begin
        system_reset();
        release_reset();
        wait_ready();
      end
      snpdat_case(k + 1, after[k], dline(2 * k), dline(2 * k + 1), failed[k]);
    end
    $display("[%0d] cases: one edge after %s, same edge %s, two edges after %s", cycle, failed[0] ? "FAIL" : "pass",
             failed[1] ? "FAIL" : "pass", failed[2] ? "FAIL" : "pass");
    finish_test();
  endtask

  task automatic run_rules_test(input string name, output bit found);
    found = 1;
    case (name)
      "hn_reset_first_cycle": test_reset_first_cycle();
      "hn_err_second_copy": test_err_second_copy();
      "hn_park_pause_bound": test_park_pause_bound();
      "hn_err_snpdat_no_data": test_err_snpdat_no_data();
      default: found = 0;
    endcase
  endtask

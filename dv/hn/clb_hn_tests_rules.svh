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
    drop_expect_record('{word}, '{'0}, drop_sticky(cpu, port), what);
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

  // Flits a test drives on a cache port in place of the cache, each named by the edge that samples it
  typedef struct {
    longint at;
    bit     on_dat;
    crsp_t  rsp;
    cdat_t  dat;
    beat_t  data;
    bit     seen;
  } made_flit_t;

  function automatic made_flit_t made_rsp(input longint at, input int id, input bit data, input bit seen);
    made_flit_t m;
    m = '{default: '0};
    m.at = at;
    m.rsp = '{kind: CRSP_SNP_RESP, id: DBID_W'(id), state: CS_I, data: data};
    m.seen = seen;
    return m;
  endfunction

  function automatic made_flit_t made_dat(input longint at, input int id, input int beat, input line_t l,
                                          input bit seen);
    made_flit_t m;
    m = '{default: '0};
    m.at = at;
    m.on_dat = 1;
    m.dat = '{kind: CDAT_SNOOP, id: DBID_W'(id), beat: BEAT_NUM_W'(beat), last: beat == BEATS - 1, dirty: 1'b1,
              cancel: 1'b0};
    m.data = beat_of(l, beat, DATA_W);
    m.seen = seen;
    return m;
  endfunction

  // Drive each flit at the falling edge before its edge, over what the cache presents, and tell the model of
  // the seen ones at the falling edge after it, where the partner step tells it of the cache's own flits
  task automatic send_made_flits(input int c, input made_flit_t flits[$]);
    longint first;
    longint last;
    first = flits[0].at;
    last = first;
    foreach (flits[i]) begin
      if (flits[i].at < first) first = flits[i].at;
      if (flits[i].at > last) last = flits[i].at;
    end
    if (cycle > first) begin
      tb_error($sformatf("testbench: made flits for edge %0d asked for at %0d", first, cycle));
      return;
    end
    while (cycle < first) @(negedge clk);
    for (longint e = first; e <= last + 1; e++) begin
      foreach (flits[i]) begin
        if (flits[i].at != e - 1 || !flits[i].seen) continue;
        if (flits[i].on_dat)
          model.cpu_data(c, flits[i].dat, line_t'(flits[i].data), lmask_t'(be_of(ALL_BYTES, flits[i].dat.beat, DATA_W)));
        else model.cpu_rsp_in(c, flits[i].rsp);
      end
      foreach (flits[i]) begin
        if (flits[i].at != e) continue;
        if (flits[i].on_dat) begin
          if (caches[c].o_dat_v) tb_error($sformatf("testbench: cache %0d presents its own data flit at edge %0d", c, e));
          if (caches[c].cr_dat.held == 0) tb_error($sformatf("testbench: cache %0d holds no TXDAT credit at edge %0d", c, e));
          else caches[c].cr_dat.take();
          cpu_txdat_valid[c] = 1'b1;
          cpu_txdat[c] = flits[i].dat;
          cpu_txdat_data[c] = DATA_W'(flits[i].data);
          cpu_txdat_be[c] = '1;
        end else begin
          if (caches[c].o_rsp_v) tb_error($sformatf("testbench: cache %0d presents its own response at edge %0d", c, e));
          if (caches[c].cr_rsp.held == 0) tb_error($sformatf("testbench: cache %0d holds no TXRSP credit at edge %0d", c, e));
          else caches[c].cr_rsp.take();
          cpu_txrsp_valid[c] = 1'b1;
          cpu_txrsp[c] = flits[i].rsp;
        end
      end
      if (e <= last) @(negedge clk);
    end
  endtask

  // Take a snoop of a line out of a cache's queue once it arrives, so that the test answers it
  task automatic take_held_snoop(input int c, input laddr_t l, output csnp_t f, output bit found);
    longint start;
    start = cycle;
    found = 0;
    while (!found && cycle - start < 2000) begin
      @(negedge clk);
      foreach (caches[c].snp_q[i])
        if (caches[c].snp_q[i].f.line == l) begin
          f = caches[c].snp_q[i].f;
          caches[c].snp_q.delete(i);
          found = 1;
          break;
        end
    end
    if (!found) tb_error($sformatf("no snoop of line 0x%09h reached cache %0d in 2000 cycles", l, c));
  endtask

  // Hold a cache's snoop answers, or give back the timing they had
  localparam int ANSWER_HOLD = 1000000;

  function automatic void hold_answers(input int c, ref int saved[2]);
    saved = '{caches[c].answer_min, caches[c].answer_max};
    caches[c].answer_min = ANSWER_HOLD;
    caches[c].answer_max = ANSWER_HOLD;
  endfunction

  function automatic void release_answers(input int c, input int saved[2]);
    caches[c].answer_min = saved[0];
    caches[c].answer_max = saved[1];
  endfunction

  // Edges of the snoop flits that one tracker's flit log holds
  function automatic string logged_edges(input int id);
    string s;
    s = "SnpResp";
    foreach (log_rsp[i])
      if (log_rsp[i].f.kind == CRSP_SNP_RESP && int'(log_rsp[i].f.id) == id)
        s = {s, $sformatf(" %0d (data %0d)", log_rsp[i].cycle, log_rsp[i].f.data)};
    s = {s, ", snoop data"};
    foreach (log_dat[i])
      if (log_dat[i].f.kind == CDAT_SNOOP && int'(log_dat[i].f.id) == id)
        s = {s, $sformatf(" %0d (beat %0d)", log_dat[i].cycle, log_dat[i].f.beat)};
    return s;
  endfunction

  // Check that the flit log holds exactly the made flits of one tracker, at their edges
  task automatic expect_logged(input int n, input int id, input made_flit_t flits[$]);
    int rsp_count;
    int dat_count;
    int want_rsp;
    int want_dat;
    rsp_count = 0;
    dat_count = 0;
    want_rsp = 0;
    want_dat = 0;
    foreach (log_rsp[i]) if (log_rsp[i].f.kind == CRSP_SNP_RESP && int'(log_rsp[i].f.id) == id) rsp_count++;
    foreach (log_dat[i]) if (log_dat[i].f.kind == CDAT_SNOOP && int'(log_dat[i].f.id) == id) dat_count++;
    foreach (flits[f]) begin
      bit hit;
      hit = 0;
      if (flits[f].on_dat) begin
        want_dat++;
        foreach (log_dat[i]) if (log_dat[i].cycle == flits[f].at && log_dat[i].f == flits[f].dat) hit = 1;
      end else begin
        want_rsp++;
        foreach (log_rsp[i]) if (log_rsp[i].cycle == flits[f].at && log_rsp[i].f == flits[f].rsp) hit = 1;
      end
      if (!hit) tb_error($sformatf("testbench: case %0d: a made %s flit was not sampled at edge %0d", n,
                                   flits[f].on_dat ? "TXDAT" : "TXRSP", flits[f].at));
    end
    if (rsp_count != want_rsp || dat_count != want_dat)
      tb_error($sformatf("testbench: case %0d: %0d SnpResp and %0d snoop data flits for tracker %0d, made %0d and %0d",
                         n, rsp_count, dat_count, id, want_rsp, want_dat));
  endtask

  // Wait for a cache read and check the state and line it got
  task automatic expect_read(input int n, input clb_hn_creq q, input cache_state_e s, input line_t l,
                             input string what);
    longint start;
    start = cycle;
    while (!q.done && cycle - start < 3000) @(negedge clk);
    if (!q.done) begin
      tb_error($sformatf("case %0d: %s not done after 3000 cycles (%0d data beats in)", n, what, q.rbeats));
      return;
    end
    if (q.rerr) tb_error($sformatf("case %0d: %s returned err", n, what));
    if (q.granted != s)
      tb_error($sformatf("case %0d: %s granted %s, expected %s", n, what, state_name(q.granted), state_name(s)));
    if (q.rbuf != l) tb_error($sformatf("case %0d: %s returned %s", n, what, model.first_diff(q.rbuf, l, '1)));
    else $display("[%0d] case %0d: %s done at %0d with %s and the expected line", cycle, n, what, q.done_cycle,
                  state_name(q.granted));
  endtask

  // Wait until cache 0 holds every TXDAT and TXRSP credit again
  task automatic expect_credits_back(input int n);
    longint start;
    start = cycle;
    while ((caches[0].cr_dat.held != CPU_TXDAT_CREDITS || caches[0].cr_rsp.held != CPU_TXRSP_CREDITS) &&
           cycle - start < 100)
      @(negedge clk);
    if (caches[0].cr_dat.held != CPU_TXDAT_CREDITS || caches[0].cr_rsp.held != CPU_TXRSP_CREDITS)
      tb_error($sformatf("case %0d: cache 0 holds %0d of %0d TXDAT and %0d of %0d TXRSP credits", n,
                         caches[0].cr_dat.held, CPU_TXDAT_CREDITS, caches[0].cr_rsp.held, CPU_TXRSP_CREDITS));
  endtask

  // No record and no sticky bit since the record was last cleared
  task automatic expect_no_record(input int n, input string what);
    bit [31:0] v;
    repeat (20) @(negedge clk);
    apb_read(REG_ERR_INFO, v);
    if (v[0])
      tb_error($sformatf("case %0d: ERR_INFO 0x%08h after %s (kind %0d, port %0d, chan %0d, id %0d)", n, v, what,
                         v[7:4], v[10:8], v[14:12], v[23:16]));
    apb_read(REG_STATUS, v);
    if ((v & STATUS_ERR_BITS) != 0) tb_error($sformatf("case %0d: STATUS 0x%08h after %s", n, v, what));
  endtask

  function automatic string snprsp_place(input int offset);
    if (offset == 0) return "in the edge of data beat 0";
    return $sformatf("%0d edge%s after data beat 0%s", offset, (offset == 1) ? "" : "s",
                     (offset == BEATS - 1) ? ", in the edge of the last beat" : "");
  endfunction

  // One case of a second SnpResp without data. Cache 0 holds X dirty, cache 1 reads it unique, and cache 0
  // answers with data, then sends the line one edge later with a second SnpResp, which announces no
  // data, a given number of edges after the first beat. The model is not told of the second response.
  task automatic second_snprsp_case(input int n, input int offset, input laddr_t x, output bit failed);
    clb_hn_creq q;
    csnp_t snp;
    made_flit_t flits[$];
    line_t held;
    longint first;
    int first_errors;
    int saved[2];
    int clean_pct;
    bit found;
    first_errors = errors;
    $display("[%0d] case %0d: second SnpResp without data %s", cycle, n, snprsp_place(offset));

    // Make X dirty in cache 0
    clean_pct = caches[0].clean_data_pct;
    caches[0].clean_data_pct = 0;
    make_dirty(0, x);
    held = caches[0].data[x];

    // Read X unique from cache 1 and take the snoop from cache 0
    hold_answers(0, saved);
    q = caches[1].issue(CREQ_READ_UNIQUE, x);
    take_held_snoop(0, x, snp, found);
    release_answers(0, saved);
    caches[0].clean_data_pct = clean_pct;
    if (!found) begin
      failed = 1;
      return;
    end
    if (snp.op != SNP_UNIQUE) tb_error($sformatf("case %0d: %s of X, expected SnpUnique", n, snp_name(snp.op)));

    // Answer with data, then send the line beside a second SnpResp without data
    first = cycle + 1;
    flits.push_back(made_rsp(first, snp.txn_id, 1, 1));
    for (int b = 0; b < BEATS; b++) flits.push_back(made_dat(first + 1 + b, snp.txn_id, b, held, 1));
    flits.push_back(made_rsp(first + 1 + offset, snp.txn_id, 0, 0));
    caches[0].st[x] = CS_I;
    start_flit_log(0);
    send_made_flits(0, flits);
    repeat (2) @(negedge clk);
    flit_log_on = 0;
    $display("[%0d] case %0d: SnpUnique tracker %0d, %s", cycle, n, snp.txn_id, logged_edges(snp.txn_id));
    expect_logged(n, snp.txn_id, flits);

    // Check that cache 1 gets the dirty line and that only the second response is recorded
    expect_read(n, q, CS_UD, held, "cache 1's ReadUnique of X");
    expect_credits_back(n);
    expect_record(err_info_word(ERR_NO_WAITER, 1, 0, CH_TXRSP, 8'(snp.txn_id)), 1, 0,
                  $sformatf("case %0d: second SnpResp", n));

    failed = errors != first_errors;
    $display("[%0d] case %0d: %s", cycle, n, failed ? $sformatf("FAIL (%0d errors)", errors - first_errors) : "pass");
  endtask

  // A second SnpResp without data beside the first data beat, one edge later, and beside the last beat.
  // Each case starts from reset, so that a transaction left open does not hold up the next.
  task automatic test_err_second_snprsp();
    int offsets[$];
    bit failed[$];
    string summary;
    offsets = '{0, 1};
    if (BEATS - 1 != 1) offsets.push_back(BEATS - 1);
    wait_ready();
    foreach (offsets[k]) begin
      bit f;
      if (k != 0) begin
        system_reset();
        release_reset();
        wait_ready();
      end
      second_snprsp_case(k + 1, offsets[k], dline(k), f);
      failed.push_back(f);
    end

    // Reset once more after a failed case, so that the closing checks see a system that can drain
    if (failed[$]) begin
      system_reset();
      release_reset();
      wait_ready();
    end
    summary = "";
    foreach (offsets[k]) summary = {summary, $sformatf("\n  %s: %s", snprsp_place(offsets[k]), failed[k] ? "FAIL" : "pass")};
    $display("[%0d] cases:%s", cycle, summary);
    finish_test();
  endtask

  // One case of snoop data cut short by its SnpResp without data. Caches 0 and 1 share A, cache 1 reads it
  // unique, and cache 0 sends beat 0 of snoop data alone, then the rest of the line from the edge of its
  // SnpResp without data. The line carries the inverse of A, and the model sees only the response. The
  // next line on cache 0's TXDAT is then one of these:
  //   0: a WriteBack of B after the read,
  //   1: snoop data for a later snoop of B after the read,
  //   2: snoop data for a snoop of B held beside A's, sent once the home has recorded the cut beat and
  //      read A from memory.
  task automatic cut_line_case(input int n, input int later, input laddr_t a, input laddr_t b, output bit failed);
    clb_hn_creq qa;
    clb_hn_creq qb;
    clb_hn_creq w;
    csnp_t sa;
    csnp_t sb;
    made_flit_t flits[$];
    line_t shared;
    line_t held;
    bit [31:0] v;
    longint cut;
    longint start;
    longint writes;
    int first_errors;
    int saved[2];
    int clean_pct;
    int wb[$];
    bit found;
    bit read_a;
    first_errors = errors;
    $display("[%0d] case %0d: snoop data cut short, then %s", cycle, n,
             (later == 0) ? "a WriteBack after the read" :
             (later == 1) ? "snoop data of a later snoop after the read" :
                            "snoop data of a snoop held beside, once the cut beat is recorded");

    // Share A between caches 0 and 1, and make B dirty in cache 0 for a snoop
    clean_pct = caches[0].clean_data_pct;
    caches[0].clean_data_pct = 0;
    cache_op(0, CREQ_READ_SHARED, a);
    cache_op(1, CREQ_READ_SHARED, a);
    expect_state(0, a, CS_SC, $sformatf("case %0d: A in cache 0", n));
    expect_state(1, a, CS_SC, $sformatf("case %0d: A in cache 1", n));
    shared = model.image(a);
    if (later != 0) begin
      make_dirty(0, b);
      held = caches[0].data[b];
    end

    // Read A unique from cache 1, and B beside it in the last case, and take the snoops from cache 0
    hold_answers(0, saved);
    qa = caches[1].issue(CREQ_READ_UNIQUE, a);
    take_held_snoop(0, a, sa, found);
    if (found && later == 2) begin
      qb = caches[1].issue(CREQ_READ_UNIQUE, b);
      take_held_snoop(0, b, sb, found);
    end
    release_answers(0, saved);
    caches[0].clean_data_pct = clean_pct;
    if (!found) begin
      failed = 1;
      return;
    end

    // Send beat 0 alone, then the rest of the line beside and after the SnpResp without data
    cut = cycle + 2;
    for (int k = 0; k < BEATS; k++) flits.push_back(made_dat(cut - 1 + k, sa.txn_id, k, ~shared, 0));
    flits.push_back(made_rsp(cut, sa.txn_id, 0, 1));
    caches[0].st[a] = CS_I;
    start_flit_log(0);
    send_made_flits(0, flits);
    repeat (2) @(negedge clk);
    $display("[%0d] case %0d: SnpUnique of A tracker %0d, %s", cycle, n, sa.txn_id, logged_edges(sa.txn_id));
    expect_logged(n, sa.txn_id, flits);

    // Send B's line once the record holds the cut beat and the home has asked memory for A
    if (later == 2) begin
      start = cycle;
      read_a = 0;
      v = '0;
      while (!(read_a && v[0]) && cycle - start < 1000) begin
        foreach (slave.reads[i]) if (slave.reads[i].line == a) read_a = 1;
        if (!v[0]) apb_read(REG_ERR_INFO, v);
        else @(negedge clk);
      end
      if (!read_a) tb_error($sformatf("case %0d: no memory read of A in 1000 cycles after its SnpResp without data", n));
      if (!v[0]) tb_error($sformatf("case %0d: no error recorded in 1000 cycles after the cut beat", n));
      if (!(read_a && v[0])) begin
        flit_log_on = 0;
        failed = 1;
        $display("[%0d] case %0d: FAIL (%0d errors)", cycle, n, errors - first_errors);
        return;
      end
      flits.delete();
      flits.push_back(made_rsp(cycle + 1, sb.txn_id, 1, 1));
      for (int k = 0; k < BEATS; k++) flits.push_back(made_dat(cycle + 1 + k, sb.txn_id, k, held, 1));
      $display("[%0d] case %0d: ERR_INFO 0x%08h and A's memory read seen; B's first beat goes %0d edges after the cut beat",
               cycle, n, v, flits[0].at - cut);
      caches[0].st[b] = CS_I;
      send_made_flits(0, flits);
      repeat (2) @(negedge clk);
      $display("[%0d] case %0d: SnpUnique of B tracker %0d, %s", cycle, n, sb.txn_id, logged_edges(sb.txn_id));
      expect_logged(n, sb.txn_id, flits);
    end
    flit_log_on = 0;

    // Check cache 1's reads and the record of the cut beat
    expect_read(n, qa, CS_UC, shared, "cache 1's ReadUnique of A");
    if (later == 2) expect_read(n, qb, CS_UD, held, "cache 1's ReadUnique of B");
    expect_credits_back(n);
    expect_record(err_info_word(ERR_BAD_ID, 1, 0, CH_TXDAT, 8'(sa.txn_id)), 1, 0,
                  $sformatf("case %0d: snoop data beside its SnpResp without data", n));
    if (mem.peek(a) != shared) tb_error($sformatf("case %0d: memory line A was written", n));

    // Send the next line on cache 0's TXDAT
    if (later == 0) begin
      make_dirty(0, b);
      held = caches[0].data[b];
      writes = slave.aw_count;
      start_flit_log(0);
      w = caches[0].issue(CREQ_WRITE_BACK, b);
      start = cycle;
      while (!(w.done && slave.aw_count != writes && slave.idle()) && cycle - start < 2000) @(negedge clk);
      flit_log_on = 0;
      foreach (log_dat[i]) if (log_dat[i].f.kind == CDAT_WRITE) wb.push_back(i);
      if (wb.size() != 0)
        $display("[%0d] case %0d: WriteBack of B, dbid %0d (%s the cut line's tracker), data sampled from %0d to %0d",
                 cycle, n, w.dbid, (w.dbid == int'(sa.txn_id)) ? "the same as" : "not", log_dat[wb[0]].cycle,
                 log_dat[wb[$]].cycle);
      if (wb.size() != BEATS || log_dat.size() != BEATS)
        tb_error($sformatf("testbench: case %0d: %0d flits on cache 0 TXDAT for the WriteBack, %0d of them write data",
                           n, log_dat.size(), wb.size()));
      if (!w.done) tb_error($sformatf("case %0d: no Comp for the WriteBack of B after 2000 cycles", n));
      if (slave.aw_count - writes != 1 || !slave.idle())
        tb_error($sformatf("case %0d: %0d memory writes made and %0s for the WriteBack of B", n,
                           slave.aw_count - writes, slave.idle() ? "all answered" : "some still open"));
      else if (mem.peek(b) != held)
        tb_error($sformatf("case %0d: memory line B after the WriteBack: %s", n, model.first_diff(mem.peek(b), held, '1)));
      else $display("[%0d] case %0d: the WriteBack's line of B reached memory", cycle, n);
    end else if (later == 1) begin
      start_flit_log(0);
      qb = caches[1].issue(CREQ_READ_UNIQUE, b);
      expect_read(n, qb, CS_UD, held, "cache 1's ReadUnique of B");
      flit_log_on = 0;
      foreach (log_snp[i])
        if (log_snp[i].f.line == b)
          $display("[%0d] case %0d: SnpUnique of B tracker %0d, %s", cycle, n, log_snp[i].f.txn_id,
                   logged_edges(log_snp[i].f.txn_id));
    end
    expect_no_record(n, "the next line");

    failed = errors != first_errors;
    $display("[%0d] case %0d: %s", cycle, n, failed ? $sformatf("FAIL (%0d errors)", errors - first_errors) : "pass");
  endtask

  // One case of snoop data cut short with the next line right behind it. Caches 0 and 1 share A, cache 1
  // reads it unique, and cache 0 sends beat 0 of snoop data for A at edge N and its SnpResp without data
  // at N + 1. The next line on cache 0's TXDAT starts at N + 1 + gap, and it is either the data of a
  // snoop of B held beside A's, whose SnpResp with data goes at N + 2, or the line of a WriteBack of B
  // whose WriteGrant came while A's snoop was held.
  task automatic tight_cut_case(input int n, input int gap, input bit write_next, input laddr_t a, input laddr_t b,
                                output bit failed);
    clb_hn_creq qa;
    clb_hn_creq qb;
    clb_hn_creq w;
    csnp_t sa;
    csnp_t sb;
    made_flit_t a_flits[$];
    made_flit_t b_flits[$];
    made_flit_t flits[$];
    line_t shared;
    line_t held;
    bit [31:0] info;
    bit [31:0] status;
    longint edge_n;
    longint start;
    longint writes;
    int first_errors;
    int saved[2];
    int clean_pct;
    int pool;
    int dbid;
    bit cancel;
    bit found;
    first_errors = errors;
    $display("[%0d] case %0d: snoop data cut short, then %s from %0d edge%s after its SnpResp without data", cycle, n,
             write_next ? "a WriteBack's line" : "snoop data of a snoop held beside", gap, (gap == 1) ? "" : "s");

    // Share A between caches 0 and 1, and make B dirty in cache 0
    clean_pct = caches[0].clean_data_pct;
    caches[0].clean_data_pct = 0;
    cache_op(0, CREQ_READ_SHARED, a);
    cache_op(1, CREQ_READ_SHARED, a);
    expect_state(0, a, CS_SC, $sformatf("case %0d: A in cache 0", n));
    expect_state(1, a, CS_SC, $sformatf("case %0d: A in cache 1", n));
    shared = model.image(a);
    make_dirty(0, b);
    held = caches[0].data[b];

    // Read A unique from cache 1, and B too when its snoop data is the next line, and take the snoops
    hold_answers(0, saved);
    qa = caches[1].issue(CREQ_READ_UNIQUE, a);
    take_held_snoop(0, a, sa, found);
    if (found && !write_next) begin
      qb = caches[1].issue(CREQ_READ_UNIQUE, b);
      take_held_snoop(0, b, sb, found);
    end
    release_answers(0, saved);
    caches[0].clean_data_pct = clean_pct;
    if (!found) begin
      failed = 1;
      $display("[%0d] case %0d: FAIL (%0d errors)", cycle, n, errors - first_errors);
      return;
    end

    // Hold cache 0's TXDAT credits until the WriteGrant of B, then take the line from the cache to send it here.
    // The cache would send beat 0 in the edge that samples the WriteGrant, so its credits go back only once the
    // line is out of its queue.
    if (write_next) begin
      pool = caches[0].cr_dat.held;
      caches[0].cr_dat.held = 0;
      writes = slave.aw_count;
      w = caches[0].issue(CREQ_WRITE_BACK, b);
      start = cycle;
      while (caches[0].dat_q.size() == 0 && cycle - start < 2000) begin
        @(negedge clk);
        pool += caches[0].cr_dat.held;
        caches[0].cr_dat.held = 0;
      end
      found = caches[0].dat_q.size() == 1 && caches[0].dat_beat == 0 && caches[0].dat_q[0].f.kind == CDAT_WRITE &&
              int'(caches[0].dat_q[0].f.id) == w.dbid;
      if (!found) begin
        tb_error($sformatf("case %0d: no WriteGrant for the WriteBack of B in 2000 cycles (%0d lines queued)", n,
                           caches[0].dat_q.size()));
        caches[0].cr_dat.held = pool;
        failed = 1;
        $display("[%0d] case %0d: FAIL (%0d errors)", cycle, n, errors - first_errors);
        return;
      end
      dbid = w.dbid;
      cancel = caches[0].dat_q[0].f.cancel;
      void'(caches[0].dat_q.pop_front());
      caches[0].cr_dat.held = pool;
      $display("[%0d] case %0d: WriteGrant of B with dbid %0d, A's snoop on tracker %0d", cycle, n, dbid, sa.txn_id);
    end

    // Send A's beat 0 at N and its SnpResp without data at N + 1, then the next line from N + 1 + gap
    edge_n = cycle + 1;
    a_flits.push_back(made_dat(edge_n, sa.txn_id, 0, ~shared, 0));
    a_flits.push_back(made_rsp(edge_n + 1, sa.txn_id, 0, 1));
    caches[0].st[a] = CS_I;
    if (write_next) begin
      for (int k = 0; k < BEATS; k++) begin
        made_flit_t m;
        m = made_dat(edge_n + 1 + gap + k, dbid, k, held, 1);
        m.dat.kind = CDAT_WRITE;
        m.dat.dirty = 1'b0;
        m.dat.cancel = cancel;
        b_flits.push_back(m);
      end
    end else begin
      for (int k = 0; k < BEATS; k++) b_flits.push_back(made_dat(edge_n + 1 + gap + k, sb.txn_id, k, held, 1));
      b_flits.push_back(made_rsp(edge_n + 2, sb.txn_id, 1, 1));
      caches[0].st[b] = CS_I;
    end
    flits = {a_flits, b_flits};
    start_flit_log(0);
    send_made_flits(0, flits);
    repeat (2) @(negedge clk);
    flit_log_on = 0;

    // Measure the stimulus at the port
    $display("[%0d] case %0d: N = %0d; SnpUnique of A tracker %0d, %s", cycle, n, edge_n, sa.txn_id,
             logged_edges(sa.txn_id));
    expect_logged(n, sa.txn_id, a_flits);
    if (write_next) begin
      string edges;
      edges = "";
      foreach (b_flits[f]) begin
        bit hit;
        hit = 0;
        foreach (log_dat[i]) if (log_dat[i].cycle == b_flits[f].at && log_dat[i].f == b_flits[f].dat) hit = 1;
        if (!hit)
          tb_error($sformatf("testbench: case %0d: WriteBack beat %0d was not sampled at edge %0d", n, f, b_flits[f].at));
      end
      foreach (log_dat[i])
        if (log_dat[i].f.kind == CDAT_WRITE) edges = {edges, $sformatf(" %0d (beat %0d)", log_dat[i].cycle, log_dat[i].f.beat)};
      $display("[%0d] case %0d: WriteBack of B dbid %0d, write data%s", cycle, n, dbid, edges);
    end else begin
      $display("[%0d] case %0d: SnpUnique of B tracker %0d, %s", cycle, n, sb.txn_id, logged_edges(sb.txn_id));
      expect_logged(n, sb.txn_id, b_flits);
    end
    if (log_dat.size() != 1 + BEATS)
      tb_error($sformatf("testbench: case %0d: %0d flits on cache 0 TXDAT, made %0d", n, log_dat.size(), 1 + BEATS));

    // Check that A's requester completes from memory and that B's line was taken whole
    expect_read(n, qa, CS_UC, shared, "cache 1's ReadUnique of A");
    if (write_next) begin
      start = cycle;
      while (!(w.done && slave.aw_count != writes && slave.idle()) && cycle - start < 2000) @(negedge clk);
      if (!w.done) tb_error($sformatf("case %0d: no Comp for the WriteBack of B after 2000 cycles", n));
      if (slave.aw_count - writes != 1 || !slave.idle())
        tb_error($sformatf("case %0d: %0d memory writes made and %0s for the WriteBack of B", n,
                           slave.aw_count - writes, slave.idle() ? "all answered" : "some still open"));
      else if (mem.peek(b) != held)
        tb_error($sformatf("case %0d: memory line B after the WriteBack: %s", n, model.first_diff(mem.peek(b), held, '1)));
      else $display("[%0d] case %0d: the WriteBack's line of B reached memory", cycle, n);
    end else begin
      expect_read(n, qb, CS_UD, held, "cache 1's ReadUnique of B");
    end
    expect_credits_back(n);
    if (mem.peek(a) != shared) tb_error($sformatf("case %0d: memory line A was written", n));

    // Check that nothing was recorded, because A's beat 0 came before its response and the next line was legal
    expect_no_record(n, "the cut line and the line behind it");
    apb_read(REG_ERR_INFO, info);
    apb_read(REG_STATUS, status);
    $display("[%0d] case %0d: ERR_INFO 0x%08h, STATUS 0x%08h", cycle, n, info, status);

    failed = errors != first_errors;
    $display("[%0d] case %0d: %s", cycle, n, failed ? $sformatf("FAIL (%0d errors)", errors - first_errors) : "pass");
  endtask

  // Snoop data cut short by its SnpResp without data, followed by a WriteBack, by a later snoop's data, by
  // the data of a snoop held beside, and right behind the cut by the held snoop's data or a WriteBack's
  // line. Each case starts from reset.
  task automatic test_err_cut_snpdat_line();
    string names[6];
    bit failed[6];
    names = '{"WriteBack after", "later snoop data after", "snoop data held beside",
              "snoop data in the edge of the cut", "snoop data one edge after the cut",
              "WriteBack in the edge of the cut"};
    wait_ready();
    for (int k = 0; k < 6; k++) begin
      if (k != 0) begin
        system_reset();
        release_reset();
        wait_ready();
      end
      if (k < 3) cut_line_case(k + 1, k, dline(2 * k), dline(2 * k + 1), failed[k]);
      else tight_cut_case(k + 1, (k == 4) ? 1 : 0, k == 5, dline(2 * k), dline(2 * k + 1), failed[k]);
    end
    if (failed[5]) begin
      system_reset();
      release_reset();
      wait_ready();
    end
    $display("[%0d] cases:", cycle);
    foreach (names[k]) $display("  %0d %s: %s", k + 1, names[k], failed[k] ? "FAIL" : "pass");
    finish_test();
  endtask

  task automatic run_rules_test(input string name, output bit found);
    found = 1;
    case (name)
      "hn_reset_first_cycle": test_reset_first_cycle();
      "hn_err_second_copy": test_err_second_copy();
      "hn_park_pause_bound": test_park_pause_bound();
      "hn_err_snpdat_no_data": test_err_snpdat_no_data();
      "hn_err_second_snprsp": test_err_second_snprsp();
      "hn_err_cut_snpdat_line": test_err_cut_snpdat_line();
      default: found = 0;
    endcase
  endtask

// Home node tests of dropped flits beside right traffic

  // Link input flits as the home samples them
  typedef struct {
    longint   cycle;
    bit       cpu;
    int       port;
    hn_chan_e chan;
    int       id;
    int       beat;
    bit       last;
    bit       snoop;
  } drop_flit_t;

  bit         drop_log_on;
  drop_flit_t drop_log[$];

  always @(posedge clk) begin
    if (drop_log_on && rst_n === 1'b1) begin
      for (int p = 0; p < NUM_IO; p++) begin
        if (io_txreq_valid[p] === 1'b1)
          drop_log.push_back('{cycle: cycle, cpu: 0, port: p, chan: CH_TXREQ, id: int'(io_txreq[p].txn_id), beat: 0,
                               last: 0, snoop: 0});
        if (io_txdat_valid[p] === 1'b1)
          drop_log.push_back('{cycle: cycle, cpu: 0, port: p, chan: CH_TXDAT, id: int'(io_txdat[p].dbid),
                               beat: int'(io_txdat[p].beat), last: io_txdat[p].last, snoop: 0});
        if (io_txrsp_valid[p] === 1'b1)
          drop_log.push_back('{cycle: cycle, cpu: 0, port: p, chan: CH_TXRSP, id: int'(io_txrsp[p].dbid), beat: 0,
                               last: 0, snoop: 0});
      end
      for (int c = 0; c < NUM_CPU; c++) begin
        if (cpu_txreq_valid[c] === 1'b1)
          drop_log.push_back('{cycle: cycle, cpu: 1, port: c, chan: CH_TXREQ, id: int'(cpu_txreq[c].txn_id), beat: 0,
                               last: 0, snoop: 0});
        if (cpu_txdat_valid[c] === 1'b1)
          drop_log.push_back('{cycle: cycle, cpu: 1, port: c, chan: CH_TXDAT, id: int'(cpu_txdat[c].id),
                               beat: int'(cpu_txdat[c].beat), last: cpu_txdat[c].last,
                               snoop: cpu_txdat[c].kind == CDAT_SNOOP});
        if (cpu_txrsp_valid[c] === 1'b1)
          drop_log.push_back('{cycle: cycle, cpu: 1, port: c, chan: CH_TXRSP, id: int'(cpu_txrsp[c].id), beat: 0,
                               last: 0, snoop: cpu_txrsp[c].kind == CRSP_SNP_RESP});
      end
    end
  end

  // Edge of the first logged flit from a given edge on, or -1; id and beat -1 match any
  function automatic longint drop_at(input bit cpu, input int port, input hn_chan_e chan, input int id,
                                     input int beat, input longint from);
    foreach (drop_log[i])
      if (drop_log[i].cycle >= from && drop_log[i].cpu == cpu && drop_log[i].port == port && drop_log[i].chan == chan &&
          (id < 0 || drop_log[i].id == id) && (beat < 0 || drop_log[i].beat == beat))
        return drop_log[i].cycle;
    return -1;
  endfunction

  task automatic drop_expect_edge(input longint got, input longint want, input string what);
    if (got != want) tb_error($sformatf("testbench: %s sampled at %0d, intended %0d", what, got, want));
  endtask

  // TXDAT credits held back from a partner, so that it pauses between or before lines
  bit drop_holding[int];
  int drop_pool[int];

  function automatic int drop_key(input bit cpu, input int port);
    return cpu ? 16 + port : port;
  endfunction

  function automatic void drop_absorb(input int key);
    if (key >= 16) begin
      drop_pool[key] += caches[key - 16].cr_dat.held;
      caches[key - 16].cr_dat.held = 0;
    end else begin
      drop_pool[key] += ios[key].cr_dat.held;
      ios[key].cr_dat.held = 0;
    end
  endfunction

  always @(negedge clk) foreach (drop_holding[k]) if (drop_holding[k]) drop_absorb(k);

  function automatic void drop_hold(input bit cpu, input int port);
    int k;
    k = drop_key(cpu, port);
    if (!drop_pool.exists(k)) drop_pool[k] = 0;
    drop_holding[k] = 1;
    drop_absorb(k);
  endfunction

  function automatic void drop_free(input bit cpu, input int port);
    int k;
    k = drop_key(cpu, port);
    if (!drop_holding.exists(k) || !drop_holding[k]) return;
    drop_absorb(k);
    drop_holding[k] = 0;
    if (cpu) caches[port].cr_dat.held += drop_pool[k];
    else ios[port].cr_dat.held += drop_pool[k];
    drop_pool[k] = 0;
  endfunction

  // Made-up flits for the coming edge, driven at the falling edge over an idle channel. Each takes a credit
  // that the partner holds, and the model never sees them.
  function automatic bit drop_take(input clb_hn_tx_credit cr, input bit busy, input string what);
    if (busy) begin
      tb_error($sformatf("testbench: %s: the channel is not idle", what));
      return 0;
    end
    if (cr.held == 0) begin
      tb_error($sformatf("testbench: %s: no credit held", what));
      return 0;
    end
    cr.take();
    return 1;
  endfunction

  function automatic void drop_put_io_req(input int p, input txreq_t f);
    if (!drop_take(ios[p].cr_req, io_txreq_valid[p] === 1'b1, $sformatf("I/O %0d TXREQ", p))) return;
    io_txreq_valid[p] = 1'b1;
    io_txreq[p] = f;
  endfunction

  function automatic void drop_put_io_dat(input int p, input txdat_t f, input beat_t data);
    if (!drop_take(ios[p].cr_dat, io_txdat_valid[p] === 1'b1, $sformatf("I/O %0d TXDAT", p))) return;
    io_txdat_valid[p] = 1'b1;
    io_txdat[p] = f;
    io_txdat_data[p] = DATA_W'(data);
    io_txdat_be[p] = '1;
  endfunction

  function automatic void drop_put_io_rsp(input int p, input int dbid);
    if (!drop_take(ios[p].cr_rsp, io_txrsp_valid[p] === 1'b1, $sformatf("I/O %0d TXRSP", p))) return;
    io_txrsp_valid[p] = 1'b1;
    io_txrsp[p] = '{dbid: DBID_W'(dbid)};
  endfunction

  function automatic void drop_put_cpu_req(input int c, input creq_t f);
    if (!drop_take(caches[c].cr_req, cpu_txreq_valid[c] === 1'b1, $sformatf("cache %0d TXREQ", c))) return;
    cpu_txreq_valid[c] = 1'b1;
    cpu_txreq[c] = f;
  endfunction

  function automatic void drop_put_cpu_dat(input int c, input cdat_t f, input beat_t data);
    if (!drop_take(caches[c].cr_dat, cpu_txdat_valid[c] === 1'b1, $sformatf("cache %0d TXDAT", c))) return;
    cpu_txdat_valid[c] = 1'b1;
    cpu_txdat[c] = f;
    cpu_txdat_data[c] = DATA_W'(data);
    cpu_txdat_be[c] = '1;
  endfunction

  function automatic void drop_put_cpu_rsp(input int c, input bit snoop, input int id, input bit data = 0);
    if (!drop_take(caches[c].cr_rsp, cpu_txrsp_valid[c] === 1'b1, $sformatf("cache %0d TXRSP", c))) return;
    cpu_txrsp_valid[c] = 1'b1;
    cpu_txrsp[c] = '{kind: snoop ? CRSP_SNP_RESP : CRSP_COMP_ACK, id: 8'(id), state: CS_I, data: data};
  endfunction

  function automatic bit [31:0] drop_sticky(input bit cpu, input int port);
    return cpu ? (32'h1000 << port) : (32'h100 << port);
  endfunction

  // Wait at falling edges until a right flit is on a channel; kind -1 matches any
  function automatic bit drop_on_wire(input bit cpu, input int port, input hn_chan_e chan, input int id, input int beat,
                                      input int kind);
    if (cpu) begin
      case (chan)
        CH_TXDAT:
          return cpu_txdat_valid[port] === 1'b1 && (id < 0 || int'(cpu_txdat[port].id) == id) &&
                 (beat < 0 || int'(cpu_txdat[port].beat) == beat) && (kind < 0 || int'(cpu_txdat[port].kind) == kind);
        CH_TXRSP:
          return cpu_txrsp_valid[port] === 1'b1 && (id < 0 || int'(cpu_txrsp[port].id) == id) &&
                 (kind < 0 || int'(cpu_txrsp[port].kind) == kind);
        default: return cpu_txreq_valid[port] === 1'b1;
      endcase
    end
    case (chan)
      CH_TXDAT:
        return io_txdat_valid[port] === 1'b1 && (id < 0 || int'(io_txdat[port].dbid) == id) &&
               (beat < 0 || int'(io_txdat[port].beat) == beat);
      CH_TXRSP: return io_txrsp_valid[port] === 1'b1 && (id < 0 || int'(io_txrsp[port].dbid) == id);
      default: return io_txreq_valid[port] === 1'b1;
    endcase
  endfunction

  task automatic drop_wait_wire(input bit cpu, input int port, input hn_chan_e chan, input int id, input int beat,
                                input int kind, input string what, output bit seen);
    longint start;
    start = cycle;
    seen = 0;
    while (!seen && cycle - start < 3000) begin
      @(negedge clk);
      seen = drop_on_wire(cpu, port, chan, id, beat, kind);
    end
    if (!seen) tb_error($sformatf("testbench: %s never appeared", what));
  endtask

  // Record, address and sticky bits of a case; words lists every record the specification allows
  task automatic drop_expect_record(input bit [31:0] words[$], input laddr_t addrs[$], input bit [31:0] sticky,
                                    input string what);
    bit [31:0] v;
    bit [31:0] lo;
    bit [31:0] hi;
    int k;
    string allowed;
    repeat (20) @(negedge clk);
    apb_read(REG_ERR_INFO, v);
    k = -1;
    allowed = "";
    foreach (words[i]) begin
      if (v == words[i]) k = i;
      allowed = {allowed, $sformatf(" 0x%08h", words[i])};
    end
    if (k < 0) begin
      tb_error($sformatf("%s: ERR_INFO 0x%08h (kind %0d, port %0d, chan %0d, id %0d), expected one of%s", what, v,
                         v[7:4], v[10:8], v[14:12], v[23:16], allowed));
    end else begin
      $display("[%0d] %s: ERR_INFO 0x%08h", cycle, what, v);
      apb_read(REG_ERR_ADDR_LO, lo);
      apb_read(REG_ERR_ADDR_HI, hi);
      if (lo != {addrs[k][25:0], 6'b0} || hi != 32'(addrs[k][33:26]))
        tb_error($sformatf("%s: ERR_ADDR 0x%02h_%08h, expected line 0x%09h", what, hi[7:0], lo, addrs[k]));
    end
    apb_read(REG_STATUS, v);
    if ((v & STATUS_ERR_BITS) != sticky)
      tb_error($sformatf("%s: STATUS error bits 0x%08h, expected 0x%08h", what, v & STATUS_ERR_BITS, sticky));
    apb_write(REG_ERR_INFO, 1);
    apb_write(REG_STATUS, STATUS_ERR_BITS);
    expect_reg(REG_ERR_INFO, 0, {what, ": ERR_INFO after clearing"}, 32'h1);
    expect_reg(REG_STATUS, 0, {what, ": STATUS after clearing"}, STATUS_ERR_BITS);
  endtask

  // Every partner holds the home's full credit counts once traffic has stopped
  task automatic drop_expect_credits(input string what);
    longint start;
    bit full;
    start = cycle;
    do begin
      @(negedge clk);
      full = 1;
      foreach (caches[c])
        if (caches[c].cr_req.held != CPU_TXREQ_CREDITS || caches[c].cr_dat.held != CPU_TXDAT_CREDITS ||
            caches[c].cr_rsp.held != CPU_TXRSP_CREDITS)
          full = 0;
      foreach (ios[p])
        if (ios[p].cr_req.held != IO_TXREQ_CREDITS || ios[p].cr_dat.held != IO_TXDAT_CREDITS ||
            ios[p].cr_rsp.held != IO_TXRSP_CREDITS)
          full = 0;
    end while (!full && cycle - start < 200);
    if (!full) begin
      foreach (caches[c])
        tb_error($sformatf("%s: cache %0d holds %0d/%0d/%0d credits, expected %0d/%0d/%0d", what, c,
                           caches[c].cr_req.held, caches[c].cr_dat.held, caches[c].cr_rsp.held, CPU_TXREQ_CREDITS,
                           CPU_TXDAT_CREDITS, CPU_TXRSP_CREDITS));
      foreach (ios[p])
        tb_error($sformatf("%s: I/O %0d holds %0d/%0d/%0d credits, expected %0d/%0d/%0d", what, p, ios[p].cr_req.held,
                           ios[p].cr_dat.held, ios[p].cr_rsp.held, IO_TXREQ_CREDITS, IO_TXDAT_CREDITS,
                           IO_TXRSP_CREDITS));
    end
  endtask

  // Case bookkeeping
  int    drop_first;
  string drop_name;
  string drop_verdicts[$];

  function automatic void drop_begin(input int n, input string name);
    drop_first = errors;
    drop_name = $sformatf("case %0d (%s)", n, name);
    $display("[%0d] %s: start", cycle, drop_name);
  endfunction

  task automatic drop_end();
    string v;
    quiet();
    drop_expect_credits(drop_name);
    foreach (caches[c]) begin
      caches[c].answer_min = 0;
      caches[c].answer_max = 4;
    end
    foreach (ios[p]) begin
      ios[p].ack_min = 0;
      ios[p].ack_max = 3;
    end
    v = (errors == drop_first) ? "pass" : $sformatf("FAIL (%0d errors)", errors - drop_first);
    $display("[%0d] %s: %s", cycle, drop_name, v);
    drop_verdicts.push_back({drop_name, ": ", v});
  endtask

  task automatic drop_summary();
    $display("[%0d] verdicts:", cycle);
    foreach (drop_verdicts[i]) $display("  %s", drop_verdicts[i]);
  endtask

  task automatic drop_expect_line(input laddr_t l, input line_t want, input string what);
    if (mem.peek(l) != want) tb_error($sformatf("%s: memory line 0x%09h: %s", what, l, model.first_diff(mem.peek(l), want, '1)));
  endtask

  // Line of a case, each in a set of its own
  function automatic laddr_t drop_line(input int n);
    return dline(40 + n);
  endfunction

  // CompAck nobody waits for on another port, in the edge of a right CompAck with the same dbid
  task automatic drop_rsp_ack_same_edge(input int n, input bit right_cpu);
    clb_hn_ioreq q;
    clb_hn_ioreq r;
    clb_hn_creq k;
    laddr_t l;
    longint t;
    int dbid;
    bit seen;
    l = drop_line(n);
    watch(l);
    if (!right_cpu) begin
      drop_begin(n, "cache 0 CompAck nobody waits for in the edge of I/O 0's CompAck, same dbid");
      q = ios[0].push(OP_WRITE_UNIQUE_FULL, l, random_line());
      do drop_wait_wire(0, 0, CH_TXRSP, -1, -1, -1, "I/O 0 CompAck", seen); while (seen && !q.comp);
      if (!seen) return;
      dbid = q.dbid;
      drop_put_cpu_rsp(0, 0, dbid);
      t = cycle;
      wait_io(q);
      io_do(NUM_IO - 1, OP_READ_ONCE, l, r);
      if (r.done && r.rdata != q.wdata) tb_error($sformatf("%s: the ReadOnce after the write returned another line", drop_name));
      drop_expect_edge(drop_at(0, 0, CH_TXRSP, dbid, -1, t), t, "I/O 0 CompAck");
      drop_expect_edge(drop_at(1, 0, CH_TXRSP, dbid, -1, t), t, "cache 0 stray CompAck");
      drop_expect_record('{err_info_word(ERR_NO_WAITER, 1, 0, CH_TXRSP, 8'(dbid))}, '{'0}, drop_sticky(1, 0), drop_name);
    end else begin
      drop_begin(n, "I/O 0 CompAck nobody waits for in the edge of cache 1's CompAck, same dbid");
      k = caches[1].issue(CREQ_READ_SHARED, l);
      drop_wait_wire(1, 1, CH_TXRSP, -1, -1, int'(CRSP_COMP_ACK), "cache 1 CompAck", seen);
      if (!seen) return;
      dbid = k.dbid;
      drop_put_io_rsp(0, dbid);
      t = cycle;
      wait_creq(k);
      expect_state(1, l, CS_UC, drop_name);
      cache_op(0, CREQ_READ_UNIQUE, l);
      expect_state(1, l, CS_I, drop_name);
      drop_expect_edge(drop_at(1, 1, CH_TXRSP, dbid, -1, t), t, "cache 1 CompAck");
      drop_expect_edge(drop_at(0, 0, CH_TXRSP, dbid, -1, t), t, "I/O 0 stray CompAck");
      drop_expect_record('{err_info_word(ERR_NO_WAITER, 0, 0, CH_TXRSP, 8'(dbid))}, '{'0}, drop_sticky(0, 0), drop_name);
    end
    drop_end();
  endtask

  // A cache's CompAck naming an I/O write that waits for its own CompAck, sent first, with a ReadOnce of the
  // line queued behind the write
  task automatic drop_rsp_ack_other_port_first(input int n);
    clb_hn_ioreq q;
    clb_hn_ioreq r;
    laddr_t l;
    longint start;
    longint t;
    drop_begin(n, "cache 0 CompAck naming I/O 0's write, before the write's own CompAck");
    l = drop_line(n);
    watch(l);
    ios[0].ack_min = 16;
    ios[0].ack_max = 16;
    q = ios[0].push(OP_WRITE_UNIQUE_FULL, l, random_line());
    start = cycle;
    while (!q.comp && cycle - start < 2000) @(negedge clk);
    if (!q.comp) begin
      tb_error($sformatf("%s: no Comp for the write", drop_name));
      return;
    end
    r = ios[NUM_IO - 1].push(OP_READ_ONCE, l);
    repeat (4) @(negedge clk);
    drop_put_cpu_rsp(0, 0, q.dbid);
    t = cycle;
    wait_io(q);
    wait_io(r);
    if (r.done && r.rdata != q.wdata) tb_error($sformatf("%s: the ReadOnce behind the write returned another line", drop_name));
    if (drop_at(0, 0, CH_TXRSP, q.dbid, -1, t) <= t)
      tb_error($sformatf("testbench: %s: the write's CompAck was not sampled after the stray one", drop_name));
    drop_expect_record('{err_info_word(ERR_NO_WAITER, 1, 0, CH_TXRSP, 8'(q.dbid))}, '{'0}, drop_sticky(1, 0), drop_name);
    drop_end();
  endtask

  // A stray CompAck on the same port in the edge before the right one: NO_WAITER on an I/O port, BAD_ID on a cache port
  task automatic drop_rsp_ack_edge_before(input int n, input bit cpu);
    clb_hn_ioreq q;
    clb_hn_ioreq r;
    clb_hn_creq k;
    laddr_t l;
    longint start;
    longint t;
    int stray;
    bit due;
    l = drop_line(n);
    watch(l);
    if (!cpu) begin
      drop_begin(n, "I/O 0 CompAck nobody waits for in the edge before its right CompAck");
      ios[0].ack_min = 4;
      ios[0].ack_max = 4;
      q = ios[0].push(OP_WRITE_UNIQUE_FULL, l, random_line());
      start = cycle;
      due = 0;
      while (!due && cycle - start < 2000) begin
        @(negedge clk);
        due = ios[0].ack_q.size() != 0 && ios[0].ack_q[0].due <= cycle && ios[0].cr_rsp.held >= 2 &&
              io_txrsp_valid[0] !== 1'b1;
      end
      if (!due) begin
        tb_error($sformatf("testbench: %s: the CompAck never came due", drop_name));
        return;
      end
      stray = (q.dbid + 1) % NUM_HT;
      drop_put_io_rsp(0, stray);
      t = cycle;
      wait_io(q);
      io_do(0, OP_READ_ONCE, l, r);
      if (r.done && r.rdata != q.wdata) tb_error($sformatf("%s: the ReadOnce after the write returned another line", drop_name));
      drop_expect_edge(drop_at(0, 0, CH_TXRSP, q.dbid, -1, t), t + 1, "I/O 0 right CompAck");
      drop_expect_record('{err_info_word(ERR_NO_WAITER, 0, 0, CH_TXRSP, 8'(stray))}, '{'0}, drop_sticky(0, 0), drop_name);
    end else begin
      drop_begin(n, "cache 0 CompAck to a dbid at or above NUM_HT in the edge before its right CompAck");
      caches[0].answer_min = 4;
      caches[0].answer_max = 4;
      k = caches[0].issue(CREQ_READ_UNIQUE, l);
      start = cycle;
      due = 0;
      while (!due && cycle - start < 2000) begin
        @(negedge clk);
        due = caches[0].rsp_q.size() != 0 && caches[0].rsp_q[0].f.kind == CRSP_COMP_ACK &&
              caches[0].rsp_q[0].due <= cycle && caches[0].cr_rsp.held >= 2 && cpu_txrsp_valid[0] !== 1'b1;
      end
      if (!due) begin
        tb_error($sformatf("testbench: %s: the CompAck never came due", drop_name));
        return;
      end
      stray = NUM_HT + 3;
      drop_put_cpu_rsp(0, 0, stray);
      t = cycle;
      wait_creq(k);
      expect_state(0, l, CS_UC, drop_name);
      cache_op(1, CREQ_READ_SHARED, l);
      expect_state(1, l, CS_SC, drop_name);
      drop_expect_edge(drop_at(1, 0, CH_TXRSP, k.dbid, -1, t), t + 1, "cache 0 right CompAck");
      drop_expect_record('{err_info_word(ERR_BAD_ID, 1, 0, CH_TXRSP, 8'(stray))}, '{'0}, drop_sticky(1, 0), drop_name);
    end
    drop_end();
  endtask

  // SnpResp for a snoop not outstanding to the port: in the edge of the right one on another cache port, either
  // port order, or ahead of a right SnpResp held back
  task automatic drop_rsp_snoop(input int n, input int holder, input int stray_port, input bit early,
                                input bit data = 0);
    clb_hn_ioreq r;
    line_t dirty;
    laddr_t l;
    longint start;
    longint t;
    int htid;
    bit seen;
    l = drop_line(n);
    drop_begin(n, early ? $sformatf("cache %0d SnpResp%s for cache %0d's snoop, before cache %0d answers", stray_port,
                                    data ? " with data" : "", holder, holder)
                        : $sformatf("cache %0d SnpResp for cache %0d's snoop, in the edge of cache %0d's SnpResp",
                                    stray_port, holder, holder));
    make_dirty(holder, l);
    dirty = caches[holder].data[l];
    if (early) begin
      caches[holder].answer_min = 16;
      caches[holder].answer_max = 16;
    end
    r = ios[0].push(OP_READ_ONCE, l);
    if (early) begin
      start = cycle;
      while (caches[holder].snp_q.size() == 0 && cycle - start < 2000) @(negedge clk);
      if (caches[holder].snp_q.size() == 0) begin
        tb_error($sformatf("%s: no snoop reached cache %0d", drop_name, holder));
        return;
      end
      htid = caches[holder].snp_q[0].f.txn_id;
    end else begin
      drop_wait_wire(1, holder, CH_TXRSP, -1, -1, int'(CRSP_SNP_RESP), "right SnpResp", seen);
      if (!seen) return;
      htid = cpu_txrsp[holder].id;
    end
    drop_put_cpu_rsp(stray_port, 1, htid, data);
    t = cycle;
    wait_io(r);
    if (r.done && r.rdata != dirty) tb_error($sformatf("%s: the ReadOnce did not return the dirty line", drop_name));
    expect_state(holder, l, CS_UD, drop_name);
    if (early) begin
      if (drop_at(1, holder, CH_TXRSP, htid, -1, t) <= t)
        tb_error($sformatf("testbench: %s: the right SnpResp was not sampled after the stray one", drop_name));
    end else begin
      drop_expect_edge(drop_at(1, holder, CH_TXRSP, htid, -1, t), t, "right SnpResp");
    end
    drop_expect_edge(drop_at(1, stray_port, CH_TXRSP, htid, -1, t), t, "stray SnpResp");
    drop_expect_record('{err_info_word(ERR_NO_WAITER, 1, stray_port, CH_TXRSP, 8'(htid))}, '{'0},
                       drop_sticky(1, stray_port), drop_name);
    drop_end();
  endtask

  task automatic test_drop_rsp();
    wait_ready();
    drop_log_on = 1;
    drop_rsp_ack_same_edge(1, 0);
    drop_rsp_ack_same_edge(2, 1);
    drop_rsp_ack_other_port_first(3);
    drop_rsp_ack_edge_before(4, 0);
    drop_rsp_ack_edge_before(5, 1);
    drop_rsp_snoop(6, 0, 1, 0);
    drop_rsp_snoop(7, 1, 0, 0);
    drop_rsp_snoop(8, 0, 1, 1);
    drop_rsp_snoop(9, 0, 1, 1, 1);
    drop_summary();
    finish_test();
  endtask

  // A made-up TXDAT flit in an edge of its own, between beat 0 and beat 1 of a right line: the port is held
  // for one edge after beat 0, and the flit goes in that edge
  task automatic drop_dat_gap(input bit cpu, input int port, input int id, input int kind, output int seen_id,
                              output longint at0);
    bit seen;
    at0 = -1;
    seen_id = -1;
    drop_wait_wire(cpu, port, CH_TXDAT, id, 0, kind, "beat 0 of the right line", seen);
    if (!seen) return;
    seen_id = cpu ? int'(cpu_txdat[port].id) : int'(io_txdat[port].dbid);
    at0 = cycle;
    drop_hold(cpu, port);
    @(negedge clk);
    drop_free(cpu, port);
  endtask

  // Check that the right line went out as intended around the stray flit
  task automatic drop_check_line_edges(input bit cpu, input int port, input int id, input longint first, input bit gap);
    for (int b = 0; b < BEATS; b++)
      drop_expect_edge(drop_at(cpu, port, CH_TXDAT, id, b, (gap && b > 0) ? first + 2 : first),
                       first + b + ((gap && b > 0) ? 1 : 0), $sformatf("beat %0d of the right line", b));
  endtask

  // I/O write whose line carries a stray flit between beats 0 and 1
  task automatic drop_dat_io_between(input int n, input string name, input int kind, input int other_dbid);
    clb_hn_ioreq q;
    clb_hn_ioreq r;
    txdat_t f;
    laddr_t l;
    longint at0;
    int dbid;
    drop_begin(n, name);
    l = drop_line(n);
    watch(l);
    q = ios[0].push(OP_WRITE_UNIQUE_FULL, l, random_line());
    drop_dat_gap(0, 0, -1, -1, dbid, at0);
    if (at0 < 0) return;
    case (kind)
      ERR_DATA_BEYOND: f = '{dbid: DBID_W'(dbid), beat: '0, last: 1'b0};
      default: f = '{dbid: DBID_W'(other_dbid), beat: BEAT_NUM_W'(1), last: BEATS == 2};
    endcase
    if (kind == 0) f = '{dbid: DBID_W'(dbid), beat: BEAT_NUM_W'(1), last: BEATS != 2};
    drop_put_io_dat(0, f, beat_of(~q.wdata, int'(f.beat), DATA_W));
    wait_io(q);
    drop_check_line_edges(0, 0, dbid, at0, 1);
    drop_expect_edge(drop_at(0, 0, CH_TXDAT, int'(f.dbid), int'(f.beat), at0 + 1), at0 + 1, "stray flit");
    quiet();
    drop_expect_line(l, q.wdata, drop_name);
    io_do(NUM_IO - 1, OP_READ_ONCE, l, r);
    if (r.done && r.rdata != q.wdata) tb_error($sformatf("%s: the ReadOnce after the write returned another line", drop_name));
    drop_expect_record('{err_info_word((kind == 0) ? ERR_DATA_BEYOND : hn_err_kind_e'(kind), 0, 0, CH_TXDAT, f.dbid)},
                       '{'0}, drop_sticky(0, 0), drop_name);
    drop_end();
  endtask

  // Write data for a cache's WriteBack, held before its line, between the beats of an I/O write's line
  task automatic drop_dat_other_port(input int n);
    clb_hn_ioreq q;
    clb_hn_creq w;
    txdat_t f;
    laddr_t l;
    laddr_t lw;
    line_t held;
    longint start;
    longint at0;
    int dbid;
    drop_begin(n, "I/O 0 flit to the dbid of cache 0's WriteBack between the beats of I/O 0's line");
    l = drop_line(n);
    lw = drop_line(n + 20);
    watch(l);
    make_dirty(0, lw);
    held = caches[0].data[lw];
    drop_hold(1, 0);
    w = caches[0].issue(CREQ_WRITE_BACK, lw);
    start = cycle;
    while (caches[0].dat_q.size() == 0 && cycle - start < 2000) @(negedge clk);
    if (caches[0].dat_q.size() == 0) begin
      tb_error($sformatf("%s: no WriteGrant for the WriteBack", drop_name));
      drop_free(1, 0);
      return;
    end
    q = ios[0].push(OP_WRITE_UNIQUE_FULL, l, random_line());
    drop_dat_gap(0, 0, -1, -1, dbid, at0);
    if (at0 < 0) begin
      drop_free(1, 0);
      return;
    end
    f = '{dbid: DBID_W'(w.dbid), beat: BEAT_NUM_W'(1), last: BEATS == 2};
    drop_put_io_dat(0, f, beat_of(~q.wdata, 1, DATA_W));
    wait_io(q);
    drop_check_line_edges(0, 0, dbid, at0, 1);
    drop_free(1, 0);
    wait_creq(w);
    quiet();
    drop_expect_line(l, q.wdata, {drop_name, ", I/O write"});
    drop_expect_line(lw, held, {drop_name, ", WriteBack"});
    drop_expect_record('{err_info_word(ERR_BAD_ID, 0, 0, CH_TXDAT, 8'(w.dbid))}, '{'0}, drop_sticky(0, 0), drop_name);
    drop_end();
  endtask

  // A made-up flit right before a line that is held until its WriteGrant: beat 1 of the same dbid, or beat 0 of a
  // write that has its data and waits for its CompAck
  task automatic drop_dat_io_before(input int n, input bit second_copy);
    clb_hn_ioreq a;
    clb_hn_ioreq q;
    txdat_t f;
    laddr_t l;
    longint start;
    longint t;
    beat_t d;
    drop_begin(n, second_copy ? "beat 0 of a write waiting for its CompAck, right before another line on I/O 0"
                              : "beat 1 with no line under way, right before its own line on I/O 0");
    l = drop_line(n);
    watch(l);
    if (second_copy) begin
      watch(drop_line(n + 20));
      ios[0].ack_min = 60;
      ios[0].ack_max = 60;
      a = ios[0].push(OP_WRITE_UNIQUE_FULL, drop_line(n + 20), random_line());
      start = cycle;
      while (!a.comp && cycle - start < 2000) @(negedge clk);
      if (!a.comp) begin
        tb_error($sformatf("%s: no Comp for the first write", drop_name));
        return;
      end
    end
    drop_hold(0, 0);
    q = ios[0].push(OP_WRITE_UNIQUE_FULL, l, random_line());
    start = cycle;
    while (ios[0].dat_q.size() == 0 && cycle - start < 2000) @(negedge clk);
    if (ios[0].dat_q.size() == 0) begin
      tb_error($sformatf("%s: no WriteGrant for the write", drop_name));
      drop_free(0, 0);
      return;
    end
    drop_free(0, 0);
    if (second_copy) begin
      f = '{dbid: DBID_W'(a.dbid), beat: '0, last: 1'b0};
      d = beat_of(~a.wdata, 0, DATA_W);
    end else begin
      f = '{dbid: DBID_W'(q.dbid), beat: BEAT_NUM_W'(1), last: BEATS == 2};
      d = beat_of(~q.wdata, 1, DATA_W);
    end
    drop_put_io_dat(0, f, d);
    t = cycle;
    wait_io(q);
    if (second_copy) wait_io(a, 200);
    drop_check_line_edges(0, 0, q.dbid, t + 1, 0);
    quiet();
    drop_expect_line(l, q.wdata, drop_name);
    if (second_copy) drop_expect_line(drop_line(n + 20), a.wdata, {drop_name, ", first write"});
    drop_expect_record('{err_info_word(second_copy ? ERR_BAD_ID : ERR_DATA_BEYOND, 0, 0, CH_TXDAT, f.dbid)}, '{'0},
                       drop_sticky(0, 0), drop_name);
    drop_end();
  endtask

  // Cache lines with a stray flit between beats 0 and 1: a WriteBack's line with snoop data for no snoop, and
  // snoop data with write data for the snoop's tracker
  task automatic drop_dat_cache_between(input int n, input bit snoop_line);
    clb_hn_creq w;
    clb_hn_ioreq r;
    cdat_t f;
    laddr_t l;
    line_t held;
    longint at0;
    int id;
    drop_begin(n, snoop_line ? "write data to the snoop's tracker between the beats of cache 0's snoop data"
                             : "snoop data for no snoop between the beats of cache 0's WriteBack");
    l = drop_line(n);
    make_dirty(0, l);
    held = caches[0].data[l];
    if (snoop_line) r = ios[0].push(OP_READ_ONCE, l);
    else w = caches[0].issue(CREQ_WRITE_BACK, l);
    drop_dat_gap(1, 0, -1, snoop_line ? int'(CDAT_SNOOP) : int'(CDAT_WRITE), id, at0);
    if (at0 < 0) return;
    f = '{kind: snoop_line ? CDAT_WRITE : CDAT_SNOOP, id: 8'(id), beat: BEAT_NUM_W'(1), last: BEATS == 2,
          dirty: !snoop_line, cancel: 1'b0};
    drop_put_cpu_dat(0, f, beat_of(~held, 1, DATA_W));
    if (snoop_line) begin
      wait_io(r);
      if (r.done && r.rdata != held) tb_error($sformatf("%s: the ReadOnce did not return the dirty line", drop_name));
    end else begin
      wait_creq(w);
    end
    drop_check_line_edges(1, 0, id, at0, 1);
    quiet();
    if (!snoop_line) drop_expect_line(l, held, drop_name);
    drop_expect_record('{err_info_word(ERR_BAD_ID, 1, 0, CH_TXDAT, 8'(id))}, '{'0}, drop_sticky(1, 0), drop_name);
    drop_end();
  endtask

  // Snoop data beat 0 again between beats 0 and 1 of cache 0's snoop data
  task automatic drop_dat_snoop_repeat(input int n);
    clb_hn_ioreq r;
    cdat_t f;
    laddr_t l;
    line_t held;
    longint at0;
    int id;
    drop_begin(n, "snoop data beat 0 again between beats 0 and 1 of cache 0's snoop data");
    l = drop_line(n);
    make_dirty(0, l);
    held = caches[0].data[l];
    r = ios[0].push(OP_READ_ONCE, l);
    drop_dat_gap(1, 0, -1, int'(CDAT_SNOOP), id, at0);
    if (at0 < 0) return;
    f = '{kind: CDAT_SNOOP, id: 8'(id), beat: '0, last: 1'b0, dirty: 1'b1, cancel: 1'b0};
    drop_put_cpu_dat(0, f, beat_of(~held, 0, DATA_W));
    wait_io(r);
    if (r.done && r.rdata != held) tb_error($sformatf("%s: the ReadOnce did not return the dirty line", drop_name));
    drop_check_line_edges(1, 0, id, at0, 1);
    drop_expect_record('{err_info_word(ERR_DATA_BEYOND, 1, 0, CH_TXDAT, 8'(id))}, '{'0}, drop_sticky(1, 0), drop_name);
    drop_end();
  endtask

  // I/O 0 flit to the dbid of cache 0's WriteBack in the edge of that WriteBack's beat 0
  task automatic drop_dat_same_edge(input int n);
    clb_hn_creq w;
    txdat_t f;
    laddr_t l;
    line_t held;
    longint t;
    bit seen;
    int id;
    drop_begin(n, "I/O 0 flit to the dbid of cache 0's WriteBack in the edge of the WriteBack's beat 0");
    l = drop_line(n);
    make_dirty(0, l);
    held = caches[0].data[l];
    w = caches[0].issue(CREQ_WRITE_BACK, l);
    drop_wait_wire(1, 0, CH_TXDAT, -1, 0, int'(CDAT_WRITE), "beat 0 of the WriteBack", seen);
    if (!seen) return;
    id = cpu_txdat[0].id;
    f = '{dbid: DBID_W'(id), beat: '0, last: 1'b0};
    drop_put_io_dat(0, f, beat_of(~held, 0, DATA_W));
    t = cycle;
    wait_creq(w);
    drop_check_line_edges(1, 0, id, t, 0);
    drop_expect_edge(drop_at(0, 0, CH_TXDAT, id, 0, t), t, "I/O 0 stray flit");
    quiet();
    drop_expect_line(l, held, drop_name);
    drop_expect_record('{err_info_word(ERR_BAD_ID, 0, 0, CH_TXDAT, 8'(id))}, '{'0}, drop_sticky(0, 0), drop_name);
    drop_end();
  endtask

  task automatic test_drop_dat();
    wait_ready();
    drop_log_on = 1;
    drop_dat_io_between(1, "flit to a dbid at or above NUM_HT between the beats of I/O 0's line", ERR_BAD_ID, NUM_HT + 1);
    drop_dat_other_port(2);
    drop_dat_io_between(3, "beat 0 again between beats 0 and 1 of I/O 0's line", ERR_DATA_BEYOND, 0);
    drop_dat_io_between(4, "beat 1 with a wrong last between beats 0 and 1 of I/O 0's line", 0, 0);
    drop_dat_io_before(5, 0);
    drop_dat_io_before(6, 1);
    drop_dat_cache_between(7, 0);
    drop_dat_cache_between(8, 1);
    drop_dat_snoop_repeat(9);
    drop_dat_same_edge(10);
    drop_summary();
    finish_test();
  endtask

  // A request with a bad opcode in the edge of a right request on another port and the edge before a right
  // request on its own port
  task automatic drop_req_bad_op(input int n, input bit cpu);
    clb_hn_ioreq q;
    clb_hn_ioreq r;
    clb_hn_creq k;
    clb_hn_creq m;
    laddr_t bad;
    longint t;
    bit seen;
    bad = drop_line(n + 20);
    watch(drop_line(n));
    watch(drop_line(n + 10));
    if (!cpu) begin
      drop_begin(n, "I/O 0 opcode 6 beside a cache 0 ReadShared and before an I/O 0 ReadOnce");
      k = caches[0].issue(CREQ_READ_SHARED, drop_line(n));
      drop_wait_wire(1, 0, CH_TXREQ, -1, -1, -1, "cache 0 ReadShared", seen);
      if (!seen) return;
      drop_put_io_req(0, '{op: req_op_e'(3'd6), txn_id: 8'h44, line: bad, tag: 3'd0, master: 3'd0, non_secure: 1'b0,
                           allow_retry: 1'b0});
      t = cycle;
      q = ios[0].push(OP_READ_ONCE, drop_line(n + 10));
      wait_creq(k);
      wait_io(q);
      drop_expect_edge(drop_at(0, 0, CH_TXREQ, -1, -1, t + 1), t + 1, "I/O 0 ReadOnce");
      drop_expect_record('{err_info_word(ERR_BAD_OP, 0, 0, CH_TXREQ, 8'h44)}, '{bad}, drop_sticky(0, 0), drop_name);
    end else begin
      drop_begin(n, "cache 1 request with no opcode beside an I/O 0 write and before a cache 1 ReadUnique");
      r = ios[0].push(OP_WRITE_UNIQUE_FULL, drop_line(n), random_line());
      drop_wait_wire(0, 0, CH_TXREQ, -1, -1, -1, "I/O 0 WriteUniqueFull", seen);
      if (!seen) return;
      drop_put_cpu_req(1, '{op: CREQ_NONE, txn_id: 8'hee, line: bad, tag: 3'd0, non_secure: 1'b0});
      t = cycle;
      m = caches[1].issue(CREQ_READ_UNIQUE, drop_line(n + 10));
      wait_io(r);
      wait_creq(m);
      drop_expect_edge(drop_at(1, 1, CH_TXREQ, -1, -1, t + 1), t + 1, "cache 1 ReadUnique");
      quiet();
      drop_expect_line(drop_line(n), r.wdata, drop_name);
      drop_expect_record('{err_info_word(ERR_BAD_OP, 1, 1, CH_TXREQ, 8'hee)}, '{bad}, drop_sticky(1, 1), drop_name);
    end
    drop_end();
  endtask

  // Three sources in one edge: I/O 0 sends a bad opcode and a beat 1 with no line under way, cache 1 a CompAck
  // nobody waits for. I/O 0 reports its request, so either that or the CompAck is recorded, and both sticky
  // bits are set. The write's line follows.
  task automatic drop_req_sources(input int n);
    clb_hn_ioreq q;
    txdat_t f;
    laddr_t l;
    laddr_t bad;
    longint start;
    longint t;
    drop_begin(n, "I/O 0 bad opcode and stray beat with cache 1 stray CompAck in one edge, before I/O 0's line");
    l = drop_line(n);
    bad = drop_line(n + 20);
    watch(l);
    drop_hold(0, 0);
    q = ios[0].push(OP_WRITE_UNIQUE_FULL, l, random_line());
    start = cycle;
    while (ios[0].dat_q.size() == 0 && cycle - start < 2000) @(negedge clk);
    if (ios[0].dat_q.size() == 0) begin
      tb_error($sformatf("%s: no WriteGrant for the write", drop_name));
      drop_free(0, 0);
      return;
    end
    drop_free(0, 0);
    f = '{dbid: DBID_W'(q.dbid), beat: BEAT_NUM_W'(1), last: BEATS == 2};
    drop_put_io_req(0, '{op: req_op_e'(3'd7), txn_id: 8'h5a, line: bad, tag: 3'd0, master: 3'd0, non_secure: 1'b0,
                         allow_retry: 1'b0});
    drop_put_io_dat(0, f, beat_of(~q.wdata, 1, DATA_W));
    drop_put_cpu_rsp(1, 0, q.dbid);
    t = cycle;
    wait_io(q);
    drop_check_line_edges(0, 0, q.dbid, t + 1, 0);
    quiet();
    drop_expect_line(l, q.wdata, drop_name);
    drop_expect_record('{err_info_word(ERR_BAD_OP, 0, 0, CH_TXREQ, 8'h5a),
                         err_info_word(ERR_NO_WAITER, 1, 1, CH_TXRSP, 8'(q.dbid))}, '{bad, '0},
                       drop_sticky(0, 0) | drop_sticky(1, 1), drop_name);
    drop_end();
  endtask

  // Two CompAcks nobody waits for, on caches 0 and 1, in the edge of I/O 0's right CompAck. The trackers report
  // the lower port, and the other is neither recorded nor sets its sticky bit.
  task automatic drop_req_two_acks(input int n);
    clb_hn_ioreq q;
    clb_hn_ioreq r;
    laddr_t l;
    longint t;
    bit seen;
    drop_begin(n, "CompAcks nobody waits for on caches 0 and 1 in the edge of I/O 0's CompAck");
    l = drop_line(n);
    watch(l);
    q = ios[0].push(OP_WRITE_UNIQUE_FULL, l, random_line());
    do drop_wait_wire(0, 0, CH_TXRSP, -1, -1, -1, "I/O 0 CompAck", seen); while (seen && !q.comp);
    if (!seen) return;
    drop_put_cpu_rsp(0, 0, q.dbid);
    drop_put_cpu_rsp(1, 0, q.dbid);
    t = cycle;
    wait_io(q);
    io_do(NUM_IO - 1, OP_READ_ONCE, l, r);
    if (r.done && r.rdata != q.wdata) tb_error($sformatf("%s: the ReadOnce after the write returned another line", drop_name));
    drop_expect_edge(drop_at(0, 0, CH_TXRSP, q.dbid, -1, t), t, "I/O 0 CompAck");
    drop_expect_record('{err_info_word(ERR_NO_WAITER, 1, 0, CH_TXRSP, 8'(q.dbid))}, '{'0}, drop_sticky(1, 0), drop_name);
    drop_end();
  endtask

  task automatic test_drop_req();
    wait_ready();
    drop_log_on = 1;
    drop_req_bad_op(1, 0);
    drop_req_bad_op(2, 1);
    drop_req_sources(3);
    drop_req_two_acks(4);
    drop_summary();
    finish_test();
  endtask

  task automatic run_drop_test(input string name, output bit found);
    found = 1;
    // Stop a stuck case early; each test ends within about 5,000 cycles
    if (!$test$plusargs("WATCHDOG=")) watchdog = 30000;
    case (name)
      "hn_drop_rsp": test_drop_rsp();
      "hn_drop_dat": test_drop_dat();
      "hn_drop_req": test_drop_req();
      default: found = 0;
    endcase
  endtask

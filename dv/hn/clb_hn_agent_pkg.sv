// Home node link partners

package clb_hn_agent_pkg;

  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
  import clb_hn_ref_pkg::*;

  typedef bit [255:0] beat_t;
  typedef bit [31:0] beat_be_t;

  // Backpressure settings shared by every partner
  class clb_hn_pressure;
    int hold_pct;
    int hold_min;
    int hold_max;
    int ready_pct;

    function new();
      hold_pct = 0;
      hold_min = 0;
      hold_max = 0;
      ready_pct = 100;
    endfunction

    function int delay();
      if (hold_pct == 0 || ($urandom % 100) >= hold_pct) return 0;
      return hold_min + int'($urandom % (hold_max - hold_min + 1));
    endfunction

    function bit ready();
      return ($urandom % 100) < ready_pct;
    endfunction
  endclass

  // When a write's line goes out a second time, to the same dbid
  typedef enum {
    COPY_NONE,
    COPY_AFTER_DATA,
    COPY_AFTER_COMP
  } copy_when_e;

  function automatic int between(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic beat_t beat_of(line_t l, int beat, int dw);
    line_t s;
    beat_t b;
    s = l >> (beat * dw);
    b = beat_t'(s);
    if (dw < 256) b &= (beat_t'(1) << dw) - 1;
    return b;
  endfunction

  function automatic beat_be_t be_of(lmask_t m, int beat, int dw);
    lmask_t s;
    beat_be_t b;
    s = m >> (beat * dw / 8);
    b = beat_be_t'(s);
    if (dw < 256) b &= (beat_be_t'(1) << (dw / 8)) - 1;
    return b;
  endfunction

  // Credits a sender holds on one channel
  class clb_hn_tx_credit;
    string name;
    int    held;
    int    limit;
    longint pulses;

    function new(string n, int l);
      name = n;
      limit = l;
      held = 0;
      pulses = 0;
    endfunction

    function void grant();
      held++;
      pulses++;
      if (held > limit) fail($sformatf("%s: the home handed out %0d credits, more than its %0d", name, held, limit));
    endfunction

    function void take();
      if (held == 0) fail($sformatf("testbench: %s sent without a credit", name));
      held--;
    endfunction
  endclass

  // Credits a receiver hands out on one channel, returned after a random hold
  class clb_hn_rx_credit;
    string  name;
    int     total;
    int     out;
    longint due[$];
    clb_hn_pressure bp;
    longint flits;

    function new(string n, int count, clb_hn_pressure p);
      name = n;
      bp = p;
      reset(count);
    endfunction

    int     excess;

    function void reset(int count);
      total = count;
      out = 0;
      flits = 0;
      excess = 0;
      due.delete();
      repeat (count) due.push_back(0);
    endfunction

    // Change the count while credits circulate: new ones go out at once, surplus ones are kept as they return
    function void resize(int count);
      if (count > total) repeat (count - total) due.push_back(now);
      else excess += total - count;
      total = count;
    endfunction

    function void receive();
      flits++;
      if (out == 0) begin
        fail($sformatf("%s: the home sent a flit without a credit", name));
        return;
      end
      out--;
      if (excess > 0) excess--;
      else due.push_back(now + 1 + bp.delay());
    endfunction

    // At most one pulse a cycle, in the order the entries were freed
    function bit pulse();
      if (due.size() == 0 || due[0] > now) return 0;
      void'(due.pop_front());
      out++;
      return 1;
    endfunction
  endclass

  // Memory slave on the home's AXI4 master port
  class clb_hn_slave;
    typedef struct {
      int     id;
      laddr_t line;
      longint due;
      int     beat;
      line_t  data;
      bit     started;
    } rd_t;

    typedef struct {
      int     id;
      laddr_t line;
    } aw_t;

    typedef struct {
      int     id;
      bit [1:0] resp;
      longint due;
    } b_t;

    clb_hn_memory mem;
    clb_hn_model  model;
    clb_hn_pressure bp;
    int      beats;
    int      dw;
    int      rd_min;
    int      rd_max;
    int      wr_min;
    int      wr_max;
    bit      interleave;
    bit      aw_hold;

    typedef struct {
      line_t  data;
      lmask_t strb;
      longint cycle;
    } wline_t;

    rd_t     reads[$];
    aw_t     aws[$];
    wline_t  wlines[$];
    b_t      bs[$];
    int      wbeat;
    line_t   wdata;
    lmask_t  wstrb;
    int      rsel;
    longint  ar_count;
    longint  aw_count;
    longint  last_rlast;

    // Outputs for the next cycle
    bit      arready;
    bit      awready;
    bit      wready;
    bit      rvalid;
    int      rid;
    beat_t   rdata;
    bit [1:0] rresp;
    bit      rlast;
    bit      bvalid;
    int      bid;
    bit [1:0] bresp;

    function new(clb_hn_memory m, clb_hn_model md, clb_hn_pressure p, int bpl, int data_w);
      mem = m;
      model = md;
      bp = p;
      beats = bpl;
      dw = data_w;
      rd_min = 2;
      rd_max = 12;
      wr_min = 2;
      wr_max = 10;
      interleave = 1;
      aw_hold = 0;
      reset();
    endfunction

    function void reset();
      reads.delete();
      aws.delete();
      wlines.delete();
      bs.delete();
      wbeat = 0;
      wdata = '0;
      wstrb = '0;
      rsel = -1;
      {arready, awready, wready, rvalid, rlast, bvalid} = '0;
      rid = 0;
      bid = 0;
      rdata = '0;
      rresp = '0;
      bresp = '0;
    endfunction

    function bit idle();
      return reads.size() == 0 && aws.size() == 0 && bs.size() == 0 && wbeat == 0 && wlines.size() == 0;
    endfunction

    function void check_burst(string ch, int id, bit [39:0] addr, int len, int size, int burst);
      if (addr[5:0] != 0 || len != beats - 1 || size != $clog2(dw / 8) || burst != BURST_INCR)
        fail($sformatf("memory %s ID %0d: addr 0x%010h len %0d size %0d burst %0d is not one whole line", ch, id, addr,
                       len, size, burst));
    endfunction

    // Handshakes the home made at this edge
    function void observe_requests(bit arvalid, int arid, bit [39:0] araddr, int arlen, int arsize, int arburst,
                                   bit [2:0] arprot, bit [6:0] aruser, bit awvalid, int awid, bit [39:0] awaddr,
                                   int awlen, int awsize, int awburst, bit [2:0] awprot, bit [6:0] awuser,
                                   bit wvalid, beat_t wd, beat_be_t ws, bit wl);
      if (arvalid && arready) begin
        rd_t r;
        check_burst("AR", arid, araddr, arlen, arsize, arburst);
        foreach (reads[i]) if (reads[i].id == arid) fail($sformatf("memory AR ID %0d while one is outstanding", arid));
        r.id = arid;
        r.line = araddr[39:6];
        r.due = now + between(rd_min, rd_max);
        r.beat = 0;
        r.started = 0;
        reads.push_back(r);
        ar_count++;
        model.mem_ar(arid, araddr[39:6], aruser, arprot);
      end
      if (awvalid && awready) begin
        aw_t a;
        check_burst("AW", awid, awaddr, awlen, awsize, awburst);
        a.id = awid;
        a.line = awaddr[39:6];
        aws.push_back(a);
        aw_count++;
        model.mem_aw(awid, awaddr[39:6], awuser, awprot);
      end
      // AXI lets W beats come ahead of their AW, so whole lines wait here for their AW
      if (wvalid && wready) begin
        wdata |= line_t'(wd) << (wbeat * dw);
        wstrb |= lmask_t'(ws) << (wbeat * dw / 8);
        wbeat++;
        if (wl != (wbeat == beats)) fail($sformatf("memory W: WLAST %0d on beat %0d of a line", wl, wbeat - 1));
        if (wl || wbeat == beats) begin
          wlines.push_back('{data: wdata, strb: wstrb, cycle: now});
          wbeat = 0;
          wdata = '0;
          wstrb = '0;
        end
      end
      while (aws.size() != 0 && wlines.size() != 0) begin
        b_t b;
        mem.poke(aws[0].line, wlines[0].data, wlines[0].strb);
        model.mem_w(aws[0].id, wlines[0].data, wlines[0].strb, wlines[0].cycle);
        b.id = aws[0].id;
        b.resp = mem.write_err.exists(aws[0].line) ? mem.write_err[aws[0].line] : RESP_OKAY;
        b.due = now + between(wr_min, wr_max);
        bs.push_back(b);
        void'(aws.pop_front());
        void'(wlines.pop_front());
      end
    endfunction

    // Handshakes the slave made at this edge
    function void observe_responses(bit rready, bit bready);
      if (rvalid && rready) begin
        model.mem_r(rid, rresp[1], rlast);
        reads[rsel].beat++;
        if (rlast) begin
          last_rlast = now;
          reads.delete(rsel);
          rsel = -1;
        end
        rvalid = 0;
      end
      if (bvalid && bready) begin
        model.mem_b(bid, bresp[1]);
        void'(bs.pop_front());
        bvalid = 0;
      end
    endfunction

    function void step();
      arready = bp.ready();
      // Draw the ready even while AWREADY is held, so that the random sequence does not change
      awready = bp.ready() && !aw_hold;
      wready = bp.ready();

      // R keeps a beat until it is taken, and switches bursts between beats when interleaving
      if (!rvalid) begin
        if (rsel < 0 || interleave) begin
          int due[$];
          foreach (reads[i]) if (reads[i].due <= now) due.push_back(i);
          rsel = (due.size() == 0) ? -1 : due[$urandom % due.size()];
        end
        if (rsel >= 0 && bp.ready()) begin
          if (!reads[rsel].started) begin
            reads[rsel].data = mem.peek(reads[rsel].line);
            reads[rsel].started = 1;
          end
          rvalid = 1;
          rid = reads[rsel].id;
          rdata = beat_of(reads[rsel].data, reads[rsel].beat, dw);
          rresp = RESP_OKAY;
          if (mem.read_err.exists(reads[rsel].line) && reads[rsel].beat == int'(reads[rsel].line % beats))
            rresp = mem.read_err[reads[rsel].line];
          rlast = reads[rsel].beat == beats - 1;
        end
      end

      // B in order of the last W beats
      if (!bvalid && bs.size() != 0 && bs[0].due <= now && bp.ready()) begin
        bvalid = 1;
        bid = bs[0].id;
        bresp = bs[0].resp;
      end
    endfunction
  endclass

  // One request of a cache
  class clb_hn_creq;
    creq_op_e     op;
    laddr_t       line;
    bit [7:0]     txn;
    bit           sent;
    bit           done;
    int           rbeats;
    line_t        rbuf;
    bit           rerr;
    cache_state_e granted;
    int           dbid;
    bit           ack_due;
    line_t        wdata;
    lmask_t       wbe;
    longint       sent_cycle;
    longint       done_cycle;
    longint       last_data;
    bit           copy_data;
    longint       data_cycle;
  endclass

  // Behavioural cache on one cache port
  class clb_hn_cache;
    typedef struct {
      csnp_t  f;
      longint due;
    } snp_t;

    typedef struct {
      crsp_t  f;
      longint due;
    } rsp_t;

    typedef struct {
      cdat_t  f;
      line_t  data;
      lmask_t be;
      longint due;
    } dat_t;

    typedef struct {
      cdat_t  f;
      beat_t  data;
      longint due;
    } stray_t;

    int           idx;
    int           beats;
    int           dw;
    clb_hn_model  model;
    clb_hn_pressure bp;

    // Lines the random traffic uses
    laddr_t       lines[$];
    laddr_t       ns_lines[$];

    // Array state, eviction buffers and requests by line
    cache_state_e st[laddr_t];
    line_t        data[laddr_t];
    bit           evb[laddr_t];
    cache_state_e evb_st[laddr_t];
    line_t        evb_data[laddr_t];
    bit           evb_taken[laddr_t];
    clb_hn_creq   req_of[laddr_t];
    clb_hn_creq   by_txn[int];
    bit [7:0]     next_txn;
    int           rx_txn;

    // Flits waiting to leave
    clb_hn_creq   req_q[$];
    rsp_t         rsp_q[$];
    dat_t         dat_q[$];
    int           dat_beat;
    snp_t         snp_q[$];

    // Credits
    clb_hn_tx_credit cr_req;
    clb_hn_tx_credit cr_dat;
    clb_hn_tx_credit cr_rsp;
    clb_hn_rx_credit rx_rsp;
    clb_hn_rx_credit rx_dat;
    clb_hn_rx_credit rx_snp;
    int           rx_counts[3];

    // Random traffic
    bit           traffic;
    int           req_pct;
    int           max_out;
    int           ns_pct;
    int           clean_data_pct;
    int           answer_min;
    int           answer_max;
    longint       completed;
    longint       wait_max;
    longint       last_snoop;
    longint       read_done[$];
    longint       read_wait[$];

    // Flits a test makes up, which the model does not see
    creq_t        raw_req[$];
    crsp_t        raw_rsp[$];
    cdat_t        raw_dat[$];
    bit           o_raw;
    longint       raw_dat_cycle[$];
    int           raw_uncredited;
    clb_hn_creq   copy_of[int];

    // Snoop data sent after a SnpResp that announced none, as flits the model does not see. The line
    // starts stray_after edges after the response, and stray_after is -1 when no test asks for it.
    int           stray_after;
    int           stray_id;
    line_t        stray_line;
    stray_t       stray_q[$];
    bit           o_stray;
    int           stray_uncredited;

    // Flits presented this cycle
    bit           o_req_v;
    creq_t        o_req;
    bit           o_dat_v;
    cdat_t        o_dat;
    beat_t        o_dat_data;
    beat_be_t     o_dat_be;
    bit           o_rsp_v;
    crsp_t        o_rsp;
    bit           o_rsp_lcrd;
    bit           o_dat_lcrd;
    bit           o_snp_lcrd;

    function new(int i, int bpl, int data_w, clb_hn_model m, clb_hn_pressure p);
      idx = i;
      beats = bpl;
      dw = data_w;
      model = m;
      bp = p;
      cr_req = new($sformatf("cache %0d TXREQ", i), CPU_TXREQ_CREDITS);
      cr_dat = new($sformatf("cache %0d TXDAT", i), CPU_TXDAT_CREDITS);
      cr_rsp = new($sformatf("cache %0d TXRSP", i), CPU_TXRSP_CREDITS);
      rx_counts = '{4, 8, 4};
      rx_rsp = new($sformatf("cache %0d RXRSP", i), rx_counts[0], p);
      rx_dat = new($sformatf("cache %0d RXDAT", i), rx_counts[1], p);
      rx_snp = new($sformatf("cache %0d RXSNP", i), rx_counts[2], p);
      traffic = 0;
      req_pct = 20;
      max_out = 4;
      ns_pct = 0;
      clean_data_pct = 30;
      answer_min = 0;
      answer_max = 4;
      stray_uncredited = 0;
      reset();
    endfunction

    // Every line invalid after reset, and nothing in flight
    function void reset();
      st.delete();
      data.delete();
      evb.delete();
      evb_st.delete();
      evb_data.delete();
      evb_taken.delete();
      req_of.delete();
      by_txn.delete();
      copy_of.delete();
      req_q.delete();
      rsp_q.delete();
      dat_q.delete();
      snp_q.delete();
      stray_q.delete();
      stray_after = -1;
      stray_id = -1;
      dat_beat = 0;
      rx_txn = -1;
      cr_req.held = 0;
      cr_dat.held = 0;
      cr_rsp.held = 0;
      rx_rsp.reset(rx_counts[0]);
      rx_dat.reset(rx_counts[1]);
      rx_snp.reset(rx_counts[2]);
      {o_req_v, o_dat_v, o_rsp_v, o_rsp_lcrd, o_dat_lcrd, o_snp_lcrd} = '0;
    endfunction

    function void set_rx_counts(int rsp, int dat, int snp);
      rx_counts = '{rsp, dat, snp};
      rx_rsp.resize(rsp);
      rx_dat.resize(dat);
      rx_snp.resize(snp);
    endfunction

    function cache_state_e state(laddr_t l);
      return st.exists(l) ? st[l] : CS_I;
    endfunction

    function int outstanding();
      return by_txn.size();
    endfunction

    function bit idle();
      return by_txn.size() == 0 && req_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0 && snp_q.size() == 0 &&
             stray_q.size() == 0;
    endfunction

    function bit line_free(laddr_t l);
      return !req_of.exists(l) && !evb.exists(l);
    endfunction

    // Start a request; the caller checks that the line has none outstanding
    function clb_hn_creq issue(creq_op_e op, laddr_t l);
      clb_hn_creq q;
      int guard;
      q = new();
      q.op = op;
      q.line = l;
      guard = 0;
      while (by_txn.exists(next_txn) && guard < 256) begin
        next_txn++;
        guard++;
      end
      q.txn = next_txn++;
      by_txn[q.txn] = q;
      req_of[l] = q;
      case (op)
        CREQ_WRITE_BACK, CREQ_EVICT: begin
          evb[l] = 1;
          evb_st[l] = state(l);
          evb_data[l] = data.exists(l) ? data[l] : '0;
          evb_taken[l] = 0;
          st[l] = CS_I;
        end
        CREQ_WRITE_NO_SNOOP: begin
          q.wdata = random_line();
          q.wbe = random_mask(($urandom % 2) ? 100 : 50);
        end
        default: ;
      endcase
      req_q.push_back(q);
      return q;
    endfunction

    // Local store to a unique line
    function void store(laddr_t l);
      lmask_t m;
      m = random_mask(25);
      data[l] = merge(data[l], random_line(), m);
      st[l] = CS_UD;
    endfunction

    // One random step of the cache's own traffic
    function void random_action();
      laddr_t l;
      int pick;
      if (!traffic || ($urandom % 1000) >= req_pct * 10 || lines.size() == 0) return;
      if (ns_pct != 0 && ns_lines.size() != 0 && ($urandom % 100) < ns_pct) begin
        l = ns_lines[$urandom % ns_lines.size()];
        if (line_free(l) && outstanding() < max_out)
          void'(issue(($urandom % 2) ? CREQ_READ_NO_SNOOP : CREQ_WRITE_NO_SNOOP, l));
        return;
      end
      l = lines[$urandom % lines.size()];
      if (!line_free(l)) return;
      pick = $urandom % 100;
      case (state(l))
        CS_I: if (outstanding() < max_out) void'(issue((pick < 55) ? CREQ_READ_SHARED : CREQ_READ_UNIQUE, l));
        CS_SC: begin
          if (pick < 20) st[l] = CS_I;
          else if (outstanding() >= max_out) return;
          else if (pick < 55) void'(issue(CREQ_CLEAN_UNIQUE, l));
          else if (pick < 75) void'(issue(CREQ_READ_UNIQUE, l));
          else void'(issue(CREQ_EVICT, l));
        end
        CS_UC: begin
          if (pick < 50) store(l);
          else if (pick < 65) st[l] = CS_I;
          else if (outstanding() < max_out) void'(issue(CREQ_EVICT, l));
        end
        default: begin
          if (pick < 60) store(l);
          else if (outstanding() < max_out) void'(issue(CREQ_WRITE_BACK, l));
        end
      endcase
    endfunction

    // Flits from the home at this edge
    function void observe(bit rsp_v, chrsp_t rsp, bit dat_v, chdat_t dat, beat_t dat_data, bit snp_v, csnp_t snp,
                          bit req_lcrd, bit dat_lcrd, bit rsp_lcrd);
      if (req_lcrd) cr_req.grant();
      if (dat_lcrd) cr_dat.grant();
      if (rsp_lcrd) cr_rsp.grant();
      if (snp_v) take_snoop(snp);
      if (rsp_v) take_rsp(rsp);
      if (dat_v) take_dat(dat, dat_data);
    endfunction

    function void take_snoop(csnp_t f);
      rx_snp.receive();
      last_snoop = now;
      model.snoop(idx, f);
      if (req_of.exists(f.line) && req_of[f.line].ack_due)
        fail($sformatf("cache %0d: %s of line 0x%09h between the response and the CompAck of its own request", idx,
                       snp_name(f.op), f.line));
      foreach (snp_q[i])
        if (snp_q[i].f.line == f.line)
          fail($sformatf("cache %0d: second snoop of line 0x%09h while one is outstanding", idx, f.line));
      snp_q.push_back('{f: f, due: now + between(answer_min, answer_max)});
    endfunction

    function void take_rsp(chrsp_t f);
      clb_hn_creq q;
      rx_rsp.receive();
      model.cpu_rsp_out(idx, f);
      if (!by_txn.exists(f.txn_id)) return;
      q = by_txn[f.txn_id];
      if (f.kind == CHRSP_WRITE_GRANT) begin
        q.dbid = f.dbid;
        if (q.op == CREQ_WRITE_BACK) begin
          dat_q.push_back('{f: '{kind: CDAT_WRITE, id: f.dbid, beat: 0, last: 0, dirty: 0,
                                 cancel: evb_taken[q.line]}, data: evb_data[q.line], be: ALL_BYTES, due: now});
          evb.delete(q.line);
          if (q.copy_data) copy_of[f.dbid] = q;
        end else if (q.op == CREQ_WRITE_NO_SNOOP) begin
          dat_q.push_back('{f: '{kind: CDAT_WRITE, id: f.dbid, beat: 0, last: 0, dirty: 0, cancel: 0},
                            data: q.wdata, be: q.wbe, due: now});
          if (q.copy_data) copy_of[f.dbid] = q;
        end
        return;
      end
      q.dbid = f.dbid;
      case (q.op)
        CREQ_CLEAN_UNIQUE: begin
          if (state(q.line) != CS_SC)
            fail($sformatf("cache %0d: Comp without data for CleanUnique of line 0x%09h, whose copy is %s", idx,
                           q.line, state_name(state(q.line))));
          else st[q.line] = CS_UC;
          ack_later(q);
        end
        CREQ_WRITE_NO_SNOOP: ack_later(q);
        CREQ_EVICT: begin
          evb.delete(q.line);
          finish(q);
        end
        default: finish(q);
      endcase
    endfunction

    function void take_dat(chdat_t f, beat_t d);
      clb_hn_creq q;
      rx_dat.receive();
      model.cpu_dat_out(idx, f, line_t'(d & ((dw == 256) ? '1 : ((beat_t'(1) << dw) - 1))));
      if (rx_txn >= 0 && f.txn_id != rx_txn)
        fail($sformatf("cache %0d: CompData of txn 0x%02h inside the line of txn 0x%02h", idx, f.txn_id, rx_txn));
      rx_txn = f.last ? -1 : f.txn_id;
      if (!by_txn.exists(f.txn_id)) return;
      q = by_txn[f.txn_id];
      if (q.rbeats < beats) q.rbuf |= line_t'(d) << (q.rbeats * dw);
      q.rbeats++;
      q.rerr |= f.err;
      q.dbid = f.dbid;
      q.granted = cache_state_e'(f.state);
      if (!f.last) return;
      q.last_data = now;

      // Install the line; a line read with an error is dropped at once, which a clean line allows
      if (q.op != CREQ_READ_NO_SNOOP) begin
        if (q.rerr && q.granted != CS_UD) begin
          st[q.line] = CS_I;
        end else begin
          st[q.line] = q.granted;
          data[q.line] = q.rbuf;
        end
      end
      ack_later(q);
    endfunction

    function void ack_later(clb_hn_creq q);
      q.ack_due = 1;
      rsp_q.push_back('{f: '{kind: CRSP_COMP_ACK, id: q.dbid, state: CS_I, data: 0},
                        due: now + between(answer_min, answer_max)});
    endfunction

    function void finish(clb_hn_creq q);
      q.done = 1;
      q.done_cycle = now;
      if (now - q.sent_cycle > wait_max) wait_max = now - q.sent_cycle;
      completed++;
      if (q.op inside {CREQ_READ_SHARED, CREQ_READ_UNIQUE, CREQ_CLEAN_UNIQUE}) begin
        read_done.push_back(now);
        read_wait.push_back(now - q.sent_cycle);
      end
      by_txn.delete(q.txn);
      if (req_of.exists(q.line) && req_of[q.line] == q) req_of.delete(q.line);
    endfunction

    function int done_in(longint from, longint to);
      int n;
      n = 0;
      foreach (read_done[i]) if (read_done[i] >= from && read_done[i] < to) n++;
      return n;
    endfunction

    // Answer a snoop from the eviction buffer or the array, as the line is at this moment
    function void answer(csnp_t f);
      cache_state_e s;
      cache_state_e after;
      line_t d;
      bit give;
      bit dirty;
      bit in_evb;
      in_evb = evb.exists(f.line);
      s = in_evb ? evb_st[f.line] : state(f.line);
      d = in_evb ? evb_data[f.line] : (data.exists(f.line) ? data[f.line] : '0);
      dirty = s == CS_UD;
      give = dirty || (s == CS_UC && ($urandom % 100) < clean_data_pct);
      case (f.op)
        SNP_ONCE: after = s;
        SNP_SHARED: after = (s == CS_I) ? CS_I : CS_SC;
        default: after = CS_I;
      endcase
      if (in_evb) begin
        evb_st[f.line] = after;
        if (f.op != SNP_ONCE) evb_taken[f.line] = 1;
      end else begin
        st[f.line] = after;
      end
      rsp_q.push_back('{f: '{kind: CRSP_SNP_RESP, id: f.txn_id, state: after, data: give}, due: now});
      if (!give && stray_after >= 0) begin
        stray_id = f.txn_id;
        stray_line = ~d;
      end
      if (give)
        dat_q.push_back('{f: '{kind: CDAT_SNOOP, id: f.txn_id, beat: 0, last: 0, dirty: dirty, cancel: 0}, data: d,
                          be: ALL_BYTES, due: now});
    endfunction

    // Decide the flits of the next cycle
    function void step();
      o_req_v = 0;
      o_dat_v = 0;
      o_rsp_v = 0;
      o_stray = 0;

      o_raw = 0;
      if (raw_req.size() != 0 || raw_rsp.size() != 0 || raw_dat.size() != 0) begin
        present_raw();
        o_rsp_lcrd = rx_rsp.pulse();
        o_dat_lcrd = rx_dat.pulse();
        o_snp_lcrd = rx_snp.pulse();
        return;
      end
      if (snp_q.size() != 0 && snp_q[0].due <= now) answer(snp_q.pop_front().f);
      random_action();

      if (req_q.size() != 0 && cr_req.held != 0) begin
        clb_hn_creq q;
        q = req_q.pop_front();
        cr_req.take();
        o_req_v = 1;
        o_req.op = q.op;
        o_req.txn_id = q.txn;
        o_req.line = q.line;
        o_req.tag = 3'(q.line % 2);
        o_req.non_secure = q.line[1];
        q.sent = 1;
        q.sent_cycle = now + 1;
      end

      // Snoop responses and CompAcks by due cycle, never behind the cache's own requests
      if (cr_rsp.held != 0) begin
        foreach (rsp_q[i]) begin
          if (rsp_q[i].due <= now) begin
            o_rsp_v = 1;
            o_rsp = rsp_q[i].f;
            cr_rsp.take();
            rsp_q.delete(i);
            break;
          end
        end
      end
      if (o_rsp_v && o_rsp.kind == CRSP_SNP_RESP && !o_rsp.data && stray_after >= 0 && int'(o_rsp.id) == stray_id)
        queue_stray();

      // Stray snoop data between lines, then data lines whole, one beat a cycle
      if (stray_q.size() != 0 && stray_q[0].due <= now && dat_beat == 0) begin
        stray_t s;
        s = stray_q.pop_front();
        o_dat_v = 1;
        o_stray = 1;
        o_dat = s.f;
        o_dat_data = s.data;
        o_dat_be = '1;
        if (cr_dat.held != 0) cr_dat.take();
        else stray_uncredited++;
      end else if (dat_q.size() != 0 && dat_q[0].due <= now && cr_dat.held != 0 && bp.delay() == 0) begin
        o_dat_v = 1;
        o_dat = dat_q[0].f;
        o_dat.beat = BEAT_NUM_W'(dat_beat);
        o_dat.last = dat_beat == beats - 1;
        o_dat_data = beat_of(dat_q[0].data, dat_beat, dw);
        o_dat_be = be_of(dat_q[0].be, dat_beat, dw);
        cr_dat.take();
        dat_beat++;
        if (dat_beat == beats) begin
          if (dat_q[0].f.kind == CDAT_WRITE && copy_of.exists(dat_q[0].f.id)) queue_copy(dat_q[0].f.id);
          void'(dat_q.pop_front());
          dat_beat = 0;
        end
      end

      o_rsp_lcrd = rx_rsp.pulse();
      o_dat_lcrd = rx_dat.pulse();
      o_snp_lcrd = rx_snp.pulse();
    endfunction

    // A line of snoop data for the snoop just answered without data, the first beat stray_after edges
    // after the response. The bytes are the inverse of the cache's copy and the line is marked dirty, so
    // a beat that the home took would show in memory or in the data it returns.
    function void queue_stray();
      for (int b = 0; b < beats; b++)
        stray_q.push_back('{f: '{kind: CDAT_SNOOP, id: DBID_W'(stray_id), beat: BEAT_NUM_W'(b), last: b == beats - 1,
                                 dirty: 1, cancel: 0},
                            data: beat_of(stray_line, b, dw), due: now + stray_after + b});
      stray_after = -1;
    endfunction

    // Send a write's line again right behind it, as flits the model does not see
    function void queue_copy(int dbid);
      copy_of[dbid].data_cycle = now + 1;
      for (int b = 0; b < beats; b++)
        raw_dat.push_back('{kind: CDAT_WRITE, id: DBID_W'(dbid), beat: BEAT_NUM_W'(b), last: b == beats - 1, dirty: 0,
                            cancel: 0});
      copy_of.delete(dbid);
    endfunction

    // A made-up flit takes a credit when the cache holds one, and goes without one otherwise
    function void present_raw();
      o_raw = 1;
      if (raw_req.size() != 0) begin
        o_req_v = 1;
        o_req = raw_req.pop_front();
        if (cr_req.held != 0) cr_req.take();
      end else if (raw_rsp.size() != 0) begin
        o_rsp_v = 1;
        o_rsp = raw_rsp.pop_front();
        if (cr_rsp.held != 0) cr_rsp.take();
      end else begin
        o_dat_v = 1;
        o_dat = raw_dat.pop_front();
        o_dat_data = '0;
        o_dat_be = '1;
        raw_dat_cycle.push_back(now + 1);
        if (cr_dat.held != 0) cr_dat.take();
        else raw_uncredited++;
      end
    endfunction

    // Tell the model what this cache presented in the cycle that just ended
    function void commit();
      if (o_raw) return;
      if (o_req_v) model.cpu_request(idx, o_req);
      if (o_dat_v && !o_stray) model.cpu_data(idx, o_dat, line_t'(o_dat_data), lmask_t'(o_dat_be));
      if (o_rsp_v) begin
        model.cpu_rsp_in(idx, o_rsp);
        if (o_rsp.kind == CRSP_COMP_ACK) begin
          foreach (by_txn[t]) begin
            if (by_txn[t].ack_due && by_txn[t].dbid == o_rsp.id) begin
              finish(by_txn[t]);
              break;
            end
          end
        end
      end
    endfunction

    // Give up every line: WriteBack for dirty ones, Evict for clean ones, so that the snoop filter ends empty
    function int flush_step();
      int left;
      left = 0;
      foreach (st[l]) begin
        if (st[l] == CS_I) continue;
        left++;
        if (!line_free(l) || outstanding() >= max_out) continue;
        if (st[l] == CS_UD) void'(issue(CREQ_WRITE_BACK, l));
        else void'(issue(CREQ_EVICT, l));
      end
      return left;
    endfunction
  endclass

  // One request of an I/O requester
  class clb_hn_ioreq;
    req_op_e  op;
    laddr_t   line;
    line_t    wdata;
    lmask_t   wbe;
    int       chain;
    bit [2:0] tag;
    bit [2:0] master;
    bit       ns;
    bit       allow_retry;
    bit [7:0] txn;
    bit       sent;
    int       dbid;
    bit       comp;
    bit       ack_queued;
    bit       done;
    int       rbeats;
    line_t    rdata;
    bit       rerr;
    longint   sent_cycle;
    longint   grant_cycle;
    longint   first_data;
    longint   last_data;
    longint   done_cycle;
    copy_when_e copy;
    longint   data_cycle;
    longint   comp_cycle;
    longint   copy_cycle;
  endclass

  // I/O requester on one I/O port, the master side of the bridge's link
  class clb_hn_io;
    typedef struct {
      clb_hn_ioreq q;
      longint      due;
    } ack_t;

    int           idx;
    int           beats;
    int           dw;
    clb_hn_model  model;
    clb_hn_pressure bp;

    clb_hn_ioreq  send_q[$];
    clb_hn_ioreq  live[int];
    clb_hn_ioreq  chains[int][$];
    clb_hn_ioreq  dat_q[$];
    int           dat_beat;
    ack_t         ack_q[$];
    int           rx_txn;
    int           next_read;
    int           next_write;
    int           ack_min;
    int           ack_max;
    longint       completed;

    clb_hn_tx_credit cr_req;
    clb_hn_tx_credit cr_dat;
    clb_hn_tx_credit cr_rsp;
    clb_hn_rx_credit rx_rsp[RSP_LANES];
    clb_hn_rx_credit rx_dat;

    typedef struct {
      txdat_t      f;
      beat_t       data;
      beat_be_t    be;
      clb_hn_ioreq q;
    } raw_dat_t;

    txreq_t       raw_req[$];
    txrsp_t       raw_rsp[$];
    raw_dat_t     raw_dat[$];
    bit           o_raw;
    int           raw_uncredited;

    bit           o_req_v;
    txreq_t       o_req;
    bit           o_dat_v;
    txdat_t       o_dat;
    beat_t        o_dat_data;
    beat_be_t     o_dat_be;
    bit           o_rsp_v;
    txrsp_t       o_rsp;
    bit [RSP_LANES-1:0] o_rsp_lcrd;
    bit           o_dat_lcrd;

    function new(int i, int bpl, int data_w, clb_hn_model m, clb_hn_pressure p);
      idx = i;
      beats = bpl;
      dw = data_w;
      model = m;
      bp = p;
      cr_req = new($sformatf("I/O %0d TXREQ", i), IO_TXREQ_CREDITS);
      cr_dat = new($sformatf("I/O %0d TXDAT", i), IO_TXDAT_CREDITS);
      cr_rsp = new($sformatf("I/O %0d TXRSP", i), IO_TXRSP_CREDITS);
      rx_rsp[0] = new($sformatf("I/O %0d RXRSP lane 0", i), RXRSP_CREDITS, p);
      rx_rsp[1] = new($sformatf("I/O %0d RXRSP lane 1", i), RXRSP_CREDITS, p);
      rx_dat = new($sformatf("I/O %0d RXDAT", i), RXDAT_CREDITS, p);
      ack_min = 0;
      ack_max = 3;
      reset();
    endfunction

    function void reset();
      send_q.delete();
      live.delete();
      chains.delete();
      dat_q.delete();
      ack_q.delete();
      dat_beat = 0;
      rx_txn = -1;
      next_read = 0;
      next_write = 0;
      cr_req.held = 0;
      cr_dat.held = 0;
      cr_rsp.held = 0;
      raw_dat.delete();
      rx_rsp[0].reset(RXRSP_CREDITS);
      rx_rsp[1].reset(RXRSP_CREDITS);
      rx_dat.reset(RXDAT_CREDITS);
      {o_req_v, o_dat_v, o_rsp_v, o_rsp_lcrd, o_dat_lcrd} = '0;
    endfunction

    function bit idle();
      return send_q.size() == 0 && live.size() == 0;
    endfunction

    function int outstanding();
      return send_q.size() + live.size();
    endfunction

    // Queue a request; chain is -1 for a write outside any chain
    function clb_hn_ioreq push(req_op_e op, laddr_t l, line_t d = '0, lmask_t be = '0, int chain = -1);
      clb_hn_ioreq q;
      q = new();
      q.op = op;
      q.line = l;
      q.wdata = d;
      q.wbe = (op == OP_WRITE_UNIQUE_FULL) ? ALL_BYTES : be;
      q.chain = op_is_write(op) ? chain : -1;
      q.tag = 3'($urandom);
      q.master = 3'(idx * 2 + l % 2);
      q.ns = l[0];
      q.allow_retry = ($urandom % 4) != 0;
      send_q.push_back(q);
      if (q.chain >= 0) chains[q.chain].push_back(q);
      return q;
    endfunction

    function bit [7:0] take_txn(bit write);
      int guard;
      int n;
      guard = 0;
      do begin
        n = write ? next_write : next_read;
        if (write) next_write = (next_write + 1) % 128;
        else next_read = (next_read + 1) % 128;
        guard++;
      end while (live.exists({write, 7'(n)}) && guard < 200);
      return {write, 7'(n)};
    endfunction

    function void observe(bit [RSP_LANES-1:0] rsp_v, rxrsp_t rsp[RSP_LANES], bit dat_v, rxdat_t dat, beat_t dat_data,
                          bit req_lcrd, bit dat_lcrd, bit rsp_lcrd);
      if (req_lcrd) cr_req.grant();
      if (dat_lcrd) cr_dat.grant();
      if (rsp_lcrd) cr_rsp.grant();
      for (int lane = 0; lane < RSP_LANES; lane++) if (rsp_v[lane]) take_rsp(lane, rsp[lane]);
      if (dat_v) take_dat(dat, dat_data);
    endfunction

    function void take_rsp(int lane, rxrsp_t f);
      clb_hn_ioreq q;
      rx_rsp[lane].receive();
      model.io_rsp_out(idx, f);
      if (!live.exists(f.txn_id)) return;
      q = live[f.txn_id];
      if (f.kind == RSP_WRITE_GRANT) begin
        q.dbid = f.dbid;
        q.grant_cycle = now;
        dat_q.push_back(q);
      end else if (f.kind == RSP_COMP) begin
        q.comp = 1;
        q.comp_cycle = now;
        if (q.copy == COPY_AFTER_COMP) queue_copy(q);
        release_acks();
      end
    endfunction

    // Send a write's line again with its bytes inverted, as flits the model does not see
    function void queue_copy(clb_hn_ioreq q);
      for (int b = 0; b < beats; b++) begin
        raw_dat_t r;
        r.f.dbid = DBID_W'(q.dbid);
        r.f.beat = BEAT_NUM_W'(b);
        r.f.last = b == beats - 1;
        r.data = beat_of(~q.wdata, b, dw);
        r.be = be_of(q.wbe, b, dw);
        r.q = q;
        raw_dat.push_back(r);
      end
    endfunction

    // CompAck after Comp, in chain order for chained writes
    function void release_acks();
      foreach (live[t]) begin
        clb_hn_ioreq q;
        q = live[t];
        if (q.comp && !q.ack_queued && q.chain < 0) begin
          q.ack_queued = 1;
          ack_q.push_back('{q: q, due: now + between(ack_min, ack_max)});
        end
      end
      foreach (chains[c]) begin
        while (chains[c].size() != 0 && chains[c][0].comp) begin
          chains[c][0].ack_queued = 1;
          ack_q.push_back('{q: chains[c][0], due: now + between(ack_min, ack_max)});
          void'(chains[c].pop_front());
        end
      end
    endfunction

    function void take_dat(rxdat_t f, beat_t d);
      clb_hn_ioreq q;
      rx_dat.receive();
      model.io_dat_out(idx, f, line_t'(d & ((dw == 256) ? '1 : ((beat_t'(1) << dw) - 1))));
      if (rx_txn >= 0 && f.txn_id != rx_txn)
        fail($sformatf("I/O %0d: read data of txn 0x%02h inside the line of txn 0x%02h", idx, f.txn_id, rx_txn));
      rx_txn = f.last ? -1 : f.txn_id;
      if (!live.exists(f.txn_id)) return;
      q = live[f.txn_id];
      if (q.rbeats == 0) q.first_data = now;
      if (q.rbeats < beats) q.rdata |= line_t'(d) << (q.rbeats * dw);
      q.rbeats++;
      q.rerr |= f.err;
      if (f.last) begin
        q.last_data = now;
        done(q);
      end
    endfunction

    function void done(clb_hn_ioreq q);
      q.done = 1;
      q.done_cycle = now;
      completed++;
      live.delete(q.txn);
    endfunction

    function void step();
      o_req_v = 0;
      o_dat_v = 0;
      o_rsp_v = 0;
      o_raw = 0;

      // A made-up flit takes a credit when the port holds one, and goes without one otherwise
      if (raw_req.size() != 0 || raw_rsp.size() != 0 || raw_dat.size() != 0) begin
        o_raw = 1;
        if (raw_req.size() != 0) begin
          o_req_v = 1;
          o_req = raw_req.pop_front();
          if (cr_req.held != 0) cr_req.take();
        end else if (raw_rsp.size() != 0) begin
          o_rsp_v = 1;
          o_rsp = raw_rsp.pop_front();
          if (cr_rsp.held != 0) cr_rsp.take();
        end else begin
          raw_dat_t r;
          r = raw_dat.pop_front();
          o_dat_v = 1;
          o_dat = r.f;
          o_dat_data = r.data;
          o_dat_be = r.be;
          if (r.f.beat == 0) r.q.copy_cycle = now + 1;
          if (cr_dat.held != 0) cr_dat.take();
          else raw_uncredited++;
        end
        o_rsp_lcrd[0] = rx_rsp[0].pulse();
        o_rsp_lcrd[1] = rx_rsp[1].pulse();
        o_dat_lcrd = rx_dat.pulse();
        return;
      end

      if (send_q.size() != 0 && cr_req.held != 0) begin
        clb_hn_ioreq q;
        q = send_q.pop_front();
        q.txn = take_txn(op_is_write(q.op));
        live[q.txn] = q;
        cr_req.take();
        o_req_v = 1;
        o_req.op = q.op;
        o_req.txn_id = q.txn;
        o_req.line = q.line;
        o_req.tag = q.tag;
        o_req.master = q.master;
        o_req.non_secure = q.ns;
        o_req.allow_retry = q.allow_retry;
        q.sent = 1;
        q.sent_cycle = now + 1;
      end

      if (dat_q.size() != 0 && cr_dat.held != 0 && bp.delay() == 0) begin
        o_dat_v = 1;
        o_dat.dbid = DBID_W'(dat_q[0].dbid);
        o_dat.beat = BEAT_NUM_W'(dat_beat);
        o_dat.last = dat_beat == beats - 1;
        o_dat_data = beat_of(dat_q[0].wdata, dat_beat, dw);
        o_dat_be = be_of(dat_q[0].wbe, dat_beat, dw);
        cr_dat.take();
        dat_beat++;
        if (dat_beat == beats) begin
          dat_q[0].data_cycle = now + 1;
          if (dat_q[0].copy == COPY_AFTER_DATA) queue_copy(dat_q[0]);
          void'(dat_q.pop_front());
          dat_beat = 0;
        end
      end

      if (ack_q.size() != 0 && ack_q[0].due <= now && cr_rsp.held != 0) begin
        clb_hn_ioreq q;
        q = ack_q.pop_front().q;
        o_rsp_v = 1;
        o_rsp.dbid = DBID_W'(q.dbid);
        cr_rsp.take();
        done(q);
      end

      o_rsp_lcrd[0] = rx_rsp[0].pulse();
      o_rsp_lcrd[1] = rx_rsp[1].pulse();
      o_dat_lcrd = rx_dat.pulse();
    endfunction

    function void commit();
      if (o_raw) return;
      if (o_req_v) model.io_request(idx, o_req);
      if (o_dat_v) model.io_data(idx, o_dat, line_t'(o_dat_data), lmask_t'(o_dat_be));
      if (o_rsp_v) model.io_ack(idx, o_rsp);
    endfunction
  endclass

  // Single writer and one clean value per line, over every cache and eviction buffer
  function automatic void check_lines(clb_hn_cache caches[$], clb_hn_model model, laddr_t lines[$]);
    foreach (lines[i]) begin
      laddr_t l;
      int uniq;
      int valid;
      bit have_clean;
      line_t clean;
      l = lines[i];
      uniq = 0;
      valid = 0;
      have_clean = 0;
      foreach (caches[c]) begin
        cache_state_e s[2];
        line_t d[2];
        s[0] = caches[c].state(l);
        d[0] = caches[c].data.exists(l) ? caches[c].data[l] : '0;
        s[1] = caches[c].evb.exists(l) ? caches[c].evb_st[l] : CS_I;
        d[1] = caches[c].evb.exists(l) ? caches[c].evb_data[l] : '0;
        for (int k = 0; k < 2; k++) begin
          if (s[k] == CS_I) continue;
          valid++;
          if (s[k] inside {CS_UC, CS_UD}) uniq++;
          if (s[k] inside {CS_SC, CS_UC}) begin
            if (have_clean && d[k] != clean)
              fail($sformatf("line 0x%09h: clean copies differ (cache %0d %s)", l, c, state_name(s[k])));
            have_clean = 1;
            clean = d[k];
          end
        end
      end
      if (uniq > 1 || (uniq == 1 && valid > 1))
        fail($sformatf("line 0x%09h: %0d caches hold it, %0d of them unique", l, valid, uniq));
      if (have_clean && !model.cur.exists(l) && clean != model.image(l))
        fail($sformatf("line 0x%09h: a clean copy differs from memory: %s", l,
                       model.first_diff(clean, model.image(l), '1)));
    end
  endfunction

endpackage

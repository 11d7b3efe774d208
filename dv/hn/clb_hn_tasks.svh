// Home node testbench tasks

  // Register offsets
  localparam bit [11:0] REG_CTRL = 12'h000;
  localparam bit [11:0] REG_STATUS = 12'h004;
  localparam bit [11:0] REG_ERR_INFO = 12'h008;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h00C;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h010;
  localparam bit [11:0] REG_SNP_COUNT = 12'h014;
  localparam bit [11:0] REG_SF_EVICT_COUNT = 12'h018;
  localparam bit [11:0] REG_PARK_COUNT = 12'h01C;

  // STATUS bits the build has
  localparam bit [31:0] STATUS_ERR_BITS = 32'h2 | (((32'h1 << NUM_IO) - 1) << 8) | (((32'h1 << NUM_CPU) - 1) << 12);

  bit expect_mem_err;

  // Partners and models
  function automatic void build_env();
    mem = new();
    model = new(mem, BEATS, NUM_CPU, NUM_IO, NUM_HT);
    bp = new();
    slave = new(mem, model, bp, BEATS, DATA_W);
    for (int c = 0; c < NUM_CPU; c++) begin
      clb_hn_cache k;
      k = new(c, BEATS, DATA_W, model, bp);
      caches.push_back(k);
    end
    for (int p = 0; p < NUM_IO; p++) begin
      clb_hn_io k;
      k = new(p, BEATS, DATA_W, model, bp);
      ios.push_back(k);
    end
  endfunction

  // A line of a given snoop filter set
  function automatic laddr_t line_in_set(int set, int index);
    return laddr_t'(64'h40_0000) + laddr_t'(index) * laddr_t'(SF_SETS) + laddr_t'(set);
  endfunction

  function automatic void watch(laddr_t l);
    foreach (watched[i]) if (watched[i] == l) return;
    watched.push_back(l);
  endfunction

  // Wait for every partner's first TXREQ credit; the sweep holds them back
  task automatic wait_ready();
    longint start;
    bit all;
    start = cycle;
    do begin
      @(negedge clk);
      all = 1;
      foreach (caches[c]) if (caches[c].cr_req.held == 0) all = 0;
      foreach (ios[p]) if (ios[p].cr_req.held == 0) all = 0;
    end while (!all && cycle - start < SF_SETS + 400);
    if (!all) tb_error($sformatf("no TXREQ credit on some port %0d cycles after reset", cycle - reset_end));
    else $display("[%0d] link credits %0d cycles after reset", cycle, first_credit - reset_end);

    // Every channel gets the home's full count, one pulse a cycle
    repeat (16) @(negedge clk);
    foreach (caches[c])
      if (caches[c].idle() && (caches[c].cr_req.held != CPU_TXREQ_CREDITS || caches[c].cr_dat.held != CPU_TXDAT_CREDITS ||
                               caches[c].cr_rsp.held != CPU_TXRSP_CREDITS))
        tb_error($sformatf("cache %0d holds %0d/%0d/%0d credits after reset, expected %0d/%0d/%0d", c,
                           caches[c].cr_req.held, caches[c].cr_dat.held, caches[c].cr_rsp.held, CPU_TXREQ_CREDITS,
                           CPU_TXDAT_CREDITS, CPU_TXRSP_CREDITS));
    foreach (ios[p])
      if (ios[p].idle() && (ios[p].cr_req.held != IO_TXREQ_CREDITS || ios[p].cr_dat.held != IO_TXDAT_CREDITS ||
                            ios[p].cr_rsp.held != IO_TXRSP_CREDITS))
        tb_error($sformatf("I/O %0d holds %0d/%0d/%0d credits after reset, expected %0d/%0d/%0d", p, ios[p].cr_req.held,
                           ios[p].cr_dat.held, ios[p].cr_rsp.held, IO_TXREQ_CREDITS, IO_TXDAT_CREDITS, IO_TXRSP_CREDITS));
  endtask

  // APB
  task automatic apb_read(input bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit slverr;
    bit timeout;
    u_apb.transfer(0, addr, 32'h0, 4'h0, 3'b000, data, slverr, timeout);
    if (timeout) tb_error($sformatf("APB read of 0x%03h never completed", addr));
    else if (slverr != expect_err) tb_error($sformatf("APB read of 0x%03h: PSLVERR %0d", addr, slverr));
  endtask

  task automatic apb_write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hf,
                           input bit expect_err = 0);
    bit [31:0] rdata;
    bit slverr;
    bit timeout;
    u_apb.transfer(1, addr, data, strb, 3'b000, rdata, slverr, timeout);
    if (timeout) tb_error($sformatf("APB write of 0x%03h never completed", addr));
    else if (slverr != expect_err) tb_error($sformatf("APB write of 0x%03h: PSLVERR %0d", addr, slverr));
  endtask

  task automatic expect_reg(input bit [11:0] addr, input bit [31:0] value, input string what,
                            input bit [31:0] mask = 32'hffff_ffff);
    bit [31:0] got;
    apb_read(addr, got);
    if ((got & mask) != (value & mask)) tb_error($sformatf("%s: read 0x%08h, expected 0x%08h", what, got & mask,
                                                           value & mask));
  endtask

  // One request of a cache, waited for
  task automatic cache_do(input int c, input creq_op_e op, input laddr_t l, output clb_hn_creq q,
                          input int limit = 20000);
    longint start;
    start = cycle;
    watch(l);
    while (!caches[c].line_free(l) && cycle - start < limit) @(negedge clk);
    q = caches[c].issue(op, l);
    while (!q.done && cycle - start < limit) @(negedge clk);
    if (!q.done) tb_error($sformatf("cache %0d request %0d to line 0x%09h not done after %0d cycles", c, op, l, limit));
  endtask

  task automatic cache_op(input int c, input creq_op_e op, input laddr_t l);
    clb_hn_creq q;
    cache_do(c, op, l, q);
  endtask

  // One request of an I/O port, waited for
  task automatic io_do(input int p, input req_op_e op, input laddr_t l, output clb_hn_ioreq q,
                       input line_t d = '0, input lmask_t be = '0, input int limit = 20000);
    longint start;
    start = cycle;
    if (!(op inside {OP_READ_NO_SNOOP, OP_WRITE_NO_SNOOP})) watch(l);
    q = ios[p].push(op, l, d, be);
    while (!q.done && cycle - start < limit) @(negedge clk);
    if (!q.done) tb_error($sformatf("I/O %0d request %0d to line 0x%09h not done after %0d cycles", p, op, l, limit));
  endtask

  task automatic wait_io(input clb_hn_ioreq q, input int limit = 20000);
    longint start;
    start = cycle;
    while (!q.done && cycle - start < limit) @(negedge clk);
    if (!q.done) tb_error($sformatf("I/O request to line 0x%09h not done after %0d cycles", q.line, limit));
  endtask

  task automatic wait_creq(input clb_hn_creq q, input int limit = 20000);
    longint start;
    start = cycle;
    while (!q.done && cycle - start < limit) @(negedge clk);
    if (!q.done) tb_error($sformatf("cache request to line 0x%09h not done after %0d cycles", q.line, limit));
  endtask

  function automatic bit all_idle();
    foreach (caches[c]) if (!caches[c].idle()) return 0;
    foreach (ios[p]) if (!ios[p].idle()) return 0;
    return slave.idle();
  endfunction

  // Stop the random traffic and wait until nothing is in flight. The home may still hold a memory write
  // after its requester is done, so the wait also covers every transaction the model sees open.
  task automatic drain(input int limit = 100000);
    longint start;
    int quiet;
    start = cycle;
    foreach (caches[c]) caches[c].traffic = 0;
    while (!all_idle() && cycle - start < limit) @(negedge clk);
    // An eviction queued behind another transaction on its victim line may start after every request is done
    start = cycle;
    quiet = 0;
    while (quiet < 64 && cycle - start < 4000) begin
      @(negedge clk);
      quiet = (all_idle() && model.open_heads() == 0) ? quiet + 1 : 0;
    end
    if (!all_idle()) begin
      tb_error($sformatf("traffic still in flight %0d cycles after it stopped", limit));
      report_state();
    end
  endtask

  // Give up every cached line, then wait for the WriteBacks
  task automatic flush(input int limit = 100000);
    longint start;
    int left;
    start = cycle;
    do begin
      left = 0;
      foreach (caches[c]) left += caches[c].flush_step();
      @(negedge clk);
    end while (left != 0 && cycle - start < limit);
    drain(limit);
  endtask

  // Read every watched line back through ReadOnce
  task automatic read_back();
    clb_hn_ioreq qs[$];
    foreach (watched[i]) qs.push_back(ios[i % NUM_IO].push(OP_READ_ONCE, watched[i]));
    foreach (qs[i]) wait_io(qs[i]);
  endtask

  // Memory against the model's image
  task automatic check_memory();
    int bad;
    model.settle(1);
    bad = 0;
    foreach (model.img[l]) begin
      if (mem.peek(l) != model.img[l]) begin
        bad++;
        if (bad <= 8)
          tb_error($sformatf("memory line 0x%09h: %s", l, model.first_diff(mem.peek(l), model.img[l], '1)));
      end
    end
    $display("[%0d] memory image checked over %0d lines, %0d differ", cycle, model.img.size(), bad);
  endtask

  // Counters and error bits against the model
  task automatic check_registers();
    bit [31:0] status;
    repeat (8) @(negedge clk);
    expect_reg(REG_SNP_COUNT, 32'(model.snoops), "SNP_COUNT");
    apb_read(REG_SF_EVICT_COUNT, status);
    if (status < 32'(model.sf_evictions) || status > 32'(model.sf_evictions + model.sf_evictions_maybe))
      tb_error($sformatf("SF_EVICT_COUNT %0d, expected %0d to %0d", status, model.sf_evictions,
                         model.sf_evictions + model.sf_evictions_maybe));
    if (model.sf_evictions_maybe != 0)
      $display("[%0d] SF_EVICT_COUNT %0d: %0d evictions seen, and %0d more that a reused tracker hides", cycle, status,
               model.sf_evictions, model.sf_evictions_maybe);
    apb_read(REG_STATUS, status);
    if (!status[0]) tb_error("STATUS.SWEEP_DONE clear");
    if ((status & STATUS_ERR_BITS & ~(expect_mem_err ? 32'h2 : 32'h0)) != 0)
      tb_error($sformatf("STATUS 0x%08h shows an error the test did not make", status));
  endtask

  task automatic finish_test(input bit readback = 1);
    drain();
    flush();
    if (readback) begin
      read_back();
      drain();
    end
    check_memory();
    check_registers();
  endtask

  // Reset of the whole system; the partners are reset with the home
  task automatic system_reset(input int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    model.reset();
    model.resync_memory();
    first_credit = -1;
  endtask

  task automatic release_reset();
    rst_n = 1'b1;
    reset_end = cycle;
  endtask

  // Random I/O traffic on the watched lines and on non-snooped lines
  int io_traffic_pct;
  int io_chain_pct;
  int io_max_out;
  bit io_traffic_on;
  laddr_t io_lines[$];
  laddr_t ns_lines[$];

  task automatic io_traffic();
    int chain_id;
    chain_id = 0;
    while (io_traffic_on) begin
      @(negedge clk);
      if (!io_traffic_on) break;
      foreach (ios[p]) begin
        int pick;
        laddr_t l;
        if (($urandom % 100) >= io_traffic_pct || ios[p].outstanding() >= io_max_out) continue;
        pick = $urandom % 100;
        if (ns_lines.size() != 0 && pick < 20) begin
          l = ns_lines[$urandom % ns_lines.size()];
          if (pick < 10) void'(ios[p].push(OP_READ_NO_SNOOP, l));
          else void'(ios[p].push(OP_WRITE_NO_SNOOP, l, random_line(), random_mask(60),
                                 (($urandom % 100) < io_chain_pct) ? 100 + p : -1));
        end else if (io_lines.size() != 0) begin
          l = io_lines[$urandom % io_lines.size()];
          if (pick < 55) void'(ios[p].push(OP_READ_ONCE, l));
          else void'(ios[p].push((pick < 75) ? OP_WRITE_UNIQUE_FULL : OP_WRITE_UNIQUE_PTL, l, random_line(),
                                 random_mask(($urandom % 3 == 0) ? 0 : 50),
                                 (($urandom % 100) < io_chain_pct) ? p : -1));
        end
      end
    end
  endtask

  // Caches on a shared set of lines
  task automatic start_cache_traffic(input laddr_t lines[$], input int pct, input int max_out);
    foreach (lines[i]) watch(lines[i]);
    foreach (caches[c]) begin
      caches[c].lines = lines;
      caches[c].ns_lines = ns_lines;
      caches[c].req_pct = pct;
      caches[c].max_out = max_out;
      caches[c].traffic = 1;
    end
  endtask

  // Backpressure on every channel: credits held back, memory ready low, small credit counts
  task automatic heavy_backpressure();
    bp.hold_pct = 25;
    bp.hold_min = 1;
    bp.hold_max = 24;
    bp.ready_pct = 60;
    foreach (caches[c]) begin
      caches[c].set_rx_counts(between(1, 3), between(1, 4), between(1, 2));
      caches[c].answer_max = 12;
    end
    foreach (ios[p]) begin
      ios[p].ack_max = 12;
      ios[p].rx_rsp[0].resize(between(1, RXRSP_CREDITS));
      ios[p].rx_rsp[1].resize(between(1, RXRSP_CREDITS));
      ios[p].rx_dat.resize(between(1, RXDAT_CREDITS));
    end
    slave.rd_max = 60;
    slave.wr_max = 40;
  endtask

  function automatic void report_state();
    foreach (caches[c])
      $display("  cache %0d: %0d requests outstanding, %0d queued, %0d snoops waiting, credits %0d/%0d/%0d",
               c, caches[c].outstanding(), caches[c].req_q.size(), caches[c].snp_q.size(), caches[c].cr_req.held,
               caches[c].cr_dat.held, caches[c].cr_rsp.held);
    foreach (ios[p])
      $display("  I/O %0d: %0d queued, %0d live, %0d acks waiting, credits %0d/%0d/%0d", p, ios[p].send_q.size(),
               ios[p].live.size(), ios[p].ack_q.size(), ios[p].cr_req.held, ios[p].cr_dat.held, ios[p].cr_rsp.held);
    $display("  memory: %0d reads, %0d writes, %0d B waiting; model: %0d transactions open, %0d requests waiting",
             slave.reads.size(), slave.aws.size(), slave.bs.size(), model.open_heads(), model.waiting_requests());
    foreach (model.cur[l]) begin
      clb_hn_head h;
      h = model.cur[l];
      $display("    %s opened at %0d, %0d hypotheses, snooped %b answered %b, memory ar %0d aw %0d b %0d",
               h.name(), h.opened, h.hyps.size(), h.snooped, h.answered, h.ar, h.aw, h.b);
    end
  endfunction

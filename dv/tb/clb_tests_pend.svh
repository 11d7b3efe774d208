// Strong-mode reads beside unsplit writes

  localparam bit [1:0] PEND_OKAY = 2'b00;
  localparam bit [1:0] PEND_SLVERR = 2'b10;
  localparam bit [39:0] PEND_SPARE = 40'h00_5F00_0000;

  typedef struct {
    bit [DATA_W-1:0] data;
    bit [1:0]        resp;
  } pend_beat_t;

  // R beats by ID and W beats, kept while a test of this file runs
  bit         pend_active;
  bit         pend_hung;
  int         pend_w_beats;
  int         pend_spare_next;
  pend_beat_t pend_beats[bit [7:0]][$];
  bit [511:0] pend_written[bit [33:0]];

  initial begin
    pend_active = 1'b0;
    pend_hung = 1'b0;
    pend_w_beats = 0;
    pend_spare_next = 0;
  end

  always @(posedge clk) begin
    if (pend_active && rst_n) begin
      if (rvalid && rready) pend_beats[rid].push_back('{rdata, rresp});
      if (wvalid && wready) pend_w_beats++;
    end
  end

  // Record a hang: later waits return at once, so the test ends and reports
  function automatic void pend_stuck(string what, int limit);
    if (pend_hung) return;
    pend_hung = 1'b1;
    tb_error($sformatf("%s: not seen within %0d cycles (%0d bursts open, home idle %0b)", what, limit,
                       model.outstanding, u_home.idle()));
  endfunction

  // Write burst whose W data can wait for a read
  task automatic pend_axi_write(input bit [7:0] id, input bit [39:0] addr, input int len, input int size,
                                input int burst, input bit [2:0] prot, input bit [5:0] usr,
                                input bit [DATA_W-1:0] data[$], input bit [STRB_W-1:0] strb[$],
                                input int wait_read);
    clb_burst t;
    logic [DATA_W-1:0] d[$];
    logic [STRB_W-1:0] s[$];
    t = new();
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.kind = burst;
    t.prot = prot;
    t.user = usr;
    for (int n = 0; n <= len; n++) begin
      t.wdata.push_back(256'(data[n]));
      t.wstrb.push_back(32'(strb[n]));
      d.push_back(data[n]);
      s.push_back(strb[n]);
    end
    model.submit_write(t);
    u_axi.push_write(id, addr, 8'(len), 3'(size), 2'(burst), prot, usr, d, s, wait_read);
  endtask

  // Full-line INCR write of random data
  task automatic pend_write(input bit [7:0] id, input bit [39:0] addr, input int lines, input bit [5:0] usr,
                            input int wait_read, output int handle);
    bit [DATA_W-1:0] d[$];
    bit [STRB_W-1:0] s[$];
    for (int k = 0; k < lines; k++) begin
      bit [511:0] v;
      for (int i = 0; i < 16; i++) v[32*i+:32] = $urandom;
      pend_written[addr[39:6] + 34'(k)] = v;
      for (int n = 0; n < BEATS_PER_LINE; n++) begin
        d.push_back(v[n*DATA_W+:DATA_W]);
        s.push_back('1);
      end
    end
    pend_axi_write(id, addr, lines * BEATS_PER_LINE - 1, MAX_SIZE, 1, PROT_SEC, usr, d, s, wait_read);
    handle = u_axi.last_write();
  endtask

  task automatic pend_read(input bit [7:0] id, input bit [39:0] addr, input int lines, input bit [5:0] usr,
                           input bit [2:0] prot, output int handle);
    read_lines(id, addr, lines, prot, usr);
    handle = u_axi.last_read;
  endtask

  // One line that no test writes, for reads that W data waits for
  function automatic bit [39:0] pend_spare();
    pend_spare_next++;
    return PEND_SPARE + 40'(pend_spare_next) * 40'h40;
  endfunction

  function automatic int pend_first(bit [7:0] id);
    return pend_beats.exists(id) ? pend_beats[id].size() : 0;
  endfunction

  // Waits with a limit
  task automatic pend_wait_aw(input int handle, input int limit, input string what);
    int waited;
    waited = 0;
    while (!pend_hung && !u_axi.write_accepted(handle) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!u_axi.write_accepted(handle)) pend_stuck({what, " AW handshake"}, limit);
  endtask

  task automatic pend_wait_ar(input int handle, input int limit, input string what);
    int waited;
    waited = 0;
    while (!pend_hung && !u_axi.read_accepted(handle) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!u_axi.read_accepted(handle)) pend_stuck({what, " AR handshake"}, limit);
  endtask

  task automatic pend_wait_read(input int handle, input int limit, input string what);
    int waited;
    waited = 0;
    while (!pend_hung && !u_axi.read_returned(handle) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!u_axi.read_returned(handle)) pend_stuck({what, " R data"}, limit);
  endtask

  task automatic pend_wait_idle(input int limit, input string what);
    int waited;
    waited = 0;
    while (!pend_hung && (u_axi.busy() || model.outstanding != 0 || !u_home.idle()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (u_axi.busy() || model.outstanding != 0 || !u_home.idle()) pend_stuck({what, " idle"}, limit);
    repeat (4) @(posedge clk);
  endtask

  // Poll COMMIT until the commit has finished
  task automatic pend_wait_commit(input int limit, input string what);
    bit [31:0] v;
    longint start;
    start = cycle;
    do begin
      reg_read(12'h00C, v);
    end while (!pend_hung && v[0] && cycle - start < limit);
    if (v[0]) pend_stuck({what, " commit end"}, limit);
  endtask

  task automatic pend_expect_busy(input string what);
    bit [31:0] v;
    reg_read(12'h010, v);
    if (!v[0]) tb_error($sformatf("%s: STATUS.COMMIT_BUSY is clear while write lines wait for W data", what));
  endtask

  // Compare line k of a read whose first beat on its ID is first
  function automatic void pend_expect_line(string what, bit [7:0] id, int first, int k, bit [511:0] value,
                                           bit [1:0] resp);
    bit [511:0] seen;
    int at;
    if (pend_hung) return;
    at = first + k * BEATS_PER_LINE;
    if (!pend_beats.exists(id) || pend_beats[id].size() < at + BEATS_PER_LINE) begin
      tb_error($sformatf("%s: beats of line %0d of id %02h are missing", what, k, id));
      return;
    end
    for (int n = 0; n < BEATS_PER_LINE; n++) begin
      seen[n*DATA_W+:DATA_W] = pend_beats[id][at+n].data;
      if (pend_beats[id][at+n].resp != resp) begin
        tb_error($sformatf("%s: RRESP %0d on beat %0d of line %0d, expected %0d", what,
                           pend_beats[id][at+n].resp, n, k, resp));
        return;
      end
    end
    if (resp == PEND_SLVERR) value = '0;
    if (seen != value) tb_error($sformatf("%s: line %0d of id %02h returned %0h, expected %0h", what, k, id, seen,
                                          value));
  endfunction

  // First link request of a read of this line since a cycle, and the CompAck of the full-line write of
  // value to it, from the home logs
  function automatic longint pend_read_req_cycle(bit [39:0] addr, longint since);
    foreach (u_home.req_log[i])
      if (u_home.req_log[i].line == addr[39:6] && !op_is_write(u_home.req_log[i].op) &&
          u_home.req_log[i].cycle >= since)
        return u_home.req_log[i].cycle;
    return -1;
  endfunction

  function automatic longint pend_ack_cycle(bit [39:0] addr, bit [511:0] value);
    foreach (u_home.ack_log[i])
      if (u_home.ack_log[i].line == addr[39:6] && u_home.ack_log[i].be == '1 && u_home.ack_log[i].data == value)
        return u_home.ack_log[i].cycle;
    return -1;
  endfunction

  // No read of the line since a cycle may reach the home before the youngest older write is done
  function automatic void pend_expect_after_ack(string what, bit [39:0] addr, bit [511:0] value, longint since);
    longint ack;
    longint req;
    if (pend_hung) return;
    ack = pend_ack_cycle(addr, value);
    req = pend_read_req_cycle(addr, since);
    if (ack < 0 || req < 0)
      tb_error($sformatf("%s: read request (%0d) or CompAck of the older write (%0d) is missing", what, req, ack));
    else if (req < ack)
      tb_error($sformatf("%s: read requested at %0d, before the CompAck of the older write at %0d", what, req, ack));
  endfunction

  // AW0 of 256 full beats from master 0 sends W data only after a later read of its own; masters 1 and 3
  // read a line in the half of AW0 that has no write tracker yet, before that read
  task automatic pend_unsplit_case(input bit [39:0] base, input bit with_commit);
    int lines;
    int a_line;
    int w0;
    int ha;
    int hb;
    int hc;
    int first_a;
    int first_c;
    longint start;
    bit [39:0] a_addr;
    lines = 256 * DATA_BYTES / 64;
    a_line = lines * 3 / 4;
    a_addr = base + 40'(a_line) * 40'h40;
    home_fast();
    set_strong(1);

    start = cycle;
    $display("[%0d] pend: AW0 of %0d lines, W data after a later read", cycle, lines);
    pend_write(8'h01, base, lines, user(0, 0), u_axi.WAIT_LATER, w0);
    pend_wait_aw(w0, 500, "AW0");
    repeat (2 * NUM_WR + 20) @(posedge clk);

    $display("[%0d] pend: AR_a of master 1 to line %0d of AW0", cycle, a_line);
    first_a = pend_first(8'h21);
    pend_read(8'h21, a_addr, 1, user(1, 0), PROT_SEC, ha);
    pend_wait_ar(ha, 500, "AR_a");

    $display("[%0d] pend: AR_c of master 3 to the same line", cycle);
    first_c = pend_first(8'h23);
    pend_read(8'h23, a_addr, 1, user(3, 0), PROT_SEC, hc);
    pend_wait_ar(hc, 500, "AR_c");
    if (with_commit) begin
      $display("[%0d] pend: COMMIT while AW0 waits for its W data", cycle);
      reg_write(12'h00C, 32'h1);
      pend_expect_busy("commit beside AW0");
    end

    $display("[%0d] pend: AR_b of master 0, which the W data of AW0 waits for", cycle);
    if (pend_w_beats != 0) tb_error("W data of AW0 left before AR_b was sent");
    pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, hb);
    u_axi.name_wait_read(w0, hb);
    pend_wait_read(hb, 4000, "AR_b");

    // The write splitter stops for the commit, so AR_a stays pending until the commit has ended
    if (with_commit) begin
      pend_wait_commit(20000, "COMMIT beside AW0");
      if (u_axi.read_returned(ha) || u_axi.read_returned(hc))
        tb_error("AR_a or AR_c returned before the commit ended, while AW0 could not be split");
    end
    pend_wait_read(ha, 20000, "AR_a");
    pend_wait_read(hc, 20000, "AR_c");
    pend_wait_idle(20000, "AW0 and its reads");
    pend_expect_line("AR_a", 8'h21, first_a, 0, pend_written[a_addr[39:6]], PEND_OKAY);
    pend_expect_line("AR_c", 8'h23, first_c, 0, pend_written[a_addr[39:6]], PEND_OKAY);
    pend_expect_after_ack("AR_a", a_addr, pend_written[a_addr[39:6]], start);
  endtask

  task automatic test_pend_read_beside_unsplit_write();
    pend_unsplit_case(40'h00_5000_0000, 1'b0);
  endtask

  task automatic test_pend_read_beside_unsplit_write_commit();
    pend_unsplit_case(40'h00_5100_0000, 1'b1);
  endtask

  // A commit cuts a write while two reads pend on its unsplit lines; each read is checked under the new
  // table, which makes one line secure and opens the other
  task automatic test_pend_commit_checks_new_table();
    bit [39:0] base;
    bit [39:0] fail_addr;
    bit [39:0] pass_addr;
    int lines;
    int w;
    int hf;
    int hp;
    int h2;
    int first_f;
    int first_p;
    longint start;
    bit [31:0] status;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    bit [31:0] info;
    base = 40'h00_5200_0000;
    lines = NUM_WR + 8;
    fail_addr = base + 40'(NUM_WR + 5) * 40'h40;
    pass_addr = base + 40'(NUM_WR + 6) * 40'h40;
    home_fast();
    set_region(1, pass_addr, 40'h40, attr(1, 1, 0, 8'hFF));
    set_strong(1);
    set_region(0, fail_addr, 40'h40, attr(1, 1, 0, 8'hFF));
    set_region(1, pass_addr, 40'h40, attr(0, 1, 0, 8'hFF));

    start = cycle;
    $display("[%0d] pend: write of %0d lines, W data after a later read", cycle, lines);
    pend_write(8'h01, base, lines, user(0, 0), u_axi.WAIT_LATER, w);
    pend_wait_aw(w, 500, "write");
    repeat (2 * NUM_WR + 20) @(posedge clk);

    $display("[%0d] pend: non-secure reads of an open and of a secure line of its unsplit part", cycle);
    first_f = pend_first(8'h21);
    pend_read(8'h21, fail_addr, 1, user(1, 0), PROT_NS, hf);
    first_p = pend_first(8'h22);
    pend_read(8'h22, pass_addr, 1, user(2, 0), PROT_NS, hp);
    pend_wait_ar(hp, 500, "reads");

    // Neither pending read is checked yet, although one fails under the active table
    reg_read(12'h020, status);
    if (status[0]) tb_error($sformatf("FAULT_STATUS %08h while the only failing read still pends", status));

    $display("[%0d] pend: COMMIT that swaps the two lines' secure bits", cycle);
    reg_write(12'h00C, 32'h1);
    pend_expect_busy("commit beside the write");
    pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
    u_axi.name_wait_read(w, h2);
    pend_wait_read(h2, 4000, "read that the W data waits for");
    pend_wait_commit(20000, "COMMIT beside the write");
    if (u_axi.read_returned(hf) || u_axi.read_returned(hp))
      tb_error("a pending read returned before the commit ended, while the write could not be split");
    pend_wait_idle(20000, "write and its reads");
    pend_expect_after_ack("read opened by the commit", pass_addr, pend_written[pass_addr[39:6]], start);
    pend_expect_line("read made secure by the commit", 8'h21, first_f, 0, '0, PEND_SLVERR);
    pend_expect_line("read opened by the commit", 8'h22, first_p, 0, pend_written[pass_addr[39:6]], PEND_OKAY);

    // The fault record holds the read made secure, and nothing else failed
    reg_read(12'h020, status);
    reg_read(12'h024, addr_lo);
    reg_read(12'h028, addr_hi);
    reg_read(12'h02C, info);
    if (status != 32'h1 || addr_lo != {fail_addr[31:6], 6'h0} || addr_hi != 32'(fail_addr[39:32]) ||
        info != 32'h0000_0201)
      tb_error($sformatf("fault record %08h %08h_%08h info %08h, expected one fault of the read of %010h", status,
                         addr_hi, addr_lo, info, fail_addr));
  endtask

  // Two older writes of one line are split after the read that pends on them, and its hold must end on
  // the younger of the two; a younger write of the line whose W data waits for the read must not take it
  task automatic test_pend_hold_moves_to_youngest();
    bit [39:0] base;
    bit [39:0] x_addr;
    bit [511:0] x_value;
    int w1;
    int w2;
    int wy;
    int hr;
    int h2;
    int first_r;
    longint start;
    base = 40'h00_5A00_0000;
    x_addr = base + 40'(NUM_WR + 2) * 40'h40;
    u_home.set_grant_latency(20, 60);
    u_home.set_comp_latency(1, 4);
    set_strong(1);

    start = cycle;
    $display("[%0d] pend: long write, W data after a later read, then a short write of its line %0d", cycle,
             NUM_WR + 2);
    pend_write(8'h01, base, NUM_WR + 4, user(0, 0), u_axi.WAIT_LATER, w1);
    pend_wait_aw(w1, 500, "long write");
    repeat (2 * NUM_WR + 20) @(posedge clk);
    pend_write(8'h31, x_addr, 1, user(2, 0), u_axi.WAIT_NONE, w2);
    x_value = pend_written[x_addr[39:6]];
    for (int waited = 0; waited < 200 && !u_axi.write_accepted(w2); waited++) @(posedge clk);
    if (!u_axi.write_accepted(w2)) begin
      // An AW may wait while the write trackers are full, and then this case cannot be built
      $display("[%0d] pend: NOT RUN, the short write is not accepted while the long write holds every tracker",
               cycle);
      pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
      u_axi.name_wait_read(w1, h2);
      pend_wait_idle(20000, "long write");
      tb_error("the case of two older writes of one line could not be built");
      return;
    end

    $display("[%0d] pend: read of the line, a younger write of it that waits for the read, then the read that the long write waits for",
             cycle);
    first_r = pend_first(8'h21);
    pend_read(8'h21, x_addr, 1, user(1, 0), PROT_SEC, hr);
    pend_wait_ar(hr, 500, "pending read");
    pend_write(8'h41, x_addr, 1, user(3, 0), hr, wy);
    pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
    u_axi.name_wait_read(w1, h2);
    pend_wait_read(h2, 4000, "read that the long write waits for");
    pend_wait_read(hr, 20000, "pending read");
    pend_wait_idle(20000, "writes and reads of the line");
    pend_expect_line("pending read", 8'h21, first_r, 0, x_value, PEND_OKAY);
    pend_expect_after_ack("pending read", x_addr, x_value, start);
  endtask

  // A long write of other lines, accepted before the pending read, waits for that read's R data; only the
  // older write that covers the read's line may keep it pending
  task automatic test_pend_unrelated_write_waits_read();
    bit [39:0] base;
    bit [39:0] other;
    bit [39:0] x_addr;
    int lines;
    int w1;
    int wz;
    int hr;
    int h2;
    int first_r;
    longint start;
    base = 40'h00_5C00_0000;
    other = 40'h00_5C10_0000;
    lines = 256 / BEATS_PER_LINE;
    x_addr = base + 40'(NUM_WR + 2) * 40'h40;
    home_fast();
    set_strong(1);

    start = cycle;
    $display("[%0d] pend: write of %0d lines, W data after a later read", cycle, NUM_WR + 4);
    pend_write(8'h01, base, NUM_WR + 4, user(0, 0), u_axi.WAIT_LATER, w1);
    pend_wait_aw(w1, 500, "write of the read's line");
    $display("[%0d] pend: write of %0d other lines from master 2, W data after the pending read", cycle, lines);
    pend_write(8'h31, other, lines, user(2, 0), u_axi.WAIT_LATER, wz);
    pend_wait_aw(wz, 500, "write of other lines");

    $display("[%0d] pend: read of line %0d of the first write, then the read that its W data waits for", cycle,
             NUM_WR + 2);
    first_r = pend_first(8'h21);
    pend_read(8'h21, x_addr, 1, user(1, 0), PROT_SEC, hr);
    pend_wait_ar(hr, 500, "pending read");
    u_axi.name_wait_read(wz, hr);
    pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
    u_axi.name_wait_read(w1, h2);
    pend_wait_read(h2, 4000, "read that the first write waits for");
    pend_wait_read(hr, 20000, "pending read");
    pend_wait_idle(20000, "writes and reads");
    pend_expect_line("pending read", 8'h21, first_r, 0, pend_written[x_addr[39:6]], PEND_OKAY);
    pend_expect_after_ack("pending read", x_addr, pend_written[x_addr[39:6]], start);
  endtask

  // A read of a line that a WRAP, narrow, FIXED, 4 KB-crossing or failing burst covers pends on that burst,
  // also where the line lies outside the span from the burst's address to its last beat
  task automatic pend_kind_round(input string what, input bit [39:0] addr, input int len, input int size,
                                 input int kind, input bit [39:0] r_addr, input int tag = 0);
    bit [39:0] base;
    bit [DATA_W-1:0] d[$];
    bit [STRB_W-1:0] s[$];
    int w1;
    int wk;
    int hr;
    int h2;
    longint start;
    longint ack;
    longint req;
    if (pend_hung) return;
    base = 40'h00_5D00_0000;
    start = cycle;
    $display("[%0d] pend: %s behind a write that waits for a later read, then a read of %010h", cycle, what, r_addr);
    pend_write(8'h01, base, NUM_WR + 4, user(0, 0), u_axi.WAIT_LATER, w1);
    pend_wait_aw(w1, 500, "long write");
    for (int n = 0; n <= len; n++) begin
      d.push_back(rand_beat());
      s.push_back('1);
    end
    pend_axi_write(8'h31, addr, len, size, kind, PROT_SEC, user(2, tag), d, s, u_axi.WAIT_NONE);
    wk = u_axi.last_write();
    for (int waited = 0; waited < 200 && !u_axi.write_accepted(wk); waited++) @(posedge clk);
    if (!u_axi.write_accepted(wk)) begin
      // An AW may wait while the write trackers are full, and then this case cannot be built
      $display("[%0d] pend: NOT RUN, the %s is not accepted while the long write holds every tracker", cycle, what);
      tb_error($sformatf("the case of a read covered by the %s could not be built", what));
    end
    pend_read(8'h21, r_addr, 1, user(1, 0), PROT_SEC, hr);
    pend_wait_ar(hr, 500, "read");
    pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
    u_axi.name_wait_read(w1, h2);
    pend_wait_idle(20000, what);
    if (pend_hung) return;

    // The burst is the only write of the read's line, and the read must follow its CompAck
    ack = -1;
    foreach (u_home.ack_log[i])
      if (u_home.ack_log[i].line == r_addr[39:6] && u_home.ack_log[i].cycle >= start) ack = u_home.ack_log[i].cycle;
    req = pend_read_req_cycle(r_addr, start);
    if (tag != 0) begin
      if (ack >= 0) tb_error($sformatf("%s: the failing write of %010h reached the home", what, r_addr));
      if (req < 0) tb_error($sformatf("%s: no read request of %010h", what, r_addr));
    end else if (ack < 0 || req < 0)
      tb_error($sformatf("%s: read request (%0d) or CompAck (%0d) of line %010h is missing", what, req, ack, r_addr));
    else if (req < ack)
      tb_error($sformatf("%s: read of %010h requested at %0d, before the CompAck at %0d", what, r_addr, req, ack));
  endtask

  task automatic test_pend_read_covered_by_burst_kinds();
    bit [39:0] area;
    int wrap_bytes;
    area = 40'h00_5E00_0000;
    home_fast();
    set_strong(1);
    wrap_bytes = 16 * DATA_BYTES;
    pend_kind_round("WRAP burst from the middle of its window", area + 40'(wrap_bytes - 128 + DATA_BYTES), 15,
                    MAX_SIZE, 2, area + 40'h40);
    pend_kind_round("narrow unaligned INCR burst", area + 40'h1030, 31, 2, 1, area + 40'h1080);
    pend_kind_round("FIXED burst", area + 40'h2000, 3, MAX_SIZE, 0, area + 40'h2000);
    pend_kind_round("INCR burst across 4 KB", area + 40'h3F80, 4 * BEATS_PER_LINE - 1, MAX_SIZE, 1,
                    area + 40'h4040);
    pend_kind_round("burst that fails its check", area + 40'h5000, 2 * BEATS_PER_LINE - 1, MAX_SIZE, 1,
                    area + 40'h5040, 1);
  endtask

  // A commit to weak mode while a read pends on an unsplit write; the commit waits for no write line in
  // flight, which needs the W data, which needs a later read, and the read stays ordered
  task automatic test_pend_commit_to_weak();
    bit [39:0] base;
    bit [39:0] x_addr;
    int w;
    int hr;
    int h2;
    int first_r;
    longint start;
    base = 40'h00_5B00_0000;
    x_addr = base + 40'(NUM_WR + 4) * 40'h40;
    home_fast();
    set_strong(1);

    start = cycle;
    $display("[%0d] pend: write of %0d lines, W data after a later read, and a read of its unsplit part", cycle,
             NUM_WR + 8);
    pend_write(8'h01, base, NUM_WR + 8, user(0, 0), u_axi.WAIT_LATER, w);
    pend_wait_aw(w, 500, "write");
    repeat (2 * NUM_WR + 20) @(posedge clk);
    first_r = pend_first(8'h21);
    pend_read(8'h21, x_addr, 1, user(1, 0), PROT_SEC, hr);
    pend_wait_ar(hr, 500, "pending read");

    $display("[%0d] pend: COMMIT to weak mode, then the read that the W data waits for", cycle);
    reg_write(12'h008, 32'h0);
    reg_write(12'h00C, 32'h1);
    pend_expect_busy("commit to weak mode");
    pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
    u_axi.name_wait_read(w, h2);
    pend_wait_read(h2, 4000, "read that the W data waits for");
    pend_wait_commit(20000, "COMMIT to weak mode");
    pend_wait_idle(20000, "write and its reads");

    // The read was split in strong mode, so it stays ordered against the older write
    pend_expect_line("read pending across the commit", 8'h21, first_r, 0, pend_written[x_addr[39:6]], PEND_OKAY);
    pend_expect_after_ack("read pending across the commit", x_addr, pend_written[x_addr[39:6]], start);
  endtask

  // A read of a line that already has its write tracker, in a write not yet split in full, waits for that
  // line's CompAck and returns the new data
  task automatic test_pend_read_waits_split_line();
    bit [39:0] base;
    bit [39:0] r_addr;
    int lines;
    int w;
    int hr;
    int h2;
    int first_r;
    longint start;
    base = 40'h00_5300_0000;
    lines = NUM_WR + 2;
    r_addr = base + 40'(NUM_WR - 1) * 40'h40;
    u_home.set_grant_latency(40, 80);
    u_home.set_comp_latency(1, 4);
    set_strong(1);

    start = cycle;
    $display("[%0d] pend: write of %0d lines, W data after a later read", cycle, lines);
    pend_write(8'h01, base, lines, user(0, 0), u_axi.WAIT_LATER, w);
    pend_wait_aw(w, 500, "write");
    repeat (4 * NUM_WR + 40) @(posedge clk);

    $display("[%0d] pend: read of line %0d, the last one with a write tracker", cycle, NUM_WR - 1);
    first_r = pend_first(8'h21);
    pend_read(8'h21, r_addr, 1, user(1, 0), PROT_SEC, hr);
    pend_wait_ar(hr, 500, "read");
    if (pend_w_beats != 0) tb_error("W data left before the read that it waits for");
    pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
    u_axi.name_wait_read(w, h2);
    pend_wait_read(h2, 4000, "read that the W data waits for");
    pend_wait_idle(20000, "write and its reads");
    pend_expect_line("read of a split line", 8'h21, first_r, 0, pend_written[r_addr[39:6]], PEND_OKAY);
    pend_expect_after_ack("read of a split line", r_addr, pend_written[r_addr[39:6]], start);
  endtask

  // A commit is written while a write that is split in full waits for W data from a later read; the read
  // is accepted during the commit, and a held read of the write's lines is in flight
  task automatic test_pend_commit_w_waits_read();
    bit [39:0] base;
    bit [39:0] h_addr;
    int lines;
    int w;
    int hh;
    int h2;
    int first_h;
    longint start;
    base = 40'h00_5400_0000;
    lines = NUM_WR / 2;
    h_addr = base + 40'h40 * 3;
    home_fast();
    set_strong(1);

    start = cycle;
    $display("[%0d] pend: write of %0d lines, W data after a later read", cycle, lines);
    pend_write(8'h01, base, lines, user(0, 0), u_axi.WAIT_LATER, w);
    pend_wait_aw(w, 500, "write");
    repeat (2 * NUM_WR + 20) @(posedge clk);
    first_h = pend_first(8'h21);
    pend_read(8'h21, h_addr, 1, user(1, 0), PROT_SEC, hh);
    pend_wait_ar(hh, 500, "held read");

    $display("[%0d] pend: COMMIT, then the read that the W data waits for", cycle);
    reg_write(12'h00C, 32'h1);
    pend_expect_busy("commit beside the write");
    pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
    u_axi.name_wait_read(w, h2);
    pend_wait_read(h2, 4000, "read accepted during the commit");
    pend_wait_commit(20000, "COMMIT beside the write");
    pend_wait_idle(20000, "write and its reads");
    pend_expect_line("held read", 8'h21, first_h, 0, pend_written[h_addr[39:6]], PEND_OKAY);
    pend_expect_after_ack("held read", h_addr, pend_written[h_addr[39:6]], start);
  endtask

  // Pending reads across several wraps of the AW sequence numbers
  task automatic test_pend_seq_wrap();
    bit [39:0] base;
    bit [39:0] fill;
    bit [39:0] x_addr;
    int rounds;
    int w;
    int hr;
    int h2;
    int hf;
    int first_r;
    int accepted;
    int quiet;
    longint start;
    base = 40'h00_5500_0000;
    fill = 40'h00_5600_0000;
    home_fast();
    set_strong(1);

    // Phase 1: short writes of another master queue behind a write whose W data waits, until the B table
    // is full, while a read pends on that write
    start = cycle;
    $display("[%0d] pend: long write with a pending read, then 140 short writes", cycle);
    pend_write(8'h01, base, NUM_WR + 4, user(0, 0), u_axi.WAIT_LATER, w);
    pend_wait_aw(w, 500, "long write");
    repeat (2 * NUM_WR + 20) @(posedge clk);
    x_addr = base + 40'(NUM_WR + 2) * 40'h40;
    first_r = pend_first(8'h21);
    pend_read(8'h21, x_addr, 1, user(1, 0), PROT_SEC, hr);
    pend_wait_ar(hr, 500, "pending read");
    for (int i = 0; i < 140; i++) begin
      pend_write(8'h41, fill, 1, user(3, 0), u_axi.WAIT_NONE, hf);
      fill += 40'h40;
    end
    accepted = 0;
    quiet = 0;
    while (quiet < 100 && !pend_hung) begin
      @(posedge clk);
      quiet = (u_axi.aw_done == accepted) ? quiet + 1 : 0;
      accepted = u_axi.aw_done;
    end
    $display("[%0d] pend: AW stalled after %0d writes, then the read that the W data waits for", cycle,
             accepted);
    pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
    u_axi.name_wait_read(w, h2);
    pend_wait_read(h2, 4000, "read that the W data waits for");
    pend_wait_idle(40000, "short writes");
    pend_expect_line("pending read", 8'h21, first_r, 0, pend_written[x_addr[39:6]], PEND_OKAY);
    pend_expect_after_ack("pending read", x_addr, pend_written[x_addr[39:6]], start);

    // Phase 2: a write tracker holds every AW while a read pends, so the stamps are swept instead. Each
    // round takes three sequence numbers, so that over 256 rounds the long write of the pending read takes
    // every value modulo 2**8 once, also the one just before the wrap.
    u_home.set_grant_latency(20, 60);
    rounds = 256;
    $display("[%0d] pend: %0d rounds of a short write, a fill and a long write to one line, then its read",
             cycle, rounds);
    for (int r = 0; r < rounds && !pend_hung; r++) begin
      bit [39:0] l1;
      start = cycle;
      l1 = base + 40'h10000;
      x_addr = l1 + 40'(NUM_WR + 1) * 40'h40;
      pend_write(8'h31, x_addr, 1, user(2, 0), u_axi.WAIT_NONE, hf);
      pend_write(8'h41, fill, 1, user(3, 0), u_axi.WAIT_NONE, hf);
      fill += 40'h40;
      pend_write(8'h01, l1, NUM_WR + 2, user(0, 0), u_axi.WAIT_LATER, w);
      pend_wait_aw(w, 500, "long write");
      first_r = pend_first(8'h21);
      pend_read(8'h21, x_addr, 1, user(1, 0), PROT_SEC, hr);
      pend_wait_ar(hr, 500, "pending read");
      pend_read(8'h02, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
      u_axi.name_wait_read(w, h2);
      pend_wait_idle(20000, $sformatf("round %0d", r));
      pend_expect_line($sformatf("pending read of round %0d", r), 8'h21, first_r, 0, pend_written[x_addr[39:6]],
                       PEND_OKAY);
      pend_expect_after_ack($sformatf("pending read of round %0d", r), x_addr, pend_written[x_addr[39:6]], start);
    end
    $display("[%0d] pend: %0d writes accepted in all", cycle, u_axi.aw_done);
  endtask

  // NUM_RD - 1 read lines held on one write whose W data waits for a later read, which then takes the
  // last free read tracker. Two masters read each held line on their own IDs, and master 1 reads one more
  // line when NUM_RD - 1 is odd.
  task automatic test_pend_held_reads_one_free();
    bit [39:0] base;
    int lines;
    int shared;
    int half;
    int w;
    int h;
    int h2;
    int first_a;
    int first_b;
    int first_c;
    longint start;
    base = 40'h00_5700_0000;
    lines = NUM_WR;
    shared = (NUM_RD - 1) / 2;
    half = shared / 2;
    home_fast();
    set_strong(1);

    start = cycle;
    $display("[%0d] pend: write of %0d lines, W data after a later read", cycle, lines);
    pend_write(8'h01, base, lines, user(0, 0), u_axi.WAIT_LATER, w);
    pend_wait_aw(w, 500, "write");

    $display("[%0d] pend: %0d read lines of the write, %0d lines read by both masters, then the read W waits for",
             cycle, NUM_RD - 1, shared);
    first_a = pend_first(8'h21);
    pend_read(8'h21, base, NUM_RD - 1 - shared, user(1, 0), PROT_SEC, h);
    first_b = pend_first(8'h22);
    pend_read(8'h22, base + 40'(half) * 40'h40, shared - half, user(2, 0), PROT_SEC, h);
    first_c = first_b + (shared - half) * BEATS_PER_LINE;
    pend_read(8'h22, base, half, user(2, 0), PROT_SEC, h);
    pend_read(8'h03, pend_spare(), 1, user(0, 0), PROT_SEC, h2);
    u_axi.name_wait_read(w, h2);
    pend_wait_read(h2, 4000, "read with the last free tracker");
    pend_wait_idle(20000, "write and its reads");
    for (int k = 0; k < NUM_RD - 1 - shared; k++)
      pend_expect_line("read of master 1", 8'h21, first_a, k, pend_written[base[39:6] + 34'(k)], PEND_OKAY);
    for (int k = 0; k < shared - half; k++)
      pend_expect_line("first read of master 2", 8'h22, first_b, k, pend_written[base[39:6] + 34'(half + k)],
                       PEND_OKAY);
    for (int k = 0; k < half; k++)
      pend_expect_line("second read of master 2", 8'h22, first_c, k, pend_written[base[39:6] + 34'(k)], PEND_OKAY);
    for (int k = 0; k < NUM_RD - 1 - shared; k++)
      pend_expect_after_ack("held read", base + 40'(k) * 40'h40, pend_written[base[39:6] + 34'(k)], start);
  endtask

  // Random strong-mode traffic in which writers make W data wait for their own later reads and readers
  // read the written lines
  localparam bit [39:0] PEND_RAND_WR = 40'h00_5800_0000;
  localparam int PEND_RAND_LINES = 256;
  localparam int PEND_READERS = 3;
  localparam int PEND_WRITERS = 3;

  // Random burst inside one 4-line block, with the number of line requests it makes
  task automatic pend_rand_block_burst(input bit [39:0] block, output bit [39:0] addr, output int len,
                                       output int size, output int kind, output int lines);
    int nbytes;
    int pick;
    int total;
    size = $urandom % (MAX_SIZE + 1);
    nbytes = 1 << size;
    pick = $urandom % 100;
    if (pick < 60) begin
      kind = 1;
      len = $urandom % (256 / nbytes);
      addr = block + 40'($urandom % (256 - (len + 1) * nbytes + 1));
      lines = int'((addr + 40'((len + 1) * nbytes) - 1) >> 6) - int'(addr >> 6) + 1;
    end else if (pick < 85) begin
      int wrap_lens[4] = '{1, 3, 7, 15};
      kind = 2;
      len = wrap_lens[$urandom % 4];
      if ((len + 1) * nbytes > 256) len = 256 / nbytes - 1;
      total = (len + 1) * nbytes;
      addr = block + 40'(($urandom % (256 / total)) * total + ($urandom % (len + 1)) * nbytes);
      lines = (total + 63) / 64 + 1;
    end else begin
      kind = 0;
      len = $urandom % 4;
      addr = block + 40'($urandom % (256 - nbytes + 1));
      lines = len + 1;
    end
  endtask

  // Push the read that a writer's W data waits for
  task automatic pend_gate_read(input int write_handle, input int m, ref int gate_h[$]);
    axi_read(8'(8'h40 + m), PEND_SPARE + 40'h10000 * (m + 1) + 40'($urandom % 64) * 40'h40, BEATS_PER_LINE - 1,
             MAX_SIZE, 1, PROT_SEC, user(m, 0));
    u_axi.name_wait_read(write_handle, u_axi.last_read);
    gate_h.push_back(u_axi.last_read);
  endtask

  // Count read requests sent while a read of their line from another master waited for its data
  function automatic int pend_cross_master_reads(longint after);
    int open[bit [33:0]][int];
    int hits;
    int r;
    hits = 0;
    r = 0;
    foreach (u_home.req_log[i]) begin
      bit [33:0] line;
      int master;
      if (u_home.req_log[i].cycle < after || op_is_write(u_home.req_log[i].op) || !u_home.req_log[i].allow_retry)
        continue;
      while (r < u_home.read_log.size() && u_home.read_log[r].cycle < u_home.req_log[i].cycle) begin
        if (u_home.read_log[r].cycle >= after && open.exists(u_home.read_log[r].line) &&
            open[u_home.read_log[r].line].exists(int'(u_home.read_log[r].master)))
          open[u_home.read_log[r].line][int'(u_home.read_log[r].master)]--;
        r++;
      end
      line = u_home.req_log[i].line;
      master = int'(u_home.req_log[i].master);
      if (open.exists(line))
        foreach (open[line][other])
          if (other != master && open[line][other] > 0) begin
            hits++;
            break;
          end
      if (!open.exists(line) || !open[line].exists(master)) open[line][master] = 0;
      open[line][master]++;
    end
    return hits;
  endfunction

  task automatic test_random_strong_w_after_r(input int count, input int budget);
    int reader_h[$];
    int reader_lines[$];
    int gate_h[$];
    int later_w[$];
    int later_m[$];
    int later_ops[$];
    int long_line[$];
    int long_count[$];
    int open_lines;
    int peak_lines;
    int overlaps;
    longint start;
    int n_gated;
    int n_long;
    int n_reads;
    int n_tail_reads;
    int n_writes;
    set_strong(1);
    u_home.set_grant_latency(5, 60);
    u_home.set_comp_latency(1, 20);
    u_home.set_retry(10, 4, 12, 8, 24);
    set_gaps(10, 10, 10);
    set_backpressure(20, 20);
    n_gated = 0;
    n_long = 0;
    n_reads = 0;
    n_tail_reads = 0;
    n_writes = 0;
    start = cycle;
    peak_lines = 0;

    for (int i = 0; i < count && !pend_hung; i++) begin
      int pick;

      // Retire returned reads
      for (int j = reader_h.size() - 1; j >= 0; j--)
        if (u_axi.read_returned(reader_h[j])) begin
          reader_h.delete(j);
          reader_lines.delete(j);
        end
      for (int j = gate_h.size() - 1; j >= 0; j--) if (u_axi.read_returned(gate_h[j])) gate_h.delete(j);
      open_lines = 0;
      foreach (reader_lines[j]) open_lines += reader_lines[j];

      // Send the reads that W data waits for once their delay has run out
      for (int j = later_ops.size() - 1; j >= 0; j--) begin
        later_ops[j]--;
        if (later_ops[j] <= 0) begin
          pend_gate_read(later_w[j], later_m[j], gate_h);
          later_w.delete(j);
          later_m.delete(j);
          later_ops.delete(j);
        end
      end

      pick = $urandom % 100;
      if (pick < 40) begin
        // Write by one of the writers, sometimes long and sometimes waiting for its own later read
        int m;
        int w;
        bit gated;
        bit [39:0] addr;
        int len;
        int size;
        int kind;
        int tag;
        bit [DATA_W-1:0] d[$];
        bit [STRB_W-1:0] s[$];
        m = $urandom % PEND_WRITERS;
        gated = gate_h.size() + later_w.size() < 6 && ($urandom % 100) < 40;
        tag = (($urandom % 100) < 5) ? 1 + $urandom % 7 : 0;
        if ($urandom % 5 == 0) begin
          int lines;
          int first;
          lines = NUM_WR / 2 + $urandom % (NUM_WR + 8);
          if (lines * BEATS_PER_LINE > 256) lines = 256 / BEATS_PER_LINE;
          first = $urandom % (PEND_RAND_LINES - lines + 1);
          size = MAX_SIZE;
          kind = 1;
          len = lines * BEATS_PER_LINE - 1;
          addr = PEND_RAND_WR + 40'(first) * 40'h40;
          long_line.push_back(first);
          long_count.push_back(lines);
          if (long_line.size() > 4) begin
            void'(long_line.pop_front());
            void'(long_count.pop_front());
          end
          n_long++;
        end else begin
          rand_burst(PEND_RAND_WR, PEND_RAND_LINES * 64, addr, len, size, kind);
        end
        for (int n = 0; n <= len; n++) begin
          d.push_back(rand_beat());
          s.push_back(($urandom % 3 == 0) ? rand_strb() : '1);
        end
        pend_axi_write(8'(8'h10 + m), addr, len, size, kind, PROT_SEC, user(m, tag), d, s,
                       gated ? u_axi.WAIT_LATER : u_axi.WAIT_NONE);
        w = u_axi.last_write();
        n_writes++;
        if (gated) begin
          later_w.push_back(w);
          later_m.push_back(m);
          later_ops.push_back($urandom % 8);
          n_gated++;
        end
      end else if (pick < 85) begin
        // Read of written lines by any reader, often in the second half of a recent long write
        int k;
        int block;
        bit [39:0] addr;
        int len;
        int size;
        int kind;
        int lines;
        bit aimed;
        aimed = long_line.size() != 0 && $urandom % 2 == 0;
        if (aimed) begin
          int j;
          j = $urandom % long_line.size();
          block = (long_line[j] + long_count[j] / 2 + $urandom % (long_count[j] - long_count[j] / 2)) / 4;
        end else begin
          block = $urandom % (PEND_RAND_LINES / 4);
        end
        k = $urandom % PEND_READERS;
        pend_rand_block_burst(PEND_RAND_WR + 40'(block) * 40'h100, addr, len, size, kind, lines);

        // Keep the reads that can be held within the budget; with at most six reads that W data waits
        // for, a budget of NUM_RD - 7 lines still leaves such a read a free read tracker
        for (int waited = 0; open_lines + lines > budget && waited < 200; waited++) begin
          @(posedge clk);
          open_lines = 0;
          for (int j = reader_h.size() - 1; j >= 0; j--)
            if (u_axi.read_returned(reader_h[j])) begin
              reader_h.delete(j);
              reader_lines.delete(j);
            end
          foreach (reader_lines[j]) open_lines += reader_lines[j];
        end
        if (open_lines + lines <= budget) begin
          axi_read(8'(8'h20 + k), addr, len, size, kind, PROT_SEC, user(4 + k, 7));
          reader_h.push_back(u_axi.last_read);
          reader_lines.push_back(lines);
          n_reads++;
          if (open_lines + lines > peak_lines) peak_lines = open_lines + lines;
          if (aimed) n_tail_reads++;
        end
      end else begin
        repeat ($urandom % 30) @(posedge clk);
      end
      if ($urandom % 3 == 0) repeat ($urandom % 10) @(posedge clk);
    end
    foreach (later_w[j]) pend_gate_read(later_w[j], later_m[j], gate_h);
    $display("[%0d] pend: %0d writes (%0d long, %0d with W after a read), %0d reads (%0d aimed at long writes)",
             cycle, n_writes, n_long, n_gated, n_reads, n_tail_reads);
    $display("[%0d] pend: at most %0d read lines open of a budget of %0d", cycle, peak_lines, budget);
    pend_wait_idle(40000, "random traffic");
    overlaps = pend_cross_master_reads(start);
    $display("[%0d] pend: %0d read requests met a read of their line from another master", cycle, overlaps);
    if (overlaps == 0) tb_error("no two masters had reads of one line in flight together");
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);

    // Read back every written line
    if (!pend_hung) begin
      for (int a = 0; a < PEND_RAND_LINES * 64; a += 256 * DATA_BYTES / 2)
        axi_read(8'h20, PEND_RAND_WR + 40'(a), 255, MAX_SIZE - 1, 1, PROT_SEC, user(4, 7));
      pend_wait_idle(20000, "read back");
    end
  endtask

  // FIXED write of full beats, one line request a beat, so that its W data keeps up with its split
  task automatic pend_fixed_write(input bit [7:0] id, input bit [39:0] addr, input int beats, output int handle);
    bit [DATA_W-1:0] d[$];
    bit [STRB_W-1:0] st[$];
    for (int n = 0; n < beats; n++) begin
      bit [DATA_W-1:0] v;
      for (int i = 0; i < DATA_W / 32; i++) v[32*i+:32] = $urandom;
      d.push_back(v);
      st.push_back('1);
    end
    pend_axi_write(id, addr, beats - 1, MAX_SIZE, 0, PROT_SEC, user(0, 0), d, st, u_axi.WAIT_NONE);
    handle = u_axi.last_write();
  endtask

  // A pending read whose check falls due while a commit stops reads. The check must wait for the end of
  // the commit. The commit start is swept over the end of the split of the write that the reads wait
  // for, and the internal probe tells when the check was held. The commit leaves the table as it is, so
  // the model predicts the same result either way.
  bit pend_check_held;

`ifndef CLB_NETLIST
  always @(posedge clk) begin
    if (rst_n && u_dut.u_rd_trk.u_pend.pend_chk_valid_r && u_dut.u_rd_trk.u_pend.i_stop_rd)
      pend_check_held <= 1'b1;
  end
`endif

  task automatic test_pend_check_held_by_commit();
    bit [39:0] base;
    int beats;
    int reads;
    int held;
    int w;
    int h;
    beats = 16;
    reads = 8;
    held = 0;
    home_fast();
    set_strong(1);
    for (int d = 0; d < 32 && held < 3; d++) begin
      base = 40'h00_5400_0000 + 40'(d) * 40'h1000;
      pend_check_held = 1'b0;
      pend_fixed_write(8'h01, base, beats, w);
      pend_wait_aw(w, 500, "write");
      for (int k = 0; k < reads; k++) pend_read(8'(8'h20 + k), base, 1, user(0, 0), PROT_SEC, h);
      repeat (d) @(posedge clk);
      reg_write(12'h00C, 32'h1);
      pend_wait_commit(20000, "COMMIT beside the split");
      pend_wait_idle(20000, "write and its reads");
      if (pend_check_held) held++;
      $display("[%0d] pend: COMMIT %0d cycles after the AW, pending check %s", cycle, d,
               pend_check_held ? "held by the commit" : "not held");
    end
`ifndef CLB_NETLIST
    if (held == 0) tb_error("no pending read check fell due while the commit stopped reads");
`endif
  endtask

  task automatic run_pend_test(input string name, output bit found);
    found = 1;
    pend_active = 1'b1;
    case (name)
      "test_pend_read_beside_unsplit_write": test_pend_read_beside_unsplit_write();
      "test_pend_read_beside_unsplit_write_commit": test_pend_read_beside_unsplit_write_commit();
      "test_pend_commit_checks_new_table": test_pend_commit_checks_new_table();
      "test_pend_read_waits_split_line": test_pend_read_waits_split_line();
      "test_pend_commit_w_waits_read": test_pend_commit_w_waits_read();
      "test_pend_hold_moves_to_youngest": test_pend_hold_moves_to_youngest();
      "test_pend_commit_to_weak": test_pend_commit_to_weak();
      "test_pend_read_covered_by_burst_kinds": test_pend_read_covered_by_burst_kinds();
      "test_pend_unrelated_write_waits_read": test_pend_unrelated_write_waits_read();
      "test_pend_seq_wrap": test_pend_seq_wrap();
      "test_pend_held_reads_one_free": test_pend_held_reads_one_free();
      "test_pend_check_held_by_commit": test_pend_check_held_by_commit();
      "test_random_strong_w_after_r": test_random_strong_w_after_r(200, NUM_RD / 2);
      "test_random_strong_w_after_r_tight": test_random_strong_w_after_r(200, NUM_RD - 7);
      default: begin
        found = 0;
        pend_active = 1'b0;
      end
    endcase
  endtask

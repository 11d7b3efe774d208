// Top-level tests

  localparam int MAX_SIZE = $clog2(DATA_BYTES);
  localparam bit [2:0] PROT_SEC = 3'b000;
  localparam bit [2:0] PROT_NS = 3'b010;

  // Region attributes
  localparam bit [31:0] ATTR_ENABLE = 32'h1;
  localparam bit [31:0] ATTR_SECURE = 32'h2;
  localparam bit [31:0] ATTR_SNOOPED = 32'h4;

  function automatic bit [DATA_W-1:0] rand_beat();
    bit [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  function automatic bit [STRB_W-1:0] rand_strb();
    bit [STRB_W-1:0] s;
    for (int i = 0; i < STRB_W; i++) s[i] = ($urandom % 4) != 0;
    return s;
  endfunction

  function automatic bit [5:0] user(int master, int tag);
    return {3'(master), 3'(tag)};
  endfunction

  // Write a burst of random data; strobe mode 0 all set, 1 random, 2 none
  task automatic write_rand(input bit [7:0] id, input bit [39:0] addr, input int len, input int size,
                            input int burst, input bit [2:0] prot, input bit [5:0] usr, input int strb_mode);
    bit [DATA_W-1:0] d[$];
    bit [STRB_W-1:0] s[$];
    for (int n = 0; n <= len; n++) begin
      d.push_back(rand_beat());
      case (strb_mode)
        0: s.push_back('1);
        1: s.push_back(rand_strb());
        default: s.push_back('0);
      endcase
    end
    axi_write(id, addr, len, size, burst, prot, usr, d, s);
  endtask

  // Full lines at full width
  task automatic write_lines(input bit [7:0] id, input bit [39:0] addr, input int lines, input bit [2:0] prot,
                             input bit [5:0] usr);
    write_rand(id, addr, lines * BEATS_PER_LINE - 1, MAX_SIZE, 1, prot, usr, 0);
  endtask

  task automatic read_lines(input bit [7:0] id, input bit [39:0] addr, input int lines, input bit [2:0] prot,
                            input bit [5:0] usr);
    axi_read(id, addr, lines * BEATS_PER_LINE - 1, MAX_SIZE, 1, prot, usr);
  endtask

  // Register access that must succeed
  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data);
    bit slverr;
    apb_write(addr, data, PROT_SEC, slverr);
    if (slverr) tb_error($sformatf("register write %03h returned PSLVERR", addr));
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb_read(addr, data, PROT_SEC, slverr);
    if (slverr) tb_error($sformatf("register read %03h returned PSLVERR", addr));
  endtask

  // Program the shadow copy of one region
  task automatic set_region(input int n, input bit [39:0] base, input bit [39:0] size, input bit [31:0] attr);
    bit [11:0] a;
    a = 12'(12'h400 + 12'h20 * n);
    reg_write(a + 12'h0, base[31:0] & 32'hFFFF_FFC0);
    reg_write(a + 12'h4, 32'(base[39:32]));
    reg_write(a + 12'h8, size[31:0] & 32'hFFFF_FFC0);
    reg_write(a + 12'hC, 32'(size[39:32]));
    reg_write(a + 12'h10, attr);
  endtask

  function automatic bit [31:0] attr(bit secure, bit snooped, int tag, bit [7:0] mask);
    return ATTR_ENABLE | (secure ? ATTR_SECURE : 0) | (snooped ? ATTR_SNOOPED : 0) | (32'(tag) << 4) |
           (32'(mask) << 8);
  endfunction

  // Start a commit and wait for it to finish
  task automatic commit(input int limit = 20000);
    bit [31:0] v;
    int polls;
    reg_write(12'h00C, 32'h1);
    polls = 0;
    do begin
      reg_read(12'h00C, v);
      polls++;
    end while (v[0] && polls < limit);
    if (v[0]) tb_error("COMMIT still busy after the poll limit");
  endtask

  task automatic set_strong(input bit strong_mode);
    reg_write(12'h008, {31'h0, strong_mode});
    commit();
  endtask

  task automatic clear_fault();
    reg_write(12'h020, 32'h1);
  endtask

  // Wait for every read burst to finish, with a limit
  task automatic wait_reads(input int limit, input string what);
    int waited;
    waited = 0;
    while (model.r_wait.size() != 0 && waited < limit) begin
      int open;
      open = 0;
      foreach (model.r_wait[id]) open += model.r_wait[id].size();
      if (open == 0) break;
      @(posedge clk);
      waited++;
    end
    foreach (model.r_wait[id])
      if (model.r_wait[id].size() != 0) begin
        tb_error($sformatf("%s: read of id %0h has no data after %0d cycles", what, id, limit));
        break;
      end
  endtask

  task automatic home_fast();
    u_home.set_grant_latency(2, 6);
    u_home.set_comp_latency(1, 4);
    u_home.set_retry(0, 4, 12, 8, 24);
  endtask

  // Pick a random burst inside a window of the given size
  task automatic rand_burst(input bit [39:0] base, input int window, output bit [39:0] addr, output int len,
                            output int size, output int kind);
    int nbytes;
    int total;
    int pick;
    pick = $urandom % 100;
    size = $urandom % (MAX_SIZE + 1);
    nbytes = 1 << size;
    if (pick < 60) begin
      kind = 1;
      len = ($urandom % 8 == 0) ? $urandom % 64 : $urandom % 16;
      total = (len + 1) * nbytes;
      addr = base + 40'(($urandom % (window - total)));
    end else if (pick < 80) begin
      int lens[4] = '{1, 3, 7, 15};
      kind = 2;
      len = lens[$urandom % 4];
      total = (len + 1) * nbytes;
      addr = base + 40'(($urandom % (window / total)) * total + ($urandom % (len + 1)) * nbytes);
    end else begin
      kind = 0;
      len = $urandom % 16;
      addr = base + 40'($urandom % (window - nbytes));
    end
  endtask

  // Open read lines of the random sources. A budget of zero sets no limit.
  int rand_read_budget = 0;
  int rand_read_h[$];
  int rand_read_lines[$];

  // Count the line requests a burst can make, rounded up
  function automatic int burst_lines(bit [39:0] addr, int len, int size, int kind);
    int total;
    total = (len + 1) * (1 << size);
    case (kind)
      0: return len + 1;
      2: return (total + 63) / 64 + 1;
      default: return int'((addr + 40'(total) - 1) >> 6) - int'(addr >> 6) + 1;
    endcase
  endfunction

  // Drop returned reads and sum the lines of the rest
  function automatic int rand_read_count();
    int open;
    for (int j = rand_read_h.size() - 1; j >= 0; j--)
      if (u_axi.read_returned(rand_read_h[j])) begin
        rand_read_h.delete(j);
        rand_read_lines.delete(j);
      end
    open = 0;
    foreach (rand_read_lines[j]) open += rand_read_lines[j];
    return open;
  endfunction

  // Hold a read back until its lines fit the budget
  task automatic rand_read_wait(input int lines);
    if (rand_read_budget == 0) return;
    while (rand_read_count() + lines > rand_read_budget) @(posedge clk);
  endtask

  // Count the read pushed last against the budget
  function automatic void rand_read_open(int lines);
    if (rand_read_budget == 0) return;
    rand_read_h.push_back(u_axi.last_read);
    rand_read_lines.push_back(lines);
  endfunction

  // Random mixed traffic; writes of an ID stay in its own window
  task automatic random_traffic(input int count, input int ids, input bit shared_writes, input int fail_pct);
    bit [39:0] base;
    for (int i = 0; i < count; i++) begin
      bit [39:0] addr;
      int len;
      int size;
      int kind;
      int id;
      int tag;
      int win;
      id = $urandom % ids;
      tag = (($urandom % 100) < fail_pct) ? 1 + $urandom % 7 : 0;
      if ($urandom % 2) begin
        win = shared_writes ? $urandom % ids : id;
        rand_burst(40'h00_2000_0000 + 40'(win) * 40'h4000, 'h4000, addr, len, size, kind);
        write_rand(8'(id), addr, len, size, kind, $urandom % 8, user($urandom % 8, tag), $urandom % 3 == 0 ? 1 : 0);
      end else begin
        win = $urandom % ids;
        rand_burst(40'h00_2000_0000 + 40'(win) * 40'h4000, 'h4000, addr, len, size, kind);
        rand_read_wait(burst_lines(addr, len, size, kind));
        axi_read(8'(id), addr, len, size, kind, $urandom % 8, user($urandom % 8, 7 - tag));
        rand_read_open(burst_lines(addr, len, size, kind));
      end
      if ($urandom % 4 == 0) repeat ($urandom % 20) @(posedge clk);
    end
  endtask

  // Directed bursts of every kind, written then read back
  task automatic burst_case(input bit [39:0] addr, input int len, input int size, input int kind, input int strb_mode);
    write_rand(8'h11, addr, len, size, kind, PROT_SEC, 6'h0, strb_mode);
    wait_idle();
    axi_read(8'h12, addr, len, size, kind, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  task automatic test_bursts();
    bit [39:0] a;
    a = 40'h00_1000_0000;
    $display("bursts: INCR 1 to 16 and 256 beats");
    for (int len = 0; len < 16; len++) burst_case(a + 40'(len) * 40'h1000, len, MAX_SIZE, 1, 0);
    burst_case(a + 40'h20000, 255, MAX_SIZE, 1, 0);
    burst_case(a + 40'h30000, 255, 0, 1, 1);
    $display("bursts: WRAP 2 to 16, aligned and from mid-line");
    for (int i = 0; i < 4; i++) begin
      int lens[4] = '{1, 3, 7, 15};
      burst_case(a + 40'h40000 + 40'(i) * 40'h1000, lens[i], MAX_SIZE, 2, 0);
      burst_case(a + 40'h48000 + 40'(i) * 40'h1000 + 40'(DATA_BYTES), lens[i], MAX_SIZE, 2, 0);
      burst_case(a + 40'h50000 + 40'(i) * 40'h1000 + 40'h20, lens[i], 2, 2, 1);
    end
    $display("bursts: FIXED 1 to 16 beats");
    for (int len = 0; len < 16; len++) burst_case(a + 40'h60000 + 40'(len) * 40'h100, len, MAX_SIZE, 0, 1);
    burst_case(a + 40'h61003, 5, 2, 0, 1);
    $display("bursts: narrow and unaligned");
    for (int size = 0; size < MAX_SIZE; size++) burst_case(a + 40'h70000 + 40'(size) * 40'h200 + 40'h3, 20, size, 1, 1);
    burst_case(a + 40'h78005, 9, MAX_SIZE, 1, 0);
    burst_case(a + 40'h79027, 3, MAX_SIZE, 1, 1);
    $display("bursts: 4 KB crossing");
    burst_case(a + 40'h80FC0, 15, MAX_SIZE, 1, 0);
    burst_case(a + 40'h81FF0, 40, 1, 1, 1);
    $display("bursts: zero strobes");
    begin
      bit [DATA_W-1:0] d[$];
      bit [STRB_W-1:0] s[$];
      for (int n = 0; n < 4; n++) begin
        d.push_back(rand_beat());
        s.push_back(n == 1 ? '0 : '1);
      end
      axi_write(8'h13, a + 40'h90000, 3, MAX_SIZE, 1, PROT_SEC, 6'h0, d, s);
      wait_idle();
      axi_read(8'h13, a + 40'h90000, 3, MAX_SIZE, 1, PROT_SEC, 6'h0);
    end
    burst_case(a + 40'h91000, BEATS_PER_LINE - 1, MAX_SIZE, 1, 2);
    burst_case(a + 40'h92000, 2 * BEATS_PER_LINE - 1, MAX_SIZE, 1, 2);
    wait_idle();
  endtask

  task automatic test_smoke();
    home_fast();
    write_lines(8'h1, 40'h00_0100_0000, 1, PROT_SEC, 6'h0);
    wait_idle();
    read_lines(8'h2, 40'h00_0100_0000, 1, PROT_SEC, 6'h0);
    read_lines(8'h2, 40'h00_0100_1000, 2, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // Line requests counted for one read_in_line
  localparam int IN_LINE_LINES = 4;

  // Read part or all of one line: a full line, a narrow INCR inside it, or FIXED beats on it
  task automatic read_in_line(input bit [7:0] id, input bit [39:0] line_addr, input bit [2:0] prot,
                              input bit [5:0] usr);
    case ($urandom % 4)
      0, 1: read_lines(id, line_addr, 1, prot, usr);
      2: axi_read(id, line_addr + 40'(4 * ($urandom % 8)), 7, 2, 1, prot, usr);
      default: axi_read(id, line_addr + 40'(8 * ($urandom % 8)), $urandom % 4, 3, 0, prot, usr);
    endcase
  endtask

  // Several masters read the first lines of the random windows at once, and now and then a write
  // lands on such a line. A weak-mode write keeps to its window's own ID, as in random_traffic.
  task automatic shared_line_reads(input int count, input int ids, input bit shared_writes);
    for (int i = 0; i < count; i++) begin
      bit [39:0] line_addr;
      int win;
      int readers;
      win = $urandom % ids;
      line_addr = 40'h00_2000_0000 + 40'(win) * 40'h4000 + 40'($urandom % 4) * 40'h40;
      readers = 2 + $urandom % 7;
      for (int r = 0; r < readers; r++) begin
        if ($urandom % 8 == 0)
          write_rand(8'(shared_writes ? $urandom % ids : win), line_addr, BEATS_PER_LINE - 1, MAX_SIZE, 1, PROT_SEC,
                     6'h0, 1);
        rand_read_wait(IN_LINE_LINES);
        read_in_line(8'($urandom % ids), line_addr, $urandom % 8, user($urandom % 8, 7));
        rand_read_open(IN_LINE_LINES);
      end
      repeat ($urandom % 40) @(posedge clk);
    end
  endtask

  // Strong-mode writers whose W data waits for a later read of their own. They write the random windows,
  // and long writes stay partly unsplit while their W data waits, so that reads of the other sources pend
  // on them. Two readers on other IDs also read one line in the unsplit part of each long write.
  localparam bit [39:0] GATE_SPARE = 40'h00_2F00_0000;
  localparam int GATE_WRITERS = 4;
  localparam int GATE_MAX = 4;

  int gate_writes;
  int gate_long_writes;
  int gate_line_reads;

  // Push the read that a writer's W data waits for, on a line and an ID that no other source uses
  task automatic gate_read(input int write_handle, input int m, ref int gate_h[$]);
    axi_read(8'(8'h48 + m), GATE_SPARE + 40'h1000 * m + 40'($urandom % 64) * 40'h40, BEATS_PER_LINE - 1,
             MAX_SIZE, 1, PROT_SEC, user(m, 0));
    u_axi.name_wait_read(write_handle, u_axi.last_read);
    gate_h.push_back(u_axi.last_read);
  endtask

  task automatic w_after_r_writes(input int count);
    int gate_h[$];
    int later_w[$];
    int later_m[$];
    int later_steps[$];
    gate_writes = 0;
    gate_long_writes = 0;
    gate_line_reads = 0;
    for (int i = 0; i < count; i++) begin
      // Send the reads that W data waits for once their delay has run out
      for (int j = later_w.size() - 1; j >= 0; j--) begin
        later_steps[j]--;
        if (later_steps[j] <= 0) begin
          gate_read(later_w[j], later_m[j], gate_h);
          later_w.delete(j);
          later_m.delete(j);
          later_steps.delete(j);
        end
      end
      for (int j = gate_h.size() - 1; j >= 0; j--) if (u_axi.read_returned(gate_h[j])) gate_h.delete(j);

      if (gate_h.size() + later_w.size() < GATE_MAX) begin
        bit [39:0] window;
        bit [39:0] addr;
        int m;
        int len;
        int size;
        int kind;
        int w;
        int pick;
        bit [DATA_W-1:0] d[$];
        bit [STRB_W-1:0] s[$];
        m = $urandom % GATE_WRITERS;
        window = 40'h00_2000_0000 + 40'($urandom % 8) * 40'h4000;
        pick = $urandom % 100;
        if (pick < 35) begin
          // Long write from the window start, past what the write trackers hold
          addr = window;
          size = MAX_SIZE;
          kind = 1;
          len = 255;
          gate_long_writes++;
        end else if (pick < 55) begin
          // Lines the shared-line source reads
          addr = window + 40'($urandom % 4) * 40'h40;
          size = MAX_SIZE;
          kind = 1;
          len = BEATS_PER_LINE * (1 + $urandom % 2) - 1;
        end else begin
          rand_burst(window, 'h4000, addr, len, size, kind);
        end
        for (int n = 0; n <= len; n++) begin
          d.push_back(rand_beat());
          s.push_back(($urandom % 3 == 0) ? rand_strb() : '1);
        end

        // Hold its W data until the read it waits for is named
        axi_write(8'(8'h18 + m), addr, len, size, kind, PROT_SEC, user(m, 0), d, s);
        w = u_axi.last_write();
        u_axi.name_wait_read(w, u_axi.WAIT_LATER);
        gate_writes++;
        later_w.push_back(w);
        later_m.push_back(m);
        later_steps.push_back($urandom % 6);

        // Read one line of the unsplit part of a long write from two other masters
        if (pick < 35) begin
          bit [39:0] line_addr;
          line_addr = window + 40'(NUM_WR + $urandom % (256 * DATA_BYTES / 64 - NUM_WR)) * 40'h40;
          for (int waited = 0; waited < 100 && rand_read_count() + 2 > rand_read_budget; waited++) @(posedge clk);
          if (rand_read_count() + 2 <= rand_read_budget) begin
            for (int r = 0; r < 2; r++) begin
              read_lines(8'(8'h28 + 2 * m + r), line_addr, 1, PROT_SEC, user(4 + r, 0));
              rand_read_open(1);
            end
            gate_line_reads++;
          end
        end
      end
      repeat (10 + $urandom % 50) @(posedge clk);
    end
    foreach (later_w[j]) gate_read(later_w[j], later_m[j], gate_h);
  endtask

  // Count read requests sent while another read of their line waited for its data
  function automatic int read_overlaps(longint after);
    int open[bit [33:0]];
    int hits;
    int r;
    hits = 0;
    r = 0;
    foreach (u_home.req_log[i]) begin
      bit [33:0] line;
      if (u_home.req_log[i].cycle < after || op_is_write(u_home.req_log[i].op) || !u_home.req_log[i].allow_retry)
        continue;
      while (r < u_home.read_log.size() && u_home.read_log[r].cycle < u_home.req_log[i].cycle) begin
        if (u_home.read_log[r].cycle >= after && open.exists(u_home.read_log[r].line)) open[u_home.read_log[r].line]--;
        r++;
      end
      line = u_home.req_log[i].line;
      if (!open.exists(line)) open[line] = 0;
      if (open[line] > 0) hits++;
      open[line]++;
    end
    return hits;
  endfunction

  // Random traffic from independent sources, then a read-back of every window
  task automatic test_random(input bit strong_mode, input int count);
    longint start;
    int overlaps;
    if (strong_mode) set_strong(1);
    u_home.set_grant_latency(5, 60);
    u_home.set_comp_latency(1, 20);
    u_home.set_retry(10, 4, 12, 8, 24);
    set_gaps(20, 20, 20);
    set_backpressure(20, 20);
    start = cycle;
    if (strong_mode) begin
      // Keep every W-after-R read within the rule for masters: with at most GATE_MAX of them, a budget of
      // NUM_RD - 8 read lines for the other reads leaves each of them a free read tracker
      rand_read_budget = NUM_RD - 8;
      fork
        random_traffic(count, 8, strong_mode, 10);
        shared_line_reads(count / 8, 8, strong_mode);
        w_after_r_writes(count / 4);
      join
      rand_read_budget = 0;
    end else begin
      fork
        random_traffic(count, 8, strong_mode, 10);
        shared_line_reads(count / 8, 8, strong_mode);
      join
    end
    wait_idle();
    overlaps = read_overlaps(start);
    $display("[%0d] random: %0d read requests met another read of their line", cycle, overlaps);
    if (overlaps == 0) tb_error("random: no two reads of one line were in flight together");
    if (strong_mode) begin
      $display("[%0d] random: %0d writes with W after a later read (%0d long), %0d unsplit lines read twice",
               cycle, gate_writes, gate_long_writes, gate_line_reads);
      if (gate_writes == 0 || gate_line_reads == 0)
        tb_error("random: no write waited for a later read, or no unsplit line was read");
    end
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);

    // Read back every window once the writes are observed
    for (int w = 0; w < 8; w++) axi_read(8'(w), 40'h00_2000_0000 + 40'(w) * 40'h4000, 255, MAX_SIZE - 1, 1,
                                         PROT_SEC, 6'h7);
    wait_idle();
  endtask

  // Largest number of read requests to one line that waited for their data at the same time
  function automatic int same_line_overlap(bit [39:0] line_addr, longint after);
    int open;
    int most;
    int r;
    open = 0;
    most = 0;
    r = 0;
    foreach (u_home.req_log[i]) begin
      if (u_home.req_log[i].cycle < after || op_is_write(u_home.req_log[i].op) || !u_home.req_log[i].allow_retry ||
          u_home.req_log[i].line != line_addr[39:6]) continue;
      while (r < u_home.read_log.size() && u_home.read_log[r].cycle < u_home.req_log[i].cycle) begin
        if (u_home.read_log[r].cycle >= after && u_home.read_log[r].line == line_addr[39:6]) open--;
        r++;
      end
      open++;
      if (open > most) most = open;
    end
    return most;
  endfunction

  // Reads of one line on all eight IDs from several masters, with or without a write to it in flight
  task automatic same_line_round(input bit [39:0] line_addr, input bit with_write);
    int ids[8];
    longint start;
    int overlap;
    foreach (ids[k]) ids[k] = k;
    ids.shuffle();
    start = cycle;
    foreach (ids[k]) begin
      bit [5:0] usr;
      usr = user(k % 3, 0);
      if (with_write && k == 3) write_rand(8'h10, line_addr, BEATS_PER_LINE - 1, MAX_SIZE, 1, PROT_SEC, 6'h0, 1);
      case (k % 4)
        0: read_lines(8'(ids[k]), line_addr, 1, PROT_SEC, usr);
        1: read_in_line(8'(ids[k]), line_addr, PROT_SEC, usr);
        2: axi_read(8'(ids[k]), line_addr + 40'(DATA_BYTES), 2 * BEATS_PER_LINE - 1, MAX_SIZE, 2, PROT_SEC, usr);
        default: axi_read(8'(ids[k]), line_addr + 40'h8, BEATS_PER_LINE, 3, 0, PROT_SEC, usr);
      endcase
    end
    wait_idle();
    overlap = same_line_overlap(line_addr, start);
    $display("[%0d] same line: %0d reads of line %010h in flight at most, %s", cycle, overlap, line_addr,
             with_write ? "with a write" : "no write");
    if (overlap < 2) tb_error($sformatf("same line: reads of line %010h never overlapped", line_addr));
  endtask

  task automatic test_same_line_reads();
    bit [39:0] base;
    base = 40'h00_5000_0000;
    u_home.set_grant_latency(20, 80);
    u_home.set_comp_latency(1, 10);
    u_home.set_retry(15, 4, 12, 8, 24);
    set_backpressure(20, 20);
    for (int mode = 0; mode < 2; mode++) begin
      if (mode == 1) set_strong(1);
      for (int round = 0; round < 8; round++) begin
        bit [39:0] line_addr;
        line_addr = base + 40'(mode) * 40'h10000 + 40'(round) * 40'h1000;
        $display("[%0d] same line: %s mode, round %0d", cycle, mode ? "strong" : "weak", round);
        same_line_round(line_addr, round % 2);
      end
    end
    set_strong(0);
  endtask

  // Failing checks of every kind
  task automatic test_check_fail();
    bit [39:0] a;
    a = 40'h00_3000_0000;
    home_fast();
    u_home.set_verbose(0);
    reg_write(12'h008, 32'h2);
    set_region(0, a, 40'h1000, attr(1, 1, 0, 8'hFF));
    set_region(1, a + 40'h1000, 40'h1000, attr(0, 1, 0, 8'h0F));
    set_region(2, a + 40'h2000, 40'h1000, attr(0, 1, 3, 8'hFF));
    set_region(3, a + 40'h3000, 40'h1000, attr(0, 0, 0, 8'hFF));
    commit();

    $display("check: secure region");
    write_lines(8'h1, a, 1, PROT_NS, user(0, 0));
    read_lines(8'h1, a, 1, PROT_NS, user(0, 0));
    wait_idle();
    check_fault_record();
    clear_fault();
    write_lines(8'h1, a + 40'h40, 1, PROT_SEC, user(0, 0));
    read_lines(8'h1, a + 40'h40, 1, PROT_SEC, user(0, 0));
    wait_idle();

    $display("check: master mask");
    write_lines(8'h2, a + 40'h1000, 1, PROT_SEC, user(5, 0));
    wait_idle();
    check_fault_record();
    clear_fault();
    read_lines(8'h2, a + 40'h1040, 1, PROT_NS, user(7, 0));
    wait_idle();
    check_fault_record();
    clear_fault();
    write_lines(8'h2, a + 40'h1080, 1, PROT_SEC, user(3, 0));
    read_lines(8'h2, a + 40'h1080, 1, PROT_SEC, user(2, 0));
    wait_idle();

    $display("check: tags in both directions");
    write_lines(8'h3, a + 40'h2000, 1, PROT_SEC, user(1, 4));
    wait_idle();
    check_fault_record();
    clear_fault();
    read_lines(8'h3, a + 40'h2000, 1, PROT_SEC, user(1, 2));
    wait_idle();
    check_fault_record();
    clear_fault();

    // Protected regions go non-snooped even with SNOOPED set
    write_lines(8'h3, a + 40'h2040, 1, PROT_SEC, user(1, 3));
    write_lines(8'h3, a + 40'h2080, 1, PROT_SEC, user(1, 1));
    read_lines(8'h3, a + 40'h2040, 1, PROT_SEC, user(1, 3));
    read_lines(8'h3, a + 40'h2080, 1, PROT_SEC, user(1, 7));
    write_lines(8'h3, a + 40'h3000, 1, PROT_NS, user(6, 0));
    read_lines(8'h3, a + 40'h3000, 1, PROT_NS, user(6, 0));
    wait_idle();

    $display("check: default region");
    write_lines(8'h4, a + 40'h8000, 1, PROT_NS, user(2, 1));
    wait_idle();
    check_fault_record();
    clear_fault();
    write_lines(8'h4, a + 40'h8040, 1, PROT_NS, user(2, 0));
    read_lines(8'h4, a + 40'h8040, 1, PROT_NS, user(2, 6));
    wait_idle();

    $display("check: burst across a passing and a failing region");
    write_lines(8'h5, a + 40'h0FC0, 2, PROT_NS, user(0, 0));
    read_lines(8'h5, a + 40'h0FC0, 2, PROT_NS, user(0, 0));
    wait_idle();
    check_fault_record();
    clear_fault();
    check_fault_record();
  endtask

  // Overlapping regions: the line passes only when every match passes
  task automatic test_overlap();
    bit [39:0] a;
    a = 40'h00_3100_0000;
    home_fast();
    set_region(0, a, 40'h2000, attr(0, 1, 0, 8'hFF));
    set_region(1, a + 40'h1000, 40'h2000, attr(1, 1, 0, 8'hFF));
    set_region(2, a + 40'h1800, 40'h100, attr(0, 0, 0, 8'h01));
    commit();
    for (int i = 0; i < 6; i++) begin
      bit [39:0] x;
      x = a + 40'(i) * 40'h800;
      write_lines(8'(i), x, 1, PROT_NS, user(0, 0));
      write_lines(8'(i), x + 40'h40, 1, PROT_SEC, user(1, 0));
      read_lines(8'(8 + i), x + 40'h80, 1, PROT_SEC, user(0, 0));
      read_lines(8'(8 + i), x + 40'h40, 1, PROT_NS, user(0, 0));
    end
    write_lines(8'h20, a + 40'h1800, 2, PROT_SEC, user(0, 0));
    read_lines(8'h21, a + 40'h1800, 2, PROT_SEC, user(0, 0));
    wait_idle();
  endtask

  // Reset in mid-traffic, then accesses in the first cycle after reset
  task automatic test_reset_traffic();
    int ready_seen;
    bit [31:0] v;
    bit slverr;
    u_home.set_grant_latency(5, 40);
    set_gaps(10, 10, 10);
    set_backpressure(30, 30);
    fork
      random_traffic(200, 8, 0, 10);
      repeat (400) @(posedge clk);
    join_any
    disable fork;
    $display("[%0d] reset: in mid-traffic", cycle);
    @(posedge clk);
    rst_n <= 1'b0;
    u_axi.flush();
    repeat (3) @(posedge clk);

    // APB held in its access phase through reset
    u_apb.hold_access(12'h000, 4, ready_seen);
    if (ready_seen != 0) tb_error($sformatf("PREADY high %0d times in reset", ready_seen));
    repeat (2) @(posedge clk);
    model.reset();
    sb_reset();
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);

    // Queue a write and a read to go out as reset ends
    write_lines(8'h1, 40'h00_2000_0000, 2, PROT_SEC, 6'h0);
    read_lines(8'h2, 40'h00_2000_4000, 2, PROT_SEC, 6'h0);
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        @(posedge clk);
        apb_read(12'h000, v, PROT_SEC, slverr);
        if (v != 32'hC1B0_0100) tb_error($sformatf("ID reads %08h in the first access after reset", v));
      end
    join
    wait_idle();
    $display("[%0d] reset: traffic after reset done", cycle);
    random_traffic(50, 4, 0, 0);
    wait_idle();
    for (int w = 0; w < 8; w++) read_lines(8'(w), 40'h00_2000_0000 + 40'(w) * 40'h4000, 256 / BEATS_PER_LINE / 2,
                                           PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // Zero-load latency from AR or AW to the first TXREQ
  task automatic measure_latency(input bit is_write, output int latency);
    longint start;
    sb_clear_timing();
    set_gaps(0, 0, 0);
    if (is_write) write_lines(8'h5, 40'h00_0400_0000 + 40'($urandom % 64) * 40'h40, 1, PROT_SEC, 6'h0);
    else read_lines(8'h5, 40'h00_0400_8000, 1, PROT_SEC, 6'h0);
    wait_idle();
    latency = -1;
    start = is_write ? (aw_hs_cycles.size() ? aw_hs_cycles[0] : -1) : (ar_hs_cycles.size() ? ar_hs_cycles[0] : -1);
    if (start >= 0 && txreq_cycles.size() != 0) latency = int'(txreq_cycles[0] - start);
    if (is_write) foreach (w_hs_cycles[i])
      $display("zero-load latency: W beat %0d accepted %0d cycles after AW", i, w_hs_cycles[i] - start);
  endtask

  task automatic test_latency(input bit reads, input bit writes);
    int rd_lat;
    int wr_lat;
    home_fast();
    repeat (50) @(posedge clk);
    if (reads) begin
      measure_latency(0, rd_lat);
      $display("zero-load latency: read %0d cycles (limit 6)", rd_lat);
      if (rd_lat < 0 || rd_lat > 6) tb_error($sformatf("read zero-load latency %0d cycles", rd_lat));
    end
    if (writes) begin
      measure_latency(1, wr_lat);
      $display("zero-load latency: write %0d cycles (limit 6)", wr_lat);
      if (wr_lat < 0 || wr_lat > 6) tb_error($sformatf("write zero-load latency %0d cycles", wr_lat));
    end
  endtask

  // Header of the register map, read at run time
  int unsigned hdr[string];
  string hdr_access[string];

  function automatic string strip_u(string s);
    while (s.len() > 0 && (s[s.len() - 1] == "u" || s[s.len() - 1] == "U" || s[s.len() - 1] == ")")) s = s.substr(0, s.len() - 2);
    return s;
  endfunction

  function automatic bit parse_number(string s, output int unsigned v);
    s = strip_u(s);
    if (s.len() > 2 && s.substr(0, 1) == "0x") return $sscanf(s.substr(2, s.len() - 1), "%h", v) == 1;
    return $sscanf(s, "%d", v) == 1;
  endfunction

  task automatic read_header(output bit ok);
    int fd;
    string line;
    fd = $fopen("include/clb_regs.h", "r");
    if (fd == 0) begin
      tb_error("include/clb_regs.h cannot be opened");
      ok = 0;
      return;
    end
    while (!$feof(fd)) begin
      string name;
      string value;
      int unsigned v;
      int c;
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "#define %s %s", name, value) != 2) continue;

      // Region registers: the offset inside the stride ends the macro
      if (name.len() > 3 && name.substr(name.len() - 3, name.len() - 1) == "(n)") begin
        int pos;
        name = name.substr(0, name.len() - 4);
        pos = -1;
        for (int i = 0; i + 1 < line.len(); i++) if (line.substr(i, i + 1) == "0x") pos = i;
        if (pos < 0) continue;
        value = "";
        for (int i = pos; i < line.len() && line[i] != " " && line[i] != ")"; i++) value = {value, string'(line[i])};
      end
      if (parse_number(value, v)) hdr[name] = v;
      c = -1;
      for (int i = 0; i + 1 < line.len(); i++) if (line.substr(i, i + 1) == "/*") c = i;
      if (c >= 0) hdr_access[name] = line.substr(c, line.len() - 1);
    end
    $fclose(fd);
    ok = hdr.exists("CLB_REG_ID") && hdr.exists("CLB_REGION_WINDOW") && hdr.exists("CLB_REGION_STRIDE");
    if (!ok) tb_error("register header lacks CLB_REG_ID or the region window");
  endtask

  function automatic int unsigned h(string name);
    if (!hdr.exists(name)) begin
      tb_error($sformatf("register header lacks %s", name));
      return 0;
    end
    return hdr[name];
  endfunction

  function automatic bit acc_has(string name, string word);
    string a;
    if (!hdr_access.exists(name)) return 0;
    a = hdr_access[name];
    for (int i = 0; i + word.len() <= a.len(); i++) if (a.substr(i, i + word.len() - 1) == word) return 1;
    return 0;
  endfunction

  // Every register against the header and the specification
  task automatic test_regs();
    bit ok;
    bit [31:0] v;
    bit [31:0] expect_config;
    bit slverr;
    string plain[$];
    string regions[$];
    int unsigned region_mask[string];
    read_header(ok);
    if (!ok) return;
    plain = '{"ID", "CONFIG", "CTRL", "COMMIT", "STATUS", "FAULT_STATUS", "FAULT_ADDR_LO", "FAULT_ADDR_HI", "FAULT_INFO"};
    regions = '{"BASE_LO", "BASE_HI", "SIZE_LO", "SIZE_HI", "ATTR"};

    // Offsets of the specification
    begin
      int unsigned spec_ofs[string];
      spec_ofs = '{"ID": 'h0, "CONFIG": 'h4, "CTRL": 'h8, "COMMIT": 'hC, "STATUS": 'h10, "FAULT_STATUS": 'h20,
                   "FAULT_ADDR_LO": 'h24, "FAULT_ADDR_HI": 'h28, "FAULT_INFO": 'h2C};
      foreach (plain[i]) if (h({"CLB_REG_", plain[i]}) != spec_ofs[plain[i]])
        tb_error($sformatf("header offset of %s is %03h, specification %03h", plain[i], h({"CLB_REG_", plain[i]}),
                           spec_ofs[plain[i]]));
      if (h("CLB_REGION_WINDOW") != 'h400 || h("CLB_REGION_STRIDE") != 'h20)
        tb_error("header region window or stride differs from the specification");
      foreach (regions[i]) if (h({"CLB_REG_REGION_", regions[i]}) != 4 * i)
        tb_error($sformatf("header offset of REGION_%s differs from the specification", regions[i]));
    end

    // Reset values
    expect_config = (32'(DATA_BYTES) << h("CLB_CONFIG_DATA_BYTES_SHIFT")) |
                    (32'(NUM_REGIONS) << h("CLB_CONFIG_NUM_REGIONS_SHIFT")) |
                    (32'(NUM_WR) << h("CLB_CONFIG_NUM_WR_SHIFT")) | (32'(NUM_RD) << h("CLB_CONFIG_NUM_RD_SHIFT"));
    foreach (plain[i]) begin
      bit [31:0] expect_value;
      expect_value = plain[i] == "CONFIG" ? expect_config : h({"CLB_RST_", plain[i]});
      reg_read(12'(h({"CLB_REG_", plain[i]})), v);
      $display("regs: %s %03h reset %08h", plain[i], h({"CLB_REG_", plain[i]}), v);
      if (v != expect_value) tb_error($sformatf("%s resets to %08h, header %08h", plain[i], v, expect_value));
    end
    for (int n = 0; n < NUM_REGIONS; n += NUM_REGIONS - 1) foreach (regions[i]) begin
      reg_read(12'(h("CLB_REGION_WINDOW") + h("CLB_REGION_STRIDE") * n + h({"CLB_REG_REGION_", regions[i]})), v);
      if (v != h({"CLB_RST_REGION_", regions[i]})) tb_error($sformatf("REGION%0d_%s resets to %08h", n, regions[i], v));
    end

    // Writable fields from the header masks
    region_mask["BASE_LO"] = h("CLB_REGION_BASE_LO_BASE_MASK");
    region_mask["BASE_HI"] = h("CLB_REGION_BASE_HI_BASE_MASK");
    region_mask["SIZE_LO"] = h("CLB_REGION_SIZE_LO_SIZE_MASK");
    region_mask["SIZE_HI"] = h("CLB_REGION_SIZE_HI_SIZE_MASK");
    region_mask["ATTR"] = h("CLB_REGION_ATTR_ENABLE_MASK") | h("CLB_REGION_ATTR_SECURE_MASK") |
                          h("CLB_REGION_ATTR_SNOOPED_MASK") | h("CLB_REGION_ATTR_TAG_MASK") |
                          h("CLB_REGION_ATTR_MASTER_MASK_MASK");
    $display("regs: read-write fields");
    for (int n = 0; n < NUM_REGIONS; n += (NUM_REGIONS - 1) / 3) foreach (regions[i]) begin
      bit [11:0] a;
      bit [31:0] pattern;
      if (!acc_has({"CLB_REG_REGION_", regions[i]}, "RW")) tb_error($sformatf("REGION_%s is not RW in the header", regions[i]));
      a = 12'(h("CLB_REGION_WINDOW") + h("CLB_REGION_STRIDE") * n + h({"CLB_REG_REGION_", regions[i]}));
      reg_write(a, 32'hFFFF_FFFF);
      reg_read(a, v);
      if (v != region_mask[regions[i]]) tb_error($sformatf("REGION%0d_%s reads %08h after all ones, mask %08h", n, regions[i], v, region_mask[regions[i]]));
      pattern = $urandom;
      apb_write_strb(a, pattern, 4'b0101, PROT_SEC, slverr);
      reg_read(a, v);
      if (v != (region_mask[regions[i]] & ((pattern & 32'h00FF00FF) | 32'hFF00FF00)))
        tb_error($sformatf("REGION%0d_%s byte strobes: %08h", n, regions[i], v));
      reg_write(a, 32'h0);
    end
    reg_write(12'(h("CLB_REG_CTRL")), 32'hFFFF_FFFF);
    reg_read(12'(h("CLB_REG_CTRL")), v);
    if (v != (h("CLB_CTRL_STRONG_MASK") | h("CLB_CTRL_IRQ_EN_MASK"))) tb_error($sformatf("CTRL reads %08h after all ones", v));
    reg_write(12'(h("CLB_REG_CTRL")), 32'h0);

    // Read-only registers ignore writes
    $display("regs: read-only registers");
    foreach (plain[i]) begin
      if (!acc_has({"CLB_REG_", plain[i]}, "RO") || acc_has({"CLB_REG_", plain[i]}, "RW")) continue;
      apb_write(12'(h({"CLB_REG_", plain[i]})), 32'hFFFF_FFFE, PROT_SEC, slverr);
      reg_read(12'(h({"CLB_REG_", plain[i]})), v);
      if (plain[i] == "ID" && v != h("CLB_RST_ID")) tb_error("ID changed by a write");
      if (plain[i] == "CONFIG" && v != expect_config) tb_error("CONFIG changed by a write");
      if (plain[i] != "ID" && plain[i] != "CONFIG" && plain[i] != "STATUS" && v != 0)
        tb_error($sformatf("%s reads %08h after a write", plain[i], v));
    end

    // Non-secure accesses reach only ID
    $display("regs: non-secure accesses");
    apb_read(12'h000, v, PROT_NS, slverr);
    if (slverr || v != h("CLB_RST_ID")) tb_error("non-secure read of ID failed");
    reg_write(12'h408, 32'h0000_1000);
    apb_write(12'h408, 32'hFFFF_FFC0, PROT_NS, slverr);
    apb_read(12'h408, v, PROT_NS, slverr);
    reg_read(12'h408, v);
    if (v != 32'h0000_1000) tb_error($sformatf("non-secure write changed REGION0_SIZE_LO to %08h", v));
    apb_write(12'h008, 32'h3, PROT_NS, slverr);
    reg_read(12'h008, v);
    if (v != 0) tb_error("non-secure write changed CTRL");
    reg_write(12'h408, 32'h0);

    // Unlisted addresses and regions past the table
    $display("regs: unlisted addresses");
    for (int i = 0; i < 10; i++) begin
      bit [11:0] list[10] = '{12'h014, 12'h018, 12'h01C, 12'h030, 12'h100, 12'h3FC, 12'h414, 12'h418, 12'h41C, 12'hFFC};
      apb_write(list[i], 32'hFFFF_FFFF, PROT_SEC, slverr);
      reg_read(list[i], v);
      if (v != 0) tb_error($sformatf("unlisted address %03h reads %08h", list[i], v));
    end
    if (NUM_REGIONS < 32) begin
      bit [11:0] a;
      a = 12'(h("CLB_REGION_WINDOW") + h("CLB_REGION_STRIDE") * NUM_REGIONS);
      apb_write(a + 12'h10, 32'hFFFF_FFFF, PROT_SEC, slverr);
      reg_read(a + 12'h10, v);
      if (v != 0) tb_error($sformatf("region %0d reads %08h", NUM_REGIONS, v));
    end

    // Commit, STRONG_ACTIVE and the write-one-to-clear bits
    $display("regs: commit and status");
    reg_write(12'h008, 32'h1);
    reg_read(12'h010, v);
    if (v[2]) tb_error("STRONG_ACTIVE set before the commit");
    commit();
    reg_read(12'h010, v);
    if (!v[2]) tb_error("STRONG_ACTIVE clear after the commit");
    reg_write(12'h008, 32'h0);
    commit();
    reg_read(12'h010, v);
    if (v != 0) tb_error($sformatf("STATUS reads %08h at rest", v));
    reg_write(12'h010, 32'h7);
    reg_write(12'h020, 32'hFFFF_FFFF);
    reg_read(12'h020, v);
    if (v != 0) tb_error($sformatf("FAULT_STATUS reads %08h after W1C at rest", v));
  endtask

  // Writes to a region in flight while it is reprogrammed
  task automatic test_commit_inflight();
    bit [39:0] a;
    a = 40'h00_3200_0000;
    u_home.set_grant_latency(40, 120);
    set_region(0, a, 40'h10000, attr(0, 1, 2, 8'hFF));
    commit();
    set_gaps(0, 30, 0);
    for (int i = 0; i < 24; i++) write_lines(8'(i % 4), a + 40'(i) * 40'h80, 1, PROT_SEC, user(0, 2));
    repeat (20) @(posedge clk);

    // Lower the region tag, so these writes now fail
    set_region(0, a, 40'h10000, attr(0, 1, 1, 8'hFF));
    reg_write(12'h00C, 32'h1);
    for (int i = 0; i < 8; i++) write_lines(8'(i % 4), a + 40'h4000 + 40'(i) * 40'h80, 1, PROT_SEC, user(0, 2));
    commit();
    for (int i = 0; i < 8; i++) write_lines(8'(i % 4), a + 40'h8000 + 40'(i) * 40'h80, 1, PROT_SEC, user(0, 2));
    wait_idle();
    check_fault_record();
  endtask

  // A commit while a checked write waits for its W data
  task automatic test_commit_wait_w();
    bit [31:0] v;
    bit slverr;
    bit [39:0] a;
    a = 40'h00_3300_0000;
    home_fast();
    set_region(1, a, 40'h1000, attr(0, 1, 0, 8'hFF));
    commit();
    u_axi.w_hold = 1;
    write_lines(8'h1, a, 2, PROT_SEC, 6'h0);
    repeat (20) @(posedge clk);
    set_region(1, a, 40'h1000, attr(0, 0, 0, 8'hFF));
    reg_write(12'h00C, 32'h1);
    repeat (10) @(posedge clk);
    reg_read(12'h00C, v);
    if (!v[0]) tb_error("commit finished while a split write still waits for W data");

    // Writes to shadows while busy are refused
    apb_write(12'h410 + 12'h20, 32'h0, PROT_SEC, slverr);
    if (!slverr) tb_error("region write while COMMIT is busy did not return PSLVERR");
    apb_write(12'h008, 32'h1, PROT_SEC, slverr);
    if (!slverr) tb_error("CTRL write while COMMIT is busy did not return PSLVERR");
    reg_read(12'h430, v);
    if (v != attr(0, 0, 0, 8'hFF)) tb_error($sformatf("REGION1_ATTR changed while busy: %08h", v));
    reg_write(12'h00C, 32'h1);

    // Reads go on under the old table while the write waits
    read_lines(8'h2, a + 40'h200, 1, PROT_SEC, 6'h0);
    wait_reads(2000, "read during a commit");
    u_axi.w_hold = 0;
    wait_idle();
    begin
      int polls;
      polls = 0;
      do begin
        reg_read(12'h00C, v);
        polls++;
      end while (v[0] && polls < 1000);
      if (v[0]) tb_error("commit never finished after the W data arrived");
    end
    write_lines(8'h1, a + 40'h400, 1, PROT_SEC, 6'h0);
    read_lines(8'h1, a + 40'h400, 1, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // A commit that changes the ordering mode with writes in flight
  task automatic test_commit_mode();
    u_home.set_grant_latency(10, 80);
    u_home.set_retry(10, 4, 12, 8, 24);
    set_gaps(10, 10, 10);
    fork
      random_traffic(150, 6, 0, 5);
      begin
        repeat (150) @(posedge clk);
        reg_write(12'h008, 32'h1);
        commit();
        $display("[%0d] mode: strong active", cycle);
        repeat (300) @(posedge clk);
        reg_write(12'h008, 32'h0);
        commit();
        $display("[%0d] mode: weak active", cycle);
      end
    join
    wait_idle();
  endtask

  // WRAP burst whose lines fall in two regions
  task automatic test_wrap_regions();
    bit [39:0] a;
    a = 40'h00_3400_0000;
    home_fast();
    set_region(0, a, 40'h100, attr(0, 1, 0, 8'hFF));
    set_region(1, a + 40'h100, 40'h100, attr(0, 0, 2, 8'hFF));
    commit();
    write_rand(8'h1, a + 40'hC0, 15, MAX_SIZE, 2, PROT_SEC, user(0, 0), 0);
    write_rand(8'h1, a + 40'h1C0, 15, MAX_SIZE, 2, PROT_SEC, user(0, 1), 1);
    wait_idle();
    axi_read(8'h2, a + 40'hC0, 15, MAX_SIZE, 2, PROT_SEC, user(0, 0));
    axi_read(8'h2, a + 40'hC0, 15, MAX_SIZE, 2, PROT_SEC, user(0, 2));
    wait_idle();
  endtask

  // Copy engine: AW, then AR, then W only after the R data
  task automatic copy_engine(input bit [39:0] src, input bit [39:0] dst, input bit with_commit, input int fill);
    u_axi.w_hold = 1;
    for (int i = 0; i < fill; i++) write_lines(8'h7, dst + 40'h10000 + 40'(i) * 40'h40, 1, PROT_SEC, 6'h0);
    write_lines(8'h1, dst, 4, PROT_SEC, 6'h0);
    repeat (4) @(posedge clk);
    read_lines(8'h2, src, 4, PROT_SEC, 6'h0);
    if (with_commit) begin
      repeat (5) @(posedge clk);
      reg_write(12'h00C, 32'h1);
    end
    wait_reads(5000, "copy engine read");
    u_axi.w_hold = 0;
    wait_idle();
    if (with_commit) commit();
  endtask

  task automatic test_copy_engine();
    home_fast();
    $display("copy: weak mode");
    copy_engine(40'h00_3500_0000, 40'h00_3600_0000, 0, 0);
    $display("copy: with a commit");
    copy_engine(40'h00_3500_1000, 40'h00_3600_1000, 1, 0);
    $display("copy: strong mode, every write tracker busy");
    set_strong(1);
    copy_engine(40'h00_3500_2000, 40'h00_3600_2000, 0, NUM_WR);
    copy_engine(40'h00_3500_3000, 40'h00_3600_3000, 1, NUM_WR);
  endtask

  // A strong read of a line whose write waits for a tracker sees it; two FIXED beats to one line
  task automatic test_strong_read_write_waiting();
    bit [39:0] a;
    a = 40'h00_3700_0000;
    u_home.set_grant_latency(30, 60);
    set_strong(1);
    for (int i = 0; i < NUM_WR + 8; i++) write_lines(8'(i % 4), a + 40'(i) * 40'h40, 1, PROT_SEC, 6'h0);
    write_lines(8'h5, a + 40'h8000, 1, PROT_SEC, 6'h0);
    read_lines(8'h6, a + 40'h8000, 1, PROT_SEC, 6'h0);
    wait_idle();
    write_rand(8'h5, a + 40'h9000, 1, MAX_SIZE, 0, PROT_SEC, 6'h0, 0);
    axi_read(8'h6, a + 40'h9000, 0, MAX_SIZE, 1, PROT_SEC, 6'h0);
    write_rand(8'h5, a + 40'h9100, 3, 2, 0, PROT_SEC, 6'h0, 1);
    read_lines(8'h6, a + 40'h9100, 1, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // A strong read waiting for a read tracker while its write is acknowledged must not hang
  task automatic test_strong_read_tracker_wait();
    bit [39:0] a;
    a = 40'h00_3800_0000;
    u_home.set_grant_latency(40, 80);
    u_home.set_comp_latency(1, 2);
    set_strong(1);
    write_lines(8'h1, a, 1, PROT_SEC, 6'h0);
    for (int i = 0; i < NUM_RD + 4; i++) read_lines(8'(2 + i % 4), a + 40'h10000 + 40'(i) * 40'h40, 1, PROT_SEC, 6'h0);
    read_lines(8'h7, a, 1, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // Back-to-back single-line reads of one ID with RREADY high
  task automatic test_reads_back_to_back();
    home_fast();
    u_home.set_grant_latency(1, 3);
    for (int i = 0; i < 64; i++) read_lines(8'h3, 40'h00_3900_0000 + 40'(i) * 40'h40, 1, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // A failing and a zero-strobe write to L, then a write and a strong read of L
  task automatic test_failing_and_empty_write_release();
    bit [39:0] a;
    a = 40'h00_3A00_0000;
    home_fast();
    set_region(0, a, 40'h1000, attr(0, 1, 0, 8'h01));
    reg_write(12'h008, 32'h1);
    commit();
    write_lines(8'h1, a, 1, PROT_SEC, user(3, 0));
    write_rand(8'h1, a, BEATS_PER_LINE - 1, MAX_SIZE, 1, PROT_SEC, user(0, 0), 2);
    write_lines(8'h1, a, 1, PROT_SEC, user(0, 0));
    read_lines(8'h2, a, 1, PROT_SEC, user(0, 0));
    wait_idle();
  endtask

  // A two-line burst on an idle ID whose first line fails gives SLVERR
  task automatic test_burst_first_line_fails();
    bit [39:0] a;
    a = 40'h00_3B00_0000;
    home_fast();
    set_region(0, a, 40'h40, attr(1, 1, 0, 8'hFF));
    commit();
    write_lines(8'h9, a, 2, PROT_NS, 6'h0);
    wait_idle();
    read_lines(8'hA, a, 2, PROT_NS, 6'h0);
    wait_idle();
  endtask

  // A failing write gives no BVALID before its last W beat
  task automatic test_failing_write_b_after_w();
    bit [39:0] a;
    a = 40'h00_3C00_0000;
    home_fast();
    set_region(0, a, 40'h1000, attr(1, 1, 0, 8'hFF));
    commit();
    u_axi.w_hold = 1;
    write_lines(8'h1, a, 2, PROT_NS, 6'h0);
    sb_clear_timing();
    repeat (200) @(posedge clk);
    if (b_cycles.size() != 0) tb_error("BVALID for a failing write before its W data");
    u_axi.w_hold = 0;
    wait_idle();
  endtask

  // Count R idle cycles between the first and the last beat
  function automatic int r_bubbles();
    if (r_cycles.size() < 2) return -1;
    return int'(r_cycles[$] - r_cycles[0]) + 1 - r_cycles.size();
  endfunction

  // Read data every cycle from back-to-back reads
  task automatic test_read_data_rate();
    int bubbles;
    u_home.set_trackers(128);
    u_home.set_grant_latency(20, 20);
    u_home.set_comp_latency(1, 1);
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);
    repeat (20) @(posedge clk);
    sb_clear_timing();
    for (int i = 0; i < 32; i++) read_lines(8'(i % 8), 40'h00_3D00_0000 + 40'(i) * 40'h100, 4, PROT_SEC, 6'h0);
    wait_idle();
    bubbles = r_bubbles();
    $display("read data rate: %0d beats, %0d idle cycles between the first and last beat", r_cycles.size(), bubbles);
    $display("read data rate: %0d requests from cycle %0d to %0d", txreq_cycles.size(), txreq_cycles[0], txreq_cycles[$]);
    if (bubbles < 0 || bubbles > 8) tb_error($sformatf("read data had %0d bubbles beyond the credit loop", bubbles));
  endtask

  // One ID streaming several lines returns its beats without a gap
  task automatic test_read_stream_no_gap();
    int bubbles;
    u_home.set_trackers(128);
    u_home.set_grant_latency(20, 20);
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);
    repeat (20) @(posedge clk);
    sb_clear_timing();
    read_lines(8'h4, 40'h00_3E00_0000, 16, PROT_SEC, 6'h0);
    wait_idle();
    bubbles = r_bubbles();
    $display("read stream: %0d beats, %0d gaps", r_cycles.size(), bubbles);
    if (bubbles != 0) tb_error($sformatf("one ID streaming 16 lines had %0d gaps", bubbles));
  endtask

  // Dispatcher of this file
  task automatic run_tb_test(input string name, output bit found);
    found = 1;
    case (name)
      "test_smoke": test_smoke();
      "test_bursts": begin
        home_fast();
        test_bursts();
      end
      "test_bursts_gaps": begin
        u_home.set_retry(20, 4, 12, 8, 24);
        set_gaps(40, 40, 40);
        set_backpressure(40, 40);
        test_bursts();
      end
      "test_random": test_random(0, 200);
      "test_random_strong": test_random(1, 200);
      "test_random_init": test_random(0, 100);
      "test_same_line_reads": test_same_line_reads();
      "test_check_fail": test_check_fail();
      "test_overlap": test_overlap();
      "test_reset_traffic": test_reset_traffic();
      "test_latency": test_latency(1, 1);
      "test_regs": test_regs();
      "test_commit_inflight": test_commit_inflight();
      "test_commit_wait_w": test_commit_wait_w();
      "test_commit_mode": test_commit_mode();
      "test_wrap_regions": test_wrap_regions();
      "test_copy_engine": test_copy_engine();
      "test_strong_read_write_waiting": test_strong_read_write_waiting();
      "test_strong_read_tracker_wait": test_strong_read_tracker_wait();
      "test_reads_back_to_back": test_reads_back_to_back();
      "test_failing_and_empty_write_release": test_failing_and_empty_write_release();
      "test_burst_first_line_fails": test_burst_first_line_fails();
      "test_write_latency": test_latency(0, 1);
      "test_failing_write_b_after_w": test_failing_write_b_after_w();
      "test_read_data_rate": test_read_data_rate();
      "test_read_stream_no_gap": test_read_stream_no_gap();
      default: found = 0;
    endcase
  endtask

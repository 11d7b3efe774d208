// Home node data buffer unit testbench

module clb_hn_dbuf_tb;
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;

`ifdef CLB_SMALL
  localparam int DATA_W = 128;
  localparam int NUM_HT = 64;
  localparam int NUM_BUF = 4;
  localparam int NUM_BANK = 4;
`else
  localparam int DATA_W = 256;
  localparam int NUM_HT = 128;
  localparam int NUM_BUF = 7;
  localparam int NUM_BANK = 8;
`endif
  localparam int STRB_W = DATA_W / 8;
  localparam int BEATS = LINE_W / DATA_W;
  localparam int MEM_SRC = NUM_BUF - 1;
  localparam int WORDS = NUM_HT / NUM_BANK;
  localparam int MEM_ACTIVE = 3;
  localparam int STALL_LIMIT = 3000;
  localparam int RATE_WARM = 60;
  localparam int RATE_WINDOW = 400;

  typedef enum int {
    KIND_OWN,
    KIND_SNOOP,
    KIND_MEM
  } kind_e;

  // A line of data offered by one source
  typedef struct {
    int                     htid;
    kind_e                  kind;
    bit                     dirty;
    logic [LINE_W-1:0]      data;
    logic [LINE_STRB_W-1:0] be;
    bit [BEATS-1:0]         cancel;
    bit [BEATS-1:0]         err;
  } wjob_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT connections
  logic     [NUM_BUF-1:0]              in_valid;
  logic     [NUM_BUF-1:0]              in_ready;
  hn_beat_t [NUM_BUF-1:0]              in_hdr;
  logic     [NUM_BUF-1:0][DATA_W-1:0]  in_data;
  logic     [NUM_BUF-1:0][STRB_W-1:0]  in_be;
  logic     [NUM_BUF-1:0]              done_valid;
  hn_beat_t [NUM_BUF-1:0]              done;
  logic     [NUM_HT-1:0]               clear;
  logic     [NUM_BUF-1:0]              rd_valid;
  logic     [NUM_BUF-1:0]              rd_ready;
  logic     [NUM_BUF-1:0][HT_IDX_W-1:0] rd_htid;
  logic     [NUM_BUF-1:0]              out_valid;
  logic     [NUM_BUF-1:0]              out_ready;
  logic     [NUM_BUF-1:0][DATA_W-1:0]  out_data;
  logic     [NUM_BUF-1:0][STRB_W-1:0]  out_be;
  logic     [NUM_BUF-1:0][BEAT_NUM_W-1:0] out_beat;
  logic     [NUM_BUF-1:0]              out_last;

  clb_hn_dbuf #(
    .DATA_W (DATA_W),
    .NUM_HT (NUM_HT),
    .NUM_BUF(NUM_BUF)
  ) dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_in_valid  (in_valid),
    .o_in_ready  (in_ready),
    .i_in        (in_hdr),
    .i_in_data   (in_data),
    .i_in_be     (in_be),
    .o_done_valid(done_valid),
    .o_done      (done),
    .i_clear     (clear),
    .i_rd_valid  (rd_valid),
    .o_rd_ready  (rd_ready),
    .i_rd_htid   (rd_htid),
    .o_out_valid (out_valid),
    .i_out_ready (out_ready),
    .o_out_data  (out_data),
    .o_out_be    (out_be),
    .o_out_beat  (out_beat),
    .o_out_last  (out_last)
  );

  // Reference model: line contents and byte masks
  logic [LINE_W-1:0]      m_data [NUM_HT];
  logic [LINE_STRB_W-1:0] m_mask [NUM_HT];

  // Tracker use: rounds of concurrent writes, then reads of the result
  bit tr_busy [NUM_HT];
  int tr_rounds [NUM_HT];
  int tr_writes [NUM_HT];
  int tr_reads [NUM_HT];
  int tr_round_reads [NUM_HT];

  // Source state
  wjob_t src_q [NUM_BUF][$];
  wjob_t src_job [NUM_BUF];
  bit    src_active [NUM_BUF];
  int    src_beat [NUM_BUF];
  wjob_t mem_act [$];
  int    mem_act_beat [$];
  int    mem_pick;
  wjob_t out_job [NUM_BUF][NUM_HT];
  bit    out_has [NUM_BUF][NUM_HT];

  // Sink state
  int rd_q [NUM_BUF][$];
  int exp_q [NUM_BUF][$];
  int snk_beat [NUM_BUF];

  // Handshakes seen at the clock edge, applied to the inputs after it
  bit src_taken [NUM_BUF];
  bit rd_taken [NUM_BUF];

  // Clears of the next cycle
  bit clear_next [NUM_HT];

  // Phase settings
  bit engine_on;
  int alloc_pct;
  int src_pct;
  int rd_pct;
  int ready_pct;
  int interleave_pct;
  int alloc_target;
  bit rate_mode;

  // Bench state
  int cycle;
  int errors;
  int allocs;
  int writes_done;
  int reads_done;
  int merges_own_first;
  int merges_fill_first;
  int cancels;
  int interleaves;
  int last_progress;
  int src_count [NUM_BUF];
  int snk_count [NUM_BUF];
  int rate_src [NUM_BUF];
  int rate_snk [NUM_BUF];
  bit rate_count_on;
  int rate_src_next [NUM_BUF];
  int rate_snk_next [NUM_BUF];
  bit own_seen [NUM_HT];
  bit fill_seen [NUM_HT];

  // Report a mismatch
  task automatic fail_check(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic bit chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic logic [LINE_W-1:0] rand_line();
    logic [LINE_W-1:0] line;
    for (int w = 0; w < LINE_W / 32; w++) begin
      line[w*32+:32] = $urandom();
    end
    return line;
  endfunction

  function automatic logic [LINE_STRB_W-1:0] rand_bytes();
    logic [LINE_STRB_W-1:0] bytes;
    for (int w = 0; w < LINE_STRB_W / 32; w++) begin
      bytes[w*32+:32] = $urandom();
    end
    return bytes;
  endfunction

  // Apply a completed write to the model
  task automatic model_apply(input wjob_t job);
    int h;
    h = job.htid;
    for (int b = 0; b < LINE_STRB_W; b++) begin
      if (job.kind == KIND_OWN) begin
        if (job.be[b] && !job.cancel[b/STRB_W]) begin
          m_data[h][b*8+:8] = job.data[b*8+:8];
          m_mask[h][b]      = 1'b1;
        end
      end else if (!m_mask[h][b]) begin
        m_data[h][b*8+:8] = job.data[b*8+:8];
      end
    end
    if (job.kind != KIND_OWN) begin
      m_mask[h] = '1;
    end
  endtask

  // Build a write of one kind for a tracker
  function automatic wjob_t make_job(input int htid, input kind_e kind);
    wjob_t job;
    int    shape;
    job.htid   = htid;
    job.kind   = kind;
    job.dirty  = (kind == KIND_SNOOP) && chance(50);
    job.data   = rand_line();
    job.be     = '1;
    job.cancel = '0;
    job.err    = '0;
    if (kind == KIND_OWN) begin
      shape = int'($urandom_range(99));
      if (shape < 35) begin
        job.be = '1;
      end else if (shape < 75) begin
        job.be = rand_bytes();
      end else if (shape < 90) begin
        job.be = rand_bytes() & rand_bytes() & rand_bytes();
      end else begin
        job.cancel = chance(50) ? '1 : BEATS'($urandom());
      end
    end
    if (kind == KIND_MEM) begin
      for (int b = 0; b < BEATS; b++) begin
        job.err[b] = chance(4);
      end
    end
    return job;
  endfunction

  // Queue a write on a source
  task automatic push_write(input int s, input wjob_t job);
    if (out_has[s][job.htid]) begin
      fail_check($sformatf("bench: second write of tracker %0d on source %0d", job.htid, s));
    end
    out_has[s][job.htid] = 1'b1;
    out_job[s][job.htid] = job;
    src_q[s].push_back(job);
  endtask

  // Start a round of one or two concurrent writes on different sources
  task automatic start_round(input int h);
    int    own_src;
    int    fill_src;
    kind_e fill_kind;
    int    shape;
    own_src  = -1;
    fill_src = -1;
    shape    = int'($urandom_range(99));
    if (shape < 30) begin
      own_src = int'($urandom_range(MEM_SRC - 1));
    end else if (shape < 60) begin
      fill_src = int'($urandom_range(MEM_SRC));
    end else begin
      own_src  = int'($urandom_range(MEM_SRC - 1));
      fill_src = int'($urandom_range(MEM_SRC));
      if (fill_src == own_src) begin
        fill_src = MEM_SRC;
      end
    end
    tr_writes[h] = 0;
    if (own_src >= 0) begin
      push_write(own_src, make_job(h, KIND_OWN));
      tr_writes[h]++;
    end
    if (fill_src >= 0) begin
      fill_kind = (fill_src == MEM_SRC) ? KIND_MEM : KIND_SNOOP;
      push_write(fill_src, make_job(h, fill_kind));
      tr_writes[h]++;
    end
    tr_rounds[h]--;
    tr_round_reads[h] = ((tr_rounds[h] == 0) || chance(40)) ? int'($urandom_range(1, 3)) : 0;
  endtask

  // Queue the reads of a finished round, or go on
  task automatic round_written(input int h);
    if (tr_round_reads[h] > 0) begin
      tr_reads[h] = tr_round_reads[h];
      for (int r = 0; r < tr_round_reads[h]; r++) begin
        rd_q[$urandom_range(NUM_BUF-1)].push_back(h);
      end
    end else if (tr_rounds[h] > 0) begin
      start_round(h);
    end else begin
      tr_busy[h] = 1'b0;
    end
  endtask

  task automatic read_finished(input int h);
    if (!tr_busy[h]) begin
      return;
    end
    tr_reads[h]--;
    if (tr_reads[h] == 0) begin
      if (tr_rounds[h] > 0) begin
        start_round(h);
      end else begin
        tr_busy[h] = 1'b0;
      end
    end
  endtask

  // Allocate a free tracker: clear its mask and start its first round
  task automatic engine_step();
    int h;
    if (!engine_on || (allocs >= alloc_target) || !chance(alloc_pct)) begin
      return;
    end
    h = int'($urandom_range(NUM_HT - 1));
    if (tr_busy[h]) begin
      return;
    end
    allocs++;
    tr_busy[h]    = 1'b1;
    tr_rounds[h]  = int'($urandom_range(1, 3));
    own_seen[h]   = 1'b0;
    fill_seen[h]  = 1'b0;
    clear[h]      = 1'b1;
    m_mask[h]     = '0;
    start_round(h);
  endtask

  // Check a line-done event against the write it ends
  task automatic check_done(input int s);
    wjob_t job;
    int    h;
    h = int'(done[s].htid);
    if ((h >= NUM_HT) || !out_has[s][h]) begin
      fail_check($sformatf("source %0d: done for tracker %0d that has no write", s, h));
      return;
    end
    job = out_job[s][h];
    if (!done[s].last || (int'(done[s].beat) != BEATS - 1)) begin
      fail_check($sformatf("source %0d: done beat %0d last %0b", s, done[s].beat, done[s].last));
    end
    if ((done[s].own != (job.kind == KIND_OWN)) || (done[s].snoop != (job.kind == KIND_SNOOP))) begin
      fail_check($sformatf("source %0d tracker %0d: done own %0b snoop %0b", s, h, done[s].own, done[s].snoop));
    end
    if (done[s].dirty != job.dirty) begin
      fail_check($sformatf("source %0d tracker %0d: done dirty %0b", s, h, done[s].dirty));
    end
    if (done[s].cancel != job.cancel[BEATS-1]) begin
      fail_check($sformatf("source %0d tracker %0d: done cancel %0b", s, h, done[s].cancel));
    end
    if (done[s].err != (job.err != '0)) begin
      fail_check($sformatf("source %0d tracker %0d: done err %0b, beats %b", s, h, done[s].err, job.err));
    end
    out_has[s][h] = 1'b0;
    if (job.kind == KIND_OWN) begin
      if (fill_seen[h] && (job.be != '0) && (job.cancel != '1)) begin
        merges_fill_first++;
      end
      own_seen[h] = 1'b1;
      if (job.cancel != '0) begin
        cancels++;
      end
    end else begin
      if (own_seen[h] && (m_mask[h] != '0) && (m_mask[h] != '1)) begin
        merges_own_first++;
      end
      fill_seen[h] = 1'b1;
    end
    model_apply(job);
    writes_done++;
    last_progress = cycle;
    if (rate_mode) begin
      if (s == MEM_SRC) begin
        clear_next[h] = 1'b1;
        m_mask[h]     = '0;
      end
    end else if (tr_busy[h]) begin
      tr_writes[h]--;
      if (tr_writes[h] == 0) begin
        round_written(h);
      end
    end
  endtask

  // Check one beat on a sink against the model
  task automatic check_beat(input int t);
    int h;
    int b;
    if (exp_q[t].size() == 0) begin
      fail_check($sformatf("sink %0d: beat with no read", t));
      return;
    end
    h = exp_q[t][0];
    b = snk_beat[t];
    if ((int'(out_beat[t]) != b) || (out_last[t] != (b == BEATS - 1))) begin
      fail_check($sformatf(
                 "sink %0d tracker %0d: beat %0d last %0b, expected beat %0d", t, h, out_beat[t], out_last[t], b));
    end
    if (out_be[t] !== m_mask[h][b*STRB_W+:STRB_W]) begin
      fail_check($sformatf(
                 "sink %0d tracker %0d beat %0d: mask %h, expected %h", t, h, b, out_be[t], m_mask[h][b*STRB_W+:STRB_W]
                 ));
    end
    for (int y = 0; y < STRB_W; y++) begin
      if (m_mask[h][b*STRB_W+y] && (out_data[t][y*8+:8] !== m_data[h][(b*STRB_W+y)*8+:8])) begin
        fail_check($sformatf(
                   "sink %0d tracker %0d beat %0d byte %0d: %h, expected %h",
                   t,
                   h,
                   b,
                   y,
                   out_data[t][y*8+:8],
                   m_data[h][(b*STRB_W+y)*8+:8]
                   ));
        break;
      end
    end
    if (b == BEATS - 1) begin
      snk_beat[t] = 0;
      void'(exp_q[t].pop_front());
      reads_done++;
      last_progress = cycle;
      if (!rate_mode) begin
        read_finished(h);
      end
    end else begin
      snk_beat[t] = b + 1;
    end
  endtask

  // Look at the handshakes of the cycle that ends
  task automatic sample ();
    for (int s = 0; s < NUM_BUF; s++) begin
      if (in_valid[s] && in_ready[s]) begin
        src_count[s]++;
        if (rate_count_on) begin
          rate_src[s]++;
        end
        src_taken[s] = 1'b1;
        if (s == MEM_SRC) begin
          mem_act_beat[mem_pick]++;
          if (mem_act_beat[mem_pick] == BEATS) begin
            mem_act.delete(mem_pick);
            mem_act_beat.delete(mem_pick);
          end
        end else begin
          src_beat[s]++;
          if (src_beat[s] == BEATS) begin
            src_active[s] = 1'b0;
          end
        end
      end
      if (done_valid[s]) begin
        check_done(s);
      end
    end
    for (int t = 0; t < NUM_BUF; t++) begin
      if (rd_valid[t] && rd_ready[t]) begin
        exp_q[t].push_back(rd_q[t].pop_front());
        rd_taken[t] = 1'b1;
      end
      if (out_valid[t] && out_ready[t]) begin
        snk_count[t]++;
        if (rate_count_on) begin
          rate_snk[t]++;
        end
        check_beat(t);
      end
    end
  endtask

  // Present one beat of a source's line
  task automatic set_beat(input int s, input wjob_t job, input int b);
    in_valid[s]        = 1'b1;
    in_hdr[s]          = '0;
    in_hdr[s].htid     = HT_IDX_W'(job.htid);
    in_hdr[s].beat     = BEAT_NUM_W'(b);
    in_hdr[s].last     = (b == BEATS - 1);
    in_hdr[s].own      = (job.kind == KIND_OWN);
    in_hdr[s].snoop    = (job.kind == KIND_SNOOP);
    in_hdr[s].dirty    = job.dirty;
    in_hdr[s].cancel   = job.cancel[b];
    in_hdr[s].err      = job.err[b];
    in_data[s]         = job.data[b*DATA_W+:DATA_W];
    in_be[s]           = (job.kind == KIND_OWN) ? job.be[b*STRB_W+:STRB_W] : '1;
  endtask

  // Drive the inputs of the next cycle
  task automatic drive();
    for (int s = 0; s < NUM_BUF; s++) begin
      in_valid[s]  = in_valid[s] && !src_taken[s];
      rd_valid[s]  = rd_valid[s] && !rd_taken[s];
      src_taken[s] = 1'b0;
      rd_taken[s]  = 1'b0;
    end
    for (int h = 0; h < NUM_HT; h++) begin
      clear[h]      = clear_next[h];
      clear_next[h] = 1'b0;
    end
    engine_step();

    // Ordered sources hold a beat until it is taken
    for (int s = 0; s < MEM_SRC; s++) begin
      if (in_valid[s]) begin
        continue;
      end
      if (!src_active[s] && (src_q[s].size() > 0)) begin
        src_job[s]    = src_q[s].pop_front();
        src_active[s] = 1'b1;
        src_beat[s]   = 0;
      end
      if (src_active[s] && chance(src_pct)) begin
        set_beat(s, src_job[s], src_beat[s]);
      end
    end

    // Memory beats interleave across up to MEM_ACTIVE lines
    if (!in_valid[MEM_SRC]) begin
      while ((mem_act.size() < MEM_ACTIVE) && (src_q[MEM_SRC].size() > 0) && ((mem_act.size() == 0) || chance(
        interleave_pct
      ))) begin
        mem_act.push_back(src_q[MEM_SRC].pop_front());
        mem_act_beat.push_back(0);
      end
      if ((mem_act.size() > 0) && chance(src_pct)) begin
        mem_pick = (mem_act.size() > 1) ? int'($urandom_range(mem_act.size() - 1)) : 0;
        if ((mem_pick != 0) && (mem_act_beat[0] > 0)) begin
          interleaves++;
        end
        set_beat(MEM_SRC, mem_act[mem_pick], mem_act_beat[mem_pick]);
      end
    end

    // Sinks
    for (int t = 0; t < NUM_BUF; t++) begin
      if (!rd_valid[t]) begin
        if ((rd_q[t].size() > 0) && chance(rd_pct)) begin
          rd_valid[t] = 1'b1;
          rd_htid[t]  = HT_IDX_W'(rd_q[t][0]);
        end
      end
      out_ready[t] = chance(ready_pct);
    end
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    sample ();
    #1;
    drive();
    if (cycle - last_progress > STALL_LIMIT) begin
      $fatal(1, "FAIL clb_hn_dbuf_tb: no progress for %0d cycles at cycle %0d", STALL_LIMIT, cycle);
    end
  endtask

  function automatic bit bench_idle();
    for (int s = 0; s < NUM_BUF; s++) begin
      if ((src_q[s].size() > 0) || src_active[s] || (rd_q[s].size() > 0) ||
          (exp_q[s].size() > 0) || in_valid[s] || rd_valid[s]) begin
        return 1'b0;
      end
      for (int h = 0; h < NUM_HT; h++) begin
        if (out_has[s][h]) begin
          return 1'b0;
        end
      end
    end
    for (int h = 0; h < NUM_HT; h++) begin
      if (tr_busy[h]) begin
        return 1'b0;
      end
    end
    return mem_act.size() == 0;
  endfunction

  // Random traffic until the given number of trackers have been used
  task automatic run_phase(input string name, input int target, input int a_pct, input int s_pct, input int r_pct,
                           input int o_pct, input int i_pct);
    int start_writes;
    int start_reads;
    start_writes   = writes_done;
    start_reads    = reads_done;
    alloc_target   = allocs + target;
    alloc_pct      = a_pct;
    src_pct        = s_pct;
    rd_pct         = r_pct;
    ready_pct      = o_pct;
    interleave_pct = i_pct;
    engine_on      = 1'b1;
    last_progress  = cycle;
    $display("[%0d] phase %s: %0d trackers", cycle, name, target);
    while ((allocs < alloc_target) || !bench_idle()) begin
      step();
    end
    engine_on = 1'b0;
    $display("[%0d] phase %s done: %0d writes, %0d reads", cycle, name, writes_done - start_writes,
             reads_done - start_reads);
  endtask

  // Stream unopposed lines on every source and sink at once, one source and one sink per bank,
  // and count the beats in a window
  task automatic run_rate();
    int bank;
    int next_word [NUM_BUF];
    $display("[%0d] phase rate: every source and sink streaming", cycle);
    rate_mode = 1'b1;
    src_pct   = 100;
    rd_pct    = 100;
    ready_pct = 100;
    interleave_pct = 0;

    // Fill the lines the sinks will read, in the upper half of each bank
    for (int t = 0; t < NUM_BUF; t++) begin
      for (int w = WORDS / 2; w < WORDS; w++) begin
        clear_next[w*NUM_BANK+t] = 1'b1;
        m_mask[w*NUM_BANK+t]     = '0;
      end
    end
    step();
    for (int t = 0; t < NUM_BUF; t++) begin
      for (int w = WORDS / 2; w < WORDS; w++) begin
        push_write((t == MEM_SRC) ? 0 : t, make_job(w * NUM_BANK + t, KIND_OWN));
      end
    end
    last_progress = cycle;
    while (!bench_idle()) begin
      step();
    end

    // Stream
    for (int s = 0; s < NUM_BUF; s++) begin
      next_word[s] = 0;
      rate_src[s]  = 0;
      rate_snk[s]  = 0;
    end
    for (int c = 0; c < RATE_WARM + RATE_WINDOW; c++) begin
      rate_count_on = (c >= RATE_WARM);
      for (int s = 0; s < NUM_BUF; s++) begin
        bank = s;
        if (src_q[s].size() + int'(src_active[s]) + mem_act.size() * int'(s == MEM_SRC) < 2) begin
          if (!out_has[s][next_word[s]*NUM_BANK+bank]) begin
            wjob_t job;
            job      = make_job(next_word[s] * NUM_BANK + bank, (s == MEM_SRC) ? KIND_MEM : KIND_OWN);
            job.be     = '1;
            job.cancel = '0;
            job.err    = '0;
            push_write(s, job);
            next_word[s] = (next_word[s] + 1) % (WORDS / 2);
          end
        end
        if (rd_q[s].size() < 2) begin
          rd_q[s].push_back((WORDS / 2 + (c % (WORDS / 2))) * NUM_BANK + s);
        end
      end
      step();
    end
    rate_count_on = 1'b0;
    for (int s = 0; s < NUM_BUF; s++) begin
      $display("[%0d] rate: source %0d %0d beats, sink %0d %0d beats in %0d cycles", cycle, s, rate_src[s], s,
               rate_snk[s], RATE_WINDOW);
      if (rate_src[s] != RATE_WINDOW) begin
        fail_check($sformatf("source %0d moved %0d beats in %0d cycles", s, rate_src[s], RATE_WINDOW));
      end
      if (rate_snk[s] != RATE_WINDOW) begin
        fail_check($sformatf("sink %0d moved %0d beats in %0d cycles", s, rate_snk[s], RATE_WINDOW));
      end
    end

    // Drain
    last_progress = cycle;
    while (!bench_idle()) begin
      step();
    end
    rate_mode = 1'b0;
    repeat (2) step();
  endtask

  initial begin
    cycle         = 0;
    errors        = 0;
    allocs        = 0;
    engine_on     = 1'b0;
    rate_mode     = 1'b0;
    rate_count_on = 1'b0;
    in_valid      = '0;
    in_hdr        = '0;
    in_data       = '0;
    in_be         = '0;
    clear         = '0;
    rd_valid      = '0;
    rd_htid       = '0;
    out_ready     = '0;
    mem_pick      = 0;
    for (int h = 0; h < NUM_HT; h++) begin
      tr_busy[h]    = 1'b0;
      clear_next[h] = 1'b0;
      m_mask[h]     = '0;
      m_data[h]     = '0;
      for (int s = 0; s < NUM_BUF; s++) begin
        out_has[s][h] = 1'b0;
      end
    end
    for (int s = 0; s < NUM_BUF; s++) begin
      src_active[s] = 1'b0;
      src_taken[s]  = 1'b0;
      rd_taken[s]   = 1'b0;
      snk_beat[s]   = 0;
      src_count[s]  = 0;
      snk_count[s]  = 0;
    end
    $display("clb_hn_dbuf_tb: DATA_W=%0d NUM_HT=%0d NUM_BUF=%0d", DATA_W, NUM_HT, NUM_BUF);
    repeat (4) @(posedge clk);
    if ((in_ready != '0) || (done_valid != '0) || (out_valid != '0)) begin
      fail_check("output high in reset");
    end
    #1 rst_n = 1'b1;
    repeat (2) step();

    // Random traffic on every source and sink, then with backpressure and gaps
    run_phase("open", 400, 60, 100, 100, 100, 30);
    run_phase("backpressure", 400, 60, 70, 60, 50, 50);
    run_phase("sparse", 200, 20, 40, 40, 30, 80);
    run_phase("crowded", 600, 90, 90, 90, 80, 60);

    // Full rate on every source and sink at once
    run_rate();

    // Random traffic again over what the rate phase left
    run_phase("after rate", 300, 60, 80, 80, 70, 50);

    for (int s = 0; s < NUM_BUF; s++) begin
      if ((src_count[s] == 0) || (snk_count[s] == 0)) begin
        fail_check($sformatf("port %0d: source %0d beats, sink %0d beats", s, src_count[s], snk_count[s]));
      end
    end
    if ((merges_own_first == 0) || (merges_fill_first == 0) || (cancels == 0) || (interleaves == 0)) begin
      fail_check("a merge order, a cancelled write or an interleaved memory line was never seen");
    end
    $display(
      "[%0d] totals: %0d trackers, %0d writes, %0d reads, %0d own-then-fill merges, %0d fill-then-own merges, %0d cancelled writes, %0d interleaved memory beats",
      cycle, allocs, writes_done, reads_done, merges_own_first, merges_fill_first, cancels, interleaves);
    if (errors == 0) begin
      $display("PASS clb_hn_dbuf_tb DATA_W=%0d NUM_HT=%0d", DATA_W, NUM_HT);
      $finish;
    end else begin
      $fatal(1, "FAIL clb_hn_dbuf_tb DATA_W=%0d NUM_HT=%0d: %0d errors", DATA_W, NUM_HT, errors);
    end
  end

endmodule

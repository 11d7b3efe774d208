// Testbench tasks

  localparam bit [2:0] APB_SEC = 3'b000;
  localparam bit [2:0] APB_NS = 3'b010;
  localparam int MAX_SIZE = $clog2(DATA_BYTES);

  // Walk reads are checked for the context's NS bit while every context agrees on it
  bit walk_ns_set;

  // Register accesses checked against the mirror
  task automatic apb_write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb, input bit ns,
                           output bit slverr);
    bit [31:0] rdata;
    bit timeout;
    bit refused;
    refused = model.reg_write(addr, data, strb, ns);
    u_apb.transfer(1'b1, addr, data, strb, ns ? APB_NS : APB_SEC, rdata, slverr, timeout);
    if (timeout) tb_error($sformatf("APB write of %03h got no PREADY", addr));
    if (slverr != refused)
      tb_error($sformatf("APB %s write %08h to %03h strobe %h: PSLVERR %0b, expected %0b", ns ? "non-secure" : "secure",
                         data, addr, strb, slverr, refused));
  endtask

  task automatic apb_read(input bit [11:0] addr, input bit ns, output bit [31:0] data);
    bit slverr;
    bit timeout;
    u_apb.transfer(1'b0, addr, 32'h0, 4'h0, ns ? APB_NS : APB_SEC, data, slverr, timeout);
    if (timeout) tb_error($sformatf("APB read of %03h got no PREADY", addr));
    if (slverr) tb_error($sformatf("APB read of %03h got PSLVERR", addr));
  endtask

  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data);
    bit slverr;
    apb_write(addr, data, 4'hF, 0, slverr);
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] data);
    apb_read(addr, 0, data);
  endtask

  // Read a configuration register back and compare its fields
  task automatic reg_check(input bit [11:0] addr, input bit ns);
    bit [31:0] v;
    bit [31:0] e;
    apb_read(addr, ns, v);
    e = model.reg_read(addr, ns);
    if ((v & model.reg_mask(addr)) != e)
      tb_error($sformatf("register %03h read %s: %08h, expected %08h", addr, ns ? "non-secure" : "secure",
                         v & model.reg_mask(addr), e));
  endtask

  function automatic bit [11:0] ctx_reg(int c, int offset);
    return 12'(12'h100 + 64 * c + offset);
  endfunction

  // Configuration helpers
  task automatic set_ctrl(bit enable, bit ar_after_aw = 0, bit girq_en = 1);
    reg_write(12'h000, {29'h0, girq_en, ar_after_aw, enable});
  endtask

  task automatic set_stream(int s, bit valid, int c);
    reg_write(12'(12'h040 + 4 * s), {25'h0, 3'(c), 3'h0, valid});
  endtask

  // Write a context from the builder's tables
  task automatic set_ctx(int c, bit ns = 1, bit pf_en = 0, bit irq_en = 1);
    ctx_tables_t t;
    bit [31:0] v;
    t = pt.tables[c];
    v = 0;
    v[0] = t.s1_en;
    v[1] = t.s2_en;
    v[2] = ns;
    v[3] = pf_en;
    v[4] = irq_en;
    v[13:8] = 6'(t.t0sz);
    v[21:16] = 6'(t.vt0sz);
    v[25:24] = 2'(t.sl0);
    reg_write(ctx_reg(c, 4), t.ttbr[31:0]);
    reg_write(ctx_reg(c, 8), {24'h0, t.ttbr[39:32]});
    reg_write(ctx_reg(c, 12), t.vttbr[31:0]);
    reg_write(ctx_reg(c, 16), {24'h0, t.vttbr[39:32]});
    reg_write(ctx_reg(c, 0), v);
    if (!walk_ns_set) u_walk.expect_ns = int'(ns);
    else if (u_walk.expect_ns != int'(ns)) u_walk.expect_ns = -1;
    walk_ns_set = 1;
  endtask

  task automatic invalidate(inv_kind_e kind, int c = 0, u64_t addr = 0);
    reg_write(12'h010, 32'(addr) & 32'hFFFF_F000);
    reg_write(12'h014, 32'(addr >> 32) & 32'hFFFF);
    reg_write(12'h00C, {25'h0, 3'(c), 2'h0, 2'(kind)});
  endtask

  // Start a SYNC and poll until it ends, then drop the old translations
  task automatic sync_wait(input int limit = 20000);
    bit [31:0] v;
    int polls;
    int seq_mark;
    longint walk_mark;
    longint start;
    start = cycle;
    seq_mark = txn_seq;
    walk_mark = u_walk.now;
    reg_write(12'h004, 32'h1);
    polls = 0;
    do begin
      reg_read(12'h008, v);
      polls++;
    end while (v[0] && polls < limit);
    if (v[0]) tb_error($sformatf("SYNC_STATUS still ACTIVE after %0d polls", limit));
    if (v[1]) tb_error("SYNC_STATUS.PENDING set with ACTIVE clear");

    // Everything older than the SYNC has answered, and walk reads issued before it have returned
    foreach (rd_open[id])
      for (int i = 0; i < rd_open[id].size(); i++)
        if (rd_open[id][i].seq < seq_mark) tb_error($sformatf("SYNC ended before %s responded", txn_str(rd_open[id][i])));
    foreach (wr_open[id])
      for (int i = 0; i < wr_open[id].size(); i++)
        if (wr_open[id][i].seq < seq_mark) tb_error($sformatf("SYNC ended before %s responded", txn_str(wr_open[id][i])));
    if (u_walk.pending_before(walk_mark) != 0)
      tb_error($sformatf("SYNC ended with %0d walk reads from before it outstanding", u_walk.pending_before(walk_mark)));
    model.end_change();
    $display("[%0d] SYNC done in %0d cycles", cycle, cycle - start);
  endtask

  // Random payloads
  function automatic logic [DATA_W-1:0] rand_beat();
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  // Strobes limited to the lanes of each beat
  task automatic axi_write(int id, u64_t va, int len, int size, int burst, bit [2:0] prot, int stream,
                           int strb_mode = 0, int tag = 0);
    logic [DATA_W-1:0] d[$];
    logic [STRB_W-1:0] s[$];
    for (int n = 0; n <= len; n++) begin
      u64_t a;
      int lo;
      int hi;
      logic [STRB_W-1:0] st;
      a = beat_addr(va, len, size, burst, n);
      beat_lanes(a, size, DATA_BYTES, lo, hi);
      st = '0;
      for (int b = lo; b <= hi; b++) st[b] = (strb_mode == 0) ? 1'b1 : (strb_mode == 1) ? 1'($urandom % 4 != 0) : 1'b0;
      d.push_back(rand_beat());
      s.push_back(st);
    end
    u_axi.push_write(ID_W'(id), 48'(va), 8'(len), 3'(size), 2'(burst), prot, {3'(stream), 3'(tag)}, d, s);
  endtask

  task automatic axi_read(int id, u64_t va, int len, int size, int burst, bit [2:0] prot, int stream, int tag = 0);
    u_axi.push_read(ID_W'(id), 48'(va), 8'(len), 3'(size), 2'(burst), prot, {3'(stream), 3'(tag)});
  endtask

  // Full-width INCR bursts
  task automatic rd(int id, u64_t va, int beats = 4, int stream = 0, bit [2:0] prot = 3'b011);
    axi_read(id, va, beats - 1, MAX_SIZE, 1, prot, stream);
  endtask

  task automatic wr(int id, u64_t va, int beats = 4, int stream = 0, bit [2:0] prot = 3'b011);
    axi_write(id, va, beats - 1, MAX_SIZE, 1, prot, stream);
  endtask

  // A random legal burst inside one 4 KB page
  task automatic rand_burst(output int len, output int size, output int burst, inout u64_t va);
    int bytes;
    size = int'($urandom % (MAX_SIZE + 1));
    bytes = 1 << size;
    case ($urandom % 8)
      0: burst = 0;
      1: burst = 2;
      default: burst = 1;
    endcase
    if (burst == 2) begin
      int lens[4] = '{1, 3, 7, 15};
      len = lens[$urandom % 4];
      va = va & ~u64_t'(bytes - 1);
    end else if (burst == 0) begin
      len = int'($urandom % 4);
    end else begin
      len = int'($urandom % 16);
    end
    if (burst == 1) begin
      u64_t ofs;
      u64_t span;
      span = u64_t'((len + 1) * bytes);
      ofs = va & 64'hFFF;
      if (ofs + span > 64'h1000) va = (va & ~u64_t'(64'hFFF)) | (64'h1000 - span);
    end
  endtask

  // Wait until every burst is answered and the models are idle
  task automatic wait_idle(input int limit = 100000);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((u_axi.busy() || open_count != 0 || !slave_idle() || !u_walk.idle()) && waited < limit);
    if (waited >= limit)
      tb_error($sformatf("not idle after %0d cycles: %0d bursts open, master busy %0b, slave idle %0b, walk idle %0b",
                         limit, open_count, u_axi.busy(), slave_idle(), u_walk.idle()));
    repeat (4) @(posedge clk);
  endtask

  function automatic bit fault_match(fault_t f, bit [31:0] fsr, u64_t va, bit [39:0] ipa);
    if (fsr[4:2] != 3'(f.fault) || fsr[8] != f.write || fsr[12:10] != 3'(f.stream) || fsr[23:16] != 8'(f.id))
      return 0;
    if (va != f.va) return 0;
    if (f.fault == FAULT_STREAM) return 1;
    if (fsr[5] != f.stage2 || fsr[7:6] != 2'(f.level) || fsr[9] != f.s1walk) return 0;
    if (f.stage2 && ipa != f.ipa) return 0;
    return 1;
  endfunction

  function automatic string fault_str(fault_t f);
    return $sformatf("%s stage%0d level %0d write %0b s1walk %0b stream %0d id %02h va %012h ipa %010h", f.fault.name(),
                     f.stage2 ? 2 : 1, f.level, f.write, f.s1walk, f.stream, f.id, f.va, f.ipa);
  endfunction

  // Read one fault record, compare it with the faults seen, then clear it
  task automatic check_record(int rec, bit first_only = 0);
    bit [11:0] base;
    bit [31:0] fsr;
    bit [31:0] va_lo;
    bit [31:0] va_hi;
    bit [31:0] ipa_lo;
    bit [31:0] ipa_hi;
    bit [31:0] irq_status;
    u64_t va;
    bit [39:0] ipa;
    bit hit;
    int n;
    int sure;
    base = (rec == 8) ? 12'h080 : ctx_reg(rec, 12'h20);
    reg_read(base, fsr);
    reg_read(base + 12'h4, va_lo);
    reg_read(base + 12'h8, va_hi);
    reg_read(base + 12'hC, ipa_lo);
    reg_read(base + 12'h10, ipa_hi);
    reg_read(12'h018, irq_status);
    va = {va_hi[15:0], va_lo};
    ipa = {ipa_hi[7:0], ipa_lo};
    n = rec_faults[rec].size();
    sure = 0;
    for (int i = 0; i < n; i++) if (!rec_faults[rec][i].maybe) sure++;
    if ((fsr[0] && n == 0) || (!fsr[0] && sure != 0))
      tb_error($sformatf("record %0d VALID %0b after %0d faults, %0d of them certain (FSR %08h)", rec, fsr[0], n, sure,
                         fsr));
    if (fsr[0] && ((fsr[1] && n < 2) || (!fsr[1] && sure > 1)))
      tb_error($sformatf("record %0d MULTI %0b after %0d faults, %0d of them certain", rec, fsr[1], n, sure));
    if (irq_status[rec] != (fsr[0] && ((rec == 8) ? model.cfg.girq_en : model.cfg.ctx[rec].irq_en)))
      tb_error($sformatf("IRQ_STATUS[%0d] %0b with record VALID %0b", rec, irq_status[rec], fsr[0]));
    if (irq != (irq_status[8:0] != 0)) tb_error($sformatf("o_irq %0b with IRQ_STATUS %03h", irq, irq_status[8:0]));
    if (n != 0 && fsr[0]) begin
      hit = 0;
      for (int i = 0; i < (first_only ? 1 : n); i++)
        foreach (rec_faults[rec][i].alt[a]) if (fault_match(rec_faults[rec][i].alt[a], fsr, va, ipa)) hit = 1;
      if (!hit) begin
        tb_error($sformatf("record %0d holds FSR %08h VA %012h IPA %010h, matching no fault seen", rec, fsr, va, ipa));
        for (int i = 0; i < n && i < 6; i++) $display("    seen %s", fault_str(rec_faults[rec][i].alt[0]));
      end else begin
        $display("[%0d] record %0d: %s%s", cycle, rec, fault_str(rec_faults[rec][0].alt[0]),
                 n > 1 ? $sformatf(" and %0d more", n - 1) : "");
      end
    end
    if (fsr[0]) reg_write(base, 32'h1);
    rec_faults[rec].delete();
    @(posedge clk);
    if (irq != 1'b0 && !any_record_pending()) tb_error("o_irq high with every record cleared");
  endtask

  function automatic bit any_record_pending();
    for (int r = 0; r < 9; r++) if (rec_faults[r].size() != 0) return 1;
    return 0;
  endfunction

  task automatic check_all_records();
    for (int r = 0; r < 9; r++) check_record(r);
  endtask

  // Reset the MMU and its partners in the same cycles
  // Reset moves on the falling edge, so that every block and assertion samples it alike
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    u_axi.flush();
    repeat (cycles) @(negedge clk);
    u_axi.flush();
    slave_flush();
    model.reset();
    sb_reset();
    rst_n = 1'b1;
  endtask

  // Progress line
  function automatic void progress(string what);
    $display("[%0d] %s: %0d responses, %0d local errors, %0d walk reads", cycle, what, responses, local_errors,
             u_walk.reads);
  endfunction

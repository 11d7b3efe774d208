// Home node reference model

package clb_hn_ref_pkg;

  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;

  typedef bit [LINE_W-1:0] line_t;
  typedef bit [LINE_BYTES-1:0] lmask_t;
  typedef bit [LINE_ADDR_W-1:0] laddr_t;
  typedef bit [MAX_CPU-1:0] cpus_t;

  localparam lmask_t ALL_BYTES = '1;

  // Cycle count and error count shared by every checker
  longint now;
  int     errors;
  int     error_limit = 40;
  bit     trace;

  function automatic void fail(string msg);
    errors++;
    if (errors <= error_limit) $display("[%0d] ERROR %s", now, msg);
    if (errors == error_limit) $display("[%0d] further errors are counted but not printed", now);
  endfunction

  // Line helpers
  function automatic line_t byte_bits(lmask_t be);
    line_t m;
    for (int i = 0; i < LINE_BYTES; i++) m[8*i+:8] = {8{be[i]}};
    return m;
  endfunction

  function automatic line_t merge(line_t base, line_t data, lmask_t be);
    line_t m;
    m = byte_bits(be);
    return (base & ~m) | (data & m);
  endfunction

  function automatic line_t random_line();
    line_t l;
    for (int i = 0; i < LINE_W / 32; i++) l[32*i+:32] = $urandom;
    return l;
  endfunction

  function automatic lmask_t random_mask(int pct);
    lmask_t m;
    for (int i = 0; i < LINE_BYTES; i++) m[i] = ($urandom % 100) < pct;
    return m;
  endfunction

  function automatic string state_name(cache_state_e s);
    case (s)
      CS_I: return "I";
      CS_SC: return "SC";
      CS_UC: return "UC";
      default: return "UD";
    endcase
  endfunction

  function automatic string op_name(hn_op_e op);
    case (op)
      HOP_READ_ONCE: return "ReadOnce";
      HOP_READ_NO_SNOOP: return "ReadNoSnoop";
      HOP_WRITE_UNIQUE_FULL: return "WriteUniqueFull";
      HOP_WRITE_UNIQUE_PTL: return "WriteUniquePtl";
      HOP_WRITE_NO_SNOOP: return "WriteNoSnoop";
      HOP_READ_SHARED: return "ReadShared";
      HOP_READ_UNIQUE: return "ReadUnique";
      HOP_CLEAN_UNIQUE: return "CleanUnique";
      HOP_WRITE_BACK: return "WriteBack";
      HOP_EVICT: return "Evict";
      default: return "eviction";
    endcase
  endfunction

  function automatic string snp_name(snp_op_e op);
    case (op)
      SNP_ONCE: return "SnpOnce";
      SNP_SHARED: return "SnpShared";
      SNP_UNIQUE: return "SnpUnique";
      default: return "no snoop";
    endcase
  endfunction

  function automatic hn_op_e io_hop(req_op_e op);
    case (op)
      OP_READ_ONCE: return HOP_READ_ONCE;
      OP_READ_NO_SNOOP: return HOP_READ_NO_SNOOP;
      OP_WRITE_UNIQUE_FULL: return HOP_WRITE_UNIQUE_FULL;
      OP_WRITE_UNIQUE_PTL: return HOP_WRITE_UNIQUE_PTL;
      default: return HOP_WRITE_NO_SNOOP;
    endcase
  endfunction

  function automatic hn_op_e cpu_hop(creq_op_e op);
    case (op)
      CREQ_READ_SHARED: return HOP_READ_SHARED;
      CREQ_READ_UNIQUE: return HOP_READ_UNIQUE;
      CREQ_CLEAN_UNIQUE: return HOP_CLEAN_UNIQUE;
      CREQ_WRITE_BACK: return HOP_WRITE_BACK;
      CREQ_EVICT: return HOP_EVICT;
      CREQ_READ_NO_SNOOP: return HOP_READ_NO_SNOOP;
      default: return HOP_WRITE_NO_SNOOP;
    endcase
  endfunction

  function automatic bit is_read(hn_op_e op);
    return op inside {HOP_READ_ONCE, HOP_READ_NO_SNOOP, HOP_READ_SHARED, HOP_READ_UNIQUE};
  endfunction

  function automatic bit is_write(hn_op_e op);
    return op inside {HOP_WRITE_UNIQUE_FULL, HOP_WRITE_UNIQUE_PTL, HOP_WRITE_NO_SNOOP, HOP_WRITE_BACK};
  endfunction

  // Sparse memory; lines never written read as a hash of their address
  class clb_hn_memory;
    line_t lines[laddr_t];
    bit [1:0] read_err[laddr_t];
    bit [1:0] write_err[laddr_t];

    function automatic line_t init_line(laddr_t line);
      line_t l;
      longint unsigned h;
      for (int i = 0; i < LINE_W / 64; i++) begin
        h = (longint'(line) * 64'h9E37_79B9_7F4A_7C15) ^ (longint'(i) * 64'hC2B2_AE3D_27D4_EB4F);
        l[64*i+:64] = h ^ (h >> 31);
      end
      return l;
    endfunction

    function automatic line_t peek(laddr_t line);
      return lines.exists(line) ? lines[line] : init_line(line);
    endfunction

    function automatic void poke(laddr_t line, line_t data, lmask_t strb);
      lines[line] = merge(peek(line), data, strb);
    endfunction
  endclass

  // Snoop filter entry as the specification leaves it
  typedef struct {
    cpus_t present;
    bit    uniq;
  } sf_t;

  // One request as a requester sent it, and what the home returned for it
  class clb_hn_req;
    int unsigned serial;
    hn_op_e      op;
    bit          cpu;
    int          port;
    bit [7:0]    txn;
    laddr_t      line;
    bit [2:0]    tag;
    bit [2:0]    master;
    bit          ns;
    longint      sent;

    // Write data from the requester
    line_t       wdata;
    lmask_t      wbe;
    int          wbeats;
    longint      wdata_cycle;
    bit          cancel;

    // Responses from the home
    bit          granted;
    int          dbid;
    longint      grant_cycle;
    bit          comp;
    longint      comp_cycle;
    cache_state_e comp_state;
    int          rbeats;
    line_t       rdata;
    bit          rerr;
    cache_state_e rstate;
    int          rdbid;
    longint      rfirst;
    longint      rlast;

    // CompAck
    bit          acked;
    longint      ack_cycle;
    int          ack_dbid;

    // Bookkeeping of the model
    bit          resolved;
    int          head_number;

    function string name();
      return $sformatf("%s %s%0d txn 0x%02h line 0x%09h", op_name(op), cpu ? "cache " : "I/O ", port, txn, line);
    endfunction
  endclass

  // One hypothesis of what a head transaction serves
  class clb_hn_hyp;
    clb_hn_req req;
    hn_op_e    op;
    int        requester;
    cpus_t     targets;
    snp_op_e   snp_op;
  endclass

  // One transaction of the home as the ports show it
  class clb_hn_head;
    int          htid;
    laddr_t      line;
    int          number;
    longint      opened;
    bit          closed;
    bit          broken;
    bit          evict_could_end;
    sf_t         sf;
    line_t       img;
    clb_hn_hyp   hyps[$];
    clb_hn_req   resp_req;

    // Snoops and their answers
    cpus_t       snooped;
    cpus_t       answered;
    cpus_t       announced;
    cpus_t       data_done;
    cpus_t       dirty;
    snp_op_e     sop[MAX_CPU];
    longint      ans_cycle[MAX_CPU];
    longint      sdat_cycle[MAX_CPU];
    int          sbeats[MAX_CPU];
    line_t       sline[MAX_CPU];

    // Memory
    bit          ar;
    longint      ar_cycle;
    bit [6:0]    ar_user;
    bit [2:0]    ar_prot;
    int          rbeats;
    bit          rerr;
    longint      r_last;
    bit          aw;
    longint      aw_cycle;
    bit [6:0]    aw_user;
    bit [2:0]    aw_prot;
    bit          w;
    line_t       wdata;
    lmask_t      wstrb;
    longint      w_cycle;
    bit          b;
    longint      b_cycle;
    bit          berr;

    function string name();
      return $sformatf("tracker %0d on line 0x%09h", htid, line);
    endfunction
  endclass

  // What the ports showed of a transaction, one event at a time
  typedef enum {
    EV_SNOOP,
    EV_ANSWER,
    EV_SNOOP_DATA,
    EV_RESPONSE,
    EV_AR,
    EV_R,
    EV_AW,
    EV_W,
    EV_B
  } ev_kind_e;

  typedef struct {
    ev_kind_e  kind;
    int        c;
    snp_op_e   op;
    bit        flag;
    line_t     data;
    lmask_t    strb;
    bit [6:0]  user;
    bit [2:0]  prot;
    longint    cycle;
    clb_hn_req r;
  } hn_ev_t;

  class clb_hn_model;
    int          beats;
    int          num_cpu;
    int          num_io;
    int          num_ht;
    clb_hn_memory mem;

    // State of each line as the specification leaves it after every ended transaction
    sf_t         sf[laddr_t];
    line_t       img[laddr_t];

    // Requests not yet served, and every request by port and ID
    clb_hn_req   pending[laddr_t][$];
    clb_hn_req   io_live[int][int];
    clb_hn_req   cpu_live[int][int];
    clb_hn_req   io_by_dbid[int][int];
    clb_hn_req   cpu_by_dbid[int][int];
    int unsigned serial;

    // Transactions the home is running
    clb_hn_head  cur[laddr_t];
    clb_hn_head  by_htid[int];
    int          heads;

    // A second reading of a head: its eviction ended and a new transaction reuses the tracker
    clb_hn_head  alt_of[int];
    clb_hn_head  evicted_of[int];

    // Counts for the registers
    longint      snoops;
    longint      sf_evictions;
    longint      sf_evictions_maybe;
    longint      dirty_evictions;
    laddr_t      last_evict_line;
    int          last_evict_htid;

    function new(clb_hn_memory m, int beats_per_line, int cpus, int ios, int trackers);
      mem = m;
      beats = beats_per_line;
      num_cpu = cpus;
      num_io = ios;
      num_ht = trackers;
      reset();
    endfunction

    // A reset of the whole system discards everything in flight
    function void reset();
      pending.delete();
      io_live.delete();
      cpu_live.delete();
      io_by_dbid.delete();
      cpu_by_dbid.delete();
      cur.delete();
      by_htid.delete();
      sf.delete();
      snoops = 0;
      sf_evictions = 0;
      sf_evictions_maybe = 0;
    endfunction

    // After a reset the memory slave holds whatever the lost writes left
    function void resync_memory();
      foreach (img[l]) img[l] = mem.peek(l);
    endfunction

    function line_t image(laddr_t line);
      if (!img.exists(line)) img[line] = mem.peek(line);
      return img[line];
    endfunction

    function sf_t entry(laddr_t line);
      sf_t e;
      if (sf.exists(line)) return sf[line];
      e.present = '0;
      e.uniq = 0;
      return e;
    endfunction

    function bit line_busy(laddr_t line);
      return (cur.exists(line) && cur[line] != null) || (pending.exists(line) && pending[line].size() != 0);
    endfunction

    // Requests as the requesters send them
    function clb_hn_req new_req(hn_op_e op, bit cpu, int port, bit [7:0] txn, laddr_t line, bit [2:0] tag,
                                bit [2:0] master, bit ns);
      clb_hn_req r;
      r = new();
      r.serial = serial++;
      r.op = op;
      r.cpu = cpu;
      r.port = port;
      r.txn = txn;
      r.line = line;
      r.tag = tag;
      r.master = master;
      r.ns = ns;
      r.sent = now;
      r.head_number = -1;
      void'(image(line));
      pending[line].push_back(r);
      if (cpu) begin
        if (cpu_live.exists(port) && cpu_live[port].exists(txn))
          fail($sformatf("testbench: cache %0d reused live txn 0x%02h", port, txn));
        cpu_live[port][txn] = r;
      end else begin
        if (io_live.exists(port) && io_live[port].exists(txn))
          fail($sformatf("testbench: I/O port %0d reused live txn 0x%02h", port, txn));
        io_live[port][txn] = r;
      end
      return r;
    endfunction

    function void io_request(int p, txreq_t f);
      void'(new_req(io_hop(f.op), 0, p, f.txn_id, f.line, f.tag, f.master, f.non_secure));
    endfunction

    function void cpu_request(int c, creq_t f);
      void'(new_req(cpu_hop(f.op), 1, c, f.txn_id, f.line, f.tag, 3'(c), f.non_secure));
    endfunction

    // The requester is done with a request once it has sent everything it owes
    function void retire(clb_hn_req r);
      if (r.cpu) begin
        if (cpu_live.exists(r.port) && cpu_live[r.port].exists(r.txn) && cpu_live[r.port][r.txn] == r)
          cpu_live[r.port].delete(r.txn);
      end else begin
        if (io_live.exists(r.port) && io_live[r.port].exists(r.txn) && io_live[r.port][r.txn] == r)
          io_live[r.port].delete(r.txn);
      end
    endfunction

    // Write data from the requesters
    function void write_beat(clb_hn_req r, int beat, bit last, line_t data, lmask_t be, bit cancel);
      if (beat != r.wbeats) fail($sformatf("testbench: %s sent beat %0d out of order", r.name(), beat));
      r.wdata |= data << (beat * (LINE_W / beats));
      r.wbe |= be << (beat * (LINE_BYTES / beats));
      r.cancel |= cancel;
      r.wbeats++;
      if (r.wbeats == beats) r.wdata_cycle = now;
      revalidate_req(r);
    endfunction

    function void io_data(int p, txdat_t f, line_t data, lmask_t be);
      clb_hn_req r;
      if (!io_by_dbid.exists(p) || !io_by_dbid[p].exists(f.dbid)) begin
        fail($sformatf("testbench: I/O port %0d sent data to dbid %0d that no WriteGrant gave", p, f.dbid));
        return;
      end
      r = io_by_dbid[p][f.dbid];
      write_beat(r, f.beat, f.last, data, be, 0);
    endfunction

    function void cpu_data(int c, cdat_t f, line_t data, lmask_t be);
      clb_hn_head h;
      hn_ev_t ev;
      clb_hn_req r;
      if (f.kind == CDAT_WRITE) begin
        if (!cpu_by_dbid.exists(c) || !cpu_by_dbid[c].exists(f.id)) begin
          fail($sformatf("testbench: cache %0d sent write data to dbid %0d that no WriteGrant gave", c, f.id));
          return;
        end
        r = cpu_by_dbid[c][f.id];
        write_beat(r, f.beat, f.last, data, be, f.cancel);
        return;
      end
      h = by_htid.exists(f.id) ? by_htid[f.id] : null;
      if (h == null || !h.snooped[c]) begin
        fail($sformatf("testbench: cache %0d sent snoop data for tracker %0d that has no snoop outstanding", c, f.id));
        return;
      end
      if (f.beat != h.sbeats[c]) fail($sformatf("testbench: cache %0d snoop data beat %0d out of order", c, f.beat));
      ev.kind = EV_SNOOP_DATA;
      ev.c = c;
      ev.data = data;
      ev.flag = f.dirty;
      deliver(h, ev);
    endfunction

    function void io_ack(int p, txrsp_t f);
      clb_hn_req r;
      if (!io_by_dbid.exists(p) || !io_by_dbid[p].exists(f.dbid)) begin
        fail($sformatf("testbench: I/O port %0d sent CompAck to dbid %0d that no WriteGrant gave", p, f.dbid));
        return;
      end
      r = io_by_dbid[p][f.dbid];
      ack(r, f.dbid);
      io_by_dbid[p].delete(f.dbid);
    endfunction

    function void ack(clb_hn_req r, int dbid);
      if (r.acked) fail($sformatf("testbench: second CompAck for %s", r.name()));
      r.acked = 1;
      r.ack_cycle = now;
      r.ack_dbid = dbid;
      retire(r);
    endfunction

    function void cpu_rsp_in(int c, crsp_t f);
      clb_hn_head h;
      hn_ev_t ev;
      if (f.kind == CRSP_COMP_ACK) begin
        if (!cpu_by_dbid.exists(c) || !cpu_by_dbid[c].exists(f.id)) begin
          fail($sformatf("testbench: cache %0d sent CompAck to dbid %0d that it holds no response from", c, f.id));
          return;
        end
        ack(cpu_by_dbid[c][f.id], f.id);
        cpu_by_dbid[c].delete(f.id);
        return;
      end
      h = by_htid.exists(f.id) ? by_htid[f.id] : null;
      if (h == null || !h.snooped[c] || h.answered[c]) begin
        fail($sformatf("testbench: cache %0d answered tracker %0d that has no snoop outstanding to it", c, f.id));
        return;
      end
      ev.kind = EV_ANSWER;
      ev.c = c;
      ev.flag = f.data;
      deliver(h, ev);
    endfunction

    // Heads: the first event of a new tracker on a line ends the line's previous transaction
    function clb_hn_head head_for(int htid, laddr_t line, string what);
      clb_hn_head h;
      if (htid >= num_ht) fail($sformatf("%s names tracker %0d, beyond NUM_HT %0d", what, htid, num_ht));
      h = by_htid.exists(htid) ? by_htid[htid] : null;
      if (h != null && !h.closed && h.line == line) begin
        if (h.hyps.size() > 1) begin
          if (!alt_of.exists(h.number))
            foreach (h.hyps[i]) if (h.hyps[i].op == HOP_SF_EVICT && check_hyp(h, h.hyps[i], 1) == "") fork_alt(h, h.hyps[i]);
          return h;
        end
        if (h.broken || check_hyp(h, h.hyps[0], 1) != "") return h;
        close_head(h);
      end
      return open_head(htid, line, what);
    endfunction

    // A finished eviction followed by a request that reuses its tracker on the line can look like the
    // rest of another hypothesis for a while. Follow both readings until one is refuted.
    function void fork_alt(clb_hn_head h, clb_hn_hyp y);
      clb_hn_head a;
      clb_hn_head old;
      line_t data;
      lmask_t strb;
      longint ready;
      old = new h;
      old.hyps.delete();
      old.hyps.push_back(y);
      a = new();
      a.htid = h.htid;
      a.line = h.line;
      a.number = heads++;
      a.opened = now;
      a.sf.present = '0;
      a.sf.uniq = 0;
      a.img = h.img;
      if (h.w) begin
        write_line(h, y, data, strb, ready);
        a.img = merge(h.img, data, strb);
      end
      add_candidates(a);
      if (a.hyps.size() == 0) return;
      alt_of[h.number] = a;
      evicted_of[h.number] = old;
    endfunction

    function void drop_alt(clb_hn_head h);
      alt_of.delete(h.number);
      evicted_of.delete(h.number);
    endfunction

    // The eviction reading wins: end the eviction as it was, and let the new transaction run
    function void switch_to_alt(clb_hn_head h);
      clb_hn_head a;
      clb_hn_head old;
      a = alt_of[h.number];
      old = evicted_of[h.number];
      drop_alt(h);
      h.closed = 1;
      cur[h.line] = old;
      by_htid[h.htid] = old;
      close_head(old);
      cur[a.line] = a;
      by_htid[a.htid] = a;
    endfunction

    function void apply_ev(clb_hn_head h, hn_ev_t ev);
      int c;
      c = ev.c;
      case (ev.kind)
        EV_SNOOP: begin
          h.snooped[c] = 1;
          h.sop[c] = ev.op;
        end
        EV_ANSWER: begin
          h.answered[c] = 1;
          h.ans_cycle[c] = now;
          if (ev.flag) h.announced[c] = 1;
        end
        EV_SNOOP_DATA: begin
          if (h.sbeats[c] < beats) h.sline[c] |= ev.data << (h.sbeats[c] * (LINE_W / beats));
          h.sbeats[c]++;
          if (ev.flag) h.dirty[c] = 1;
          if (h.sbeats[c] == beats) begin
            h.data_done[c] = 1;
            h.sdat_cycle[c] = now;
          end
        end
        EV_RESPONSE: bind_head(h, ev.r);
        EV_AR: begin
          h.ar = 1;
          h.ar_cycle = now;
          h.ar_user = ev.user;
          h.ar_prot = ev.prot;
        end
        EV_R: begin
          h.rbeats++;
          h.rerr |= ev.flag;
          h.r_last = now;
        end
        EV_AW: begin
          h.aw = 1;
          h.aw_cycle = now;
          h.aw_user = ev.user;
          h.aw_prot = ev.prot;
        end
        EV_W: begin
          h.w = 1;
          h.wdata = ev.data;
          h.wstrb = ev.strb;
          h.w_cycle = ev.cycle;
        end
        default: begin
          h.b = 1;
          h.b_cycle = now;
          h.berr = ev.flag;
        end
      endcase
    endfunction

    function void survivors(clb_hn_head h, ref clb_hn_hyp keep[$]);
      keep.delete();
      foreach (h.hyps[i]) if (check_hyp(h, h.hyps[i], 0) == "") keep.push_back(h.hyps[i]);
    endfunction

    // Give an event to a head and to its second reading, and keep what still holds
    function void deliver(clb_hn_head h, hn_ev_t ev);
      clb_hn_head a;
      clb_hn_hyp kp[$];
      clb_hn_hyp ka[$];
      apply_ev(h, ev);
      if (!alt_of.exists(h.number)) begin
        revalidate(h);
        return;
      end
      a = alt_of[h.number];
      apply_ev(a, ev);
      survivors(h, kp);
      survivors(a, ka);
      if (kp.size() != 0) begin
        h.hyps = kp;
        if (ka.size() == 0) drop_alt(h);
        else a.hyps = ka;
      end else if (ka.size() != 0) begin
        switch_to_alt(h);
        a.hyps = ka;
      end else begin
        drop_alt(h);
        revalidate(h);
      end
    endfunction

    function bit any_final(clb_hn_head h);
      foreach (h.hyps[i]) if (check_hyp(h, h.hyps[i], 1) == "") return 1;
      return 0;
    endfunction

    // Each port's oldest request on the line, and an eviction when the line has an entry
    function void add_candidates(clb_hn_head h);
      clb_hn_req first[int];
      if (pending.exists(h.line)) begin
        for (int i = 0; i < pending[h.line].size(); i++) begin
          int key;
          key = pending[h.line][i].cpu ? 16 + pending[h.line][i].port : pending[h.line][i].port;
          if (!first.exists(key)) first[key] = pending[h.line][i];
        end
      end
      foreach (first[k]) h.hyps.push_back(make_hyp(h, first[k]));
      if (h.sf.present != '0) h.hyps.push_back(make_hyp(h, null));
    endfunction

    function clb_hn_head open_head(int htid, laddr_t line, string what);
      clb_hn_head h;
      if (cur.exists(line)) close_head(cur[line]);
      if (by_htid.exists(htid) && !by_htid[htid].closed) close_head(by_htid[htid]);
      h = new();
      h.htid = htid;
      h.line = line;
      h.number = heads++;
      h.opened = now;
      h.sf = entry(line);
      h.img = image(line);
      add_candidates(h);
      if (h.hyps.size() == 0) begin
        fail($sformatf("%s: tracker %0d on line 0x%09h, which has no request waiting and no snoop filter entry", what,
                       htid, line));
        h.broken = 1;
      end
      cur[line] = h;
      by_htid[htid] = h;
      return h;
    endfunction

    function clb_hn_hyp make_hyp(clb_hn_head h, clb_hn_req r);
      clb_hn_hyp y;
      cpus_t self;
      y = new();
      y.req = r;
      y.op = (r == null) ? HOP_SF_EVICT : r.op;
      y.requester = (r != null && r.cpu) ? r.port : -1;
      self = (y.requester >= 0) ? cpus_t'(1) << y.requester : '0;
      y.targets = '0;
      y.snp_op = SNP_NONE;
      case (y.op)
        HOP_READ_ONCE: if (h.sf.uniq) begin
          y.targets = h.sf.present;
          y.snp_op = SNP_ONCE;
        end
        HOP_READ_SHARED: if (h.sf.uniq) begin
          y.targets = h.sf.present & ~self;
          y.snp_op = SNP_SHARED;
        end
        HOP_READ_UNIQUE, HOP_CLEAN_UNIQUE: begin
          y.targets = h.sf.present & ~self;
          y.snp_op = SNP_UNIQUE;
        end
        HOP_WRITE_UNIQUE_FULL, HOP_WRITE_UNIQUE_PTL, HOP_SF_EVICT: begin
          y.targets = h.sf.present;
          y.snp_op = SNP_UNIQUE;
        end
        default: ;
      endcase
      return y;
    endfunction

    // What a hypothesis expects
    function bit requester_present(clb_hn_head h, clb_hn_hyp y);
      return y.requester >= 0 && h.sf.present[y.requester];
    endfunction

    function bit needs_data(clb_hn_head h, clb_hn_hyp y);
      if (y.op inside {HOP_READ_ONCE, HOP_READ_NO_SNOOP, HOP_READ_SHARED, HOP_READ_UNIQUE}) return 1;
      return y.op == HOP_CLEAN_UNIQUE && !requester_present(h, y);
    endfunction

    function int line_source(clb_hn_head h);
      for (int c = 0; c < MAX_CPU; c++) if (h.announced[c] || h.sbeats[c] != 0) return c;
      return -1;
    endfunction

    function bit snoops_in(clb_hn_head h, clb_hn_hyp y, longint limit);
      for (int c = 0; c < MAX_CPU; c++) begin
        if (!y.targets[c]) continue;
        if (!h.answered[c] || h.ans_cycle[c] >= limit) return 0;
        if (h.announced[c] && (!h.data_done[c] || h.sdat_cycle[c] >= limit)) return 0;
      end
      return 1;
    endfunction

    function cache_state_e read_state(clb_hn_head h, clb_hn_hyp y);
      cpus_t self;
      self = cpus_t'(1) << y.requester;
      case (y.op)
        HOP_READ_SHARED: return ((h.sf.present & ~self) == '0) ? CS_UC : CS_SC;
        HOP_READ_UNIQUE, HOP_CLEAN_UNIQUE: return (h.dirty != '0) ? CS_UD : CS_UC;
        default: return CS_I;
      endcase
    endfunction

    // Memory write: 0 none, 1 expected, 2 not known yet
    function int write_expected(clb_hn_head h, clb_hn_hyp y);
      case (y.op)
        HOP_WRITE_UNIQUE_FULL, HOP_WRITE_UNIQUE_PTL, HOP_WRITE_NO_SNOOP: return 1;
        HOP_WRITE_BACK: return (y.req.wbeats == beats) ? !y.req.cancel : 2;
        HOP_READ_SHARED, HOP_SF_EVICT: begin
          if (h.dirty != '0) return 1;
          return snoops_in(h, y, now + 1) ? 0 : 2;
        end
        default: return 0;
      endcase
    endfunction

    // The line written to memory and its strobes, once its inputs are in
    function void write_line(clb_hn_head h, clb_hn_hyp y, output line_t data, output lmask_t strb,
                             output longint ready);
      int src;
      src = line_source(h);
      ready = h.opened;
      for (int c = 0; c < MAX_CPU; c++) begin
        if (y.targets[c] && h.answered[c] && h.ans_cycle[c] > ready) ready = h.ans_cycle[c];
        if (y.targets[c] && h.data_done[c] && h.sdat_cycle[c] > ready) ready = h.sdat_cycle[c];
      end
      case (y.op)
        HOP_WRITE_UNIQUE_FULL, HOP_WRITE_UNIQUE_PTL: begin
          data = merge((src >= 0) ? h.sline[src] : h.img, y.req.wdata, y.req.wbe);
          strb = (src >= 0) ? ALL_BYTES : y.req.wbe;
          if (y.req.wdata_cycle > ready) ready = y.req.wdata_cycle;
        end
        HOP_WRITE_NO_SNOOP, HOP_WRITE_BACK: begin
          data = merge(h.img, y.req.wdata, y.req.wbe);
          strb = y.req.wbe;
          ready = y.req.wdata_cycle;
        end
        default: begin
          data = (src >= 0) ? h.sline[src] : h.img;
          strb = ALL_BYTES;
        end
      endcase
    endfunction

    function bit [6:0] user_of(clb_hn_hyp y);
      if (y.req == null) return 7'b100_0000;
      return {y.req.cpu, y.req.master, y.req.tag};
    endfunction

    function bit [2:0] prot_of(clb_hn_hyp y);
      if (y.req == null) return 3'b000;
      return {1'b0, y.req.ns, 1'b0};
    endfunction

    function bit needs_ack(clb_hn_hyp y);
      if (y.req == null) return 0;
      if (!y.req.cpu) return is_write(y.op);
      return !(y.op inside {HOP_WRITE_BACK, HOP_EVICT});
    endfunction

    // Check one hypothesis against everything seen of its head; empty when it holds
    function string check_hyp(clb_hn_head h, clb_hn_hyp y, bit at_end);
      clb_hn_req r;
      int src;
      bit from_mem;
      line_t exp;
      line_t got_mask;
      r = y.req;
      src = line_source(h);

      // Snoops
      if ((h.snooped & ~y.targets) != '0)
        return $sformatf("snoop to cache(s) %b, allowed %b", h.snooped & ~y.targets, y.targets);
      for (int c = 0; c < MAX_CPU; c++)
        if (h.snooped[c] && h.sop[c] != y.snp_op) return $sformatf("%s to cache %0d, expected %s", snp_name(h.sop[c]), c,
                                                                 snp_name(y.snp_op));

      // Responses
      if (h.resp_req != null && h.resp_req != r) return "a response went to another request";
      if (r == null && h.resp_req != null) return "an eviction sends no response";

      // Memory read
      from_mem = needs_data(h, y) && src < 0;
      if (h.ar) begin
        if (!needs_data(h, y)) return "memory read the transaction does not need";
        if (!snoops_in(h, y, h.ar_cycle)) return "memory read before every snoop response and its data were in";
        if (src >= 0) return "memory read although a snoop returned the line";
        if (h.ar_user != user_of(y) || h.ar_prot != prot_of(y))
          return $sformatf("ARUSER 0x%02h ARPROT %0d, expected 0x%02h and %0d", h.ar_user, h.ar_prot, user_of(y),
                           prot_of(y));
      end

      // Read data
      if (r != null && r.rbeats != 0) begin
        if (!needs_data(h, y)) return "data for a transaction that returns none";
        if (!snoops_in(h, y, r.rfirst)) return "data sent before every snoop response and its data were in";
        if (from_mem && (!h.ar || h.rbeats == 0)) return "data sent before memory returned the line";
        if (from_mem && r.rbeats == beats && h.rbeats == beats && r.rlast <= h.r_last)
          return "last data flit before the last memory beat";
        exp = from_mem ? h.img : h.sline[src];
        got_mask = '0;
        for (int i = 0; i < r.rbeats * (LINE_BYTES / beats); i++) got_mask[8*i+:8] = 8'hff;
        if (from_mem && r.rerr != h.rerr && h.rbeats == beats)
          return $sformatf("data err %0d, memory answered with err %0d", r.rerr, h.rerr);
        if (!from_mem && r.rerr) return "data err set on a line a snoop returned";
        if (!r.rerr && ((r.rdata ^ exp) & got_mask) != '0)
          return $sformatf("data %s differs from the expected %s line", first_diff(r.rdata, exp, got_mask),
                           from_mem ? "memory" : "snooped");
        if (r.cpu && r.rstate != read_state(h, y))
          return $sformatf("CompData state %s, expected %s", state_name(r.rstate), state_name(read_state(h, y)));
      end

      // Comp and WriteGrant
      if (r != null && r.comp) begin
        if (y.op == HOP_CLEAN_UNIQUE) begin
          if (!requester_present(h, y)) return "Comp for a CleanUnique whose requester is no longer present";
          if (r.comp_state != CS_UC) return $sformatf("Comp state %s, expected UC", state_name(r.comp_state));
        end else if (!(y.op inside {HOP_EVICT, HOP_WRITE_BACK, HOP_WRITE_NO_SNOOP, HOP_WRITE_UNIQUE_FULL,
                                    HOP_WRITE_UNIQUE_PTL})) begin
          return "Comp for a transaction that takes CompData";
        end else if (r.cpu && r.comp_state != CS_I) begin
          return $sformatf("Comp state %s, expected I", state_name(r.comp_state));
        end
        if (!snoops_in(h, y, r.comp_cycle)) return "Comp before every snoop response and its data were in";
        if (is_write(y.op) && (r.wbeats != beats || r.wdata_cycle >= r.comp_cycle)) return "Comp before all write data";
      end
      if (r != null && r.granted && !is_write(y.op)) return "WriteGrant for a transaction that writes nothing";

      // WriteBack data marked cancelled exactly when the requester is no longer the unique holder
      if (y.op == HOP_WRITE_BACK && r.wbeats == beats &&
          r.cancel != !(h.sf.uniq && h.sf.present == (cpus_t'(1) << y.requester)))
        return $sformatf("WriteBack data %s while the entry has presence %b unique %0d",
                         r.cancel ? "cancelled" : "not cancelled", h.sf.present, h.sf.uniq);

      // Memory write
      if (h.aw) begin
        if (write_expected(h, y) == 0) return "memory write the transaction does not make";
        if (h.aw_user != user_of(y) || h.aw_prot != prot_of(y))
          return $sformatf("AWUSER 0x%02h AWPROT %0d, expected 0x%02h and %0d", h.aw_user, h.aw_prot, user_of(y),
                           prot_of(y));
      end
      if (h.w) begin
        line_t data;
        lmask_t strb;
        longint ready;
        if (write_expected(h, y) != 1) return "memory write before its data was known";
        write_line(h, y, data, strb, ready);
        if (ready >= h.w_cycle) return "memory write data before its inputs were in";
        if (strb != h.wstrb) return $sformatf("WSTRB %h, expected %h", h.wstrb, strb);
        if (((h.wdata ^ data) & byte_bits(strb)) != '0)
          return $sformatf("memory write data %s", first_diff(h.wdata, data, byte_bits(strb)));
      end

      if (!at_end) return "";

      // Everything the transaction owes before it ends
      if (h.snooped != y.targets) return $sformatf("snoops to %b, expected %b", h.snooped, y.targets);
      if (!snoops_in(h, y, now)) return "every snoop response and its data were in";
      if (from_mem && !(h.ar && h.rbeats == beats)) return "its memory read";
      if (needs_data(h, y) && r.rbeats != beats) return "sending its data";
      if (y.op == HOP_CLEAN_UNIQUE && !needs_data(h, y) && !r.comp) return "sending Comp";
      if (is_write(y.op) && !(r.granted && r.wbeats == beats && r.comp)) return "its write completed";
      if (y.op == HOP_EVICT && !r.comp) return "sending Comp";
      if (needs_ack(y) && !(r.acked && r.ack_cycle < now)) return "its CompAck";
      if (needs_ack(y) && r.ack_dbid != h.htid) return $sformatf("CompAck dbid %0d", r.ack_dbid);
      case (write_expected(h, y))
        1: if (!(h.w && h.b && h.b_cycle < now)) return "its memory write had its B";
        0: if (h.aw) return "memory write the transaction does not make";
        default: return "its memory write was known";
      endcase
      return "";
    endfunction

    function string first_diff(line_t got, line_t exp, line_t mask);
      for (int i = 0; i < LINE_BYTES; i++)
        if (mask[8*i] && got[8*i+:8] != exp[8*i+:8])
          return $sformatf("byte %0d is 0x%02h, expected 0x%02h", i, got[8*i+:8], exp[8*i+:8]);
      return "matches";
    endfunction

    // Keep the hypotheses that still hold
    function void revalidate(clb_hn_head h);
      clb_hn_hyp keep[$];
      string why[$];
      string s;
      if (h.broken) return;
      foreach (h.hyps[i]) begin
        s = check_hyp(h, h.hyps[i], 0);
        if (s == "") keep.push_back(h.hyps[i]);
        else why.push_back($sformatf("%s: %s", h.hyps[i].req == null ? "eviction" : h.hyps[i].req.name(), s));
      end
      if (keep.size() == 0) begin
        s = $sformatf("%s: no request of the line explains what the home did", h.name());
        foreach (why[i]) s = {s, "\n    ", why[i]};
        fail(s);
        h.broken = 1;
        return;
      end
      h.hyps = keep;
    endfunction

    function void revalidate_req(clb_hn_req r);
      if (cur.exists(r.line) && cur[r.line] != null) revalidate(cur[r.line]);
    endfunction

    // End a head and apply what it did to the line
    function void close_head(clb_hn_head h);
      clb_hn_hyp keep[$];
      clb_hn_hyp y;
      string s;
      string why;
      cpus_t self;
      sf_t e;
      line_t data;
      lmask_t strb;
      longint ready;
      if (h.closed) return;
      if (alt_of.exists(h.number)) begin
        if (any_final(h)) begin
          drop_alt(h);
          h.evict_could_end = 1;
        end else if (any_final(alt_of[h.number])) begin
          clb_hn_head a;
          a = alt_of[h.number];
          switch_to_alt(h);
          close_head(a);
          return;
        end else begin
          drop_alt(h);
        end
      end
      h.closed = 1;
      if (cur.exists(h.line) && cur[h.line] == h) cur.delete(h.line);
      if (by_htid.exists(h.htid) && by_htid[h.htid] == h) by_htid.delete(h.htid);
      foreach (h.hyps[i]) begin
        s = check_hyp(h, h.hyps[i], 1);
        if (s == "") keep.push_back(h.hyps[i]);
        else why = {why, "\n    ", h.hyps[i].req == null ? "eviction" : h.hyps[i].req.name(), ": ", s};
      end
      if (keep.size() == 0 && !h.broken)
        fail($sformatf("%s: the line's next transaction acted, or the test ended, while this one was still waiting for%s",
                       h.name(), why));
      if (keep.size() > 1 && !h.broken) begin
        s = "";
        foreach (keep[i]) s = {s, " ", keep[i].req == null ? "eviction" : keep[i].req.name()};
        fail($sformatf("%s: cannot tell which request it served:%s", h.name(), s));
      end
      if (keep.size() == 0) keep = h.hyps;
      if (keep.size() == 0) return;
      y = keep[0];

      // Line state after the transaction
      e = h.sf;
      self = (y.requester >= 0) ? cpus_t'(1) << y.requester : '0;
      case (y.op)
        HOP_READ_SHARED: begin
          e.uniq = (e.present & ~self) == '0;
          e.present |= self;
        end
        HOP_READ_UNIQUE, HOP_CLEAN_UNIQUE: begin
          e.present = self;
          e.uniq = 1;
        end
        HOP_WRITE_UNIQUE_FULL, HOP_WRITE_UNIQUE_PTL, HOP_SF_EVICT: begin
          e.present = '0;
          e.uniq = 0;
        end
        HOP_WRITE_BACK, HOP_EVICT: begin
          e.present &= ~self;
          if (e.present == '0) e.uniq = 0;
        end
        default: ;
      endcase
      if (e.present == '0) sf.delete(h.line);
      else sf[h.line] = e;
      if (h.w) begin
        write_line(h, y, data, strb, ready);
        img[h.line] = merge(h.img, data, strb);
      end
      if (y.op == HOP_SF_EVICT) begin
        sf_evictions++;
        if (h.dirty != '0) dirty_evictions++;
        last_evict_line = h.line;
        last_evict_htid = h.htid;
      end
      else if (h.evict_could_end) sf_evictions_maybe++;
      if (trace)
        $display("[%0d] %s served %s, entry now %b unique %0d", now, h.name(),
                 y.req == null ? "a snoop filter eviction" : y.req.name(), e.present, e.uniq);
      if (y.req != null) begin
        y.req.resolved = 1;
        y.req.head_number = h.number;
        for (int i = 0; i < pending[h.line].size(); i++) begin
          if (pending[h.line][i] == y.req) begin
            pending[h.line].delete(i);
            break;
          end
        end
      end
    endfunction

    // Events from the home
    function void snoop(int c, csnp_t f);
      clb_hn_head h;
      hn_ev_t ev;
      snoops++;
      if (c >= num_cpu) fail($sformatf("snoop on cache port %0d beyond NUM_CPU", c));
      h = head_for(f.txn_id, f.line, $sformatf("%s to cache %0d", snp_name(f.op), c));
      if (h.snooped[c]) fail($sformatf("%s: second snoop to cache %0d", h.name(), c));
      ev.kind = EV_SNOOP;
      ev.c = c;
      ev.op = f.op;
      deliver(h, ev);
    endfunction

    // Bind a response's head, found before the response updated its request, to the request
    function void respond(clb_hn_head h, int htid, clb_hn_req r, string what);
      hn_ev_t ev;
      ev.kind = EV_RESPONSE;
      ev.r = r;
      deliver(h, ev);
    endfunction

    function clb_hn_req cpu_req_of(int c, bit [7:0] txn, string what);
      if (!cpu_live.exists(c) || !cpu_live[c].exists(txn)) begin
        fail($sformatf("%s to cache %0d for txn 0x%02h, which has no request outstanding", what, c, txn));
        return null;
      end
      return cpu_live[c][txn];
    endfunction

    function clb_hn_req io_req_of(int p, bit [7:0] txn, string what);
      if (!io_live.exists(p) || !io_live[p].exists(txn)) begin
        fail($sformatf("%s to I/O port %0d for txn 0x%02h, which has no request outstanding", what, p, txn));
        return null;
      end
      return io_live[p][txn];
    endfunction

    function bit late(clb_hn_req r, string what);
      if (!r.resolved) return 0;
      fail($sformatf("%s for %s after its transaction ended", what, r.name()));
      return 1;
    endfunction

    // The running head whose hypotheses, or whose second reading's, include a request
    function clb_hn_head head_serving(clb_hn_req r);
      clb_hn_head h;
      h = (cur.exists(r.line)) ? cur[r.line] : null;
      if (h == null) return null;
      if (serves(h, r)) return h;
      if (alt_of.exists(h.number) && serves(alt_of[h.number], r)) return h;
      return null;
    endfunction

    function bit serves(clb_hn_head h, clb_hn_req r);
      if (h.resp_req == r) return 1;
      foreach (h.hyps[i]) if (h.hyps[i].req == r) return 1;
      return 0;
    endfunction

    // A response binds its head to its request
    function void bind_head(clb_hn_head h, clb_hn_req r);
      if (h.resp_req == null) h.resp_req = r;
    endfunction

    function void cpu_rsp_out(int c, chrsp_t f);
      clb_hn_req r;
      clb_hn_head h;
      string what;
      what = (f.kind == CHRSP_COMP) ? "Comp" : "WriteGrant";
      r = cpu_req_of(c, f.txn_id, what);
      if (r == null || late(r, what)) return;
      if (f.err) fail($sformatf("%s for %s with err set", what, r.name()));
      h = head_for(f.dbid, r.line, $sformatf("%s for %s", what, r.name()));
      if (f.kind == CHRSP_WRITE_GRANT) begin
        if (r.granted) fail($sformatf("second WriteGrant for %s", r.name()));
        if (f.state != CS_I) fail($sformatf("WriteGrant for %s with state %s", r.name(), state_name(f.state)));
        r.granted = 1;
        r.dbid = f.dbid;
        r.grant_cycle = now;
        cpu_by_dbid[c][f.dbid] = r;
      end else begin
        if (r.comp) fail($sformatf("second Comp for %s", r.name()));
        if (is_write(r.op) && !r.granted) fail($sformatf("Comp before WriteGrant for %s", r.name()));
        r.comp = 1;
        r.comp_cycle = now;
        r.comp_state = f.state;
        if (r.op == HOP_CLEAN_UNIQUE || r.op == HOP_WRITE_NO_SNOOP) cpu_by_dbid[c][f.dbid] = r;
        if (r.op == HOP_WRITE_NO_SNOOP && f.dbid != r.dbid)
          fail($sformatf("Comp dbid %0d differs from the WriteGrant's %0d for %s", f.dbid, r.dbid, r.name()));
        if (r.op inside {HOP_WRITE_BACK, HOP_EVICT}) begin
          retire(r);
          if (cpu_by_dbid.exists(c) && cpu_by_dbid[c].exists(f.dbid) && cpu_by_dbid[c][f.dbid] == r)
            cpu_by_dbid[c].delete(f.dbid);
        end
      end
      respond(h, f.dbid, r, $sformatf("%s for %s", what, r.name()));
    endfunction

    function void cpu_dat_out(int c, chdat_t f, line_t data);
      clb_hn_req r;
      clb_hn_head h;
      r = cpu_req_of(c, f.txn_id, "CompData");
      if (r == null || late(r, "CompData")) return;
      if (!is_read(r.op) && r.op != HOP_CLEAN_UNIQUE) begin
        fail($sformatf("CompData for %s", r.name()));
        return;
      end
      h = head_for(f.dbid, r.line, $sformatf("CompData for %s", r.name()));
      if (f.beat != r.rbeats) fail($sformatf("CompData beat %0d, expected %0d, for %s", f.beat, r.rbeats, r.name()));
      if (f.last != (r.rbeats == beats - 1)) fail($sformatf("CompData last %0d on beat %0d for %s", f.last, f.beat,
                                                            r.name()));
      if (r.rbeats == 0) begin
        r.rfirst = now;
        r.rstate = cache_state_e'(f.state);
        r.rdbid = f.dbid;
      end else if (f.state != r.rstate || f.dbid != r.rdbid) begin
        fail($sformatf("CompData beats of %s differ in state or dbid", r.name()));
      end
      if (r.rbeats < beats) r.rdata |= data << (r.rbeats * (LINE_W / beats));
      r.rbeats++;
      r.rerr |= f.err;
      r.rlast = now;
      if (r.rbeats == beats) cpu_by_dbid[c][f.dbid] = r;
      respond(h, f.dbid, r, $sformatf("CompData for %s", r.name()));
    endfunction

    function void io_rsp_out(int p, rxrsp_t f);
      clb_hn_req r;
      clb_hn_head h;
      string what;
      if (f.kind == RSP_RETRY || f.kind == RSP_CREDIT_GRANT) begin
        fail($sformatf("%s on I/O port %0d txn 0x%02h: the home never sends it",
                       f.kind == RSP_RETRY ? "Retry" : "CreditGrant", p, f.txn_id));
        return;
      end
      what = (f.kind == RSP_COMP) ? "Comp" : "WriteGrant";
      r = io_req_of(p, f.txn_id, what);
      if (r == null || late(r, what)) return;
      if (!is_write(r.op)) begin
        fail($sformatf("%s for %s", what, r.name()));
        return;
      end
      if (f.cls != CLASS_WRITE) fail($sformatf("%s for %s with class read", what, r.name()));
      if (f.err) fail($sformatf("%s for %s with err set", what, r.name()));
      h = head_for(f.dbid, r.line, $sformatf("%s for %s", what, r.name()));
      if (f.kind == RSP_WRITE_GRANT) begin
        if (r.granted) fail($sformatf("second WriteGrant for %s", r.name()));
        r.granted = 1;
        r.dbid = f.dbid;
        r.grant_cycle = now;
        io_by_dbid[p][f.dbid] = r;
      end else begin
        if (r.comp) fail($sformatf("second Comp for %s", r.name()));
        if (!r.granted) fail($sformatf("Comp before WriteGrant for %s", r.name()));
        if (f.dbid != r.dbid) fail($sformatf("Comp dbid %0d differs from the WriteGrant's %0d for %s", f.dbid, r.dbid,
                                             r.name()));
        r.comp = 1;
        r.comp_cycle = now;
      end
      respond(h, f.dbid, r, $sformatf("%s for %s", what, r.name()));
    endfunction

    function void io_dat_out(int p, rxdat_t f, line_t data);
      clb_hn_req r;
      clb_hn_head h;
      r = io_req_of(p, f.txn_id, "read data");
      if (r == null || late(r, "read data")) return;
      if (!is_read(r.op)) begin
        fail($sformatf("read data for %s", r.name()));
        return;
      end
      h = head_serving(r);
      if (h == null) begin
        fail($sformatf("read data for %s while the home runs no transaction on its line", r.name()));
        return;
      end
      if (f.beat != r.rbeats) fail($sformatf("read data beat %0d, expected %0d, for %s", f.beat, r.rbeats, r.name()));
      if (f.last != (r.rbeats == beats - 1)) fail($sformatf("read data last %0d on beat %0d for %s", f.last, f.beat,
                                                            r.name()));
      if (r.rbeats == 0) r.rfirst = now;
      if (r.rbeats < beats) r.rdata |= data << (r.rbeats * (LINE_W / beats));
      r.rbeats++;
      r.rerr |= f.err;
      r.rlast = now;
      if (r.rbeats == beats) retire(r);
      respond(h, 0, r, "read data");
    endfunction

    // Memory port
    function void mem_ar(int id, laddr_t line, bit [6:0] user, bit [2:0] prot);
      clb_hn_head h;
      hn_ev_t ev;
      h = head_for(id, line, $sformatf("memory read ARID %0d", id));
      if (h.ar) fail($sformatf("%s: second memory read", h.name()));
      ev.kind = EV_AR;
      ev.user = user;
      ev.prot = prot;
      deliver(h, ev);
    endfunction

    function clb_hn_head head_of_id(int id, string what);
      clb_hn_head h;
      h = by_htid.exists(id) ? by_htid[id] : null;
      if (h == null) fail($sformatf("%s for ID %0d, which has no transaction", what, id));
      return h;
    endfunction

    function void mem_r(int id, bit err, bit last);
      clb_hn_head h;
      hn_ev_t ev;
      h = head_of_id(id, "memory R");
      if (h == null) return;
      ev.kind = EV_R;
      ev.flag = err;
      deliver(h, ev);
    endfunction

    function void mem_aw(int id, laddr_t line, bit [6:0] user, bit [2:0] prot);
      clb_hn_head h;
      hn_ev_t ev;
      h = head_for(id, line, $sformatf("memory write AWID %0d", id));
      if (h.aw) fail($sformatf("%s: second memory write", h.name()));
      ev.kind = EV_AW;
      ev.user = user;
      ev.prot = prot;
      deliver(h, ev);
    endfunction

    function void mem_w(int id, line_t data, lmask_t strb, longint cycle);
      clb_hn_head h;
      hn_ev_t ev;
      h = head_of_id(id, "memory W");
      if (h == null) return;
      ev.kind = EV_W;
      ev.data = data;
      ev.strb = strb;
      ev.cycle = cycle;
      deliver(h, ev);
    endfunction

    function void mem_b(int id, bit err);
      clb_hn_head h;
      hn_ev_t ev;
      h = head_of_id(id, "memory B");
      if (h == null) return;
      ev.kind = EV_B;
      ev.flag = err;
      deliver(h, ev);
    endfunction

    // End every head whose transaction is complete, or all of them at the end of a test
    function void settle(bit all);
      clb_hn_head list[$];
      foreach (cur[l]) list.push_back(cur[l]);
      foreach (list[i]) begin
        if (!all && alt_of.exists(list[i].number) && !any_final(alt_of[list[i].number])) continue;
        if (all || (!list[i].broken && list[i].hyps.size() == 1 && check_hyp(list[i], list[i].hyps[0], 1) == ""))
          close_head(list[i]);
      end
    endfunction

    function int open_heads();
      int n;
      n = cur.size();
      return n;
    endfunction

    function int waiting_requests();
      int n;
      n = 0;
      foreach (pending[l]) n += pending[l].size();
      return n;
    endfunction
  endclass

endpackage

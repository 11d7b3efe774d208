// Bridge reference model

package clb_ref_pkg;

  localparam int MAX_BYTES = 32;
  localparam int LINE_BYTES = 64;
  localparam int NUM_REG_WORDS = 5;

  localparam bit [2:0] OP_READ_ONCE = 3'd1;
  localparam bit [2:0] OP_READ_NO_SNOOP = 3'd2;
  localparam bit [2:0] OP_WRITE_FULL = 3'd3;
  localparam bit [2:0] OP_WRITE_PTL = 3'd4;
  localparam bit [2:0] OP_WRITE_NO_SNOOP = 3'd5;

  typedef bit [7:0] byte_t;
  typedef byte_t byte_q_t[$];
  typedef bit [31:0] region_t[NUM_REG_WORDS];

  typedef class clb_line;

  // One read request on the link and the data the home returned for it
  class clb_read_txn;
    bit [7:0] txn_id;
    bit [2:0] op;
    string key;
    byte_t data[LINE_BYTES];
    bit got[LINE_BYTES];
    bit err;
    clb_line owner;
  endclass

  // Initial memory pattern
  function automatic byte_t init_byte(bit [39:0] a);
    int unsigned s;
    s = a[7:0] + 3 * a[15:8] + 5 * a[23:16] + 7 * a[31:24] + 11 * a[39:32] + 8'h5A;
    return byte_t'(s);
  endfunction

  // One line request of one burst
  class clb_line;
    int unsigned gseq;
    bit is_write;
    bit [7:0] id;
    bit [33:0] line;
    bit [2:0] tag;
    bit [2:0] master;
    bit non_secure;
    bit can_pass;
    bit can_fail;
    bit [7:0] op_mask;
    bit strong_mode;
    bit mode_known;
    bit sent;
    bit acked;
    bit compack;
    bit home_err;
    longint compack_cycle;
    byte_t data[LINE_BYTES];
    bit be[LINE_BYTES];
    byte_t prev[LINE_BYTES];
    byte_q_t prev_alt[LINE_BYTES];
    byte_t exp[LINE_BYTES];
    byte_q_t alt[LINE_BYTES];
    bit [2:0] res_tag;

    // Read return: response and the requests that fit its data so far
    bit [1:0] resp;
    bit finished;
    bit zero_data;
    bit no_match;
    clb_read_txn cands[$];
  endclass

  // One AXI burst
  class clb_burst;
    bit is_write;
    bit [7:0] id;
    bit [39:0] addr;
    int len;
    int size;
    int kind;
    bit [2:0] prot;
    bit [5:0] user;
    bit [255:0] wdata[$];
    bit [31:0] wstrb[$];
    bit [39:0] beat_addr[$];
    int beat_lo[$];
    int beat_hi[$];
    int beat_line[$];
    clb_line lines[$];
    longint accept_cycle;
    int next_beat;
    int w_beats;
    longint w_last_cycle;
    bit table_either;
  endclass

  class clb_ref_model;
    int data_bytes;
    int num_rd;
    int num_wr;
    int num_regions;
    int errors;
    bit verbose;
    longint cycle;

    // Registers
    region_t shadow[];
    region_t active[];
    region_t pending[];
    bit ctrl_strong;
    bit ctrl_irq_en;
    bit active_strong;
    bit pending_strong;
    bit commit_pending;
    int commits_done;

    // Memory image and bytes whose final value is free
    byte_t img[bit [39:0]];
    byte_q_t img_alt[bit [39:0]];
    bit touched[bit [33:0]];

    // Transactions
    clb_burst wr_sub[$];
    clb_burst rd_sub[$];
    clb_burst w_wait[$];
    clb_burst b_wait[bit [7:0]][$];
    clb_burst r_wait[bit [7:0]][$];
    clb_line all_lines[$];
    clb_line wr_lines[$];
    clb_line txn_map[int];
    clb_read_txn rd_live[int];
    clb_read_txn rd_pool[string][$];
    int rd_failed_maybe_sent;
    clb_line dbid_map[int];
    int unsigned gseq;
    int outstanding;
    clb_burst r_lock;
    int n_r_beats;
    int n_b;
    int n_req;
    int n_obs;
    int n_fail_lines;

    // Fault record candidates since the last clear
    clb_line faults[$];
    int fault_maybe;

    function new(int data_bytes, int num_rd, int num_wr, int num_regions);
      this.data_bytes = data_bytes;
      this.num_rd = num_rd;
      this.num_wr = num_wr;
      this.num_regions = num_regions;
      shadow = new[num_regions];
      active = new[num_regions];
      pending = new[num_regions];
      reset();
    endfunction

    function void err(string msg);
      errors++;
      $display("[%0d] ERROR model: %s", cycle, msg);
    endfunction

    // Return to the reset state, keeping the memory
    function void reset();
      foreach (shadow[r]) for (int w = 0; w < NUM_REG_WORDS; w++) begin
        shadow[r][w] = 0;
        active[r][w] = 0;
        pending[r][w] = 0;
      end
      ctrl_strong = 0;
      ctrl_irq_en = 0;
      active_strong = 0;
      pending_strong = 0;
      commit_pending = 0;

      // Unacknowledged writes may or may not have reached the home
      foreach (wr_lines[i]) begin
        if (!wr_lines[i].acked && wr_lines[i].can_pass) mark_free(wr_lines[i]);
      end
      wr_sub.delete();
      rd_sub.delete();
      w_wait.delete();
      b_wait.delete();
      r_wait.delete();
      all_lines.delete();
      wr_lines.delete();
      txn_map.delete();
      rd_live.delete();
      rd_pool.delete();
      rd_failed_maybe_sent = 0;
      dbid_map.delete();
      faults.delete();
      fault_maybe = 0;
      outstanding = 0;
      r_lock = null;
    endfunction

    // Mark a written line's bytes as either the old or the new value
    function void mark_free(clb_line l);
      for (int b = 0; b < LINE_BYTES; b++) begin
        bit [39:0] a;
        if (!l.be[b]) continue;
        a = {l.line, 6'(b)};
        img_alt[a].push_back(l.prev[b]);
        img_alt[a].push_back(l.data[b]);
        foreach (l.prev_alt[b][k]) img_alt[a].push_back(l.prev_alt[b][k]);
      end
    endfunction

    function byte_t mem(bit [39:0] a);
      return img.exists(a) ? img[a] : init_byte(a);
    endfunction

    // Allowed values of one byte of the final image
    function bit mem_allows(bit [39:0] a, byte_t v);
      if (mem(a) == v) return 1;
      if (img_alt.exists(a)) begin
        byte_q_t q;
        q = img_alt[a];
        foreach (q[i]) if (q[i] == v) return 1;
      end
      return 0;
    endfunction

    // Region check of one line against one tbl
    function void check_line(region_t tbl[], bit is_write, bit [33:0] line, bit non_secure,
                             bit [2:0] master, bit [2:0] tag, output bit pass, output bit snoop);
      bit matched;
      matched = 0;
      pass = 1;
      snoop = 1;
      for (int r = 0; r < num_regions; r++) begin
        bit [34:0] base;
        bit [34:0] size;
        bit [2:0] rtag;
        base = {1'b0, tbl[r][1][7:0], tbl[r][0][31:6]};
        size = {1'b0, tbl[r][3][7:0], tbl[r][2][31:6]};
        rtag = tbl[r][4][6:4];
        if (!tbl[r][4][0]) continue;
        if (!({1'b0, line} >= base && {1'b0, line} < base + size)) continue;
        matched = 1;
        if (tbl[r][4][1] && non_secure) pass = 0;
        if (!tbl[r][4][8 + master]) pass = 0;
        if (is_write && rtag < tag) pass = 0;
        if (!is_write && tag < rtag) pass = 0;
        if (!tbl[r][4][2] || rtag != 0) snoop = 0;
      end

      // Default region is non-secure, open, tag 0 and snooped
      if (!matched && is_write && tag != 0) pass = 0;
    endfunction

    function bit [7:0] op_bit(bit is_write, bit snoop, bit full);
      if (!is_write) return snoop ? 8'(1 << OP_READ_ONCE) : 8'(1 << OP_READ_NO_SNOOP);
      if (!snoop) return 8'(1 << OP_WRITE_NO_SNOOP);
      return full ? 8'(1 << OP_WRITE_FULL) : 8'(1 << OP_WRITE_PTL);
    endfunction

    // Evaluate a line under the active tbl, and under the pending one if asked
    function void evaluate(clb_line l, bit either);
      bit pass;
      bit snoop;
      bit full;
      full = 1;
      for (int b = 0; b < LINE_BYTES; b++) full &= l.be[b];
      check_line(active, l.is_write, l.line, l.non_secure, l.master, l.tag, pass, snoop);
      l.can_pass = pass;
      l.can_fail = !pass;
      l.op_mask = pass ? op_bit(l.is_write, snoop, full) : 8'h0;
      if (either) add_table(l, pending);
    endfunction

    function void add_table(clb_line l, region_t tbl[]);
      bit pass;
      bit snoop;
      bit full;
      full = 1;
      for (int b = 0; b < LINE_BYTES; b++) full &= l.be[b];
      check_line(tbl, l.is_write, l.line, l.non_secure, l.master, l.tag, pass, snoop);
      l.can_pass |= pass;
      l.can_fail |= !pass;
      if (pass) l.op_mask |= op_bit(l.is_write, snoop, full);
    endfunction

    // Cut a burst into beats and lines
    function void split(clb_burst t);
      int nbytes;
      int nbeats;
      bit [39:0] aligned;
      bit [39:0] wrap_lo;
      bit [39:0] total;
      bit [39:0] a;
      bit [33:0] prev_line;
      nbytes = 1 << t.size;
      nbeats = t.len + 1;
      aligned = t.addr & ~40'(nbytes - 1);
      total = 40'(nbytes * nbeats);
      wrap_lo = t.addr & ~(total - 1);
      t.beat_addr.delete();
      t.beat_lo.delete();
      t.beat_hi.delete();
      t.beat_line.delete();
      t.lines.delete();
      for (int n = 0; n < nbeats; n++) begin
        bit [39:0] lo;
        bit [39:0] container;
        case (t.kind)
          0: a = t.addr;
          2: begin
            a = aligned + 40'(n * nbytes);
            if (a >= wrap_lo + total) a = a - total;
          end
          default: a = (n == 0) ? t.addr : aligned + 40'(n * nbytes);
        endcase
        container = a & ~40'(nbytes - 1);
        lo = a;
        t.beat_addr.push_back(a);
        t.beat_lo.push_back(int'(lo - container));
        t.beat_hi.push_back(nbytes - 1);
        if (n == 0 || t.kind == 0 || a[39:6] != prev_line) begin
          clb_line l;
          l = new();
          l.gseq = gseq++;
          l.is_write = t.is_write;
          l.id = t.id;
          l.line = a[39:6];
          l.tag = t.user[2:0];
          l.master = t.user[5:3];
          l.non_secure = t.prot[1];
          t.lines.push_back(l);
        end
        t.beat_line.push_back(t.lines.size() - 1);
        prev_line = a[39:6];
      end
    endfunction

    // Record a line that may fail in the fault record
    function void note_fault(clb_line l);
      if (l.can_fail) begin
        n_fail_lines++;
        faults.push_back(l);
        if (l.can_pass) fault_maybe++;
      end
    endfunction

    function void submit_write(clb_burst t);
      t.is_write = 1;
      wr_sub.push_back(t);
      outstanding++;
    endfunction

    function void submit_read(clb_burst t);
      t.is_write = 0;
      rd_sub.push_back(t);
      outstanding++;
    endfunction

    // Take the submitted burst that a handshake accepts, compare its fields and split it
    function clb_burst take_submitted(bit is_write, bit [7:0] id, bit [39:0] addr, int len, int size,
                                      int kind, bit [2:0] prot, bit [5:0] user);
      clb_burst t;
      string chan;
      chan = is_write ? "AW" : "AR";
      if ((is_write ? wr_sub.size() : rd_sub.size()) == 0) begin
        err($sformatf("%s accepted with nothing submitted (id %0h addr %0h)", chan, id, addr));
        return null;
      end
      t = is_write ? wr_sub.pop_front() : rd_sub.pop_front();
      if (t.id != id || t.addr != addr || t.len != len || t.size != size || t.kind != kind ||
          t.prot != prot || t.user != user)
        err($sformatf("%s fields differ from the submitted burst (id %0h addr %0h)", chan, id, addr));
      t.accept_cycle = cycle;
      split(t);
      t.table_either = commit_pending;
      return t;
    endfunction

    // AW handshake: split, check, merge data and apply passing lines to the image
    function void aw_accept(bit [7:0] id, bit [39:0] addr, int len, int size, int kind,
                            bit [2:0] prot, bit [5:0] user);
      clb_burst t;
      bit either;
      t = take_submitted(1'b1, id, addr, len, size, kind, prot, user);
      if (t == null) return;
      either = t.table_either;

      // Merge beats into their lines
      for (int n = 0; n <= t.len; n++) begin
        clb_line l;
        l = t.lines[t.beat_line[n]];
        for (int k = 0; k < data_bytes; k++) begin
          bit [40:0] a;
          a = beat_byte_lane(t, n, k);
          if (a[40]) continue;
          if (!t.wstrb[n][k]) continue;
          l.be[a[5:0]] = 1;
          l.data[a[5:0]] = t.wdata[n][8*k+:8];
        end
      end

      foreach (t.lines[i]) begin
        clb_line l;
        l = t.lines[i];
        evaluate(l, either);
        l.strong_mode = either ? (active_strong & pending_strong) : active_strong;
        l.mode_known = !either || (active_strong == pending_strong);
        note_fault(l);
        touched[l.line] = 1;
        for (int b = 0; b < LINE_BYTES; b++) begin
          bit [39:0] a;
          a = {l.line, 6'(b)};
          l.prev[b] = mem(a);
        end
        if (l.can_pass) apply_write(l);
        all_lines.push_back(l);
        wr_lines.push_back(l);
      end
      b_wait[id].push_back(t);
      w_wait.push_back(t);
    endfunction

    // Byte address carried on data lane k of beat n (bit 40 set when idle)
    function bit [40:0] beat_byte_lane(clb_burst t, int n, int k);
      int nbytes;
      bit [39:0] container;
      bit [39:0] a;
      int lane_lo;
      nbytes = 1 << t.size;
      container = t.beat_addr[n] & ~40'(nbytes - 1);
      lane_lo = int'(container % 40'(data_bytes));
      if (k < lane_lo || k >= lane_lo + nbytes) return {1'b1, 40'h0};
      a = container + 40'(k - lane_lo);
      if (a < t.beat_addr[n]) return {1'b1, 40'h0};
      return {1'b0, a};
    endfunction

    // Apply a passing write line to the image
    function void apply_write(clb_line l);
      for (int b = 0; b < LINE_BYTES; b++) begin
        bit [39:0] a;
        if (!l.be[b]) continue;
        a = {l.line, 6'(b)};

        // Another chain still has a write to this byte in flight
        if (!l.strong_mode || !l.mode_known) begin
          foreach (wr_lines[i]) begin
            clb_line o;
            o = wr_lines[i];
            if (o.line == l.line && o.be[b] && o.can_pass && !o.acked && o.id != l.id &&
                !(o.strong_mode && l.strong_mode)) img_alt[a].push_back(img.exists(a) ? img[a] : init_byte(a));
          end
        end

        // Keep the values this write replaces for weak reads until it is acknowledged
        if (l.can_fail) begin
          img_alt[a].push_back(mem(a));
        end else if (img_alt.exists(a) && !has_other_chain(l, b)) begin
          l.prev_alt[b] = img_alt[a];
          img_alt.delete(a);
        end
        img[a] = l.data[b];
      end

      // Reads still in flight to this line may see either value
      foreach (r_wait[id]) begin
        clb_burst q[$];
        q = r_wait[id];
        foreach (q[j]) begin
          foreach (q[j].lines[k]) begin
            clb_line r;
            r = q[j].lines[k];
            if (r.line != l.line) continue;
            for (int b = 0; b < LINE_BYTES; b++) if (l.be[b]) r.alt[b].push_back(l.data[b]);
          end
        end
      end
    endfunction

    function bit has_other_chain(clb_line l, int b);
      foreach (wr_lines[i]) begin
        clb_line o;
        o = wr_lines[i];
        if (o.line == l.line && o.be[b] && o.can_pass && !o.acked && o.id != l.id) return 1;
      end
      return 0;
    endfunction

    // AR handshake: split, check and take the expected data
    function void ar_accept(bit [7:0] id, bit [39:0] addr, int len, int size, int kind,
                            bit [2:0] prot, bit [5:0] user);
      clb_burst t;
      bit either;
      t = take_submitted(1'b0, id, addr, len, size, kind, prot, user);
      if (t == null) return;
      either = t.table_either;
      foreach (t.lines[i]) begin
        clb_line l;
        bit strong_read;
        l = t.lines[i];
        evaluate(l, either);
        note_fault(l);
        strong_read = either ? (active_strong & pending_strong) : active_strong;
        l.strong_mode = strong_read;
        for (int b = 0; b < LINE_BYTES; b++) begin
          bit [39:0] a;
          a = {l.line, 6'(b)};
          l.exp[b] = mem(a);
          if (img_alt.exists(a)) begin
            byte_q_t q;
            q = img_alt[a];
            foreach (q[j]) l.alt[b].push_back(q[j]);
          end
        end

        if (!strong_read) unorder_read(l);
        all_lines.push_back(l);
      end
      r_wait[id].push_back(t);
    endfunction

    // Allow a weak read to miss any older write to its line still in flight
    function void unorder_read(clb_line l);
      foreach (wr_lines[j]) begin
        clb_line w;
        w = wr_lines[j];
        if (w.gseq > l.gseq || w.line != l.line || !w.can_pass || w.acked) continue;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (!w.be[b]) continue;
          l.alt[b].push_back(w.prev[b]);
          foreach (w.prev_alt[b][k]) l.alt[b].push_back(w.prev_alt[b][k]);
        end
      end
    endfunction

    // W handshake
    function void w_beat(bit last);
      clb_burst t;
      if (w_wait.size() == 0) begin
        err("W beat with no accepted AW waiting for data");
        return;
      end
      t = w_wait[0];
      t.w_beats++;
      if (last != (t.w_beats == t.len + 1))
        err($sformatf("WLAST %0b on beat %0d of a %0d-beat burst", last, t.w_beats, t.len + 1));
      if (t.w_beats == t.len + 1) begin
        t.w_last_cycle = cycle;
        void'(w_wait.pop_front());
      end
    endfunction

    // R beat
    function void r_beat(bit [7:0] id, bit [255:0] data, bit [1:0] resp, bit last);
      clb_burst t;
      clb_line l;
      int n;
      bit line_start;
      bit line_end;
      if (!r_wait.exists(id) || r_wait[id].size() == 0) begin
        err($sformatf("R beat on id %0h with no read outstanding", id));
        return;
      end
      t = r_wait[id][0];
      if (r_lock != null && r_lock != t)
        err($sformatf("R beat of id %0h interleaved inside a line of id %0h", id, r_lock.id));
      n = t.next_beat++;
      n_r_beats++;
      l = t.lines[t.beat_line[n]];
      line_start = (n == 0 || t.beat_line[n - 1] != t.beat_line[n]);
      line_end = (n == t.len || t.beat_line[n + 1] != t.beat_line[n]);
      if (last != (n == t.len))
        err($sformatf("RLAST %0b on beat %0d of %0d (id %0h addr %0h)", last, n, t.len + 1, id, t.addr));

      // Response of the line
      if (resp != 2'b00 && resp != 2'b10) err($sformatf("RRESP %0d is never returned (id %0h)", resp, id));
      if (line_start) start_read_line(l, resp);
      else if (resp != l.resp)
        err($sformatf("RRESP changes from %0d to %0d inside line %0h of id %0h", l.resp, resp, l.line, id));
      if (resp == 2'b00 && !l.can_pass)
        err($sformatf("RRESP OKAY on a line that fails its check (id %0h line %0h beat %0d)", id, l.line, n));

      // Data of the active lanes against the image
      for (int k = 0; k < data_bytes; k++) begin
        bit [40:0] a;
        byte_t v;
        bit ok;
        a = beat_byte_lane(t, n, k);
        if (a[40]) continue;
        v = data[8*k+:8];
        if (resp != 2'b00) begin
          if (v != 0) l.zero_data = 0;
          continue;
        end
        ok = (v == l.exp[a[5:0]]);
        begin
          byte_q_t q;
          q = l.alt[a[5:0]];
          foreach (q[j]) ok |= (v == q[j]);
        end
        if (!ok) begin
          err($sformatf("R data id %0h addr %0h beat %0d: %02h, expected %02h", id, a[39:0], n, v,
                        l.exp[a[5:0]]));
          break;
        end
      end

      // Data against the read requests of the line
      match_read_beat(t, n, l, data, resp);
      if (line_end) finish_read_line(t, l);

      // Beats of one line leave back to back
      if (line_end) r_lock = null;
      else r_lock = t;

      if (n == t.len) begin
        void'(r_wait[id].pop_front());
        retire(t);
      end
    endfunction

    function string read_key(bit [33:0] line, bit [2:0] tag, bit [2:0] master, bit non_secure);
      return $sformatf("%09h_%0d_%0d_%0d", line, tag, master, non_secure);
    endfunction

    // Every request of the line's key and an allowed opcode may have served it
    function void start_read_line(clb_line l, bit [1:0] resp);
      string key;
      l.resp = resp;
      l.zero_data = 1;
      l.no_match = 0;
      l.cands.delete();
      if (!l.can_pass) return;
      key = read_key(l.line, l.tag, l.master, l.non_secure);
      if (!rd_pool.exists(key)) return;
      foreach (rd_pool[key][i]) begin
        clb_read_txn c;
        c = rd_pool[key][i];
        if (l.op_mask[c.op] && (c.owner == null || c.owner.cands.size() > 1)) l.cands.push_back(c);
      end
    endfunction

    // Keep the requests whose returned data and error fit this beat
    function void match_read_beat(clb_burst t, int n, clb_line l, bit [255:0] data, bit [1:0] resp);
      clb_read_txn keep[$];
      foreach (l.cands[i]) begin
        clb_read_txn c;
        bit fits;
        c = l.cands[i];
        fits = (c.err == (resp != 2'b00));
        if (fits && resp == 2'b00) begin
          for (int k = 0; k < data_bytes; k++) begin
            bit [40:0] a;
            a = beat_byte_lane(t, n, k);
            if (a[40]) continue;
            if (!c.got[a[5:0]] || c.data[a[5:0]] != data[8*k+:8]) fits = 0;
          end
        end
        if (fits) keep.push_back(c);
      end
      l.cands = keep;
      if (resp == 2'b00 && l.can_pass && keep.size() == 0 && !l.no_match) begin
        l.no_match = 1;
        err($sformatf("R data of id %0h line %0h beat %0d matches the data of no read request of the line", t.id,
                      l.line, n));
      end
    endfunction

    // Give the line one request of its own, moving earlier lines to other fitting requests if needed
    function bit assign_read(clb_line l, ref clb_read_txn seen[$]);
      foreach (l.cands[i]) begin
        clb_read_txn c;
        bit visited;
        c = l.cands[i];
        visited = 0;
        foreach (seen[j]) if (seen[j] == c) visited = 1;
        if (visited) continue;
        seen.push_back(c);
        if (c.owner == null || assign_read(c.owner, seen)) begin
          c.owner = l;
          return 1;
        end
      end
      return 0;
    endfunction

    function void finish_read_line(clb_burst t, clb_line l);
      clb_read_txn seen[$];
      l.finished = 1;
      if (l.resp != 2'b00 && l.can_fail && l.zero_data) begin
        // Failed its check, so nothing was sent, unless it could also pass and came back with an error
        if (l.can_pass && l.cands.size() > 0) rd_failed_maybe_sent++;
        return;
      end
      if (l.resp != 2'b00 && !l.can_pass) begin
        err($sformatf("nonzero data on a failing line (id %0h line %0h)", t.id, l.line));
        return;
      end
      if (l.no_match) return;
      if (l.cands.size() == 0 || !assign_read(l, seen)) begin
        err($sformatf("%s on id %0h line %0h has no read request left that returned it",
                      l.resp == 2'b00 ? "read data" : "RRESP SLVERR", t.id, l.line));
        return;
      end
      l.sent = 1;
      prune_reads(read_key(l.line, l.tag, l.master, l.non_secure));
    endfunction

    // Forget the requests of a key once every read of it has returned
    function void prune_reads(string key);
      if (!rd_pool.exists(key)) return;
      foreach (rd_pool[key][i]) if (rd_pool[key][i].owner == null) return;
      foreach (all_lines[i]) begin
        clb_line l;
        l = all_lines[i];
        if (!l.is_write && !l.finished && read_key(l.line, l.tag, l.master, l.non_secure) == key) return;
      end
      rd_pool.delete(key);
    endfunction

    // A read that may still be waiting to send its request
    function bit read_maybe_unsent(clb_line l);
      string key;
      int lines;
      int open;
      if (l.sent || l.finished) return 0;
      key = read_key(l.line, l.tag, l.master, l.non_secure);
      lines = 0;
      open = 0;
      foreach (all_lines[i])
        if (!all_lines[i].is_write && !all_lines[i].finished &&
            read_key(all_lines[i].line, all_lines[i].tag, all_lines[i].master, all_lines[i].non_secure) == key)
          lines++;
      if (rd_pool.exists(key)) foreach (rd_pool[key][i]) if (rd_pool[key][i].owner == null) open++;
      return open < lines;
    endfunction

    // Read requests still without a read, checked once the traffic is done
    function int unreturned_reads();
      int n;
      n = 0;
      foreach (rd_pool[key]) foreach (rd_pool[key][i]) if (rd_pool[key][i].owner == null) n++;
      return n - rd_failed_maybe_sent;
    endfunction

    // B response
    function void b_resp(bit [7:0] id, bit [1:0] resp);
      clb_burst t;
      bit must_err;
      bit may_err;
      if (!b_wait.exists(id) || b_wait[id].size() == 0) begin
        err($sformatf("B on id %0h with no write outstanding", id));
        return;
      end
      t = b_wait[id].pop_front();
      n_b++;
      if (t.w_beats != t.len + 1)
        err($sformatf("B on id %0h before its last W beat (%0d of %0d)", id, t.w_beats, t.len + 1));
      must_err = 0;
      may_err = 0;
      foreach (t.lines[i]) begin
        clb_line l;
        l = t.lines[i];
        if (!l.can_pass || l.home_err) must_err = 1;
        if (l.can_fail) may_err = 1;
        if (l.can_pass && !l.can_fail && !l.compack)
          err($sformatf("B on id %0h before the CompAck of line %0h", id, l.line));
      end
      if (resp == 2'b00 && must_err)
        err($sformatf("BRESP OKAY for a burst with a failing line (id %0h addr %0h)", id, t.addr));
      else if (resp == 2'b10 && !may_err && !must_err)
        err($sformatf("BRESP SLVERR for a passing burst (id %0h addr %0h)", id, t.addr));
      else if (resp != 2'b00 && resp != 2'b10)
        err($sformatf("BRESP %0d is never returned (id %0h)", resp, id));
      retire(t);
    endfunction

    // Close a burst: every passing line must have been requested
    function void retire(clb_burst t);
      foreach (t.lines[i]) begin
        clb_line l;
        l = t.lines[i];
        if (l.can_pass && !l.can_fail && !l.sent)
          err($sformatf("%s line %0h of id %0h was never requested", l.is_write ? "write" : "read",
                        l.line, l.id));
        foreach (all_lines[j]) if (all_lines[j] == l) begin
          all_lines.delete(j);
          break;
        end
      end
      outstanding--;
    endfunction

    // TXREQ flit
    function void txreq(bit [2:0] op, bit [7:0] txn_id, bit [33:0] line, bit [2:0] tag,
                        bit [2:0] master, bit non_secure, bit allow_retry);
      bit is_write;
      clb_line hit;
      is_write = (op == OP_WRITE_FULL || op == OP_WRITE_PTL || op == OP_WRITE_NO_SNOOP);
      if (!is_write && op != OP_READ_ONCE && op != OP_READ_NO_SNOOP) begin
        err($sformatf("TXREQ with opcode %0d", op));
        return;
      end
      if (txn_id[7] != is_write) err($sformatf("TXREQ txn_id %0h write bit differs from op %0d", txn_id, op));
      if (int'(txn_id[6:0]) >= (is_write ? num_wr : num_rd))
        err($sformatf("TXREQ txn_id %0h index out of range", txn_id));

      if (!is_write) begin
        read_request(op, txn_id, line, tag, master, non_secure, allow_retry);
        return;
      end

      // A re-sent request keeps its transaction
      if (!allow_retry && txn_map.exists(txn_id)) begin
        hit = txn_map[txn_id];
        if (hit.line != line || hit.tag != tag || hit.master != master || hit.non_secure != non_secure ||
            !hit.op_mask[op])
          err($sformatf("re-sent TXREQ txn %0h differs from its first request", txn_id));
        return;
      end

      hit = null;
      foreach (all_lines[i]) begin
        clb_line l;
        l = all_lines[i];
        if (l.sent || l.is_write != is_write || l.line != line) continue;
        if (l.tag != tag || l.master != master || l.non_secure != non_secure) continue;
        if (!l.can_pass) continue;
        hit = l;
        break;
      end
      if (hit == null) begin
        foreach (all_lines[i]) if (!all_lines[i].sent && all_lines[i].line == line &&
                                   all_lines[i].is_write == is_write) begin
          err($sformatf("TXREQ op %0d line %0h tag %0d master %0d ns %0b matches no passing line (a %s line %0h with tag %0d master %0d ns %0b is waiting)",
                        op, line, tag, master, non_secure, all_lines[i].can_pass ? "passing" : "failing",
                        line, all_lines[i].tag, all_lines[i].master, all_lines[i].non_secure));
          return;
        end
        err($sformatf("TXREQ op %0d line %0h matches no outstanding line", op, line));
        return;
      end
      if (!hit.op_mask[op])
        err($sformatf("TXREQ line %0h op %0d, expected op mask %02h", line, op, hit.op_mask));
      hit.sent = 1;
      n_req++;
      txn_map[txn_id] = hit;
    endfunction

    // Read request: open a transaction for every read line it can serve
    function void read_request(bit [2:0] op, bit [7:0] txn_id, bit [33:0] line, bit [2:0] tag, bit [2:0] master,
                               bit non_secure, bit allow_retry);
      clb_read_txn c;
      string key;
      int lines;
      int open;
      bit op_ok;
      key = read_key(line, tag, master, non_secure);
      if (!allow_retry) begin
        if (!rd_live.exists(txn_id) || rd_live[txn_id].key != key || rd_live[txn_id].op != op)
          err($sformatf("re-sent read TXREQ txn %0h differs from its first request", txn_id));
        return;
      end

      // Count the reads of this line and attributes that are still waiting for their data
      lines = 0;
      op_ok = 0;
      foreach (all_lines[i]) begin
        clb_line l;
        l = all_lines[i];
        if (l.is_write || l.finished || !l.can_pass || l.line != line) continue;
        if (l.tag != tag || l.master != master || l.non_secure != non_secure) continue;
        lines++;
        if (l.op_mask[op]) op_ok = 1;
      end
      open = 1;
      if (rd_pool.exists(key)) foreach (rd_pool[key][i]) if (rd_pool[key][i].owner == null) open++;
      if (lines == 0) begin
        err($sformatf("read TXREQ op %0d line %0h tag %0d master %0d ns %0b matches no passing read", op, line, tag,
                      master, non_secure));
        return;
      end
      if (!op_ok) err($sformatf("read TXREQ line %0h op %0d fits the op mask of no waiting read", line, op));
      if (open > lines)
        err($sformatf("read TXREQ txn %0h is request %0d for line %0h, which only %0d reads wait for", txn_id, open,
                      line, lines));
      c = new();
      c.txn_id = txn_id;
      c.op = op;
      c.key = key;
      rd_live[txn_id] = c;
      rd_pool[key].push_back(c);
      n_req++;
    endfunction

    // RXRSP flit
    function void rxrsp(bit [1:0] kind, bit cls, bit [7:0] txn_id, bit [7:0] dbid, bit error);
      if (!txn_map.exists(txn_id)) return;
      if (kind == 2'd2) dbid_map[dbid] = txn_map[txn_id];
      if (kind == 2'd3 && error) begin
        txn_map[txn_id].home_err = 1;
        mark_free(txn_map[txn_id]);
      end
    endfunction

    // RXDAT flit, as the home sent it
    function void rxdat(bit [7:0] txn_id, int beat, bit error, bit [255:0] data);
      clb_read_txn c;
      if (!rd_live.exists(txn_id)) return;
      c = rd_live[txn_id];
      c.err |= error;
      for (int k = 0; k < data_bytes; k++) begin
        int b;
        b = beat * data_bytes + k;
        if (b >= LINE_BYTES) break;
        c.data[b] = data[8*k+:8];
        c.got[b] = 1;
      end
    endfunction

    // TXRSP CompAck
    function void compack(bit [7:0] dbid);
      if (!dbid_map.exists(dbid)) begin
        err($sformatf("CompAck for dbid %0h that was never granted", dbid));
        return;
      end
      if (dbid_map[dbid].compack) err($sformatf("second CompAck for dbid %0h", dbid));
      dbid_map[dbid].compack = 1;
      dbid_map[dbid].compack_cycle = cycle;
      dbid_map.delete(dbid);
    endfunction

    // Observation at the home: map to a write and check chain order
    function void observe(bit [33:0] line, bit [63:0] be, bit [511:0] data, bit [2:0] tag,
                          bit [2:0] master, bit non_secure);
      clb_line x;
      x = null;
      foreach (wr_lines[i]) begin
        clb_line l;
        bit same;
        l = wr_lines[i];
        if (l.acked || !l.can_pass || l.line != line) continue;
        same = 1;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (l.be[b] != be[b]) same = 0;
          if (be[b] && l.data[b] != data[8*b+:8]) same = 0;
        end
        if (!same) continue;
        x = l;
        break;
      end
      if (x == null) begin
        err($sformatf("home observed a write to line %0h that matches no passing write", line));
        return;
      end
      x.acked = 1;
      n_obs++;
      if (x.tag != tag || x.master != master || x.non_secure != non_secure)
        err($sformatf("observed write line %0h carries tag %0d master %0d ns %0b, expected %0d %0d %0b",
                      line, tag, master, non_secure, x.tag, x.master, x.non_secure));

      // Every older write of the chain must already be observed
      foreach (wr_lines[i]) begin
        clb_line y;
        y = wr_lines[i];
        if (y.gseq >= x.gseq || y.acked || y.can_fail) continue;
        if (y.id == x.id || (x.strong_mode && y.strong_mode && x.mode_known && y.mode_known))
          err($sformatf("write line %0h (id %0h) observed before older line %0h (id %0h) of its chain",
                        x.line, x.id, y.line, y.id));
      end
      prune_writes();
    endfunction

    // Drop write lines that can no longer matter to the order check
    function void prune_writes();
      while (wr_lines.size() > 0 && (wr_lines[0].acked || !wr_lines[0].can_pass) &&
             !in_flight(wr_lines[0]))
        void'(wr_lines.pop_front());
    endfunction

    function bit in_flight(clb_line l);
      foreach (all_lines[i]) if (all_lines[i] == l) return 1;
      return 0;
    endfunction

    // Commit started by a write of 1 to COMMIT
    function void commit_start();
      if (commit_pending) return;
      commit_pending = 1;
      foreach (shadow[r]) pending[r] = shadow[r];
      pending_strong = ctrl_strong;

      // Lines not yet split may use the new tbl
      foreach (all_lines[i]) begin
        clb_line l;
        bit could_pass;
        bit could_fail;
        l = all_lines[i];
        could_fail = l.can_fail;
        could_pass = l.can_pass;
        add_table(l, pending);
        if (l.is_write && l.can_pass && !could_pass) begin
          apply_write(l);
        end else if (l.is_write && l.can_fail && !could_fail) begin
          mark_free(l);
        end
        if (l.can_fail && !(faults.size() > 0 && faults[$] == l)) begin
          bit listed;
          listed = 0;
          foreach (faults[j]) if (faults[j] == l) listed = 1;
          if (!listed) begin
            faults.push_back(l);
            fault_maybe++;
          end
        end

        // A strong read not yet requested may still be split after a change to weak mode
        if (!l.is_write && l.strong_mode && read_maybe_unsent(l) && !pending_strong) unorder_read(l);
        if (active_strong != pending_strong) l.mode_known = 0;
      end
    endfunction

    // Commit seen finished
    function void commit_done();
      if (!commit_pending) return;
      commit_pending = 0;
      foreach (active[r]) active[r] = pending[r];
      active_strong = pending_strong;
      commits_done++;
    endfunction

    // Register read expectation; returns 0 when the value is free at this point
    function bit reg_expect(bit [11:0] addr, output bit [31:0] value, output bit [31:0] mask);
      mask = 32'hFFFF_FFFF;
      value = 0;
      case (addr)
        12'h000: value = 32'hC1B0_0100;
        12'h004: value = {8'(data_bytes), 8'(num_regions), 8'(num_wr), 8'(num_rd)};
        12'h008: value = {30'h0, ctrl_irq_en, ctrl_strong};
        12'h00C: begin
          value = 0;
          if (commit_pending) mask = ~32'h1;
        end
        12'h010: begin
          value = {29'h0, active_strong, 1'b0, 1'b0};
          mask = ~32'h2;
          if (commit_pending) mask = ~32'h7;
        end
        12'h020, 12'h024, 12'h028, 12'h02C: return 0;
        default: begin
          if (addr >= 12'h400) begin
            int r;
            int w;
            r = (int'(addr) - 'h400) / 'h20;
            w = ((int'(addr) - 'h400) % 'h20) / 4;
            if (addr[1:0] == 0 && r < num_regions && w < NUM_REG_WORDS) value = shadow[r][w];
          end
        end
      endcase
      return 1;
    endfunction

    // Writable bits of a register
    function bit [31:0] reg_wmask(bit [11:0] addr);
      if (addr == 12'h008) return 32'h3;
      if (addr >= 12'h400 && addr[1:0] == 0) begin
        int r;
        int w;
        r = (int'(addr) - 'h400) / 'h20;
        w = ((int'(addr) - 'h400) % 'h20) / 4;
        if (r >= num_regions) return 0;
        case (w)
          0, 2: return 32'hFFFF_FFC0;
          1, 3: return 32'h0000_00FF;
          4: return 32'h0000_FF77;
          default: return 0;
        endcase
      end
      return 0;
    endfunction

    function bit is_shadow(bit [11:0] addr);
      return addr == 12'h008 || (addr >= 12'h400 && reg_wmask(addr) != 0);
    endfunction

    // APB transfer seen on the bus
    function void apb(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, bit [2:0] prot,
                      bit [31:0] rdata, bit slverr);
      bit [31:0] value;
      bit [31:0] mask;
      bit [31:0] bytes;
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};

      // Non-secure accesses reach only ID
      if (prot[1] && addr != 12'h000) begin
        if (!slverr) err($sformatf("non-secure APB access to %03h without PSLVERR", addr));
        if (!write && rdata != 0) err($sformatf("non-secure APB read of %03h returned %08h", addr, rdata));
        return;
      end

      if (!write) begin
        if (slverr) err($sformatf("APB read of %03h returned PSLVERR", addr));
        if (reg_expect(addr, value, mask) && ((rdata ^ value) & mask) != 0)
          err($sformatf("APB read of %03h: %08h, expected %08h (mask %08h)", addr, rdata, value, mask));
        if (addr == 12'h00C && commit_pending && !rdata[0]) commit_done();
        if (addr == 12'h010 && commit_pending && !rdata[0]) commit_done();
        if (addr == 12'h010 && !commit_pending && rdata[2] != active_strong)
          err("STATUS.STRONG_ACTIVE differs from the committed mode");
        return;
      end

      // Shadow writes are refused while a commit is busy
      if (is_shadow(addr) && commit_pending) begin
        if (slverr) return;
      end else if (slverr && (is_shadow(addr) || addr == 12'h00C || addr == 12'h010 || addr == 12'h020)) begin
        err($sformatf("APB write of %03h returned PSLVERR", addr));
        return;
      end else if (slverr) begin
        return;
      end

      case (addr)
        12'h008: begin
          if (strb[0]) begin
            ctrl_strong = wdata[0];
            ctrl_irq_en = wdata[1];
          end
        end
        12'h00C: if (strb[0] && wdata[0]) commit_start();
        12'h020: if (strb[0] && wdata[0]) begin
          faults.delete();
          fault_maybe = 0;
        end
        default: begin
          if (addr >= 12'h400) begin
            int r;
            int w;
            r = (int'(addr) - 'h400) / 'h20;
            w = ((int'(addr) - 'h400) % 'h20) / 4;
            if (reg_wmask(addr) != 0) shadow[r][w] = (shadow[r][w] & ~(bytes & reg_wmask(addr))) |
                                                      (wdata & bytes & reg_wmask(addr));
          end
        end
      endcase
    endfunction

    // Fault record as the registers should show it once the traffic is done
    function void check_fault(bit [31:0] status, bit [31:0] addr_lo, bit [31:0] addr_hi,
                              bit [31:0] info, bit irq);
      int count_min;
      int count_max;
      int count_lo;
      int count_hi;
      bit found;
      count_max = faults.size();
      count_min = faults.size() - fault_maybe;
      if (count_max == 0 || (status[0] == 0 && count_min == 0)) begin
        if (status != 0) err($sformatf("FAULT_STATUS %08h with no failing line", status));
        if (irq) err("o_irq high with no fault recorded");
        return;
      end
      if (!status[0]) begin
        err($sformatf("FAULT_STATUS.VALID clear after %0d failing lines", count_min));
        return;
      end
      // COUNT saturates, so both bounds stop at 0xFFFF
      count_lo = (count_min > 0) ? count_min - 1 : 0;
      count_hi = count_max - 1;
      if (count_lo > 'hFFFF) count_lo = 'hFFFF;
      if (count_hi > 'hFFFF) count_hi = 'hFFFF;
      if (int'(status[31:16]) < count_lo || int'(status[31:16]) > count_hi)
        err($sformatf("FAULT_STATUS.COUNT %0d, expected %0d to %0d", status[31:16], count_lo, count_hi));
      found = 0;
      foreach (faults[i]) begin
        clb_line l;
        l = faults[i];
        if (addr_lo[31:6] == l.line[25:0] && addr_hi[7:0] == l.line[33:26] && info[2:0] == l.master &&
            info[6:4] == l.tag && info[8] == l.is_write && info[9] == l.non_secure &&
            addr_lo[5:0] == 0 && addr_hi[31:8] == 0 && info[31:10] == 0 && info[7] == 0 && info[3] == 0)
          found = 1;
      end
      if (!found)
        err($sformatf("fault record %08h_%08h info %08h matches no failing line", addr_hi, addr_lo, info));
      if (irq != ctrl_irq_en) err($sformatf("o_irq %0b with a fault recorded and IRQ_EN %0b", irq, ctrl_irq_en));
    endfunction

  endclass

endpackage

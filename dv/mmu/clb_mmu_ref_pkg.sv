// System MMU reference model

package clb_mmu_ref_pkg;
  import clb_mmu_pkg::*;

  typedef longint unsigned u64_t;

  // Page tables are placed from here on, away from test data
  localparam u64_t TABLE_PA = 64'hE0_0000_0000;

  // Burst geometry
  function automatic u64_t beat_addr(u64_t addr, int len, int size, int burst, int n);
    u64_t bytes;
    u64_t aligned;
    u64_t wrap_bytes;
    u64_t lower;
    u64_t a;
    bytes = u64_t'(1) << size;
    aligned = addr & ~(bytes - 1);
    if (burst == 0 || n == 0) return addr;
    a = aligned + u64_t'(n) * bytes;
    if (burst == 2) begin
      wrap_bytes = bytes * u64_t'(len + 1);
      lower = addr & ~(wrap_bytes - 1);
      if (a >= lower + wrap_bytes) a -= wrap_bytes;
    end
    return a;
  endfunction

  // Byte lanes that a beat may write
  function automatic void beat_lanes(u64_t addr, int size, int data_bytes, output int lo, output int hi);
    u64_t bytes;
    bytes = u64_t'(1) << size;
    lo = int'(addr % u64_t'(data_bytes));
    hi = int'(((addr & ~(bytes - 1)) + bytes - 1) % u64_t'(data_bytes));
  endfunction

  // Sparse memory shared by the walk port and the downstream slave
  class clb_mmu_mem;
    u64_t    words[u64_t];
    u64_t    old_words[u64_t];
    bit      snapshot;
    logic [1:0] walk_err[u64_t];
    bit [7:0] written[u64_t];

    function new();
      snapshot = 0;
    endfunction

    // Unwritten words read as a hash of their address
    function automatic u64_t init_word(u64_t word_index);
      u64_t h;
      h = word_index * 64'h9E37_79B9_7F4A_7C15;
      return h ^ (h >> 29) ^ 64'h5A5A_0000_C3C3_0000;
    endfunction

    function automatic u64_t peek(u64_t addr);
      u64_t w;
      w = addr >> 3;
      return words.exists(w) ? words[w] : init_word(w);
    endfunction

    function automatic u64_t peek_old(u64_t addr);
      u64_t w;
      w = addr >> 3;
      if (old_words.exists(w)) return old_words[w];
      return peek(addr);
    endfunction

    // Table writes keep the first old value while a change is open
    function automatic void poke(u64_t addr, u64_t value);
      u64_t w;
      w = addr >> 3;
      if (snapshot && !old_words.exists(w)) old_words[w] = peek(addr);
      words[w] = value;
    endfunction

    function automatic void begin_change();
      snapshot = 1;
    endfunction

    function automatic void end_change();
      snapshot = 0;
      old_words.delete();
    endfunction

    function automatic bit [7:0] peek_byte(u64_t addr);
      u64_t v;
      v = peek(addr);
      return v[8*(addr%8)+:8];
    endfunction

    // Data writes from the downstream slave
    function automatic void write_byte(u64_t addr, bit [7:0] value);
      u64_t v;
      u64_t w;
      w = addr >> 3;
      v = peek(addr);
      v[8*(addr%8)+:8] = value;
      words[w] = v;
      if (!written.exists(w)) written[w] = 8'h0;
      written[w][addr%8] = 1'b1;
    endfunction

    function automatic void clear_written();
      written.delete();
    endfunction
  endclass

  // Context registers as the model sees them
  typedef struct {
    bit        s1_en;
    bit        s2_en;
    bit        ns;
    bit        pf_en;
    bit        irq_en;
    int        t0sz;
    int        vt0sz;
    int        sl0;
    bit [39:0] ttbr;
    bit [39:0] vttbr;
  } ctx_t;

  typedef struct {
    bit        enable;
    bit        ar_after_aw;
    bit        girq_en;
    bit        stream_valid[8];
    int        stream_ctx[8];
    ctx_t      ctx[8];
  } cfg_t;

  // Result of translating one access
  typedef struct packed {
    fault_e    fault;
    bit        global_rec;
    int        ctx;
    bit        stage2;
    int        level;
    bit        s1walk;
    bit [39:0] ipa;
    bit [39:0] pa;
    bit [2:0]  prot_out;
  } outcome_t;

  // A fault as it should appear in a record
  typedef struct {
    fault_e    fault;
    bit        stage2;
    int        level;
    bit        write;
    bit        s1walk;
    int        stream;
    int        id;
    u64_t      va;
    bit [39:0] ipa;
  } fault_t;

  // Stage-2 walk result
  typedef struct {
    fault_e    fault;
    int        level;
    bit [39:0] pa;
    bit [1:0]  ap;
    bit        xn;
  } s2_t;

  function automatic int clamp(int v, int lo, int hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic int s1_start_level(int va_size);
    if (va_size >= 40) return 0;
    if (va_size >= 31) return 1;
    return 2;
  endfunction

  function automatic int level_shift(int level);
    return 12 + 9 * (3 - level);
  endfunction

  // Access rules of both stages
  function automatic bit s1_allows(u64_t desc, bit [2:0] prot, bit write);
    bit el0;
    bit ro;
    el0 = desc[6];
    ro = desc[7];
    if (!prot[0] && !el0) return 0;
    if (write && ro) return 0;
    if (prot[2] && (prot[0] ? desc[53] : desc[54])) return 0;
    return 1;
  endfunction

  function automatic bit s2_allows(bit [1:0] ap, bit xn, bit [2:0] prot, bit write);
    if (write ? !ap[1] : !ap[0]) return 0;
    if (prot[2] && xn) return 0;
    return 1;
  endfunction

  class clb_mmu_ref;
    clb_mmu_mem mem;
    cfg_t       cfg;
    cfg_t       old_cfg;
    bit         snapshot;
    int         epoch;
    int         num_ctx;
    int         walk_reads;

    // Register mirror
    bit [31:0] r_ctrl;
    bit [31:0] r_stream[8];
    bit [31:0] r_ctx[8][5];
    bit [31:0] r_inv[2];

    function new(clb_mmu_mem m, int contexts);
      mem = m;
      num_ctx = contexts;
      reset();
    endfunction

    // Writable bits of each register
    function automatic bit [31:0] reg_mask(bit [11:0] a);
      if (a == 12'h000) return 32'h7;
      if (a == 12'h010) return 32'hFFFF_F000;
      if (a == 12'h014) return 32'h0000_FFFF;
      if (a >= 12'h040 && a < 12'h060 && a[1:0] == 0) return 32'h71;
      if (a >= 12'h100 && a < 12'h300) begin
        case (a[5:0])
          6'h00: return 32'h033F_3F1F;
          6'h04, 6'h0C: return 32'hFFFF_FFFF;
          6'h08, 6'h10: return 32'hFF;
          default: return 0;
        endcase
      end
      return 0;
    endfunction

    function automatic bit ctx_secure(int c);
      return !r_ctx[c][0][2];
    endfunction

    // Context registers as the units see them
    function automatic void derive();
      cfg.enable = r_ctrl[0];
      cfg.ar_after_aw = r_ctrl[1];
      cfg.girq_en = r_ctrl[2];
      for (int s = 0; s < 8; s++) begin
        cfg.stream_valid[s] = r_stream[s][0];
        cfg.stream_ctx[s] = int'(r_stream[s][6:4]);
      end
      for (int c = 0; c < 8; c++) begin
        cfg.ctx[c].s1_en = r_ctx[c][0][0];
        cfg.ctx[c].s2_en = r_ctx[c][0][1];
        cfg.ctx[c].ns = r_ctx[c][0][2];
        cfg.ctx[c].pf_en = r_ctx[c][0][3];
        cfg.ctx[c].irq_en = r_ctx[c][0][4];
        cfg.ctx[c].t0sz = int'(r_ctx[c][0][13:8]);
        cfg.ctx[c].vt0sz = int'(r_ctx[c][0][21:16]);
        cfg.ctx[c].sl0 = int'(r_ctx[c][0][25:24]);
        cfg.ctx[c].ttbr = {r_ctx[c][2][7:0], r_ctx[c][1]};
        cfg.ctx[c].vttbr = {r_ctx[c][4][7:0], r_ctx[c][3]};
      end
    endfunction

    // APB write; returns 1 when the secure rules refuse it
    function automatic bit reg_write(bit [11:0] a, bit [31:0] d, bit [3:0] strb, bit ns);
      bit [31:0] bytes;
      bit [31:0] old_value;
      bit [31:0] new_value;
      for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strb[b]}};
      if (a == 12'h000) begin
        if (ns) return 1;
        r_ctrl = ((r_ctrl & ~bytes) | (d & bytes)) & reg_mask(a);
      end else if (a == 12'h010 || a == 12'h014) begin
        r_inv[a[2]] = ((r_inv[a[2]] & ~bytes) | (d & bytes)) & reg_mask(a);
      end else if (a >= 12'h040 && a < 12'h060 && a[1:0] == 0) begin
        int s;
        s = int'(a[4:2]);
        old_value = r_stream[s];
        new_value = ((old_value & ~bytes) | (d & bytes)) & reg_mask(a);
        if (ns && (ctx_secure(int'(old_value[6:4])) || ctx_secure(int'(new_value[6:4])))) return 1;
        r_stream[s] = new_value;
      end else if (a >= 12'h100 && a < 12'h100 + 12'(64 * num_ctx)) begin
        int c;
        c = int'((a - 12'h100) >> 6);
        if (ns && ctx_secure(c)) return 1;
        if (a[5:0] <= 6'h10 && a[1:0] == 0 && a[4:2] <= 4) begin
          int r;
          r = int'(a[4:2]);
          old_value = r_ctx[c][r];
          new_value = ((old_value & ~bytes) | (d & bytes)) & reg_mask(a);
          if (ns && r == 0 && !new_value[2]) return 1;
          r_ctx[c][r] = new_value;
        end
      end
      derive();
      return 0;
    endfunction

    // Expected read value of a configuration register
    function automatic bit [31:0] reg_read(bit [11:0] a, bit ns);
      if (a == 12'h000) return r_ctrl;
      if (a == 12'h010 || a == 12'h014) return r_inv[a[2]];
      if (a >= 12'h040 && a < 12'h060 && a[1:0] == 0) return r_stream[a[4:2]];
      if (a >= 12'h100 && a < 12'h100 + 12'(64 * num_ctx) && a[5:0] <= 6'h10 && a[1:0] == 0) begin
        int c;
        c = int'((a - 12'h100) >> 6);
        if (ns && ctx_secure(c)) return 0;
        return r_ctx[c][int'(a[4:2])];
      end
      return 0;
    endfunction

    function automatic void reset();
      cfg_t z;
      r_ctrl = 0;
      r_inv[0] = 0;
      r_inv[1] = 0;
      for (int s = 0; s < 8; s++) r_stream[s] = 0;
      for (int c = 0; c < 8; c++) for (int r = 0; r < 5; r++) r_ctx[c][r] = 0;
      z.enable = 0;
      z.ar_after_aw = 0;
      z.girq_en = 0;
      for (int s = 0; s < 8; s++) begin
        z.stream_valid[s] = 0;
        z.stream_ctx[s] = 0;
      end
      for (int c = 0; c < 8; c++) begin
        z.ctx[c] = '{default: 0};
      end
      cfg = z;
      old_cfg = z;
      snapshot = 0;
      mem.end_change();
    endfunction

    // Keep the state before a change until the SYNC after it ends
    function automatic void begin_change();
      if (!snapshot) begin
        old_cfg = cfg;
        snapshot = 1;
        epoch++;
        mem.begin_change();
      end
    endfunction

    function automatic void end_change();
      snapshot = 0;
      mem.end_change();
    endfunction

    function automatic u64_t rd(u64_t addr, bit old);
      walk_reads++;
      return old ? mem.peek_old(addr) : mem.peek(addr);
    endfunction

    // SLVERR and DECERR fault a walk read, and EXOKAY does not
    function automatic bit walk_error(u64_t addr);
      return mem.walk_err.exists(addr >> 3) && mem.walk_err[addr >> 3][1];
    endfunction

    // Stage 2 of one IPA
    function automatic s2_t walk_s2(ctx_t c, u64_t ipa, bit old);
      s2_t r;
      int ipa_size;
      int start;
      int width;
      int shift;
      u64_t table_bytes;
      u64_t base;
      u64_t index;
      u64_t daddr;
      u64_t desc;
      r.fault = FAULT_NONE;
      r.level = 0;
      r.pa = '0;
      r.ap = 2'b00;
      r.xn = 0;
      ipa_size = 64 - clamp(c.vt0sz, 24, 39);
      if ((ipa >> ipa_size) != 0) begin
        r.fault = FAULT_ADDR_SIZE;
        return r;
      end
      if (c.sl0 == 3) begin
        r.fault = FAULT_TRANSLATION;
        return r;
      end
      start = 2 - c.sl0;
      width = ipa_size - level_shift(start);
      if (width > 13) begin
        r.fault = FAULT_TRANSLATION;
        return r;
      end

      // A start level above the top of the IPA needs no index bits there, so entry 0 is used
      if (width < 0) width = 0;
      table_bytes = u64_t'(8) << width;
      base = u64_t'(c.vttbr) & ~(table_bytes - 1);
      index = (ipa >> level_shift(start)) & ((u64_t'(1) << width) - 1);
      for (int level = start; level <= 3; level++) begin
        shift = level_shift(level);
        if (level != start) index = (ipa >> shift) & 64'h1FF;
        daddr = base + index * 8;
        r.level = level;
        if (walk_error(daddr)) begin
          r.fault = FAULT_EXTERNAL;
          return r;
        end
        desc = rd(daddr, old);
        if (!desc[0] || (level == 0 && !desc[1]) || (level == 3 && !desc[1])) begin
          r.fault = FAULT_TRANSLATION;
          return r;
        end
        if (desc[47:40] != 0) begin
          r.fault = FAULT_ADDR_SIZE;
          return r;
        end
        if (level == 3 || !desc[1]) begin
          u64_t mask;
          if (!desc[10]) begin
            r.fault = FAULT_ACCESS;
            return r;
          end
          mask = (u64_t'(1) << shift) - 1;
          r.pa = 40'((desc & 64'h0000_FFFF_FFFF_F000 & ~mask) | (ipa & mask));
          r.ap = desc[7:6];
          r.xn = desc[54];
          return r;
        end
        base = desc & 64'h0000_00FF_FFFF_F000;
      end
      r.fault = FAULT_TRANSLATION;
      return r;
    endfunction

    // Translate one access under the current or the saved state
    function automatic outcome_t translate(u64_t va, bit [2:0] prot, bit write, int stream, bit old);
      cfg_t k;
      ctx_t c;
      outcome_t o;
      k = old ? old_cfg : cfg;
      o.fault = FAULT_NONE;
      o.global_rec = 0;
      o.ctx = 0;
      o.stage2 = 0;
      o.level = 0;
      o.s1walk = 0;
      o.ipa = '0;
      o.pa = va[39:0];
      o.prot_out = prot;
      if (!k.enable) begin
        if (va[47:40] != 0) begin
          o.fault = FAULT_ADDR_SIZE;
          o.global_rec = 1;
        end
        return o;
      end
      if (!k.stream_valid[stream]) begin
        o.fault = FAULT_STREAM;
        o.global_rec = 1;
        return o;
      end
      o.ctx = k.stream_ctx[stream];
      c = k.ctx[o.ctx];
      if (c.ns) o.prot_out[1] = 1'b1;
      if (!c.s1_en && !c.s2_en) begin
        if (va[47:40] != 0) o.fault = FAULT_ADDR_SIZE;
        return o;
      end
      if (!c.s1_en) begin
        s2_t s;
        s = walk_s2(c, va, old);
        o.ipa = va[39:0];
        if (s.fault != FAULT_NONE) begin
          o.fault = s.fault;
          o.stage2 = 1;
          o.level = s.level;
          return o;
        end
        if (!s2_allows(s.ap, s.xn, prot, write)) begin
          o.fault = FAULT_PERMISSION;
          o.stage2 = 1;
          o.level = s.level;
          return o;
        end
        o.ipa = '0;
        o.pa = s.pa;
        return o;
      end
      begin
        int va_size;
        int start;
        int width;
        int shift;
        u64_t base;
        u64_t index;
        u64_t daddr;
        u64_t desc;
        u64_t ipa;
        u64_t leaf;
        int s1_level;
        va_size = 64 - clamp(c.t0sz, 16, 39);
        if ((va >> va_size) != 0) begin
          o.fault = FAULT_ADDR_SIZE;
          return o;
        end
        start = s1_start_level(va_size);
        width = va_size - level_shift(start);
        base = u64_t'(c.ttbr) & ~((u64_t'(8) << width) - 1);
        leaf = 0;
        s1_level = start;
        for (int level = start; level <= 3; level++) begin
          shift = level_shift(level);
          index = (va >> shift) & ((level == start) ? ((u64_t'(1) << width) - 1) : 64'h1FF);
          daddr = base + index * 8;
          o.level = level;
          if (c.s2_en) begin
            s2_t s;
            s = walk_s2(c, daddr, old);
            if (s.fault == FAULT_NONE && !s2_allows(s.ap, s.xn, 3'b001, 1'b0)) s.fault = FAULT_PERMISSION;
            if (s.fault != FAULT_NONE) begin
              o.fault = s.fault;
              o.stage2 = 1;
              o.s1walk = 1;
              o.level = s.level;
              o.ipa = daddr[39:0];
              return o;
            end
            daddr = s.pa;
          end
          if (walk_error(daddr)) begin
            o.fault = FAULT_EXTERNAL;
            return o;
          end
          desc = rd(daddr, old);
          if (!desc[0] || (level == 0 && !desc[1]) || (level == 3 && !desc[1])) begin
            o.fault = FAULT_TRANSLATION;
            return o;
          end
          if (desc[47:40] != 0) begin
            o.fault = FAULT_ADDR_SIZE;
            return o;
          end
          if (level == 3 || !desc[1]) begin
            u64_t mask;
            if (!desc[10]) begin
              o.fault = FAULT_ACCESS;
              return o;
            end
            mask = (u64_t'(1) << shift) - 1;
            ipa = (desc & 64'h0000_FFFF_FFFF_F000 & ~mask) | (va & mask);
            leaf = desc;
            s1_level = level;
            break;
          end
          base = desc & 64'h0000_00FF_FFFF_F000;
        end
        o.level = 0;
        if (c.s2_en) begin
          s2_t s;
          s = walk_s2(c, ipa, old);
          if (s.fault != FAULT_NONE) begin
            o.fault = s.fault;
            o.stage2 = 1;
            o.level = s.level;
            o.ipa = ipa[39:0];
            return o;
          end
          if (!s1_allows(leaf, prot, write)) begin
            o.fault = FAULT_PERMISSION;
            o.level = s1_level;
            return o;
          end
          if (!s2_allows(s.ap, s.xn, prot, write)) begin
            o.fault = FAULT_PERMISSION;
            o.stage2 = 1;
            o.level = s.level;
            o.ipa = ipa[39:0];
            return o;
          end
          o.pa = s.pa;
          return o;
        end
        if (!s1_allows(leaf, prot, write)) begin
          o.fault = FAULT_PERMISSION;
          o.level = s1_level;
          return o;
        end
        o.pa = ipa[39:0];
        return o;
      end
    endfunction
  endclass

  // Table placement of one context, for the builder
  typedef struct {
    bit        s1_en;
    bit        s2_en;
    int        t0sz;
    int        vt0sz;
    int        sl0;
    bit [39:0] ttbr;
    bit [39:0] vttbr;
  } ctx_tables_t;

  // VMSAv8-64 4 KB granule table writer
  class clb_mmu_pt;
    clb_mmu_mem  mem;
    clb_mmu_ref  model;
    ctx_tables_t tables[8];
    u64_t        next_pa;
    u64_t        tbl_ipa_base;
    int          tbl_block;
    int          owner[u64_t];

    // Stage-1 tables of nested contexts sit at a fixed IPA offset from their PA, in 2 MB stage-2 blocks
    function new(clb_mmu_mem m, clb_mmu_ref r);
      mem = m;
      model = r;
      next_pa = TABLE_PA;
      tbl_ipa_base = 64'h4000_0000;
      tbl_block = 1;
    endfunction

    // Table pages and the context that owns each
    function automatic u64_t alloc_pa(u64_t bytes, int ctx = -1);
      u64_t a;
      if (bytes < 4096) bytes = 4096;
      a = (next_pa + bytes - 1) & ~(bytes - 1);
      next_pa = a + bytes;
      for (u64_t o = 0; o < bytes; o += 8) mem.poke(a + o, 0);
      for (u64_t o = 0; o < bytes; o += 4096) owner[(a + o) >> 12] = ctx;
      return a;
    endfunction

    // Descriptors
    function automatic u64_t table_desc(u64_t pa);
      return (pa & 64'h0000_00FF_FFFF_F000) | 64'h3;
    endfunction

    function automatic u64_t s1_leaf(u64_t oa, int level, bit [1:0] ap, bit pxn, bit uxn, bit af);
      u64_t d;
      d = (oa & 64'h0000_FFFF_FFFF_F000) | (level == 3 ? 64'h3 : 64'h1);
      d[7:6] = ap;
      d[10] = af;
      d[53] = pxn;
      d[54] = uxn;
      return d;
    endfunction

    function automatic u64_t s2_leaf(u64_t oa, int level, bit [1:0] ap, bit xn, bit af);
      u64_t d;
      d = (oa & 64'h0000_FFFF_FFFF_F000) | (level == 3 ? 64'h3 : 64'h1);
      d[7:6] = ap;
      d[10] = af;
      d[54] = xn;
      return d;
    endfunction

    // Stage-2 root with concatenated start tables
    function automatic u64_t new_s2(int ctx, int vt0sz, int sl0);
      int ipa_size;
      int width;
      ipa_size = 64 - clamp(vt0sz, 24, 39);
      width = ipa_size - level_shift(2 - sl0);
      tables[ctx].s2_en = 1;
      tables[ctx].vt0sz = vt0sz;
      tables[ctx].sl0 = sl0;
      tables[ctx].vttbr = 40'(alloc_pa(u64_t'(8) << width, ctx));
      return tables[ctx].vttbr;
    endfunction

    // Stage-2 descriptor address at a level, making tables on the way when asked
    function automatic u64_t s2_slot(int ctx, u64_t ipa, int level, bit make);
      ctx_tables_t t;
      int ipa_size;
      int start;
      int width;
      u64_t base;
      u64_t daddr;
      u64_t desc;
      t = tables[ctx];
      ipa_size = 64 - clamp(t.vt0sz, 24, 39);
      start = 2 - t.sl0;
      width = ipa_size - level_shift(start);
      base = t.vttbr;
      for (int l = start; l <= 3; l++) begin
        u64_t index;
        index = (ipa >> level_shift(l)) & ((l == start) ? ((u64_t'(1) << width) - 1) : 64'h1FF);
        daddr = base + index * 8;
        if (l == level) return daddr;
        desc = mem.peek(daddr);
        if (!(desc[0] && desc[1])) begin
          if (!make) return 0;
          desc = table_desc(alloc_pa(4096, ctx));
          mem.poke(daddr, desc);
        end
        base = desc & 64'h0000_00FF_FFFF_F000;
      end
      return 0;
    endfunction

    function automatic void map_s2(int ctx, u64_t ipa, u64_t pa, page_size_e size, bit [1:0] ap = 2'b11,
                                   bit xn = 0, bit af = 1);
      int level;
      level = (size == PAGE_1G) ? 1 : (size == PAGE_2M) ? 2 : 3;
      mem.poke(s2_slot(ctx, ipa, level, 1), s2_leaf(pa, level, ap, xn, af));
    endfunction

    // PA of a stage-1 table word, through the builder's own stage-2 tables
    function automatic u64_t s1_table_pa(int ctx, u64_t ipa);
      s2_t s;
      ctx_t c;
      if (!tables[ctx].s2_en) return ipa;
      c = '{default: 0};
      c.s2_en = 1;
      c.vt0sz = tables[ctx].vt0sz;
      c.sl0 = tables[ctx].sl0;
      c.vttbr = tables[ctx].vttbr;
      s = model.walk_s2(c, ipa, 0);
      if (s.fault != FAULT_NONE) $fatal(1, "table IPA %0h of context %0d has no stage-2 mapping", ipa, ctx);
      return s.pa;
    endfunction

    // Stage-1 table page: a PA page, and in a nested context an IPA page mapped onto it
    function automatic u64_t alloc_s1_table(int ctx);
      u64_t pa;
      u64_t ipa;
      pa = alloc_pa(4096, ctx);
      if (!tables[ctx].s2_en) return pa;
      ipa = pa - TABLE_PA + tbl_ipa_base;
      if (tbl_block) begin
        u64_t block;
        block = ipa & ~u64_t'(64'h1F_FFFF);
        if (mem.peek(s2_slot(ctx, block, 2, 1)) == 0)
          map_s2(ctx, block, pa & ~u64_t'(64'h1F_FFFF), PAGE_2M);
      end else begin
        map_s2(ctx, ipa, pa, PAGE_4K);
      end
      return ipa;
    endfunction

    function automatic u64_t new_s1(int ctx, int t0sz);
      tables[ctx].s1_en = 1;
      tables[ctx].t0sz = t0sz;
      tables[ctx].ttbr = 40'(alloc_s1_table(ctx));
      return tables[ctx].ttbr;
    endfunction

    // Stage-1 descriptor's PA at a level, making tables on the way when asked
    function automatic u64_t s1_slot(int ctx, u64_t va, int level, bit make);
      ctx_tables_t t;
      int va_size;
      int start;
      int width;
      u64_t base;
      u64_t daddr;
      u64_t desc;
      t = tables[ctx];
      va_size = 64 - clamp(t.t0sz, 16, 39);
      start = s1_start_level(va_size);
      width = va_size - level_shift(start);
      base = t.ttbr;
      for (int l = start; l <= 3; l++) begin
        u64_t index;
        index = (va >> level_shift(l)) & ((l == start) ? ((u64_t'(1) << width) - 1) : 64'h1FF);
        daddr = s1_table_pa(ctx, base + index * 8);
        if (l == level) return daddr;
        desc = mem.peek(daddr);
        if (!(desc[0] && desc[1])) begin
          if (!make) return 0;
          desc = table_desc(alloc_s1_table(ctx));
          mem.poke(daddr, desc);
        end
        base = desc & 64'h0000_00FF_FFFF_F000;
      end
      return 0;
    endfunction

    // IPA of a stage-1 descriptor, as a fault record names it
    function automatic u64_t s1_slot_ipa(int ctx, u64_t va, int level);
      ctx_tables_t t;
      int va_size;
      int start;
      int width;
      u64_t base;
      u64_t desc;
      t = tables[ctx];
      va_size = 64 - clamp(t.t0sz, 16, 39);
      start = s1_start_level(va_size);
      width = va_size - level_shift(start);
      base = t.ttbr;
      for (int l = start; l <= 3; l++) begin
        u64_t index;
        index = (va >> level_shift(l)) & ((l == start) ? ((u64_t'(1) << width) - 1) : 64'h1FF);
        if (l == level) return base + index * 8;
        desc = mem.peek(s1_table_pa(ctx, base + index * 8));
        base = desc & 64'h0000_00FF_FFFF_F000;
      end
      return 0;
    endfunction

    function automatic void map_s1(int ctx, u64_t va, u64_t ipa, page_size_e size, bit [1:0] ap = 2'b01,
                                   bit pxn = 0, bit uxn = 0, bit af = 1);
      int level;
      level = (size == PAGE_1G) ? 1 : (size == PAGE_2M) ? 2 : 3;
      mem.poke(s1_slot(ctx, va, level, 1), s1_leaf(ipa, level, ap, pxn, uxn, af));
    endfunction
  endclass

endpackage

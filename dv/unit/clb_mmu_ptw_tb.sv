// Page table walker unit testbench

module clb_mmu_ptw_tb;
  import clb_mmu_pkg::*;

`ifdef CLB_SMALL
  localparam int NUM_WALK = 2;
`else
  localparam int NUM_WALK = 4;
`endif
  localparam int NUM_CTX = 8;
  localparam int NUM_PORTS = 2;

  localparam int RUN_CYCLES = 32000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int NUM_MUTATIONS = 8;
  localparam int PAGES_PER_CTX = 40;
  localparam int GEN_DRAIN_LIMIT = 8000;
  localparam int SL0_CTX = 6;

  // SL0 and VT0SZ pairs on each side of the 16 start table limit, and start tables left short
  localparam int s2_edge[8][2] = '{'{0, 29}, '{1, 34}, '{2, 25}, '{0, 39}, '{1, 39}, '{2, 24}, '{3, 30}, '{0, 30}};

  localparam longint TBL_IPA_HIGH = 64'h4000_0000;
  localparam longint TBL_IPA_LOW = 64'h20_0000;

  // Expected fault codes, kept apart from the design's enum
  localparam int F_NONE = 0;
  localparam int F_TRANSLATION = 1;
  localparam int F_ADDR_SIZE = 2;
  localparam int F_ACCESS = 3;
  localparam int F_PERMISSION = 4;
  localparam int F_EXTERNAL = 5;

  typedef struct {
    int     fault;
    int     level;
    longint pa;
    int     leaf_level;
    longint leaf_base;
    int     ap;
    int     xn;
    longint table_page[4];
  } s2_ref_t;

  typedef struct {
    int     fault;
    bit     stage2;
    int     level;
    bit     s1walk;
    longint fault_ipa;
    longint ppn;
    longint ipa_ppn;
    int     size;
    int     s1_size;
    int     s1_ap;
    int     s1_pxn;
    int     s1_uxn;
    int     s2_ap;
    int     s2_xn;
    int     s1_level;
    int     s2_level;
    longint s1_table_page[4];
  } walk_ref_t;

  typedef struct {
    int     ctx;
    longint vpn;
    int     version;
    int     gen;
  } waiter_t;

  typedef struct {
    int     id;
    longint addr;
    int     due;
  } read_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT connections
  ctx_cfg_t [NUM_CTX-1:0]                ctx_cfg;
  logic                                  gen;
  logic [1:0]                            gen_busy;
  logic                                  inv_valid;
  logic [NUM_PORTS-1:0]                  walk_valid;
  walk_req_t [NUM_PORTS-1:0]             walk_req;
  logic [NUM_PORTS-1:0]                  walk_ready;
  logic [NUM_PORTS-1:0][WALK_ID_W-1:0]   walk_slot;
  logic                                  done_valid;
  logic [WALK_ID_W-1:0]                  done_slot;
  walk_result_t                          done;
  logic                                  probe_valid;
  logic [CTX_W-1:0]                      probe_ctx;
  logic [VPN_W-1:0]                      probe_vpn;
  logic                                  probe_hit;
  logic                                  tlb_fill_valid;
  tlb_entry_t                            tlb_fill;
  logic                                  wc_lookup_valid;
  wc_lookup_t                            wc_lookup;
  logic                                  wc_result_valid;
  wc_result_t                            wc_result;
  logic                                  wc_fill_valid;
  wc_entry_t                             wc_fill;
  logic                                  walk_arvalid;
  logic                                  walk_arready;
  logic [WALK_ID_W-1:0]                  walk_arid;
  logic [PA_W-1:0]                       walk_araddr;
  logic [PROT_W-1:0]                     walk_arprot;
  logic                                  walk_rvalid;
  logic                                  walk_rready;
  logic [WALK_ID_W-1:0]                  walk_rid;
  logic [WALK_DATA_W-1:0]                walk_rdata;
  logic [RESP_W-1:0]                     walk_rresp;
  logic                                  walk_rlast;

  clb_mmu_ptw #(
    .NUM_WALK(NUM_WALK),
    .NUM_CTX(NUM_CTX),
    .NUM_PORTS(NUM_PORTS)
  ) dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_ctx_cfg(ctx_cfg),
    .i_gen(gen),
    .o_gen_busy(gen_busy),
    .i_inv_valid(inv_valid),
    .i_walk_valid(walk_valid),
    .i_walk_req(walk_req),
    .o_walk_ready(walk_ready),
    .o_walk_slot(walk_slot),
    .o_done_valid(done_valid),
    .o_done_slot(done_slot),
    .o_done(done),
    .o_probe_valid(probe_valid),
    .o_probe_ctx(probe_ctx),
    .o_probe_vpn(probe_vpn),
    .i_probe_hit(probe_hit),
    .o_tlb_fill_valid(tlb_fill_valid),
    .o_tlb_fill(tlb_fill),
    .o_wc_lookup_valid(wc_lookup_valid),
    .o_wc_lookup(wc_lookup),
    .i_wc_result_valid(wc_result_valid),
    .i_wc_result(wc_result),
    .o_wc_fill_valid(wc_fill_valid),
    .o_wc_fill(wc_fill),
    .o_walk_arvalid(walk_arvalid),
    .i_walk_arready(walk_arready),
    .o_walk_arid(walk_arid),
    .o_walk_araddr(walk_araddr),
    .o_walk_arprot(walk_arprot),
    .i_walk_rvalid(walk_rvalid),
    .o_walk_rready(walk_rready),
    .i_walk_rid(walk_rid),
    .i_walk_rdata(walk_rdata),
    .i_walk_rresp(walk_rresp),
    .i_walk_rlast(walk_rlast)
  );

  // Sparse descriptor memory and the addresses that answer with an error
  bit [63:0] mem[longint];
  int        mem_err[longint];

  // Builder state
  longint    pa_next[NUM_CTX];
  longint    ipa_tbl_next[NUM_CTX];
  longint    tbl_ipa2pa[NUM_CTX][longint];
  int        tbl_s2_level[NUM_CTX];
  longint    tbl_pa_base[NUM_CTX];
  longint    tbl_ipa_base[NUM_CTX];
  longint    pool_ctx[$];
  longint    pool_vpn[$];
  bit        corrupted[longint];

  // Models of the walk cache and the TLB
  wc_entry_t wc_model[$];
  int        tlb_ctx[$];
  longint    tlb_vpn[$];
  int        tlb_size[$];
  wc_result_t wc_pipe;
  bit        wc_pipe_valid;
  bit        wc_pipe_kill;

  // Walk port model
  read_t     reads[$];
  bit        read_busy[NUM_WALK];

  // Requesters and checks
  waiter_t   waiters[NUM_WALK][$];
  longint    next_vpn[longint];
  int        version;
  int        cycle;
  int        errors;
  int        mutations;
  int        phase;
  int        gen_flip_cycle;
  int        gen_flips;
  int        moves;
  int        accepted;
  int        joined;
  int        results;
  int        results_checked;
  int        faults_seen[8];
  int        tlb_fills;
  int        prefetch_fills;
  int        wc_fills;
  int        wc_hits;
  int        reads_done;
  int        err_reads;
  int        hints;
  bit        traffic_on;
  int        req_pct;
  int        hint_pct;
  int        arready_pct;
  int        max_latency;
  int        pool_span;
  bit        seq_mode;
  int        seq_idx;

  // Report one failed check
  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic longint low_mask(int bits);
    return (64'd1 << bits) - 1;
  endfunction

  function automatic int size_of_level(int level);
    if (level == 1) return 2;
    if (level == 2) return 1;
    return 0;
  endfunction

  // Key of a context's page in the prefetch record
  function automatic longint page_key(int k, longint vpn);
    return (longint'(k) << 40) | (vpn & low_mask(36));
  endfunction

  // Data pages sit above the table pools, so a walk never reads them by design
  function automatic longint data_pa();
    return (64'h1 << 38) | ((longint'($urandom) << 12) & low_mask(38));
  endfunction

  // Stage-2 settings that need at most 16 start tables
  function automatic bit s2_cfg_ok(int k);
    int iasize;
    int start;
    int bits;
    iasize = 64 - clamp(ctx_cfg[k].vt0sz, 24, 39);
    if (ctx_cfg[k].sl0 == 2'd3) return 1'b0;
    start = (ctx_cfg[k].sl0 == 2'd0) ? 2 : (ctx_cfg[k].sl0 == 2'd1) ? 1 : 0;
    bits = iasize - (12 + 9 * (3 - start));
    return bits <= 13;
  endfunction

  function automatic bit [63:0] rd(longint pa);
    if (mem.exists(pa >> 3)) return mem[pa>>3];
    return 64'd0;
  endfunction

  // Decode one descriptor by the VMSAv8-64 rules: 0 table, 1 leaf, else a fault code
  function automatic int classify(bit [63:0] d, int level);
    if (!d[0]) return -F_TRANSLATION;
    if (level == 3 && !d[1]) return -F_TRANSLATION;
    if (level == 0 && !d[1]) return -F_TRANSLATION;
    if (d[47:40] != 0) return -F_ADDR_SIZE;
    if (d[1] && level != 3) return 0;
    if (!d[10]) return -F_ACCESS;
    return 1;
  endfunction

  // Stage-2 translation of one IPA
  function automatic s2_ref_t ref_s2(int k, longint ipa);
    s2_ref_t r;
    int      iasize;
    int      start;
    int      bits;
    int      shift;
    int      kind;
    longint  tbl;
    longint  idx;
    longint  a;
    bit [63:0] d;
    r.fault = F_NONE;
    r.level = 0;
    for (int i = 0; i < 4; i++) r.table_page[i] = -1;
    iasize = 64 - clamp(ctx_cfg[k].vt0sz, 24, 39);
    case (ctx_cfg[k].sl0)
      2'd0: start = 2;
      2'd1: start = 1;
      2'd2: start = 0;
      default: start = -1;
    endcase
    if (start < 0) begin
      r.fault = F_TRANSLATION;
      return r;
    end
    // More than 16 start tables is refused; a start table that the IPA size leaves short is used
    // from entry 0
    bits = iasize - (12 + 9 * (3 - start));
    if (bits > 13) begin
      r.fault = F_TRANSLATION;
      return r;
    end
    if (bits < 0) bits = 0;
    if ((ipa >> iasize) != 0) begin
      r.fault = F_ADDR_SIZE;
      return r;
    end
    tbl = longint'(ctx_cfg[k].vttbr) & ~low_mask(bits + 3);
    for (int level = start; level <= 3; level++) begin
      shift = 12 + 9 * (3 - level);
      idx = ipa >> shift;
      if (level != start) idx = idx & 511;
      r.table_page[level] = tbl >> 12;
      a = tbl + idx * 8;
      r.level = level;
      if (mem_err.exists(a >> 3)) begin
        r.fault = F_EXTERNAL;
        return r;
      end
      d = rd(a);
      kind = classify(d, level);
      if (kind < 0) begin
        r.fault = -kind;
        return r;
      end
      if (kind == 0) begin
        tbl = longint'(d[39:12]) << 12;
      end else begin
        r.leaf_level = level;
        r.leaf_base  = (longint'(d[39:12]) << 12) & ~low_mask(shift);
        r.pa         = r.leaf_base | (ipa & low_mask(shift));
        r.ap         = int'(d[7:6]);
        r.xn         = int'(d[54]);
        r.leaf_base  = r.leaf_base >> 12;
        return r;
      end
    end
    r.fault = F_TRANSLATION;
    return r;
  endfunction

  // Full translation of one VA page, with the stage-1 table pages that it reads
  function automatic walk_ref_t ref_walk(int k, longint vpn);
    walk_ref_t r;
    s2_ref_t   s;
    longint    va;
    longint    ipa;
    longint    pa;
    longint    tbl;
    longint    a;
    int        vasize;
    int        start;
    int        bits;
    int        shift;
    int        kind;
    int        s1_sz;
    int        s2_sz;
    bit [63:0] d;
    r = '{default: 0};
    for (int i = 0; i < 4; i++) r.s1_table_page[i] = -1;
    r.fault = F_NONE;
    va = vpn << 12;
    s1_sz = 2;
    s2_sz = 2;
    r.s1_ap = 1;
    r.s2_ap = 3;
    if (!ctx_cfg[k].s1_en) begin
      if (!ctx_cfg[k].s2_en && (va >> 40) != 0) begin
        r.fault = F_ADDR_SIZE;
        return r;
      end
      ipa = va;
    end else begin
      vasize = 64 - clamp(ctx_cfg[k].t0sz, 16, 39);
      if ((va >> vasize) != 0) begin
        r.fault = F_ADDR_SIZE;
        return r;
      end
      start = 0;
      while (vasize - (12 + 9 * (3 - start)) < 1) start++;
      bits = vasize - (12 + 9 * (3 - start));
      tbl = longint'(ctx_cfg[k].ttbr) & ~low_mask(bits + 3);
      ipa = -1;
      for (int level = start; level <= 3 && ipa < 0; level++) begin
        shift = 12 + 9 * (3 - level);
        a = tbl + ((va >> shift) & 511) * 8;
        r.level = level;
        if (ctx_cfg[k].s2_en) begin
          s = ref_s2(k, a);
          if (s.fault == F_NONE && (s.ap & 1) == 0) begin
            s.fault = F_PERMISSION;
            s.level = s.leaf_level;
          end
          if (s.fault != F_NONE) begin
            r.fault = s.fault;
            r.stage2 = 1'b1;
            r.level = s.level;
            r.s1walk = 1'b1;
            r.fault_ipa = a;
            return r;
          end
          pa = s.pa;
        end else begin
          pa = a;
        end
        r.s1_table_page[level] = pa >> 12;
        if (mem_err.exists(pa >> 3)) begin
          r.fault = F_EXTERNAL;
          return r;
        end
        d = rd(pa);
        kind = classify(d, level);
        if (kind < 0) begin
          r.fault = -kind;
          return r;
        end
        if (kind == 0) begin
          tbl = longint'(d[39:12]) << 12;
        end else begin
          ipa = ((longint'(d[39:12]) << 12) & ~low_mask(shift)) | (va & low_mask(shift));
          r.s1_ap = int'(d[7:6]);
          r.s1_pxn = int'(d[53]);
          r.s1_uxn = int'(d[54]);
          r.s1_level = level;
          s1_sz = size_of_level(level);
        end
      end
    end
    r.ipa_ppn = (ipa >> 12) & low_mask(28);
    pa = ipa;
    if (ctx_cfg[k].s2_en) begin
      s = ref_s2(k, ipa & ~low_mask(12));
      if (s.fault != F_NONE) begin
        r.fault = s.fault;
        r.stage2 = 1'b1;
        r.level = s.level;
        r.fault_ipa = ipa & ~low_mask(12) & low_mask(40);
        return r;
      end
      pa = s.pa;
      r.s2_ap = s.ap;
      r.s2_xn = s.xn;
      r.s2_level = s.leaf_level;
      s2_sz = size_of_level(s.leaf_level);
    end
    r.ppn = pa >> 12;
    r.size = (s1_sz < s2_sz) ? s1_sz : s2_sz;
    if (!ctx_cfg[k].s1_en && !ctx_cfg[k].s2_en) r.size = 0;
    r.s1_size = ctx_cfg[k].s1_en ? s1_sz : r.size;
    return r;
  endfunction

  // Allocate table memory, aligned to its size
  function automatic longint alloc_pa(int k, longint bytes);
    longint base;
    base = (pa_next[k] + bytes - 1) & ~(bytes - 1);
    pa_next[k] = base + ((bytes < 4096) ? 4096 : bytes);
    return base;
  endfunction

  // Allocate a stage-1 table page in IPA space when stage 2 is on
  function automatic longint alloc_s1_table(int k, longint bytes);
    longint ipa;
    longint pa;
    if (!ctx_cfg[k].s2_en) return alloc_pa(k, bytes);
    ipa = (ipa_tbl_next[k] + bytes - 1) & ~(bytes - 1);
    ipa_tbl_next[k] = ipa + ((bytes < 4096) ? 4096 : bytes);
    if (tbl_s2_level[k] == 3) begin
      pa = alloc_pa(k, 4096);
      void'(s2_map(k, ipa >> 12, pa >> 12, 3, 3));
    end else begin
      pa = tbl_pa_base[k] + (ipa - tbl_ipa_base[k]);
    end
    tbl_ipa2pa[k][ipa>>12] = pa >> 12;
    return ipa;
  endfunction

  // Write a descriptor of the stage-1 tables, which sit in IPA space with stage 2 on
  function automatic void s1_write(int k, longint addr, bit [63:0] d);
    longint pa;
    pa = addr;
    if (ctx_cfg[k].s2_en) pa = (tbl_ipa2pa[k][addr>>12] << 12) | (addr & 4095);
    mem[pa>>3] = d;
  endfunction

  function automatic bit [63:0] s1_read(int k, longint addr);
    longint pa;
    pa = addr;
    if (ctx_cfg[k].s2_en) pa = (tbl_ipa2pa[k][addr>>12] << 12) | (addr & 4095);
    return rd(pa);
  endfunction

  // Map an IPA page or block at a stage-2 level unless a leaf covers it already
  function automatic bit s2_map(int k, longint ipa_page, longint pa_page, int leaf_level, int ap);
    int     iasize;
    int     start;
    int     bits;
    int     shift;
    longint tbl;
    longint idx;
    longint a;
    longint ipa;
    bit [63:0] d;
    iasize = 64 - clamp(ctx_cfg[k].vt0sz, 24, 39);
    start = (ctx_cfg[k].sl0 == 2'd0) ? 2 : (ctx_cfg[k].sl0 == 2'd1) ? 1 : 0;
    bits = clamp(iasize - (12 + 9 * (3 - start)), 0, 13);
    tbl = longint'(ctx_cfg[k].vttbr) & ~low_mask(bits + 3);
    ipa = ipa_page << 12;
    for (int level = start; level <= 3; level++) begin
      shift = 12 + 9 * (3 - level);
      idx = ipa >> shift;
      if (level != start) idx = idx & 511;
      a = tbl + idx * 8;
      d = rd(a);
      if (level == leaf_level) begin
        if (d[0]) return 1'b0;
        d = '0;
        d[0] = 1'b1;
        d[1] = (level == 3);
        d[7:6] = 2'(ap);
        d[10] = 1'b1;
        d[39:12] = 28'((pa_page << 12 & ~low_mask(shift)) >> 12);
        d[54] = $urandom_range(0, 3) == 0;
        mem[a >> 3] = d;
        return 1'b1;
      end
      if (d[0] && !d[1]) return 1'b0;
      if (!d[0]) begin
        d = '0;
        d[0] = 1'b1;
        d[1] = 1'b1;
        d[39:12] = 28'(alloc_pa(k, 4096) >> 12);
        mem[a >> 3] = d;
      end
      tbl = longint'(d[39:12]) << 12;
    end
    return 1'b0;
  endfunction

  // Map a VA page or block at a stage-1 level to an IPA unless a leaf covers it already
  function automatic bit s1_map(int k, longint va, longint oa, int leaf_level);
    int     vasize;
    int     start;
    int     shift;
    longint tbl;
    longint a;
    bit [63:0] d;
    vasize = 64 - clamp(ctx_cfg[k].t0sz, 16, 39);
    start = 0;
    while (vasize - (12 + 9 * (3 - start)) < 1) start++;
    tbl = longint'(ctx_cfg[k].ttbr) & ~low_mask(vasize - (12 + 9 * (3 - start)) + 3);
    for (int level = start; level <= 3; level++) begin
      shift = 12 + 9 * (3 - level);
      a = tbl + ((va >> shift) & 511) * 8;
      d = s1_read(k, a);
      if (level == leaf_level) begin
        if (d[0]) return 1'b0;
        d = '0;
        d[0] = 1'b1;
        d[1] = (level == 3);
        d[7:6] = 2'($urandom_range(0, 3));
        d[10] = 1'b1;
        d[39:12] = 28'((oa & ~low_mask(shift)) >> 12);
        d[53] = $urandom_range(0, 3) == 0;
        d[54] = $urandom_range(0, 3) == 0;
        s1_write(k, a, d);
        return 1'b1;
      end
      if (d[0] && !d[1]) return 1'b0;
      if (!d[0]) begin
        d = '0;
        d[0] = 1'b1;
        d[1] = 1'b1;
        d[39:12] = 28'(alloc_s1_table(k, 4096) >> 12);
        s1_write(k, a, d);
      end
      tbl = longint'(d[39:12]) << 12;
    end
    return 1'b0;
  endfunction

  // Pick a leaf level that a table with this start level allows
  function automatic int pick_level(int start);
    int level;
    level = $urandom_range(1, 3);
    if (level < start) level = start;
    if (level == 3 || $urandom_range(0, 2) != 0) level = 3;
    return level;
  endfunction

  // Map one VA page of a context through both stages
  function automatic void map_page(int k, longint vpn);
    longint va;
    longint ipa;
    longint pa;
    int     level;
    int     iasize;
    int     vasize;
    int     s2_start;
    walk_ref_t r;
    va = vpn << 12;
    if (ctx_cfg[k].s2_en && !s2_cfg_ok(k)) return;
    iasize = 64 - clamp(ctx_cfg[k].vt0sz, 24, 39);
    s2_start = (ctx_cfg[k].sl0 == 2'd0) ? 2 : (ctx_cfg[k].sl0 == 2'd1) ? 1 : 0;
    if (ctx_cfg[k].s1_en) begin
      vasize = 64 - clamp(ctx_cfg[k].t0sz, 16, 39);
      level = pick_level((vasize > 39) ? 1 : (vasize > 30) ? 1 : 2);
      if (ctx_cfg[k].s2_en) begin
        ipa = (longint'(1) << (iasize - 1)) | ((longint'($urandom) << 12) & low_mask(iasize - 1));
      end else begin
        ipa = data_pa();
      end
      void'(s1_map(k, va, ipa, level));
    end
    if (ctx_cfg[k].s2_en) begin
      r = ref_walk(k, vpn);
      if (r.fault != F_NONE && !(r.stage2 && !r.s1walk)) return;
      ipa = r.ipa_ppn << 12;
      pa = data_pa();
      void'(s2_map(k, ipa >> 12, pa >> 12, pick_level(s2_start), $urandom_range(0, 3)));
    end
  endfunction

  // Corrupt one descriptor that a page's walk reads, or make the read fail
  function automatic bit corrupt_page(int k, longint vpn, int kind);
    walk_ref_t r;
    s2_ref_t   s;
    longint    pa;
    longint    idx;
    int        level;
    int        start;
    bit [63:0] d;
    bit [63:0] old_d;
    bit        old_err;
    int        expect_fault[5] = '{F_TRANSLATION, F_ACCESS, F_ADDR_SIZE, F_EXTERNAL, F_EXTERNAL};
    r = ref_walk(k, vpn);
    level = $urandom_range(0, 3);
    if (kind < 0) kind = $urandom_range(0, 8);
    if (ctx_cfg[k].s2_en && r.fault == F_NONE && $urandom_range(0, 1) == 0) begin
      s = ref_s2(k, r.ipa_ppn << 12);
      for (start = 0; start < 3 && s.table_page[start] < 0; start++);
      if (kind == 1 || kind == 7 || $urandom_range(0, 3) != 0) level = s.leaf_level;
      if (kind == 9) level = start;
      if (s.table_page[level] < 0) return 1'b0;
      idx = (r.ipa_ppn << 12) >> (12 + 9 * (3 - level));
      if (level != start) idx = idx & 511;
      pa = (s.table_page[level] << 12) + idx * 8;
    end else begin
      if (kind == 1 || kind == 7 || $urandom_range(0, 3) != 0) level = r.s1_level;
      if (kind == 9) for (level = 0; level < 3 && r.s1_table_page[level] < 0; level++);
      if (r.s1_table_page[level] < 0) return 1'b0;
      pa = (r.s1_table_page[level] << 12) | (((vpn << 12) >> (12 + 9 * (3 - level))) & 511) * 8;
    end
    d = rd(pa);
    old_d = d;
    old_err = mem_err.exists(pa >> 3);
    case (kind)
      0: d[0] = 1'b0;
      1: d[10] = 1'b0;
      2: d[PA_W] = 1'b1;
      8: d[PA_W + $urandom_range(1, 7)] = 1'b1;
      3: mem_err[pa >> 3] = 2;
      4: mem_err[pa >> 3] = 3;
      5: d[1] = !d[1];
      9: d[1] = 1'b0;
      7: d[32] = !d[32];
      default: d[39:12] = d[39:12] ^ 28'h1;
    endcase
    mem[pa>>3] = d;

    // Keep the change only if the page now faults as intended
    if (((kind <= 4 || kind == 8) && ref_walk(
        k, vpn
      ).fault != expect_fault[(kind==8)?2 : kind]) || (kind == 9 && (level != 0 || ref_walk(
        k, vpn
      ).fault != F_TRANSLATION))) begin
      mem[pa>>3] = old_d;
      if (!old_err) mem_err.delete(pa >> 3);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Make the stage-2 leaf of a stage-1 table page refuse reads
  function automatic bit corrupt_table_access(int k, longint vpn);
    walk_ref_t r;
    s2_ref_t   s;
    longint    a;
    int        level;
    bit [63:0] d;
    longint    map[longint];
    if (!ctx_cfg[k].s1_en || !ctx_cfg[k].s2_en || tbl_s2_level[k] != 3) return 1'b0;
    r = ref_walk(k, vpn);
    for (level = 3; level >= 0 && r.s1_table_page[level] < 0; level--);
    if (level < 1) return 1'b0;
    map = tbl_ipa2pa[k];
    foreach (map[ipa_page]) begin
      if (map[ipa_page] == r.s1_table_page[level]) begin
        s = ref_s2(k, ipa_page << 12);
        if (s.fault != F_NONE || (s.ap & 1) == 0) return 1'b0;
        a = (s.table_page[3] << 12) | ((ipa_page & 511) * 8);
        d = rd(a);
        d[6] = 1'b0;
        mem[a >> 3] = d;
        return ref_walk(k, vpn).fault == F_PERMISSION;
      end
    end
  endfunction

  // Contexts: stage-1 and stage-2 start levels, concatenation and the odd configurations
  task automatic build_contexts();
    for (int k = 0; k < NUM_CTX; k++) begin
      ctx_cfg[k] = '0;
      pa_next[k] = longint'(k + 1) << 32;
      tbl_pa_base[k] = (longint'(k + 1) << 32) | 64'h4000_0000;
      ipa_tbl_next[k] = TBL_IPA_HIGH;
      tbl_ipa_base[k] = TBL_IPA_HIGH;
      ctx_cfg[k].ns = k[0];
      ctx_cfg[k].t0sz = 6'd16;
      ctx_cfg[k].vt0sz = 6'd24;
    end
    ctx_cfg[0].s1_en = 1'b1;
    ctx_cfg[0].t0sz = 6'd16;
    ctx_cfg[1].s1_en = 1'b1;
    ctx_cfg[1].s2_en = 1'b1;
    ctx_cfg[1].pf_en = 1'b1;
    ctx_cfg[1].t0sz = 6'd25;
    ctx_cfg[1].sl0 = 2'd1;
    tbl_s2_level[1] = 1;
    ctx_cfg[2].s1_en = 1'b1;
    ctx_cfg[2].s2_en = 1'b1;
    ctx_cfg[2].pf_en = 1'b1;
    ctx_cfg[2].t0sz = 6'd34;
    ctx_cfg[2].vt0sz = 6'd30;
    ctx_cfg[2].sl0 = 2'd0;
    tbl_s2_level[2] = 3;
    ctx_cfg[3].s2_en = 1'b1;
    ctx_cfg[3].pf_en = 1'b1;
    ctx_cfg[3].vt0sz = 6'd24;
    ctx_cfg[3].sl0 = 2'd2;
    ctx_cfg[4].s1_en = 1'b1;
    ctx_cfg[4].s2_en = 1'b1;
    ctx_cfg[4].t0sz = 6'd37;
    ctx_cfg[4].vt0sz = 6'd35;
    ctx_cfg[4].sl0 = 2'd1;
    tbl_ipa_base[4] = TBL_IPA_LOW;
    ipa_tbl_next[4] = TBL_IPA_LOW;
    tbl_s2_level[4] = 2;
    ctx_cfg[5].s1_en = 1'b1;
    ctx_cfg[5].s2_en = 1'b1;
    ctx_cfg[5].pf_en = 1'b1;
    ctx_cfg[5].t0sz = 6'd10;
    ctx_cfg[5].vt0sz = 6'd45;
    ctx_cfg[5].sl0 = 2'd3;
    ctx_cfg[6].s2_en = 1'b1;
    ctx_cfg[6].vt0sz = 6'd24;
    ctx_cfg[6].sl0 = 2'd0;
    ctx_cfg[7].pf_en = 1'b1;

    // Roots, with junk in the base bits below each start table's alignment
    for (int k = 0; k < NUM_CTX; k++) begin
      int     iasize;
      int     vasize;
      int     start;
      int     bits;
      longint root;
      if (ctx_cfg[k].s2_en) begin
        iasize = 64 - clamp(ctx_cfg[k].vt0sz, 24, 39);
        start = (ctx_cfg[k].sl0 == 2'd0) ? 2 : (ctx_cfg[k].sl0 == 2'd1) ? 1 : 0;
        bits = clamp(iasize - (12 + 9 * (3 - start)), 0, 13);
        root = alloc_pa(k, (k == SL0_CTX) ? 64'h10000 : longint'(8) << bits);

        // Put a one-entry start table at an odd place in its page
        if (bits == 0 && k != SL0_CTX) root = root + 8 * $urandom_range(1, 511);
        ctx_cfg[k].vttbr = PA_W'(root | (longint'($urandom) & low_mask(bits + 3)));
        if (tbl_s2_level[k] != 3 && ctx_cfg[k].s1_en && ctx_cfg[k].sl0 != 2'd3) begin
          void'(s2_map(k, tbl_ipa_base[k] >> 12, tbl_pa_base[k] >> 12, tbl_s2_level[k], 1));
        end
      end
      if (ctx_cfg[k].s1_en) begin
        vasize = 64 - clamp(ctx_cfg[k].t0sz, 16, 39);
        start = 0;
        while (vasize - (12 + 9 * (3 - start)) < 1) start++;
        bits = vasize - (12 + 9 * (3 - start));
        if (ctx_cfg[k].sl0 == 2'd3) begin
          root = longint'($urandom) << 12;
        end else begin
          root = alloc_s1_table(k, longint'(8) << bits);
        end
        ctx_cfg[k].ttbr = IPA_W'(root | (longint'($urandom) & low_mask(bits + 3)));
      end
    end
  endtask

  // Request pool: runs of neighbouring pages, scattered pages, holes and pages out of range
  task automatic build_pages();
    for (int k = 0; k < NUM_CTX; k++) begin
      longint vpn;
      int     vasize;
      vasize = ctx_cfg[k].s1_en ? 64 - clamp(ctx_cfg[k].t0sz, 16, 39) :
        ctx_cfg[k].s2_en ? 64 - clamp(ctx_cfg[k].vt0sz, 24, 39) : 40;
      for (int i = 0; i < PAGES_PER_CTX; i++) begin
        if (i % 8 == 0 || $urandom_range(0, 3) == 0) begin
          vpn = ((longint'($urandom) << 20) | longint'($urandom)) & low_mask(vasize - 12);
        end else begin
          vpn = vpn + 1;
        end
        if (vasize < VA_W && $urandom_range(0, 19) == 0) begin
          if ($urandom_range(0, 1) == 0) begin
            vpn = vpn | (longint'(1) << (vasize - 12));
          end else begin
            vpn = vpn | (longint'(1) << (vasize - 12 + $urandom_range(0, 47 - vasize)));
          end
        end
        pool_ctx.push_back(k);
        pool_vpn.push_back(vpn & low_mask(36));
        if ($urandom_range(0, 9) != 0) map_page(k, vpn & low_mask(36));
      end
    end
    for (int kind = 0; kind <= 9; kind++) begin
      int done_count;
      done_count = 0;
      for (int i = 0; i < 400 && done_count < 4; i++) begin
        int j;
        j = $urandom_range(0, pool_ctx.size() - 1);
        if (!corrupted.exists(
            page_key(int'(pool_ctx[j]), pool_vpn[j])
          ) && corrupt_page(
            int'(pool_ctx[j]), pool_vpn[j], kind
          )) begin
          corrupted[page_key(int'(pool_ctx[j]), pool_vpn[j])] = 1'b1;
          done_count++;
        end
      end
    end
    for (int i = 0, done_count = 0; i < 400 && done_count < 3; i++) begin
      int j;
      j = $urandom_range(0, pool_ctx.size() - 1);
      if (corrupt_table_access(int'(pool_ctx[j]), pool_vpn[j])) done_count++;
    end
  endtask

  // Walk cache model: deepest stage-1 table, or a stage-2 leaf and deepest stage-2 table
  function automatic wc_result_t wc_model_lookup(wc_lookup_t q);
    wc_result_t res;
    int         shift;
    res = '0;
    foreach (wc_model[i]) begin
      if (wc_model[i].ctx != q.ctx) continue;
      if (!q.stage2 && wc_model[i].kind == WC_S1_TABLE) begin
        shift = 27 - 9 * int'(wc_model[i].level);
        if ((wc_model[i].page >> shift) == (q.page >> shift) &&
            (!res.table_hit || wc_model[i].level > res.table_level)) begin
          res.table_hit = 1'b1;
          res.table_level = wc_model[i].level;
          res.table_ppn = wc_model[i].ppn;
        end
      end
      if (q.stage2 && wc_model[i].kind == WC_S2_TABLE) begin
        shift = 27 - 9 * int'(wc_model[i].level);
        if ((wc_model[i].page >> shift) == (q.page >> shift) &&
            (!res.table_hit || wc_model[i].level > res.table_level)) begin
          res.table_hit = 1'b1;
          res.table_level = wc_model[i].level;
          res.table_ppn = wc_model[i].ppn;
        end
      end
      if (q.stage2 && wc_model[i].kind == WC_S2_LEAF) begin
        shift = 9 * (3 - int'(wc_model[i].level));
        if ((wc_model[i].page >> shift) == (q.page >> shift)) begin
          res.leaf_hit = 1'b1;
          res.leaf_level = wc_model[i].level;
          res.leaf_ppn = wc_model[i].ppn;
          res.leaf_s2_ap = wc_model[i].s2_ap;
          res.leaf_s2_xn = wc_model[i].s2_xn;
        end
      end
    end
    return res;
  endfunction

  // Check a walk cache fill against the tables as they are now
  function automatic void check_wc_fill(wc_entry_t f);
    walk_ref_t r;
    s2_ref_t   s;
    longint    mask;
    case (f.kind)
      WC_S1_TABLE: begin
        r = ref_walk(int'(f.ctx), longint'(f.page));
        if (f.level > 2 || r.s1_table_page[f.level+1] != longint'(f.ppn)) begin
          fail($sformatf(
               "stage-1 table fill ctx %0d page %h level %0d ppn %h, expected %h",
               f.ctx,
               f.page,
               f.level,
               f.ppn,
               r.s1_table_page[(f.level+1)%4]
               ));
        end
      end
      WC_S2_TABLE: begin
        s = ref_s2(int'(f.ctx), longint'(f.page) << 12);
        if (f.level > 2 || s.table_page[f.level+1] != longint'(f.ppn)) begin
          fail($sformatf("stage-2 table fill ctx %0d page %h level %0d ppn %h", f.ctx, f.page, f.level, f.ppn));
        end
      end
      WC_S2_LEAF: begin
        s = ref_s2(int'(f.ctx), longint'(f.page) << 12);
        mask = low_mask(9 * (3 - int'(f.level)));
        if (s.fault != F_NONE || s.leaf_level != int'(f.level) || (longint'(f.ppn) & ~mask) != s.leaf_base ||
            int'(f.s2_ap) != s.ap || int'(f.s2_xn) != s.xn) begin
          fail($sformatf("stage-2 leaf fill ctx %0d page %h level %0d ppn %h", f.ctx, f.page, f.level, f.ppn));
        end
      end
      default: fail("walk cache fill of an unknown kind");
    endcase
  endfunction

  // Check a finished translation against the reference
  function automatic void check_result(int k, longint vpn, walk_result_t got, string what);
    walk_ref_t r;
    r = ref_walk(k, vpn);
    if (int'(got.fault) != r.fault) begin
      fail($sformatf(
           "%s ctx %0d vpn %h: fault %0d, expected %0d (stage2 %0d level %0d s1walk %0d)",
           what,
           k,
           vpn,
           got.fault,
           r.fault,
           r.stage2,
           r.level,
           r.s1walk
           ));
      return;
    end
    if (r.fault != F_NONE) begin
      if (got.fault_stage2 != r.stage2 || int'(got.fault_level) != r.level || got.fault_s1walk != r.s1walk ||
          (r.stage2 && longint'(got.fault_ipa) != r.fault_ipa)) begin
        fail($sformatf(
             "%s ctx %0d vpn %h fault %0d: stage2 %0d level %0d s1walk %0d ipa %h, expected %0d %0d %0d %h",
             what,
             k,
             vpn,
             r.fault,
             got.fault_stage2,
             got.fault_level,
             got.fault_s1walk,
             got.fault_ipa,
             r.stage2,
             r.level,
             r.s1walk,
             r.fault_ipa
             ));
      end
      return;
    end
    if (longint'(got.ppn) != r.ppn || longint'(got.ipa_ppn) != r.ipa_ppn || int'(got.size) != r.size ||
        int'(got.s1_size) != r.s1_size) begin
      fail($sformatf(
           "%s ctx %0d vpn %h: ppn %h ipa %h size %0d s1 size %0d, expected %h %h %0d %0d",
           what,
           k,
           vpn,
           got.ppn,
           got.ipa_ppn,
           got.size,
           got.s1_size,
           r.ppn,
           r.ipa_ppn,
           r.size,
           r.s1_size
           ));
    end
    if (int'(got.perm.s1_ap) != r.s1_ap || int'(got.perm.s1_pxn) != r.s1_pxn || int'(got.perm.s1_uxn) != r.s1_uxn ||
        int'(got.perm.s2_ap) != r.s2_ap || int'(got.perm.s2_xn) != r.s2_xn || int'(got.s1_level) != r.s1_level ||
        int'(got.s2_level) != r.s2_level) begin
      fail($sformatf("%s ctx %0d vpn %h: permissions or levels differ", what, k, vpn));
    end
  endfunction

  // Check a TLB fill against the reference
  function automatic void check_tlb_fill(tlb_entry_t f);
    walk_ref_t r;
    r = ref_walk(int'(f.ctx), longint'(f.vpn));
    if (r.fault != F_NONE) begin
      fail($sformatf("TLB fill ctx %0d vpn %h of a page that faults (%0d)", f.ctx, f.vpn, r.fault));
      return;
    end
    if (longint'(f.ppn) != r.ppn || int'(f.size) != r.size || int'(f.s1_size) != r.s1_size ||
        int'(f.perm.s1_ap) != r.s1_ap || int'(f.perm.s1_pxn) != r.s1_pxn || int'(f.perm.s1_uxn) != r.s1_uxn ||
        int'(f.perm.s2_ap) != r.s2_ap || int'(f.perm.s2_xn) != r.s2_xn) begin
      fail($sformatf(
           "TLB fill ctx %0d vpn %h: ppn %h size %0d s1 size %0d, expected %h %0d %0d",
           f.ctx,
           f.vpn,
           f.ppn,
           f.size,
           f.s1_size,
           r.ppn,
           r.size,
           r.s1_size
           ));
    end
  endfunction

  // Drop everything in flight, as a reset of the whole block does
  task automatic clear_models();
    wc_model.delete();
    tlb_ctx.delete();
    tlb_vpn.delete();
    tlb_size.delete();
    reads.delete();
    for (int s = 0; s < NUM_WALK; s++) begin
      waiters[s].delete();
      read_busy[s] = 1'b0;
    end
    wc_pipe_valid = 1'b0;
  endtask

  // One clock of every model and check, sampled before the edge
  task automatic step();
    walk_result_t dres;
    waiter_t      served[$];
    bit           demand_taken;
    walk_req_t    nreq[NUM_PORTS];
    bit           nvalid[NUM_PORTS];
    bit           ninv;
    int           due_idx;
    int           busy_waiters;

    // Results to the waiters of the slot
    if (done_valid) begin
      dres = done;
      results++;
      faults_seen[int'(dres.fault)]++;
      if (waiters[done_slot].size() == 0) begin
        fail($sformatf("result of slot %0d with nobody waiting", done_slot));
      end
      served = waiters[done_slot];
      foreach (served[i]) begin
        if (served[i].ctx != served[0].ctx || served[i].vpn != served[0].vpn) begin
          fail("one walk served two pages");
        end
        if (served[i].version == version) begin
          results_checked++;
          check_result(served[i].ctx, served[i].vpn, dres, "result");
        end
      end
      waiters[done_slot].delete();
    end

    // Every walk in flight at an invalidation is stale, so nothing fills in its cycle
    if (inv_valid && (tlb_fill_valid || wc_fill_valid)) fail("fill in the cycle of an invalidation");

    // TLB fills
    if (tlb_fill_valid) begin
      tlb_fills++;
      if (!tlb_fill.used) prefetch_fills++;
      check_tlb_fill(tlb_fill);
      if (!tlb_fill.used && !next_vpn.exists(page_key(int'(tlb_fill.ctx), longint'(tlb_fill.vpn)))) begin
        fail($sformatf("prefetch fill of page %h that follows no request", tlb_fill.vpn));
      end
      tlb_ctx.push_back(int'(tlb_fill.ctx));
      tlb_vpn.push_back(longint'(tlb_fill.vpn));
      tlb_size.push_back(int'(tlb_fill.size));
      if (tlb_ctx.size() > 64) begin
        tlb_ctx.delete(0);
        tlb_vpn.delete(0);
        tlb_size.delete(0);
      end
    end

    // Walk cache fills and lookups
    if (wc_fill_valid) begin
      wc_fills++;
      check_wc_fill(wc_fill);
      wc_model.push_back(wc_fill);
      if (wc_model.size() > 24) wc_model.delete($urandom_range(0, wc_model.size() - 1));
    end
    // An invalidation in the lookup cycle or the next one removes the hit
    wc_result_valid <= wc_pipe_valid;
    wc_result <= (wc_pipe_kill || inv_valid) ? '0 : wc_pipe;
    if (wc_pipe_valid && !wc_pipe_kill && !inv_valid && (wc_pipe.table_hit || wc_pipe.leaf_hit)) wc_hits++;
    wc_pipe_valid = wc_lookup_valid;
    wc_pipe_kill = inv_valid;
    if (wc_lookup_valid) wc_pipe = wc_model_lookup(wc_lookup);

    // TLB probe, one cycle
    probe_hit <= 1'b0;
    if (probe_valid) begin
      foreach (tlb_ctx[i]) begin
        if (tlb_ctx[i] == int'(probe_ctx) &&
            (tlb_vpn[i] >> (9 * tlb_size[i])) == (longint'(probe_vpn) >> (9 * tlb_size[i]))) begin
          probe_hit <= 1'b1;
        end
      end
    end

    // Walk port AR
    if (walk_arvalid && walk_arready) begin
      longint owner;
      if (read_busy[walk_arid]) fail($sformatf("second read outstanding on slot %0d", walk_arid));
      read_busy[walk_arid] = 1'b1;
      owner = (longint'(walk_araddr) >> 32) - 1;
      if (walk_araddr[2:0] != 0) fail("descriptor read not 8-byte aligned");
      if (walk_arprot[0] != 1'b1 || walk_arprot[2] != 1'b0) fail("walk read ARPROT");
      if (owner >= 0 && owner < NUM_CTX && walk_arprot[1] != ctx_cfg[owner].ns) fail("walk read NS bit");
      reads.push_back('{id: int'(walk_arid), addr: longint'(walk_araddr), due: cycle + $urandom_range(2, max_latency)
                      });
    end
    walk_arready <= ($urandom_range(0, 99) < arready_pct);

    // Walk port R, one due read a cycle in any order
    walk_rvalid <= 1'b0;
    if (!walk_rvalid || walk_rready) begin
      due_idx = -1;
      foreach (reads[i]) begin
        if (reads[i].due <= cycle && (due_idx < 0 || $urandom_range(0, 1) == 0)) due_idx = i;
      end
      if (due_idx >= 0) begin
        walk_rvalid <= 1'b1;
        walk_rid <= WALK_ID_W'(reads[due_idx].id);
        walk_rdata <= rd(reads[due_idx].addr);
        walk_rresp <= mem_err.exists(reads[due_idx].addr >> 3) ? RESP_W'(mem_err[reads[due_idx].addr >> 3]) : RESP_OKAY;
        walk_rlast <= 1'b1;
        if (mem_err.exists(reads[due_idx].addr >> 3)) err_reads++;
        read_busy[reads[due_idx].id] = 1'b0;
        reads.delete(due_idx);
        reads_done++;
      end
    end else begin
      walk_rvalid <= 1'b1;
    end

    // Somebody waits, so some walk must be in flight
    busy_waiters = 0;
    for (int s = 0; s < NUM_WALK; s++) busy_waiters += waiters[s].size();
    if (busy_waiters != 0 && gen_busy == 2'b00) fail("requests wait while no walk is in flight");

    // Requests: demand requests wait for ready, hints are taken at once
    demand_taken = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      nreq[p] = walk_req[p];
      nvalid[p] = walk_valid[p];
      if (walk_valid[p] && walk_ready[p]) begin
        nvalid[p] = 1'b0;
        if (walk_req[p].hint) begin
          hints++;
        end else begin
          if (demand_taken) fail("two demand requests accepted in one cycle");
          demand_taken = 1'b1;
          if (done_valid && walk_slot[p] == done_slot) fail("request joined a slot in its broadcast cycle");
          if (inv_valid && int'(walk_slot[p]) < NUM_WALK && waiters[walk_slot[p]].size() != 0) begin
            fail("request joined a walk in the cycle of an invalidation");
          end
          if (int'(walk_slot[p]) >= NUM_WALK) begin
            fail("slot number out of range");
          end else begin
            if (waiters[walk_slot[p]].size() != 0) joined++;
            waiters[walk_slot[p]].push_back('{ctx: int'(walk_req[p].ctx), vpn: longint'(walk_req[p].vpn),
                                            version: version, gen: int'(gen)});
          end
          accepted++;
        end
        if (ctx_cfg[walk_req[p].ctx].pf_en) begin
          next_vpn[page_key(int'(walk_req[p].ctx), longint'(walk_req[p].vpn)+1)] = 1'b1;
        end
      end
      if (!nvalid[p] && traffic_on && $urandom_range(0, 99) < req_pct) begin
        int j;
        j = $urandom_range(0, pool_span - 1);
        if (seq_mode) begin
          do seq_idx = (seq_idx + 1) % pool_ctx.size(); while (!ctx_cfg[pool_ctx[seq_idx]].pf_en);
          j = seq_idx;
        end
        nvalid[p] = 1'b1;
        nreq[p].ctx = CTX_W'(pool_ctx[j]);
        nreq[p].vpn = VPN_W'(pool_vpn[j]);
        nreq[p].hint = $urandom_range(0, 99) < hint_pct;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      walk_valid[p] <= nvalid[p];
      walk_req[p] <= nreq[p];
    end

    // Invalidate now and then, changing the tables with it
    // Moving the leaf of a page that a walk is reading catches a stale walk that still fills
    ninv = 1'b0;
    if (traffic_on && $urandom_range(0, 399) == 0) begin
      int s;
      ninv = 1'b1;
      s = $urandom_range(0, NUM_WALK - 1);
      if (waiters[s].size() != 0 && $urandom_range(0, 1) == 0) begin
        if (corrupt_page(waiters[s][0].ctx, waiters[s][0].vpn, 7)) moves++;
      end else if (mutations < NUM_MUTATIONS) begin
        int j;
        j = $urandom_range(0, pool_ctx.size() - 1);
        void'(corrupt_page(int'(pool_ctx[j]), pool_vpn[j], -1));
        mutations++;
      end
      version++;
    end
    inv_valid <= ninv;
    if (ninv) begin
      wc_model.delete();
      tlb_ctx.delete();
      tlb_vpn.delete();
      tlb_size.delete();
    end
    // Flip the generation as a SYNC does, once the one before has drained, and see the old one drain
    if (gen_busy[!gen]) begin
      if (cycle - gen_flip_cycle > GEN_DRAIN_LIMIT) begin
        fail($sformatf("generation %0d still busy %0d cycles after the flip", !gen, cycle - gen_flip_cycle));
        gen_flip_cycle = cycle;
      end
    end else if ($urandom_range(0, 499) == 0) begin
      gen <= !gen;
      gen_flip_cycle = cycle;
      gen_flips++;
    end
  endtask

  // Hold every input idle while the walker and its partners are in reset
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      step();
    end else begin
      inv_valid <= 1'b0;
      walk_valid <= '0;
      walk_req <= '0;
      probe_hit <= 1'b0;
      wc_result_valid <= 1'b0;
      wc_result <= '0;
      walk_arready <= 1'b0;
      walk_rvalid <= 1'b0;
      walk_rid <= '0;
      walk_rdata <= '0;
      walk_rresp <= '0;
      walk_rlast <= 1'b0;
      gen <= 1'b0;
      gen_flip_cycle = cycle;
    end
  end

  // Run a phase and let it drain
  task automatic run_phase(string name, int cycles, int req, int hint, int arready, int latency, int span = 0,
                           bit sequential = 1'b0);
    int drain;
    int waiting;
    $display("phase %s: %0d cycles", name, cycles);
    pool_span = (span == 0) ? pool_ctx.size() : span;
    seq_mode = sequential;

    // Give the stage-2 context without tables the next SL0 and VT0SZ pair at a legality boundary
    ctx_cfg[SL0_CTX].sl0 = 2'(s2_edge[phase % 8][0]);
    ctx_cfg[SL0_CTX].vt0sz = 6'(s2_edge[phase % 8][1]);
    $display("context %0d: SL0 %0d, VT0SZ %0d", SL0_CTX, ctx_cfg[SL0_CTX].sl0, ctx_cfg[SL0_CTX].vt0sz);
    phase++;
    req_pct = req;
    hint_pct = hint;
    arready_pct = arready;
    max_latency = latency;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
    drain = 0;
    do begin
      @(posedge clk);
      waiting = 0;
      for (int s = 0; s < NUM_WALK; s++) waiting += waiters[s].size();
      drain++;
    end while ((waiting != 0 || walk_valid != 0 || gen_busy != 0) && drain < DRAIN_LIMIT);
    if (drain >= DRAIN_LIMIT) fail($sformatf("phase %s did not drain, %0d requests waiting", name, waiting));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    version = 0;
    traffic_on = 1'b0;
    req_pct = 0;
    hint_pct = 0;
    arready_pct = 100;
    max_latency = 4;
    pool_span = 1;
    seq_mode = 1'b0;
    seq_idx = 0;
    clear_models();
    build_contexts();
    build_pages();
    $display("built %0d descriptors for %0d pages, NUM_WALK=%0d", mem.size(), pool_ctx.size(), NUM_WALK);
    begin
      int expected[8];
      int good[NUM_CTX];
      int fault;
      foreach (pool_ctx[j]) begin
        fault = ref_walk(int'(pool_ctx[j]), pool_vpn[j]).fault;
        expected[fault]++;
        if (fault == F_NONE) good[pool_ctx[j]]++;
      end
      $display("pages that translate per context: %0d %0d %0d %0d %0d %0d %0d %0d", good[0], good[1], good[2],
               good[3], good[4], good[5], good[6], good[7]);
      $display(
        "pages that translate %0d, fault by translation %0d, address size %0d, access %0d, permission %0d, external %0d",
        expected[0], expected[1], expected[2], expected[3], expected[4], expected[5]);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    run_phase("single requests, short latency", 3000, 3, 0, 100, 6);
    run_phase("full load, long latency", RUN_CYCLES / 2, 60, 10, 70, 140);
    run_phase("hints and prefetch", RUN_CYCLES / 4, 20, 50, 90, 40);
    run_phase("sequential pages of prefetching contexts", RUN_CYCLES / 4, 2, 30, 100, 60, 0, 1'b1);
    run_phase("few pages, many joins", RUN_CYCLES / 8, 50, 0, 80, 100, 6);

    // Reset the walker with its memory path in mid-traffic
    $display("reset in mid-traffic");
    req_pct = 60;
    pool_span = pool_ctx.size();
    seq_mode = 1'b0;
    traffic_on = 1'b1;
    repeat (700) @(posedge clk);
    rst_n <= 1'b0;
    traffic_on = 1'b0;
    @(posedge clk);
    clear_models();
    repeat (3) @(posedge clk);
    clear_models();
    rst_n <= 1'b1;
    run_phase("after reset", RUN_CYCLES / 4, 40, 10, 80, 60);

    $display("%0d requests accepted, %0d joined, %0d hints, %0d results (%0d checked)", accepted, joined, hints,
             results, results_checked);
    $display("faults: translation %0d, address size %0d, access %0d, permission %0d, external %0d", faults_seen[1],
             faults_seen[2], faults_seen[3], faults_seen[4], faults_seen[5]);
    $display("%0d TLB fills (%0d prefetch), %0d walk cache fills, %0d walk cache hits, %0d reads (%0d errors)",
             tlb_fills, prefetch_fills, wc_fills, wc_hits, reads_done, err_reads);
    $display("%0d invalidations with table changes, %0d with a page moved under a walk", mutations, moves);
    $display("%0d generation flips, each drained", gen_flips);

    // Every path of the walker must have been taken
    if (results_checked < 200) fail("too few results checked");
    if (prefetch_fills == 0) fail("no prefetch walk filled the TLB");
    if (joined == 0) fail("no request joined a walk in flight");
    if (wc_hits == 0) fail("no walk cache hit");
    for (int f = 1; f <= F_EXTERNAL; f++) begin
      if (faults_seen[f] == 0) fail($sformatf("no fault of type %0d seen", f));
    end

    if (errors == 0) begin
      $display("PASS clb_mmu_ptw_tb NUM_WALK=%0d", NUM_WALK);
      $finish;
    end else begin
      $fatal(1, "FAIL clb_mmu_ptw_tb NUM_WALK=%0d: %0d errors", NUM_WALK, errors);
    end
  end

endmodule

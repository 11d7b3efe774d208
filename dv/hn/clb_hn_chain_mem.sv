// AXI4 memory with random latency

module clb_hn_chain_mem
  import clb_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int MEM_ID_W = 7,
  parameter int MEM_USER_W = 7,
  localparam int STRB_W = DATA_W / 8,
  localparam int DATA_BYTES = DATA_W / 8
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // AW
  input  logic                  i_awvalid,
  output logic                  o_awready,
  input  logic [MEM_ID_W-1:0]   i_awid,
  input  logic [ADDR_W-1:0]     i_awaddr,
  input  logic [LEN_W-1:0]      i_awlen,
  input  logic [SIZE_W-1:0]     i_awsize,
  input  logic [BURST_W-1:0]    i_awburst,
  input  logic [PROT_W-1:0]     i_awprot,
  input  logic [MEM_USER_W-1:0] i_awuser,

  // W
  input  logic                  i_wvalid,
  output logic                  o_wready,
  input  logic [DATA_W-1:0]     i_wdata,
  input  logic [STRB_W-1:0]     i_wstrb,
  input  logic                  i_wlast,

  // B
  output logic                  o_bvalid,
  input  logic                  i_bready,
  output logic [MEM_ID_W-1:0]   o_bid,
  output logic [RESP_W-1:0]     o_bresp,

  // AR
  input  logic                  i_arvalid,
  output logic                  o_arready,
  input  logic [MEM_ID_W-1:0]   i_arid,
  input  logic [ADDR_W-1:0]     i_araddr,
  input  logic [LEN_W-1:0]      i_arlen,
  input  logic [SIZE_W-1:0]     i_arsize,
  input  logic [BURST_W-1:0]    i_arburst,
  input  logic [PROT_W-1:0]     i_arprot,
  input  logic [MEM_USER_W-1:0] i_aruser,

  // R
  output logic                  o_rvalid,
  input  logic                  i_rready,
  output logic [MEM_ID_W-1:0]   o_rid,
  output logic [DATA_W-1:0]     o_rdata,
  output logic [RESP_W-1:0]     o_rresp,
  output logic                  o_rlast
);

  typedef logic [LINE_ADDR_W-1:0] line_t;

  typedef struct {
    logic [MEM_ID_W-1:0]   id;
    logic [ADDR_W-1:0]     addr;
    int                    len;
    int                    size;
    int                    beat;
    longint                due;
    longint                seq;
    logic [PROT_W-1:0]     prot;
    logic [MEM_USER_W-1:0] user;
    bit                    err;
    bit                    bad;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  // Settings
  int rd_min = 60;
  int rd_max = 140;
  int wr_min = 20;
  int wr_max = 60;
  int aw_stall = 0;
  int w_stall = 0;
  int ar_stall = 0;
  int r_stall = 0;
  int interleave = 0;
  int rd_err_pct = 0;
  int wr_err_pct = 0;

  // State
  longint            cycle;
  longint            seq;
  int                error_count;
  logic [LINE_W-1:0] mem[line_t];
  burst_t            rd_q[$];
  burst_t            aw_q[$];
  wbeat_t            w_q[$];
  burst_t            b_q[$];
  int                r_cur;
  int                b_cur;
  int                n_reads;
  int                n_writes;
  int                max_reads;
  int                max_writes;
  int                n_read_errors;
  int                n_write_errors;
  bit [ADDR_W-1:0]   first_write_error;

  // Settings API
  function automatic void set_read_latency(int min, int max);
    rd_min = (min < 1) ? 1 : min;
    rd_max = (max < rd_min) ? rd_min : max;
  endfunction

  function automatic void set_write_latency(int min, int max);
    wr_min = (min < 1) ? 1 : min;
    wr_max = (max < wr_min) ? wr_min : max;
  endfunction

  // Percent of cycles in which each channel holds its ready or valid low
  function automatic void set_stalls(int aw_pct, int w_pct, int ar_pct, int r_pct);
    aw_stall = aw_pct;
    w_stall = w_pct;
    ar_stall = ar_pct;
    r_stall = r_pct;
  endfunction

  // Percent of R beats after which another due burst may take the channel
  function automatic void set_interleave(int pct);
    interleave = pct;
  endfunction

  // Percent of bursts answered SLVERR. A failed write still lands, so that the image stays that of
  // the requests.
  function automatic void set_errors(int rd_pct, int wr_pct);
    rd_err_pct = rd_pct;
    wr_err_pct = wr_pct;
  endfunction

  // Memory API
  function automatic logic [LINE_W-1:0] line_read(line_t line);
    logic [LINE_W-1:0] value;
    if (mem.exists(line)) return mem[line];
    for (int b = 0; b < LINE_BYTES; b++) value[8*b+:8] = clb_ref_pkg::init_byte({line, 6'(b)});
    return value;
  endfunction

  function automatic logic [7:0] mem_peek(bit [ADDR_W-1:0] addr);
    logic [LINE_W-1:0] value;
    value = line_read(addr[ADDR_W-1:LINE_OFS_W]);
    return value[8*addr[LINE_OFS_W-1:0]+:8];
  endfunction

  // Status API
  function automatic int errors();
    return error_count;
  endfunction

  function automatic bit idle();
    return (rd_q.size() == 0) && (aw_q.size() == 0) && (w_q.size() == 0) && (b_q.size() == 0) && !o_rvalid &&
           !o_bvalid;
  endfunction

  function automatic void fail(string msg);
    error_count++;
    $display("[%0d] ERROR [mem] %s", cycle, msg);
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit roll(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // Byte address of one data lane of one beat, or bit 40 set when the lane is idle
  function automatic bit [ADDR_W:0] lane_addr(burst_t b, int n, int k);
    bit [ADDR_W-1:0] step;
    bit [ADDR_W-1:0] beat;
    bit [ADDR_W-1:0] lane;
    step = ADDR_W'(1) << b.size;
    beat = (n == 0) ? b.addr : (b.addr & ~(step - 1)) + ADDR_W'(n) * step;
    lane = (beat & ~ADDR_W'(DATA_BYTES - 1)) + ADDR_W'(k);
    if (lane < beat || lane >= (beat & ~(step - 1)) + step) return {1'b1, ADDR_W'(0)};
    return {1'b0, lane};
  endfunction

  // Check one burst's form, INCR only
  function automatic bit burst_ok(string name, logic [ADDR_W-1:0] addr, int len, int size, logic [1:0] kind);
    if (kind != BURST_INCR) begin
      fail($sformatf("%s at %010h with burst type %0d", name, addr, kind));
      return 0;
    end
    if ((1 << size) > DATA_BYTES) begin
      fail($sformatf("%s at %010h with size %0d wider than the bus", name, addr, size));
      return 0;
    end
    if ((addr & 40'hFFF) + 40'((len + 1) << size) - 40'(addr & 40'((1 << size) - 1)) > 40'h1000)
      fail($sformatf("%s at %010h of %0d beats crosses 4 KB", name, addr, len + 1));
    return 1;
  endfunction

  // Apply a whole write burst once its W beats are in
  function automatic void apply_write(burst_t b, wbeat_t beats[$]);
    for (int n = 0; n <= b.len; n++) begin
      for (int k = 0; k < DATA_BYTES; k++) begin
        bit [ADDR_W:0] a;
        logic [LINE_W-1:0] line_data;
        a = lane_addr(b, n, k);
        if (a[ADDR_W] || !beats[n].strb[k]) continue;
        line_data = line_read(a[ADDR_W-1:LINE_OFS_W]);
        line_data[8*a[LINE_OFS_W-1:0]+:8] = beats[n].data[8*k+:8];
        mem[a[ADDR_W-1:LINE_OFS_W]] = line_data;
      end
    end
  endfunction

  // Pair the oldest AW with its W beats once they are all in
  function automatic void pair_writes();
    while (aw_q.size() > 0 && w_q.size() >= aw_q[0].len + 1) begin
      burst_t b;
      wbeat_t beats[$];
      b = aw_q.pop_front();
      for (int n = 0; n <= b.len; n++) begin
        beats.push_back(w_q.pop_front());
        if (beats[n].last != (n == b.len))
          fail($sformatf("WLAST %0b on beat %0d of %0d (AWID %0h)", beats[n].last, n, b.len + 1, b.id));
      end
      if (!b.bad) apply_write(b, beats);
      b.due = cycle + longint'(urange(wr_min, wr_max));
      b_q.push_back(b);
    end

    // A WLAST before the count of its AW, with no AW waiting
    if (aw_q.size() == 0) foreach (w_q[i]) if (w_q[i].last) begin
      fail("WLAST on a W beat that no outstanding AW expects last");
      w_q.delete();
      break;
    end
  endfunction

  // Pick the read burst for the next R beat among the oldest due burst of each ID: the oldest one,
  // or any one when beats interleave
  function automatic int pick_read();
    int ready[$];
    int best;
    foreach (rd_q[i]) begin
      bit older_same_id;
      if (rd_q[i].due > cycle) continue;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (rd_q[j].id == rd_q[i].id) older_same_id = 1;
      if (!older_same_id) ready.push_back(i);
    end
    if (ready.size() == 0) return -1;
    if (interleave > 0) return ready[$urandom % ready.size()];
    best = ready[0];
    foreach (ready[i]) if (rd_q[ready[i]].seq < rd_q[best].seq) best = ready[i];
    return best;
  endfunction

  function automatic void reset_state();
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    r_cur = -1;
    b_cur = -1;
    n_reads = 0;
    n_writes = 0;
  endfunction

  initial begin
    o_awready = 1'b0;
    o_wready = 1'b0;
    o_bvalid = 1'b0;
    o_bid = '0;
    o_bresp = '0;
    o_arready = 1'b0;
    o_rvalid = 1'b0;
    o_rid = '0;
    o_rdata = '0;
    o_rresp = '0;
    o_rlast = 1'b0;
    cycle = 0;
    seq = 0;
    error_count = 0;
    max_reads = 0;
    max_writes = 0;
    n_read_errors = 0;
    n_write_errors = 0;
    first_write_error = '0;
    reset_state();
  end

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      reset_state();
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
    end else begin
      // Take the requests of this edge
      if (i_awvalid && o_awready) begin
        burst_t b;
        b.id = i_awid;
        b.addr = i_awaddr;
        b.len = int'(i_awlen);
        b.size = int'(i_awsize);
        b.beat = 0;
        b.seq = seq++;
        b.prot = i_awprot;
        b.user = i_awuser;
        b.err = roll(wr_err_pct);
        b.bad = !burst_ok("AW", i_awaddr, b.len, b.size, i_awburst);
        aw_q.push_back(b);
        n_writes++;
        if (n_writes > max_writes) max_writes = n_writes;
      end
      if (i_wvalid && o_wready) w_q.push_back('{i_wdata, i_wstrb, i_wlast});
      if (i_arvalid && o_arready) begin
        burst_t b;
        b.id = i_arid;
        b.addr = i_araddr;
        b.len = int'(i_arlen);
        b.size = int'(i_arsize);
        b.beat = 0;
        b.seq = seq++;
        b.due = cycle + longint'(urange(rd_min, rd_max));
        b.prot = i_arprot;
        b.user = i_aruser;
        b.err = roll(rd_err_pct);
        b.bad = !burst_ok("AR", i_araddr, b.len, b.size, i_arburst);
        if (b.err) n_read_errors++;
        rd_q.push_back(b);
        n_reads++;
        if (n_reads > max_reads) max_reads = n_reads;
      end
      pair_writes();

      // Retire the beats taken at this edge
      if (o_bvalid && i_bready) begin
        if (b_q[b_cur].err && n_write_errors++ == 0) first_write_error = b_q[b_cur].addr;
        b_q.delete(b_cur);
        n_writes--;
      end
      if (o_rvalid && i_rready) begin
        rd_q[r_cur].beat++;
        if (rd_q[r_cur].beat > rd_q[r_cur].len) begin
          rd_q.delete(r_cur);
          r_cur = -1;
          n_reads--;
        end else if (roll(interleave)) begin
          r_cur = -1;
        end
      end

      // B of the first due write, in AW order within an ID
      if (!(o_bvalid && !i_bready)) begin
        b_cur = -1;
        foreach (b_q[i]) begin
          bit older_same_id;
          if (b_q[i].due > cycle + 1) continue;
          older_same_id = 0;
          for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older_same_id = 1;
          if (!older_same_id) begin
            b_cur = i;
            break;
          end
        end
        if (b_cur >= 0 && !roll(r_stall)) begin
          o_bvalid <= 1'b1;
          o_bid <= b_q[b_cur].id;
          o_bresp <= (b_q[b_cur].err || b_q[b_cur].bad) ? RESP_SLVERR : RESP_OKAY;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // R beats, held while RREADY is low
      if (!(o_rvalid && !i_rready)) begin
        if (r_cur < 0) r_cur = pick_read();
        if (r_cur >= 0 && !roll(r_stall)) begin
          burst_t b;
          logic [LINE_W-1:0] line_data;
          logic [DATA_W-1:0] beat_data;
          b = rd_q[r_cur];
          beat_data = '0;
          for (int k = 0; k < DATA_BYTES; k++) begin
            bit [ADDR_W:0] a;
            a = lane_addr(b, b.beat, k);
            if (a[ADDR_W]) continue;
            line_data = line_read(a[ADDR_W-1:LINE_OFS_W]);
            beat_data[8*k+:8] = line_data[8*a[LINE_OFS_W-1:0]+:8];
          end
          o_rvalid <= 1'b1;
          o_rid <= b.id;
          o_rdata <= beat_data;
          o_rresp <= (b.err || b.bad) ? RESP_SLVERR : RESP_OKAY;
          o_rlast <= (b.beat == b.len);
        end else begin
          o_rvalid <= 1'b0;
          o_rlast <= 1'b0;
        end
      end

      // Random readys
      o_awready <= !roll(aw_stall);
      o_wready <= !roll(w_stall);
      o_arready <= !roll(ar_stall);
    end
  end

endmodule

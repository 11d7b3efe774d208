// AXI4 slave with memory for the downstream port

module clb_mmu_axi_slave
  import clb_mmu_ref_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int ID_W = 8,
  localparam int STRB_W = DATA_W / 8,
  localparam int DATA_BYTES = DATA_W / 8
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  input  logic              i_awvalid,
  output logic              o_awready,
  input  logic [ID_W-1:0]   i_awid,
  input  logic [39:0]       i_awaddr,
  input  logic [7:0]        i_awlen,
  input  logic [2:0]        i_awsize,
  input  logic [1:0]        i_awburst,

  input  logic              i_wvalid,
  output logic              o_wready,
  input  logic [DATA_W-1:0] i_wdata,
  input  logic [STRB_W-1:0] i_wstrb,
  input  logic              i_wlast,

  output logic              o_bvalid,
  input  logic              i_bready,
  output logic [ID_W-1:0]   o_bid,
  output logic [1:0]        o_bresp,

  input  logic              i_arvalid,
  output logic              o_arready,
  input  logic [ID_W-1:0]   i_arid,
  input  logic [39:0]       i_araddr,
  input  logic [7:0]        i_arlen,
  input  logic [2:0]        i_arsize,
  input  logic [1:0]        i_arburst,

  output logic              o_rvalid,
  input  logic              i_rready,
  output logic [ID_W-1:0]   o_rid,
  output logic [DATA_W-1:0] o_rdata,
  output logic [1:0]        o_rresp,
  output logic              o_rlast
);

  typedef struct {
    u64_t   addr;
    int     len;
    int     size;
    int     burst;
    int     beat;
    longint due;
    bit     err;
  } burst_t;

  clb_mmu_mem mem;

  // Knobs
  int lat_min;
  int lat_max;
  int aw_stall;
  int w_stall;
  int ar_stall;
  int r_gap;
  int b_gap;
  int err_pct;

  longint now;
  burst_t rd_q[int][$];
  burst_t wr_q[$];
  longint b_due[int][$];
  bit     b_err[int][$];
  int     wr_ids[$];
  int     errors;
  int     reads;
  int     writes;
  int     outstanding;

  initial begin
    lat_min = 60;
    lat_max = 140;
    aw_stall = 0;
    w_stall = 0;
    ar_stall = 0;
    r_gap = 0;
    b_gap = 0;
    err_pct = 0;
    errors = 0;
    reads = 0;
    writes = 0;
    outstanding = 0;
    now = 0;
  end

  function automatic bit roll(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int latency();
    return lat_min + int'($urandom % (lat_max - lat_min + 1));
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR downstream slave: %s", now, msg);
  endfunction

  function automatic bit idle();
    return outstanding == 0 && wr_q.size() == 0;
  endfunction

  function automatic void flush();
    rd_q.delete();
    wr_q.delete();
    b_due.delete();
    b_err.delete();
    wr_ids.delete();
    outstanding = 0;
  endfunction

  // Full data bus of one read beat
  function automatic logic [DATA_W-1:0] read_beat(u64_t addr);
    logic [DATA_W-1:0] d;
    u64_t base;
    base = addr & ~u64_t'(DATA_BYTES - 1);
    for (int b = 0; b < DATA_BYTES; b++) d[8*b+:8] = mem.peek_byte(base + u64_t'(b));
    return d;
  endfunction

  always @(posedge i_clk) now <= now + 1;

  // Address and write data
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      flush();
    end else begin
      if (i_arvalid && o_arready) begin
        burst_t r;
        r.addr = u64_t'(i_araddr);
        r.len = int'(i_arlen);
        r.size = int'(i_arsize);
        r.burst = int'(i_arburst);
        r.beat = 0;
        r.due = now + longint'(latency());
        r.err = roll(err_pct);
        rd_q[int'(i_arid)].push_back(r);
        reads++;
        outstanding++;
      end
      if (i_awvalid && o_awready) begin
        burst_t w;
        w.addr = u64_t'(i_awaddr);
        w.len = int'(i_awlen);
        w.size = int'(i_awsize);
        w.burst = int'(i_awburst);
        w.beat = 0;
        w.due = 0;
        w.err = roll(err_pct);
        wr_q.push_back(w);
        wr_ids.push_back(int'(i_awid));
        writes++;
        outstanding++;
      end
      if (i_wvalid && o_wready) begin
        if (wr_q.size() == 0) begin
          fail("W beat with no AW accepted before it");
        end else begin
          u64_t a;
          int lo;
          int hi;
          a = beat_addr(wr_q[0].addr, wr_q[0].len, wr_q[0].size, wr_q[0].burst, wr_q[0].beat);
          beat_lanes(a, wr_q[0].size, DATA_BYTES, lo, hi);
          if (!wr_q[0].err)
            for (int b = 0; b < DATA_BYTES; b++)
              if (i_wstrb[b]) mem.write_byte((a & ~u64_t'(DATA_BYTES - 1)) + u64_t'(b), i_wdata[8*b+:8]);
          if (i_wlast != (wr_q[0].beat == wr_q[0].len))
            fail($sformatf("WLAST %0b on beat %0d of a %0d-beat burst", i_wlast, wr_q[0].beat, wr_q[0].len + 1));
          wr_q[0].beat++;
          if (wr_q[0].beat > wr_q[0].len) begin
            b_due[wr_ids[0]].push_back(now + longint'(latency()));
            b_err[wr_ids[0]].push_back(wr_q[0].err);
            void'(wr_q.pop_front());
            void'(wr_ids.pop_front());
          end
        end
      end
      o_awready <= !roll(aw_stall);
      o_wready <= !roll(w_stall);
      o_arready <= !roll(ar_stall);
    end
  end

  // Read data, interleaving the IDs whose bursts are due
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rvalid <= 1'b0;
    end else begin
      logic valid;
      valid = o_rvalid;
      if (o_rvalid && i_rready) valid = 1'b0;
      if (!valid && !roll(r_gap)) begin
        int ready_ids[$];
        ready_ids.delete();
        foreach (rd_q[id]) if (rd_q[id].size() != 0 && rd_q[id][0].due <= now) ready_ids.push_back(id);
        if (ready_ids.size() != 0) begin
          int id;
          u64_t a;
          id = ready_ids[$urandom % ready_ids.size()];
          a = beat_addr(rd_q[id][0].addr, rd_q[id][0].len, rd_q[id][0].size, rd_q[id][0].burst,
                        rd_q[id][0].beat);
          valid = 1'b1;
          o_rid <= ID_W'(id);
          o_rdata <= read_beat(a);
          o_rresp <= rd_q[id][0].err ? 2'b10 : 2'b00;
          o_rlast <= (rd_q[id][0].beat == rd_q[id][0].len);
          rd_q[id][0].beat++;
          if (rd_q[id][0].beat > rd_q[id][0].len) begin
            void'(rd_q[id].pop_front());
            outstanding--;
          end
        end
      end
      o_rvalid <= valid;
    end
  end

  // Write responses
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bvalid <= 1'b0;
    end else begin
      logic valid;
      valid = o_bvalid;
      if (o_bvalid && i_bready) valid = 1'b0;
      if (!valid && !roll(b_gap)) begin
        int ready_ids[$];
        ready_ids.delete();
        foreach (b_due[id]) if (b_due[id].size() != 0 && b_due[id][0] <= now) ready_ids.push_back(id);
        if (ready_ids.size() != 0) begin
          int id;
          id = ready_ids[$urandom % ready_ids.size()];
          valid = 1'b1;
          o_bid <= ID_W'(id);
          o_bresp <= b_err[id][0] ? 2'b10 : 2'b00;
          void'(b_due[id].pop_front());
          void'(b_err[id].pop_front());
          outstanding--;
        end
      end
      o_bvalid <= valid;
    end
  end

endmodule

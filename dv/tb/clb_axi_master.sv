// AXI4 master driver

module clb_axi_master #(
  parameter int DATA_W = 256,
  parameter int ADDR_W = 40,
  parameter int ID_W = 8,
  parameter bit READ_HANDLES = 1,
  localparam int STRB_W = DATA_W / 8
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  output logic              o_awvalid,
  input  logic              i_awready,
  output logic [ID_W-1:0]   o_awid,
  output logic [ADDR_W-1:0] o_awaddr,
  output logic [7:0]        o_awlen,
  output logic [2:0]        o_awsize,
  output logic [1:0]        o_awburst,
  output logic [2:0]        o_awprot,
  output logic [5:0]        o_awuser,

  output logic              o_wvalid,
  input  logic              i_wready,
  output logic [DATA_W-1:0] o_wdata,
  output logic [STRB_W-1:0] o_wstrb,
  output logic              o_wlast,

  input  logic              i_bvalid,
  output logic              o_bready,

  output logic              o_arvalid,
  input  logic              i_arready,
  output logic [ID_W-1:0]   o_arid,
  output logic [ADDR_W-1:0] o_araddr,
  output logic [7:0]        o_arlen,
  output logic [2:0]        o_arsize,
  output logic [1:0]        o_arburst,
  output logic [2:0]        o_arprot,
  output logic [5:0]        o_aruser,

  input  logic              i_rvalid,
  output logic              o_rready,
  input  logic [ID_W-1:0]   i_rid,
  input  logic              i_rlast
);

  // Write waits: none, or a read that is named later with name_wait_read
  localparam int WAIT_NONE = -1;
  localparam int WAIT_LATER = -2;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic [2:0]        prot;
    logic [5:0]        user;
    int unsigned       seq;
  } addr_beat_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
    int unsigned       seq;
  } data_beat_t;

  addr_beat_t aw_q[$];
  addr_beat_t ar_q[$];
  data_beat_t w_q[$];

  // Knobs, in percent of cycles
  int aw_gap;
  int w_gap;
  int ar_gap;
  int r_backpressure;
  int b_backpressure;

  // Holds and early W. The bridge's tests stop W with w_hold and the MMU's tests with hold_w.
  bit hold_ar;
  bit hold_aw;
  bit hold_w;
  bit w_hold;
  bit w_early;

  int unsigned write_seq;
  int unsigned aw_shown;
  int unsigned aw_done;
  int unsigned aw_accepted;

  // Read handles count reads in push order; ar_order holds the accepted ones per ID
  int unsigned read_seq;
  int unsigned ar_done;
  int          last_read;
  int          ar_order[bit [ID_W-1:0]][$];
  bit          read_done[int];
  int          write_wait[int unsigned];

  initial begin
    aw_gap = 0;
    w_gap = 0;
    ar_gap = 0;
    r_backpressure = 0;
    b_backpressure = 0;
    hold_ar = 0;
    hold_aw = 0;
    hold_w = 0;
    w_hold = 0;
    w_early = 0;
    write_seq = 0;
    aw_shown = 0;
    aw_done = 0;
    aw_accepted = 0;
    read_seq = 0;
    ar_done = 0;
    last_read = WAIT_NONE;
  end

  // Queue one write burst; its W beats follow its AW, and the R data of read wait_read when one is given
  task automatic push_write(input logic [ID_W-1:0] id, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                            input logic [2:0] size, input logic [1:0] burst, input logic [2:0] prot,
                            input logic [5:0] user, input logic [DATA_W-1:0] data[$],
                            input logic [STRB_W-1:0] strb[$], input int wait_read = WAIT_NONE);
    addr_beat_t a;
    a.id = id;
    a.addr = addr;
    a.len = len;
    a.size = size;
    a.burst = burst;
    a.prot = prot;
    a.user = user;
    a.seq = write_seq;
    aw_q.push_back(a);
    for (int n = 0; n <= int'(len); n++) begin
      data_beat_t d;
      d.data = data[n];
      d.strb = strb[n];
      d.last = (n == int'(len));
      d.seq = write_seq;
      w_q.push_back(d);
    end
    if (wait_read != WAIT_NONE) write_wait[write_seq] = wait_read;
    write_seq++;
  endtask

  task automatic push_read(input logic [ID_W-1:0] id, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                           input logic [2:0] size, input logic [1:0] burst, input logic [2:0] prot,
                           input logic [5:0] user);
    addr_beat_t a;
    a.id = id;
    a.addr = addr;
    a.len = len;
    a.size = size;
    a.burst = burst;
    a.prot = prot;
    a.user = user;
    a.seq = read_seq;
    ar_q.push_back(a);
    last_read = int'(read_seq);
    read_seq++;
  endtask

  // Handle of the write pushed last
  function automatic int last_write();
    return int'(write_seq) - 1;
  endfunction

  // Name the read whose R data a write pushed with WAIT_LATER waits for
  function automatic void name_wait_read(int write_handle, int read_handle);
    write_wait[write_handle] = read_handle;
  endfunction

  function automatic bit write_accepted(int handle);
    return handle < int'(aw_done);
  endfunction

  function automatic bit read_accepted(int handle);
    return handle < int'(ar_done);
  endfunction

  // True once the last R beat of the read has been accepted
  function automatic bit read_returned(int handle);
    return read_done.exists(handle);
  endfunction

  function automatic bit w_released(int unsigned write_handle);
    if (!write_wait.exists(write_handle)) return 1'b1;
    if (write_wait[write_handle] == WAIT_LATER) return 1'b0;
    return read_done.exists(write_wait[write_handle]);
  endfunction

  // Abandon everything queued, as a master does at reset
  function automatic void flush();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    aw_shown = write_seq;
    aw_done = write_seq;
    ar_done = read_seq;
    ar_order.delete();
    write_wait.delete();
  endfunction

  function automatic bit busy();
    return aw_q.size() != 0 || ar_q.size() != 0 || w_q.size() != 0 || o_awvalid || o_arvalid || o_wvalid;
  endfunction

  function automatic bit roll(int pct);
    return ($urandom % 100) < pct;
  endfunction

  // AW and W channels; W follows its AW unless w_early is set
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awvalid <= 1'b0;
      o_wvalid <= 1'b0;
    end else begin
      logic valid;
      logic wvalid;
      valid = o_awvalid;
      if (o_awvalid && i_awready) begin
        aw_done = aw_q[0].seq + 1;
        aw_accepted++;
        void'(aw_q.pop_front());
        valid = 1'b0;
      end
      if (!valid && aw_q.size() != 0 && !hold_aw && !roll(aw_gap)) begin
        valid = 1'b1;
        o_awid <= aw_q[0].id;
        o_awaddr <= aw_q[0].addr;
        o_awlen <= aw_q[0].len;
        o_awsize <= aw_q[0].size;
        o_awburst <= aw_q[0].burst;
        o_awprot <= aw_q[0].prot;
        o_awuser <= aw_q[0].user;
        aw_shown = aw_q[0].seq + 1;
      end
      o_awvalid <= valid;

      wvalid = o_wvalid;
      if (o_wvalid && i_wready) begin
        void'(w_q.pop_front());
        wvalid = 1'b0;
      end
      if (!wvalid && w_q.size() != 0 && !w_hold && !hold_w && (w_early || w_q[0].seq < aw_shown) &&
          w_released(w_q[0].seq) && !roll(w_gap)) begin
        wvalid = 1'b1;
        o_wdata <= w_q[0].data;
        o_wstrb <= w_q[0].strb;
        o_wlast <= w_q[0].last;
      end
      o_wvalid <= wvalid;
    end
  end

  // AR channel
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arvalid <= 1'b0;
    end else begin
      logic valid;
      valid = o_arvalid;
      if (o_arvalid && i_arready) begin
        if (READ_HANDLES) ar_order[o_arid].push_back(int'(ar_q[0].seq));
        ar_done = ar_q[0].seq + 1;
        void'(ar_q.pop_front());
        valid = 1'b0;
      end
      if (!valid && ar_q.size() != 0 && !hold_ar && !roll(ar_gap)) begin
        valid = 1'b1;
        o_arid <= ar_q[0].id;
        o_araddr <= ar_q[0].addr;
        o_arlen <= ar_q[0].len;
        o_arsize <= ar_q[0].size;
        o_arburst <= ar_q[0].burst;
        o_arprot <= ar_q[0].prot;
        o_aruser <= ar_q[0].user;
      end
      o_arvalid <= valid;
    end
  end

  // Draw R and B back-pressure
  task automatic drive_ready();
    if (!i_rst_n) begin
      o_rready <= 1'b0;
      o_bready <= 1'b0;
    end else begin
      o_rready <= !roll(r_backpressure);
      o_bready <= !roll(b_backpressure);
    end
  endtask

  // The simulator seeds each process's random numbers by its place in the module, so the back-pressure
  // process is kept after the read retirement in both branches to keep every seed's traffic.
  if (READ_HANDLES) begin : g_handles
    // Retire a read at the last beat of its burst; data of one ID returns in AR order
    always @(posedge i_clk) begin
      if (i_rst_n && i_rvalid && o_rready && i_rlast && ar_order.exists(i_rid) && ar_order[i_rid].size() != 0)
        read_done[ar_order[i_rid].pop_front()] = 1'b1;
    end

    always @(posedge i_clk) drive_ready();
  end else begin : g_no_handles
    always @(posedge i_clk) drive_ready();
  end

endmodule

// Walk port memory

module clb_mmu_walk_mem
  import clb_mmu_ref_pkg::*;
#(
  parameter int NUM_WALK = 4
) (
  input  logic        i_clk,
  input  logic        i_rst_n,

  input  logic        i_arvalid,
  output logic        o_arready,
  input  logic [1:0]  i_arid,
  input  logic [39:0] i_araddr,
  input  logic [7:0]  i_arlen,
  input  logic [2:0]  i_arsize,
  input  logic [1:0]  i_arburst,
  input  logic [2:0]  i_arprot,

  output logic        o_rvalid,
  input  logic        i_rready,
  output logic [1:0]  o_rid,
  output logic [63:0] o_rdata,
  output logic [1:0]  o_rresp,
  output logic        o_rlast
);

  typedef struct {
    u64_t   addr;
    longint issued;
    longint due;
    bit     sent;
  } read_t;

  clb_mmu_mem mem;

  // Knobs; expect_ns < 0 leaves ARPROT[1] unchecked
  int lat_min;
  int lat_max;
  int ar_stall;
  int r_gap;
  int expect_ns;

  longint now;
  read_t  pending[int];
  int     errors;
  int     reads;
  int     peak;
  u64_t   log_addr[$];
  bit     log_on;

  initial begin
    lat_min = 60;
    lat_max = 140;
    ar_stall = 0;
    r_gap = 0;
    expect_ns = -1;
    errors = 0;
    reads = 0;
    peak = 0;
    log_on = 0;
    now = 0;
  end

  function automatic bit roll(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR walk memory: %s", now, msg);
  endfunction

  function automatic bit idle();
    return pending.size() == 0;
  endfunction

  // Reads issued before a cycle and not yet returned
  function automatic int pending_before(longint mark);
    int n;
    n = 0;
    foreach (pending[id]) if (pending[id].issued < mark) n++;
    return n;
  endfunction

  always @(posedge i_clk) now <= now + 1;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      pending.delete();
    end else begin
      logic valid;

      // Retire a returned read
      if (o_rvalid && i_rready) pending.delete(int'(o_rid));

      // Take a read and check its form
      if (i_arvalid && o_arready) begin
        read_t r;
        if (pending.exists(int'(i_arid))) fail($sformatf("ARID %0d reused while outstanding", i_arid));
        if (int'(i_arid) >= NUM_WALK) fail($sformatf("ARID %0d beyond %0d walk slots", i_arid, NUM_WALK));
        if (i_arlen != 0 || i_arsize != 3 || i_araddr[2:0] != 0)
          fail($sformatf("walk read %0h with ARLEN %0d ARSIZE %0d", i_araddr, i_arlen, i_arsize));
        if (i_arburst != 2'b01) fail($sformatf("walk read with ARBURST %0d", i_arburst));
        if (i_arprot[0] != 1'b1 || i_arprot[2] != 1'b0)
          fail($sformatf("walk read with ARPROT %03b", i_arprot));
        if (expect_ns >= 0 && i_arprot[1] != expect_ns[0])
          fail($sformatf("walk read with ARPROT[1] %0b, context NS %0d", i_arprot[1], expect_ns));
        r.sent = 0;
        r.issued = now;
        r.addr = u64_t'(i_araddr);
        r.due = now + longint'(lat_min + int'($urandom % (lat_max - lat_min + 1)));
        pending[int'(i_arid)] = r;
        reads++;
        if (log_on) log_addr.push_back(r.addr);
        if (pending.size() > peak) peak = pending.size();
      end

      // Return one due read, in any order
      valid = o_rvalid;
      if (o_rvalid && i_rready) valid = 1'b0;
      if (!valid && !roll(r_gap)) begin
        int due_ids[$];
        due_ids.delete();
        foreach (pending[id]) if (pending[id].due <= now && !pending[id].sent) due_ids.push_back(id);
        if (due_ids.size() != 0) begin
          int id;
          u64_t a;
          id = due_ids[$urandom % due_ids.size()];
          a = pending[id].addr;
          valid = 1'b1;
          o_rid <= 2'(id);
          o_rdata <= mem.peek(a);
          o_rresp <= mem.walk_err.exists(a >> 3) ? mem.walk_err[a >> 3] : 2'b00;
          o_rlast <= 1'b1;
          pending[id].sent = 1;
        end
      end
      o_rvalid <= valid;
      o_arready <= !roll(ar_stall);
    end
  end

endmodule

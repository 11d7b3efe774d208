// Home node port checker

module clb_hn_top_sva
  import clb_pkg::*;
  import clb_link_pkg::*;
  import clb_hn_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_IO = 2,
  parameter int NUM_CPU = 4,
  parameter int NUM_HT = 128,
  parameter int SF_SETS = 2048,
  localparam int STRB_W = DATA_W / 8,
  localparam int BEATS = LINE_W / DATA_W,
  localparam int FULL_SIZE = $clog2(DATA_W / 8),
  localparam int NUM_CHAN = 3 * (NUM_IO + NUM_CPU),
  localparam int COUNT_W = 6
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,

  // I/O ports
  input logic   [NUM_IO-1:0]                   i_io_txreq_valid,
  input logic   [NUM_IO-1:0]                   o_io_txreq_lcrd,
  input logic   [NUM_IO-1:0]                   i_io_txdat_valid,
  input logic   [NUM_IO-1:0]                   o_io_txdat_lcrd,
  input logic   [NUM_IO-1:0]                   i_io_txrsp_valid,
  input logic   [NUM_IO-1:0]                   o_io_txrsp_lcrd,
  input logic   [NUM_IO-1:0][RSP_LANES-1:0]    o_io_rxrsp_valid,
  input rxrsp_t [NUM_IO-1:0][RSP_LANES-1:0]    o_io_rxrsp,
  input logic   [NUM_IO-1:0][RSP_LANES-1:0]    i_io_rxrsp_lcrd,
  input logic   [NUM_IO-1:0]                   o_io_rxdat_valid,
  input rxdat_t [NUM_IO-1:0]                   o_io_rxdat,
  input logic   [NUM_IO-1:0]                   i_io_rxdat_lcrd,

  // Cache ports
  input logic   [NUM_CPU-1:0]                  i_cpu_txreq_valid,
  input logic   [NUM_CPU-1:0]                  o_cpu_txreq_lcrd,
  input logic   [NUM_CPU-1:0]                  i_cpu_txdat_valid,
  input logic   [NUM_CPU-1:0]                  o_cpu_txdat_lcrd,
  input logic   [NUM_CPU-1:0]                  i_cpu_txrsp_valid,
  input logic   [NUM_CPU-1:0]                  o_cpu_txrsp_lcrd,
  input logic   [NUM_CPU-1:0]                  o_cpu_rxrsp_valid,
  input chrsp_t [NUM_CPU-1:0]                  o_cpu_rxrsp,
  input logic   [NUM_CPU-1:0]                  i_cpu_rxrsp_lcrd,
  input logic   [NUM_CPU-1:0]                  o_cpu_rxdat_valid,
  input chdat_t [NUM_CPU-1:0]                  o_cpu_rxdat,
  input logic   [NUM_CPU-1:0]                  i_cpu_rxdat_lcrd,
  input logic   [NUM_CPU-1:0]                  o_cpu_rxsnp_valid,
  input csnp_t  [NUM_CPU-1:0]                  o_cpu_rxsnp,
  input logic   [NUM_CPU-1:0]                  i_cpu_rxsnp_lcrd,

  // Memory
  input logic                                  o_m_awvalid,
  input logic                                  i_m_awready,
  input logic [MEM_ID_W-1:0]                   o_m_awid,
  input logic [ADDR_W-1:0]                     o_m_awaddr,
  input logic [LEN_W-1:0]                      o_m_awlen,
  input logic [SIZE_W-1:0]                     o_m_awsize,
  input logic [BURST_W-1:0]                    o_m_awburst,
  input logic [PROT_W-1:0]                     o_m_awprot,
  input logic [MEM_USER_W-1:0]                 o_m_awuser,
  input logic                                  o_m_wvalid,
  input logic                                  i_m_wready,
  input logic [DATA_W-1:0]                     o_m_wdata,
  input logic [STRB_W-1:0]                     o_m_wstrb,
  input logic                                  o_m_wlast,
  input logic                                  o_m_bready,
  input logic                                  o_m_arvalid,
  input logic                                  i_m_arready,
  input logic [MEM_ID_W-1:0]                   o_m_arid,
  input logic [ADDR_W-1:0]                     o_m_araddr,
  input logic [LEN_W-1:0]                      o_m_arlen,
  input logic [SIZE_W-1:0]                     o_m_arsize,
  input logic [BURST_W-1:0]                    o_m_arburst,
  input logic [PROT_W-1:0]                     o_m_arprot,
  input logic [MEM_USER_W-1:0]                 o_m_aruser,
  input logic                                  o_m_rready,

  // APB
  input logic                                  i_psel,
  input logic                                  i_penable,
  input logic                                  i_pwrite,
  input logic [APB_ADDR_W-1:0]                 i_paddr,
  input logic                                  o_pready,
  input logic [APB_DATA_W-1:0]                 o_prdata,
  input logic                                  o_pslverr,

  input logic                                  o_irq
);

  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;

  // Cycles after the sweep's SF_SETS in which STATUS.SWEEP_DONE must be set
  localparam int SWEEP_SLACK = 4;

  // Channels are numbered three to a port, I/O ports first. The home hands out the credits of the
  // inbound channels (TXREQ, TXDAT, TXRSP). The partner hands out those of the outbound ones: two
  // RXRSP lanes and RXDAT on an I/O port, RXRSP, RXDAT and RXSNP on a cache port.
  function automatic int in_limit(int chan);
    int kind;
    kind = chan % 3;
    if (chan < 3 * NUM_IO) return (kind == 0) ? IO_TXREQ_CREDITS : (kind == 1) ? IO_TXDAT_CREDITS : IO_TXRSP_CREDITS;
    return (kind == 0) ? CPU_TXREQ_CREDITS : (kind == 1) ? CPU_TXDAT_CREDITS : CPU_TXRSP_CREDITS;
  endfunction

  function automatic string chan_name(int chan, bit inbound);
    string in_names[3] = '{"TXREQ", "TXDAT", "TXRSP"};
    string io_names[3] = '{"RXRSP lane 0", "RXRSP lane 1", "RXDAT"};
    string cpu_names[3] = '{"RXRSP", "RXDAT", "RXSNP"};
    if (chan < 3 * NUM_IO)
      return $sformatf("I/O port %0d %s", chan / 3, inbound ? in_names[chan % 3] : io_names[chan % 3]);
    return $sformatf("cache port %0d %s", (chan - 3 * NUM_IO) / 3,
                     inbound ? in_names[chan % 3] : cpu_names[chan % 3]);
  endfunction

  // Gather the credits and flits of every channel
  logic [NUM_CHAN-1:0] in_lcrd;
  logic [NUM_CHAN-1:0] in_flit;
  logic [NUM_CHAN-1:0] out_lcrd;
  logic [NUM_CHAN-1:0] out_flit;

  always_comb begin
    for (int p = 0; p < NUM_IO; p++) begin
      in_lcrd[3*p]    = o_io_txreq_lcrd[p];
      in_lcrd[3*p+1]  = o_io_txdat_lcrd[p];
      in_lcrd[3*p+2]  = o_io_txrsp_lcrd[p];
      in_flit[3*p]    = i_io_txreq_valid[p];
      in_flit[3*p+1]  = i_io_txdat_valid[p];
      in_flit[3*p+2]  = i_io_txrsp_valid[p];
      out_lcrd[3*p]   = i_io_rxrsp_lcrd[p][0];
      out_lcrd[3*p+1] = i_io_rxrsp_lcrd[p][1];
      out_lcrd[3*p+2] = i_io_rxdat_lcrd[p];
      out_flit[3*p]   = o_io_rxrsp_valid[p][0];
      out_flit[3*p+1] = o_io_rxrsp_valid[p][1];
      out_flit[3*p+2] = o_io_rxdat_valid[p];
    end
    for (int c = 0; c < NUM_CPU; c++) begin
      in_lcrd[3*(NUM_IO+c)]    = o_cpu_txreq_lcrd[c];
      in_lcrd[3*(NUM_IO+c)+1]  = o_cpu_txdat_lcrd[c];
      in_lcrd[3*(NUM_IO+c)+2]  = o_cpu_txrsp_lcrd[c];
      in_flit[3*(NUM_IO+c)]    = i_cpu_txreq_valid[c];
      in_flit[3*(NUM_IO+c)+1]  = i_cpu_txdat_valid[c];
      in_flit[3*(NUM_IO+c)+2]  = i_cpu_txrsp_valid[c];
      out_lcrd[3*(NUM_IO+c)]   = i_cpu_rxrsp_lcrd[c];
      out_lcrd[3*(NUM_IO+c)+1] = i_cpu_rxdat_lcrd[c];
      out_lcrd[3*(NUM_IO+c)+2] = i_cpu_rxsnp_lcrd[c];
      out_flit[3*(NUM_IO+c)]   = o_cpu_rxrsp_valid[c];
      out_flit[3*(NUM_IO+c)+1] = o_cpu_rxdat_valid[c];
      out_flit[3*(NUM_IO+c)+2] = o_cpu_rxsnp_valid[c];
    end
  end

  // Count the credits each sender holds. A credit can be spent from the cycle after its pulse.
  logic [COUNT_W-1:0] in_count_r [NUM_CHAN];
  logic [COUNT_W-1:0] out_count_r[NUM_CHAN];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_CHAN; k++) begin
      if (!i_rst_n) begin
        in_count_r[k]  <= '0;
        out_count_r[k] <= '0;
      end else begin
        in_count_r[k]  <= (in_count_r[k] == '0 && in_flit[k]) ? COUNT_W'(in_lcrd[k]) :
                          in_count_r[k] + COUNT_W'(in_lcrd[k]) - COUNT_W'(in_flit[k]);
        out_count_r[k] <= (out_count_r[k] == '0 && out_flit[k]) ? COUNT_W'(out_lcrd[k]) :
                          out_count_r[k] + COUNT_W'(out_lcrd[k]) - COUNT_W'(out_flit[k]);
      end
    end
  end

  // Everything the home drives to its partners and to memory
  logic home_active;
  logic partner_active;
  logic status_read;

  assign home_active = (in_lcrd != '0) || (out_flit != '0) || o_m_awvalid || o_m_wvalid || o_m_arvalid;
  assign partner_active = (in_flit != '0) || (out_lcrd != '0);
  assign status_read = i_psel && i_penable && o_pready && !i_pwrite && (i_paddr == REG_STATUS);

  // Cycles since the reset ended, credits handed out and the sweep seen done since then
  int   awake_r;
  logic credit_given_r;
  logic sweep_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r        <= 0;
      credit_given_r <= 1'b0;
      sweep_seen_r   <= 1'b0;
    end else begin
      if (awake_r < SF_SETS + SWEEP_SLACK) awake_r <= awake_r + 1;
      if (in_lcrd != '0) credit_given_r <= 1'b1;
      if (status_read && o_prdata[0]) sweep_seen_r <= 1'b1;
    end
  end

  // Beat order of read data on each port
  logic [NUM_IO-1:0][BEAT_NUM_W-1:0]  io_beat_r;
  logic [NUM_IO-1:0][TXN_ID_W-1:0]    io_txn_r;
  logic [NUM_CPU-1:0][BEAT_NUM_W-1:0] cpu_beat_r;
  logic [NUM_CPU-1:0][TXN_ID_W-1:0]   cpu_txn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      io_beat_r  <= '0;
      io_txn_r   <= '0;
      cpu_beat_r <= '0;
      cpu_txn_r  <= '0;
    end else begin
      for (int p = 0; p < NUM_IO; p++) begin
        if (o_io_rxdat_valid[p]) begin
          io_beat_r[p] <= o_io_rxdat[p].last ? '0 : o_io_rxdat[p].beat + 1'b1;
          io_txn_r[p]  <= o_io_rxdat[p].txn_id;
        end
      end
      for (int c = 0; c < NUM_CPU; c++) begin
        if (o_cpu_rxdat_valid[c]) begin
          cpu_beat_r[c] <= o_cpu_rxdat[c].last ? '0 : o_cpu_rxdat[c].beat + 1'b1;
          cpu_txn_r[c]  <= o_cpu_rxdat[c].txn_id;
        end
      end
    end
  end

  // W beats of the current burst
  int w_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_beat_r <= 0;
    else if (o_m_wvalid && i_m_wready) w_beat_r <= (w_beat_r == BEATS - 1) ? 0 : w_beat_r + 1;
  end

  // Credits on every channel
  for (genvar k = 0; k < NUM_CHAN; k++) begin : g_chan
    localparam int LIMIT = in_limit(k);

    in_flit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flit[k] |-> (in_count_r[k] != '0))
      else $error("%s flit without a credit from the home", chan_name(k, 1));
    in_limit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_lcrd[k] |-> ((int'(in_count_r[k]) + 1 - int'(in_flit[k])) <= LIMIT) &&
                     ((int'(in_count_r[k]) + 1 - int'(in_flit[k])) <= LCRD_MAX))
      else $error("home hands out more than %0d %s credits", LIMIT, chan_name(k, 1));
    out_flit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) out_flit[k] |-> (out_count_r[k] != '0))
      else $error("home sends on %s without a credit", chan_name(k, 0));
    out_limit_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_lcrd[k] |-> ((int'(out_count_r[k]) + 1 - int'(out_flit[k])) <= LCRD_MAX))
      else $error("partner hands out more than %0d %s credits", LCRD_MAX, chan_name(k, 0));
  end

  // Home outputs quiet in every reset cycle, the first included
  reset_home_a : assert property (@(posedge i_clk) !i_rst_n |-> !home_active && !o_m_bready && !o_m_rready)
    else $error("home hands out a credit, sends a flit or drives memory while in reset");
  reset_apb_a : assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
    else $error("PREADY high while the home is in reset");

  // Partners quiet once a reset edge has passed. The testbench partners clear their outputs at the
  // first reset edge, so they can still drive in the first reset cycle.
  reset_partner_a : assert property (@(posedge i_clk) (!i_rst_n ##1 !i_rst_n) |-> !partner_active)
    else $error("a partner sends a flit or a credit while the home is in reset");

  // Nothing until the snoop filter sweep ends
  sweep_time_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) (awake_r < SF_SETS) |-> !home_active)
    else $error("home active %0d cycles after reset, before a sweep of %0d sets can end", $sampled(awake_r), SF_SETS);
  sweep_done_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (status_read && (awake_r >= SF_SETS + SWEEP_SLACK)) |-> o_prdata[0])
    else $error("STATUS.SWEEP_DONE still 0 %0d cycles after reset", $sampled(awake_r));
  sweep_status_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (status_read && !o_prdata[0]) |-> (!credit_given_r && !sweep_seen_r))
    else $error("STATUS.SWEEP_DONE reads 0 after a credit was handed out or after it read 1");

  // Read data in beat order, one line at a time on each port
  for (genvar p = 0; p < NUM_IO; p++) begin : g_io_rxdat
    io_beat_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_io_rxdat_valid[p] |->
      (o_io_rxdat[p].beat == io_beat_r[p]) && ((io_beat_r[p] == '0) || (o_io_rxdat[p].txn_id == io_txn_r[p])))
      else $error("I/O port %0d RXDAT txn %02h beat %0d, expected beat %0d of txn %02h", p, o_io_rxdat[p].txn_id,
                  o_io_rxdat[p].beat, $sampled(io_beat_r[p]), $sampled(io_txn_r[p]));
    io_last_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_io_rxdat_valid[p] |->
      (o_io_rxdat[p].last == (int'(o_io_rxdat[p].beat) == BEATS - 1)))
      else $error("I/O port %0d RXDAT beat %0d with last %0b", p, o_io_rxdat[p].beat, o_io_rxdat[p].last);
  end

  for (genvar c = 0; c < NUM_CPU; c++) begin : g_cpu_rxdat
    cpu_beat_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpu_rxdat_valid[c] |->
      (o_cpu_rxdat[c].beat == cpu_beat_r[c]) &&
      ((cpu_beat_r[c] == '0) || (o_cpu_rxdat[c].txn_id == cpu_txn_r[c])))
      else $error("cache port %0d RXDAT txn %02h beat %0d, expected beat %0d of txn %02h", c,
                  o_cpu_rxdat[c].txn_id, o_cpu_rxdat[c].beat, $sampled(cpu_beat_r[c]), $sampled(cpu_txn_r[c]));
    cpu_last_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpu_rxdat_valid[c] |->
      (o_cpu_rxdat[c].last == (int'(o_cpu_rxdat[c].beat) == BEATS - 1)))
      else $error("cache port %0d RXDAT beat %0d with last %0b", c, o_cpu_rxdat[c].beat, o_cpu_rxdat[c].last);
  end

  // Memory channels hold while valid and not ready
  aw_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_m_awvalid && !i_m_awready) |=>
    o_m_awvalid && $stable({o_m_awid, o_m_awaddr, o_m_awlen, o_m_awsize, o_m_awburst, o_m_awprot, o_m_awuser}))
    else $error("AW dropped or changed while AWREADY was low");
  w_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_m_wvalid && !i_m_wready) |=>
    o_m_wvalid && $stable({o_m_wdata, o_m_wstrb, o_m_wlast}))
    else $error("W dropped or changed while WREADY was low");
  ar_stable_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_m_arvalid && !i_m_arready) |=>
    o_m_arvalid && $stable({o_m_arid, o_m_araddr, o_m_arlen, o_m_arsize, o_m_arburst, o_m_arprot, o_m_aruser}))
    else $error("AR dropped or changed while ARREADY was low");

  // Tracker numbers as memory IDs and I/O dbids
  ar_id_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_arvalid |-> (int'(o_m_arid) < NUM_HT))
    else $error("ARID %0d is not a tracker number", o_m_arid);
  aw_id_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_awvalid |-> (int'(o_m_awid) < NUM_HT))
    else $error("AWID %0d is not a tracker number", o_m_awid);

  for (genvar p = 0; p < NUM_IO; p++) begin : g_io_rxrsp
    for (genvar lane = 0; lane < RSP_LANES; lane++) begin : g_lane
      io_dbid_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_io_rxrsp_valid[p][lane] |->
        (int'(o_io_rxrsp[p][lane].dbid) < NUM_HT))
        else $error("I/O port %0d lane %0d response with dbid %0d, not a tracker number", p, lane,
                    o_io_rxrsp[p][lane].dbid);
    end
  end

  // One aligned line per burst
  ar_line_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_arvalid |->
    (int'(o_m_arlen) == BEATS - 1) && (int'(o_m_arsize) == FULL_SIZE) && (o_m_arburst == BURST_INCR) &&
    (o_m_araddr[LINE_OFS_W-1:0] == '0))
    else $error("AR of %0d beats, size %0d, burst %0d at %010h is not one line", o_m_arlen + 1, o_m_arsize,
                o_m_arburst, o_m_araddr);
  aw_line_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_awvalid |->
    (int'(o_m_awlen) == BEATS - 1) && (int'(o_m_awsize) == FULL_SIZE) && (o_m_awburst == BURST_INCR) &&
    (o_m_awaddr[LINE_OFS_W-1:0] == '0))
    else $error("AW of %0d beats, size %0d, burst %0d at %010h is not one line", o_m_awlen + 1, o_m_awsize,
                o_m_awburst, o_m_awaddr);
  wlast_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_wvalid |->
    (o_m_wlast == (w_beat_r == BEATS - 1)))
    else $error("WLAST %0b on beat %0d of a %0d-beat burst", o_m_wlast, $sampled(w_beat_r), BEATS);

  // Known valids, credits and readys, and known headers with their valids
  known_control_a : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({in_lcrd, out_flit, o_m_awvalid, o_m_wvalid, o_m_bready, o_m_arvalid, o_m_rready, o_pready, o_irq}))
    else $error("unknown valid, credit or ready at the home's outputs");
  known_aw_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_awvalid |->
    !$isunknown({o_m_awid, o_m_awaddr, o_m_awlen, o_m_awsize, o_m_awburst, o_m_awprot, o_m_awuser}))
    else $error("unknown AW field with AWVALID");
  known_w_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_wvalid |->
    !$isunknown({o_m_wstrb, o_m_wlast}))
    else $error("unknown WSTRB or WLAST with WVALID");
  known_ar_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_arvalid |->
    !$isunknown({o_m_arid, o_m_araddr, o_m_arlen, o_m_arsize, o_m_arburst, o_m_arprot, o_m_aruser}))
    else $error("unknown AR field with ARVALID");
  known_apb_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable && o_pready) |->
    !$isunknown({o_pslverr, i_pwrite ? '0 : o_prdata}))
    else $error("unknown PSLVERR or read data in an APB access");

  for (genvar p = 0; p < NUM_IO; p++) begin : g_io_known
    for (genvar lane = 0; lane < RSP_LANES; lane++) begin : g_lane
      rxrsp_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_io_rxrsp_valid[p][lane] |->
        !$isunknown(o_io_rxrsp[p][lane]))
        else $error("unknown RXRSP flit on I/O port %0d lane %0d", p, lane);
    end
    rxdat_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_io_rxdat_valid[p] |->
      !$isunknown(o_io_rxdat[p]))
      else $error("unknown RXDAT header on I/O port %0d", p);
  end

  for (genvar c = 0; c < NUM_CPU; c++) begin : g_cpu_known
    rxrsp_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpu_rxrsp_valid[c] |->
      !$isunknown(o_cpu_rxrsp[c]))
      else $error("unknown RXRSP flit on cache port %0d", c);
    rxdat_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpu_rxdat_valid[c] |->
      !$isunknown(o_cpu_rxdat[c]))
      else $error("unknown RXDAT header on cache port %0d", c);
    rxsnp_known_a : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpu_rxsnp_valid[c] |->
      !$isunknown(o_cpu_rxsnp[c]))
      else $error("unknown RXSNP flit on cache port %0d", c);
  end

endmodule

bind clb_hn_top clb_hn_top_sva #(
  .DATA_W  (DATA_W),
  .NUM_IO  (NUM_IO),
  .NUM_CPU (NUM_CPU),
  .NUM_HT  (NUM_HT),
  .SF_SETS (SF_SETS)
) u_hn_top_sva (.*);

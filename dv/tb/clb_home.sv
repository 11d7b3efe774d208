// Behavioral home node

`timescale 1ns / 1ps

module clb_home
  import clb_pkg::*;
  import clb_link_pkg::*;
#(
  parameter int DATA_W = 256,
  parameter int NUM_TRACKERS = 16,
  parameter int NUM_RD = (DATA_W == 128) ? 48 : 96,
  parameter int NUM_WR = (DATA_W == 128) ? 32 : 64,
  localparam int STRB_W = DATA_W / 8,
  localparam int BEATS = LINE_W / DATA_W
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // TXREQ
  input  logic                   i_txreq_valid,
  input  txreq_t                 i_txreq,
  output logic                   o_txreq_lcrd,

  // TXDAT
  input  logic                   i_txdat_valid,
  input  txdat_t                 i_txdat,
  input  logic [DATA_W-1:0]      i_txdat_data,
  input  logic [STRB_W-1:0]      i_txdat_be,
  output logic                   o_txdat_lcrd,

  // TXRSP
  input  logic                   i_txrsp_valid,
  input  txrsp_t                 i_txrsp,
  output logic                   o_txrsp_lcrd,

  // RXRSP
  output logic [RSP_LANES-1:0]   o_rxrsp_valid,
  output rxrsp_t [RSP_LANES-1:0] o_rxrsp,
  input  logic [RSP_LANES-1:0]   i_rxrsp_lcrd,

  // RXDAT
  output logic                   o_rxdat_valid,
  output rxdat_t                 o_rxdat,
  output logic [DATA_W-1:0]      o_rxdat_data,
  input  logic                   i_rxdat_lcrd
);

  localparam int MAX_TRACKERS = 256;
  localparam int NUM_DBIDS = 1 << DBID_W;
  localparam logic [1:0] CH_REQ = 2'd0;
  localparam logic [1:0] CH_DAT = 2'd1;
  localparam logic [1:0] CH_RSP = 2'd2;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  typedef enum int {
    TRK_FREE,
    TRK_RESERVED,
    TRK_RD_HOLD,
    TRK_RD_WAIT,
    TRK_RD_READY,
    TRK_WR_HOLD,
    TRK_WR_WAIT,
    TRK_WR_GRANTING,
    TRK_WR_DATA,
    TRK_WR_COMPING,
    TRK_WR_ACK
  } trk_state_e;

  typedef struct {
    trk_state_e              state;
    txreq_t                  req;
    longint                  req_cycle;
    longint                  arrival;
    longint                  due;
    logic [DBID_W-1:0]       dbid;
    int                      beats;
    logic [LINE_W-1:0]       data;
    logic [LINE_STRB_W-1:0]  be;
    bit                      err;
    longint                  comp_cycle;
  } tracker_t;

  typedef struct {
    rxrsp_t rsp;
    longint due;
    int     owed_id;
    int     trk;
    bit     held;
  } pend_rsp_t;

  typedef struct {
    int         id;
    req_class_e cls;
    bit         retry_sent;
    longint     retry_cycle;
    int         trk;
    longint     reserve_cycle;
    bit         grant_queued;
    int         credit_delay;
  } owed_t;

  // Log records
  typedef struct {
    longint                 cycle;
    line_t                  line;
    logic [LINE_STRB_W-1:0] be;
    logic [LINE_W-1:0]      data;
    logic [TXN_ID_W-1:0]    txn_id;
    req_op_e                opcode;
    logic [TAG_W-1:0]       tag;
    logic [MASTER_W-1:0]    master;
    logic                   non_secure;
    logic                   err;
  } ack_rec_t;

  typedef struct {
    longint                 cycle;
    req_op_e                op;
    logic [TXN_ID_W-1:0]    txn_id;
    line_t                  line;
    logic [TAG_W-1:0]       tag;
    logic [MASTER_W-1:0]    master;
    logic                   non_secure;
    logic                   allow_retry;
    bit                     retried;
  } req_rec_t;

  typedef struct {
    longint                 cycle;
    line_t                  line;
    logic [TXN_ID_W-1:0]    txn_id;
    req_op_e                op;
    logic [TAG_W-1:0]       tag;
    logic [MASTER_W-1:0]    master;
    logic                   non_secure;
    logic                   err;
    logic [LINE_W-1:0]      data;
  } read_rec_t;

  typedef struct {
    longint                 cycle;
    line_t                  line;
    logic [TXN_ID_W-1:0]    txn_id;
    logic [DBID_W-1:0]      dbid;
  } grant_rec_t;

  typedef struct {
    longint                 cycle;
    rxrsp_t                 rsp;
    int                     lane;
    bit                     injected;
  } rsp_rec_t;

  typedef struct {
    line_t line;
    int    count;
    int    credit_delay;
  } forced_retry_t;

  typedef struct {
    longint            sample_edge;
    bit                is_dat;
    rxrsp_t            rsp;
    rxdat_t            hdr;
    logic [DATA_W-1:0] data;
  } forged_t;

  typedef struct {
    longint              sample_edge;
    logic [TXN_ID_W-1:0] txn_id;
    int                  beat;
    bit                  last;
    bit                  forged;
  } rxdat_rec_t;

  typedef struct {
    longint            sample_edge;
    logic [DBID_W-1:0] dbid;
    int                beat;
    bit                last;
  } txdat_rec_t;

  typedef struct {
    longint            sample_edge;
    logic [DBID_W-1:0] dbid;
  } txrsp_rec_t;

  // Settings
  int        num_trackers = NUM_TRACKERS;
  int        grant_min = 10;
  int        grant_max = 40;
  int        comp_min = 2;
  int        comp_max = 10;
  int        retry_pct = 0;
  int        retry_min = 4;
  int        retry_max = 12;
  int        credit_min = 8;
  int        credit_max = 24;
  int        credit_cfg[3] = '{8, 8, 8};
  bit        err_en[2];
  logic [ADDR_W-1:0] err_lo[2];
  logic [ADDR_W-1:0] err_hi[2];
  bit        verbose;
  bit        read_retry_pairs;
  forced_retry_t forced_q[$];
  bit        rsp_credit_on_empty;
  int        rsp_credit_delay;
  int        comp_batch;
  int        comp_hold_max;
  int        req_credit_min;
  int        req_credit_max;

  // Logs
  ack_rec_t   ack_log[$];
  req_rec_t   req_log[$];
  read_rec_t  read_log[$];
  grant_rec_t grant_log[$];
  rsp_rec_t   rsp_log[$];

  // State
  longint        cycle;
  longint        arrival_seq;
  int            error_count;
  tracker_t      trk[MAX_TRACKERS];
  int            dbid_trk[NUM_DBIDS];
  int            dbid_next;
  pend_rsp_t     rsp_q[$];
  owed_t         owed_q[$];
  int            owed_next_id;
  int            resv_pool[2][$];
  int            retried_rd[$];
  bit            retried_txn[1 << TXN_ID_W];
  int            retried_line_wr[line_t];
  int            lock_owner[line_t];
  logic [LINE_W-1:0] mem[line_t];
  int            rd_ready[$];
  int            rd_cur;
  int            rd_beat;
  int            rd_pair;
  bit            rd_turn;
  int            interleave_left;
  int            dat_cur_dbid;
  int            tx_out[3];
  bit            tx_fresh[3];
  longint        req_credit_due[$];
  int            rx_rsp_crd[RSP_LANES];
  int            rx_dat_crd;
  int            rsp_empty_cycles;
  int            stat_retries;
  int            stat_forced_full;
  int            stat_dual_rsp;
  int            stat_read_retry_pairs;
  int            stat_comp_batches;
  int            stat_resends[2];

  // CreditGrants whose re-send has not arrived, by the cycle in which the bridge sampled them
  longint        grant_open[2][$];
  int            resend_early[2];

  // Injected responses, sent outside the bookkeeping of the home
  rxrsp_t        inject_q[$];
  longint        inject_queued;
  longint        inject_sent;
  logic [RSP_LANES-1:0] rxrsp_injected;

  // Read Retry placed against the first data flit of a line, outside the bookkeeping of the home
  bit            data_retry_armed;
  line_t         data_retry_line;
  int            data_retry_offset;
  longint        data_retry_due;
  longint        data_retry_sent;
  rxrsp_t        data_retry_pending;
  // Forged flits, each driven so that the bridge samples it at a chosen edge, and TXREQ credits
  // given at chosen edges. Edges are numbered by the cycle count of the home.
  forged_t       forged_q[$];
  longint        req_credit_edges[$];
  logic          rxdat_injected;
  rxdat_rec_t    rxdat_log[$];
  txdat_rec_t    txdat_log[$];
  txrsp_rec_t    txrsp_log[$];

  // Settings API
  function automatic void set_trackers(int n);
    if (n < 1 || n > MAX_TRACKERS) begin
      $display("[home] set_trackers(%0d) out of range, keeping %0d", n, num_trackers);
      error_count++;
      return;
    end
    num_trackers = n;
  endfunction

  function automatic void set_grant_latency(int min, int max);
    grant_min = (min < 1) ? 1 : min;
    grant_max = (max < grant_min) ? grant_min : max;
  endfunction

  function automatic void set_comp_latency(int min, int max);
    comp_min = (min < 0) ? 0 : min;
    comp_max = (max < comp_min) ? comp_min : max;
  endfunction

  function automatic void set_retry(int percent, int retry_lo, int retry_hi, int credit_lo,
                                    int credit_hi);
    retry_pct = percent;
    retry_min = (retry_lo < 1) ? 1 : retry_lo;
    retry_max = (retry_hi < retry_min) ? retry_min : retry_hi;
    credit_min = (credit_lo < 1) ? 1 : credit_lo;
    credit_max = (credit_hi < credit_min) ? credit_min : credit_hi;
  endfunction

  function automatic void set_credits(int txreq, int txdat, int txrsp);
    credit_cfg[CH_REQ] = (txreq > LCRD_MAX) ? LCRD_MAX : txreq;
    credit_cfg[CH_DAT] = (txdat > LCRD_MAX) ? LCRD_MAX : txdat;
    credit_cfg[CH_RSP] = (txrsp > LCRD_MAX) ? LCRD_MAX : txrsp;
  endfunction

  function automatic void set_error_range(bit is_write, bit [ADDR_W-1:0] lo, bit [ADDR_W-1:0] hi);
    err_en[is_write] = (hi > lo);
    err_lo[is_write] = lo;
    err_hi[is_write] = hi;
  endfunction

  // Retry the next count first requests to the line of addr, with a CreditGrant delay of its own
  function automatic void force_retry(bit [ADDR_W-1:0] addr, int count, int credit_delay);
    forced_retry_t entry;
    entry.line = line_t'(addr >> LINE_OFS_W);
    entry.count = count;
    entry.credit_delay = credit_delay;
    forced_q.push_back(entry);
  endfunction

  // Send the flits of the next two ready reads alternately, which breaks the link protocol
  function automatic void interleave_reads(int pairs);
    interleave_left = pairs;
  endfunction

  // Let two read Retries share a cycle, the older on lane 0, as the interface allows
  function automatic void set_read_retry_pairs(bit on);
    read_retry_pairs = on;
  endfunction

  // Return a TXRSP credit only while the bridge holds none, delay cycles after it spent its last one
  function automatic void set_txrsp_credit_on_empty(bit on, int delay);
    rsp_credit_on_empty = on;
    rsp_credit_delay = (delay < 0) ? 0 : delay;
  endfunction

  // Hold Comps until count of them are ready, then send them all in consecutive cycles. A Comp held
  // for hold_max cycles is sent alone, so that a short tail of writes still completes.
  function automatic void set_comp_batch(int count, int hold_max);
    comp_batch = (count < 2) ? 0 : count;
    comp_hold_max = (hold_max < 1) ? 1 : hold_max;
  endfunction

  // Return each TXREQ credit min to max cycles after the request that spent it
  function automatic void set_txreq_credit_delay(int min, int max);
    req_credit_min = (min < 0) ? 0 : min;
    req_credit_max = (max < req_credit_min) ? req_credit_min : max;
  endfunction

  function automatic void set_verbose(bit on);
    verbose = on;
  endfunction

  // Send one response that the bridge does not expect and wait until it is on the link. No tracker or
  // owed credit is attached, so the checks of the home never see it.
  task automatic inject_rsp(input rsp_kind_e kind, input req_class_e cls, input logic [TXN_ID_W-1:0] txn_id,
                            input logic [DBID_W-1:0] dbid, input bit err);
    rxrsp_t flit;
    longint ticket;
    flit.kind = kind;
    flit.cls = cls;
    flit.txn_id = txn_id;
    flit.dbid = dbid;
    flit.err = err;
    ticket = inject_queued++;
    inject_q.push_back(flit);
    while (inject_sent <= ticket) @(posedge i_clk);
  endtask

  // Send a Retry of class read for the read of addr's line, offset cycles after the home sends that
  // line's first data flit (0 for the same cycle). It takes a lane that the cycle's own responses leave
  // free and spends only a link credit, like an injected response. When no lane is free at the chosen
  // cycle it goes out in the first cycle that has one, and data_retry_sent tells the test when.
  function automatic void retry_after_data(bit [ADDR_W-1:0] addr, int offset);
    data_retry_armed = 1'b1;
    data_retry_line = line_t'(addr >> LINE_OFS_W);
    data_retry_offset = (offset < 0) ? 0 : offset;
    data_retry_due = -1;
    data_retry_sent = -1;
  endfunction

  // Drive a response outside the bookkeeping of the home so that the bridge samples it at sample_edge. The
  // flit takes a lane that holds a credit, and a missed edge counts as an error of the home.
  function automatic void forge_rsp(input longint sample_edge, input rsp_kind_e kind, input req_class_e cls,
                                    input logic [TXN_ID_W-1:0] txn_id, input logic [DBID_W-1:0] dbid,
                                    input bit err);
    forged_t entry;
    entry = '{default: '0};
    entry.sample_edge = sample_edge;
    entry.rsp.kind = kind;
    entry.rsp.cls = cls;
    entry.rsp.txn_id = txn_id;
    entry.rsp.dbid = dbid;
    entry.rsp.err = err;
    forged_q.push_back(entry);
  endfunction

  // Drive one read data flit outside the bookkeeping of the home so that the bridge samples it at sample_edge.
  // The home's own flit of that cycle waits one cycle.
  function automatic void forge_dat(input longint sample_edge, input logic [TXN_ID_W-1:0] txn_id, input int beat,
                                    input bit last, input logic [DATA_W-1:0] data);
    forged_t entry;
    entry = '{default: '0};
    entry.sample_edge = sample_edge;
    entry.is_dat = 1'b1;
    entry.hdr.txn_id = txn_id;
    entry.hdr.beat = BEAT_NUM_W'(beat);
    entry.hdr.last = last;
    entry.data = data;
    forged_q.push_back(entry);
  endfunction

  // Return one TXREQ credit whose pulse the bridge samples at sample_edge, beside those of set_credits
  function automatic void give_txreq_credit(input longint sample_edge);
    req_credit_edges.push_back(sample_edge);
  endfunction

  // Record a TXRSP or TXDAT flit at the edge that samples it, and a RXDAT flit at the edge at which the
  // bridge samples it
  function automatic void log_txrsp(input txrsp_t flit);
    txrsp_rec_t rec;
    rec.sample_edge = cycle;
    rec.dbid = flit.dbid;
    txrsp_log.push_back(rec);
  endfunction

  function automatic void log_txdat(input txdat_t hdr);
    txdat_rec_t rec;
    rec.sample_edge = cycle;
    rec.dbid = hdr.dbid;
    rec.beat = int'(hdr.beat);
    rec.last = hdr.last;
    txdat_log.push_back(rec);
  endfunction

  function automatic void log_rxdat(input rxdat_t hdr, input bit forged);
    rxdat_rec_t rec;
    rec.sample_edge = cycle + 1;
    rec.txn_id = hdr.txn_id;
    rec.beat = int'(hdr.beat);
    rec.last = hdr.last;
    rec.forged = forged;
    rxdat_log.push_back(rec);
  endfunction

  // Take the forged flit of one kind due at the coming edge, and report those whose edge has passed
  function automatic bit take_forged(input bit is_dat, output forged_t entry);
    for (int i = 0; i < forged_q.size(); i++) begin
      if (forged_q[i].is_dat != is_dat) continue;
      if (forged_q[i].sample_edge <= cycle) begin
        fail($sformatf("forged %s for edge %0d not driven in time", is_dat ? "RXDAT flit" : "response",
                       forged_q[i].sample_edge));
        forged_q.delete(i);
        i--;
      end else if (forged_q[i].sample_edge == cycle + 1) begin
        entry = forged_q[i];
        forged_q.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // Memory API
  function automatic logic [7:0] init_byte(logic [ADDR_W-1:0] addr);
    logic [7:0] sum;
    sum = addr[7:0] + 8'd3 * addr[15:8] + 8'd5 * addr[23:16] + 8'd7 * addr[31:24] + 8'd11 * addr[39:32] +
          8'h5A;
    return sum;
  endfunction

  function automatic logic [LINE_W-1:0] line_read(line_t line);
    logic [LINE_W-1:0] value;
    if (mem.exists(line)) return mem[line];
    for (int b = 0; b < LINE_BYTES; b++) value[8*b+:8] = init_byte({line, 6'(b)});
    return value;
  endfunction

  function automatic logic [7:0] mem_peek(bit [ADDR_W-1:0] addr);
    logic [LINE_W-1:0] value;
    value = line_read(addr[ADDR_W-1:LINE_OFS_W]);
    return value[8*addr[LINE_OFS_W-1:0]+:8];
  endfunction

  function automatic void mem_poke(bit [ADDR_W-1:0] addr, bit [7:0] value);
    logic [LINE_W-1:0] line_data;
    line_data = line_read(addr[ADDR_W-1:LINE_OFS_W]);
    line_data[8*addr[LINE_OFS_W-1:0]+:8] = value;
    mem[addr[ADDR_W-1:LINE_OFS_W]] = line_data;
  endfunction

  // Status API
  function automatic int errors();
    return error_count;
  endfunction

  function automatic bit idle();
    for (int t = 0; t < MAX_TRACKERS; t++) if (trk[t].state != TRK_FREE) return 0;
    return (rsp_q.size() == 0) && (owed_q.size() == 0) && (rd_cur < 0);
  endfunction

  function automatic int busy_trackers();
    int n = 0;
    for (int t = 0; t < MAX_TRACKERS; t++) if (trk[t].state != TRK_FREE) n++;
    return n;
  endfunction

  function automatic void dump();
    for (int t = 0; t < MAX_TRACKERS; t++) begin
      if (trk[t].state != TRK_FREE)
        $display("[home]   tracker %0d %s txn 0x%02h line 0x%09h op %0d ar %0b dbid 0x%02h beats %0d",
                 t, trk[t].state.name(), trk[t].req.txn_id, trk[t].req.line, trk[t].req.op,
                 trk[t].req.allow_retry, trk[t].dbid, trk[t].beats);
    end
    foreach (owed_q[i])
      $display("[home]   owed credit class %0d tracker %0d retry sent %0b", owed_q[i].cls, owed_q[i].trk,
               owed_q[i].retry_sent);
    foreach (rsp_q[i])
      $display("[home]   queued %s txn 0x%02h due %0d", rsp_q[i].rsp.kind.name(), rsp_q[i].rsp.txn_id,
               rsp_q[i].due);
    $display("[home]   link credits held: rxrsp %0d/%0d rxdat %0d, given: txreq %0d txdat %0d txrsp %0d",
             rx_rsp_crd[0], rx_rsp_crd[1], rx_dat_crd, tx_out[CH_REQ], tx_out[CH_DAT], tx_out[CH_RSP]);
  endfunction

  function automatic void report();
    $display("[home] cycle %0d: %0d requests, %0d retries (%0d with no free tracker), %0d acks, %0d reads, %0d dual-lane cycles, %0d errors",
             cycle, req_log.size(), stat_retries, stat_forced_full, ack_log.size(), read_log.size(),
             stat_dual_rsp, error_count);
  endfunction

  // Helpers
  function automatic void fail(string msg);
    error_count++;
    $display("[home] ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int urange(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit in_error_range(bit is_write, line_t line);
    logic [ADDR_W-1:0] addr;
    addr = {line, {LINE_OFS_W{1'b0}}};
    return err_en[is_write] && (addr >= err_lo[is_write]) && (addr < err_hi[is_write]);
  endfunction

  function automatic int free_tracker();
    for (int t = 0; t < num_trackers; t++) if (trk[t].state == TRK_FREE) return t;
    return -1;
  endfunction

  function automatic bit owed_waiting();
    foreach (owed_q[i]) if (owed_q[i].trk < 0) return 1;
    return 0;
  endfunction

  function automatic int alloc_dbid();
    for (int n = 0; n < NUM_DBIDS; n++) begin
      int d;
      d = (dbid_next + n) % NUM_DBIDS;
      if (dbid_trk[d] < 0) begin
        dbid_next = (d + 37) % NUM_DBIDS;
        return d;
      end
    end
    return -1;
  endfunction

  function automatic void push_rsp(rsp_kind_e kind, req_class_e cls, logic [TXN_ID_W-1:0] txn_id,
                                   logic [DBID_W-1:0] dbid, logic err, longint due, int owed_id,
                                   int t);
    pend_rsp_t entry;
    entry.rsp.kind = kind;
    entry.rsp.cls = cls;
    entry.rsp.txn_id = txn_id;
    entry.rsp.dbid = dbid;
    entry.rsp.err = err;
    entry.due = due;
    entry.owed_id = owed_id;
    entry.trk = t;
    entry.held = 0;
    rsp_q.push_back(entry);
  endfunction

  function automatic void reset_state();
    foreach (trk[t]) begin
      trk[t].state = TRK_FREE;
      trk[t].beats = 0;
    end
    foreach (dbid_trk[d]) dbid_trk[d] = -1;
    foreach (retried_txn[i]) retried_txn[i] = 0;
    rsp_q.delete();
    owed_q.delete();
    resv_pool[0].delete();
    resv_pool[1].delete();
    retried_rd.delete();
    retried_line_wr.delete();
    lock_owner.delete();
    rd_ready.delete();
    rd_cur = -1;
    rd_beat = 0;
    rd_pair = -1;
    rd_turn = 0;
    interleave_left = 0;
    dat_cur_dbid = -1;
    tx_out = '{0, 0, 0};
    tx_fresh = '{0, 0, 0};
    req_credit_due.delete();
    grant_open[0].delete();
    grant_open[1].delete();
    resend_early = '{0, 0};
    rx_rsp_crd = '{0, 0};
    rx_dat_crd = 0;
    rsp_empty_cycles = 0;
    inject_q.delete();
    inject_sent = inject_queued;
    data_retry_armed = 1'b0;
    forged_q.delete();
    req_credit_edges.delete();
  endfunction

  // Start a read or write once its line is free
  function automatic void start_request(int t, bit delayed);
    longint due;
    due = trk[t].req_cycle + longint'(urange(grant_min, grant_max));
    if (delayed && due < cycle + 1) due = cycle + longint'(urange(1, 4));
    trk[t].due = due;
    if (op_is_write(trk[t].req.op)) begin
      lock_owner[trk[t].req.line] = t;
      trk[t].state = TRK_WR_WAIT;
    end else begin
      trk[t].data = line_read(trk[t].req.line);
      trk[t].err = in_error_range(0, trk[t].req.line);
      trk[t].state = TRK_RD_WAIT;
    end
  endfunction

  function automatic void accept_request(int t, txreq_t req);
    trk[t].req = req;
    trk[t].req_cycle = cycle;
    trk[t].arrival = arrival_seq++;
    trk[t].beats = 0;
    trk[t].be = '0;
    trk[t].data = '0;
    trk[t].err = 0;
    if (lock_owner.exists(req.line)) begin
      trk[t].state = op_is_write(req.op) ? TRK_WR_HOLD : TRK_RD_HOLD;
    end else begin
      start_request(t, 0);
    end
  endfunction

  // Pass the line to its waiters in arrival order, reads first until a write takes the lock
  function automatic void release_line(line_t line);
    lock_owner.delete(line);
    forever begin
      int pick = -1;
      for (int t = 0; t < MAX_TRACKERS; t++) begin
        if ((trk[t].state == TRK_WR_HOLD || trk[t].state == TRK_RD_HOLD) && trk[t].req.line == line) begin
          if (pick < 0 || trk[t].arrival < trk[pick].arrival) pick = t;
        end
      end
      if (pick < 0) return;
      start_request(pick, 1);
      if (op_is_write(trk[pick].req.op)) return;
    end
  endfunction

  // A credit returned in the last cycle cannot yet cover a flit seen now
  function automatic void take_credit(logic [1:0] channel, string name);
    if (tx_out[channel] - int'(tx_fresh[channel]) <= 0) fail({name, " flit without a credit"});
    if (tx_out[channel] > 0) tx_out[channel]--;
  endfunction

  // Check and take one request flit
  function automatic void take_request(txreq_t req);
    req_rec_t rec;
    bit is_write;
    bit retry;
    int index;
    int t;
    req_class_e cls;
    string txt;

    is_write = op_is_write(req.op);
    cls = is_write ? CLASS_WRITE : CLASS_READ;
    index = int'(req.txn_id[TXN_IDX_W-1:0]);
    txt = $sformatf("op %0d txn 0x%02h line 0x%09h ar %0b", req.op, req.txn_id, req.line,
                    req.allow_retry);

    // Check fields
    if (req.op == OP_NONE || req.op > OP_WRITE_NO_SNOOP) fail({"bad opcode: ", txt});
    if (req.txn_id[TXN_ID_W-1] != is_write) fail({"txn_id write bit does not match opcode: ", txt});
    if (is_write && index >= NUM_WR) fail({"write index out of range: ", txt});
    if (!is_write && index >= NUM_RD) fail({"read index out of range: ", txt});
    for (int k = 0; k < MAX_TRACKERS; k++) begin
      if (trk[k].state != TRK_FREE && trk[k].state != TRK_RESERVED && trk[k].req.txn_id == req.txn_id)
        fail({"txn_id already in use at the home: ", txt});
    end
    if (req.allow_retry && retried_txn[req.txn_id]) fail({"txn_id re-sent with allow-retry set: ", txt});
    check_resend_order(req, cls, txt);
    if (is_write && req.allow_retry && retried_line_wr.exists(req.line))
      fail({"write sent while an older write to its line waits for its grant: ", txt});

    retry = 0;
    t = -1;
    if (req.allow_retry) begin
      int credit_delay;
      credit_delay = -1;

      // Retry when no tracker is left after the owed credits, at random, or when forced
      t = free_tracker();
      if (owed_waiting() || t < 0) begin
        retry = 1;
        stat_forced_full++;
      end else if (urange(0, 99) < retry_pct) begin
        retry = 1;
      end else begin
        foreach (forced_q[i]) begin
          if (forced_q[i].line == req.line && forced_q[i].count > 0) begin
            retry = 1;
            credit_delay = forced_q[i].credit_delay;
            forced_q[i].count--;
            break;
          end
        end
      end
      if (retry) new_retry(req.line, req.txn_id, cls, credit_delay);
    end else begin
      // Re-sent request uses a granted credit of its class
      if (!retried_txn[req.txn_id]) fail({"allow-retry clear on a request never retried: ", txt});
      retried_txn[req.txn_id] = 0;
      if (!is_write) begin
        if (retried_rd.size() == 0 || retried_rd[0] != int'(req.txn_id))
          fail($sformatf("read credit not used by the read retried first (expected txn 0x%02h): %s",
                         (retried_rd.size() > 0) ? retried_rd[0] : 0, txt));
        foreach (retried_rd[i]) if (retried_rd[i] == int'(req.txn_id)) begin
          retried_rd.delete(i);
          break;
        end
      end
      if (resv_pool[cls].size() == 0) begin
        fail({"allow-retry clear without an owed credit of its class: ", txt});
        t = free_tracker();
      end else begin
        t = resv_pool[cls].pop_front();
      end
    end

    rec.cycle = cycle;
    rec.op = req.op;
    rec.txn_id = req.txn_id;
    rec.line = req.line;
    rec.tag = req.tag;
    rec.master = req.master;
    rec.non_secure = req.non_secure;
    rec.allow_retry = req.allow_retry;
    rec.retried = retry;
    req_log.push_back(rec);
    if (verbose) $display("[home] %0d req %s%s", cycle, txt, retry ? " retried" : "");

    if (retry) return;
    if (t < 0) begin
      fail({"no tracker for a request that cannot be retried: ", txt});
      return;
    end
    accept_request(t, req);
  endfunction

  // Re-send order after a CreditGrant
  // From RESEND_LEAD cycles after the bridge samples a CreditGrant, no new request may pass the
  // re-send that the grant pays for. A re-send ahead of its grant is reported as having no owed
  // credit, and that grant then opens nothing here.
  localparam int RESEND_LEAD = 3;

  function automatic void check_resend_order(txreq_t req, req_class_e cls, string txt);
    if (!req.allow_retry) begin
      stat_resends[cls]++;
      if (grant_open[cls].size() > 0) void'(grant_open[cls].pop_front());
      else resend_early[cls]++;
      return;
    end
    for (int c = 0; c < 2; c++) begin
      if (grant_open[c].size() > 0 && grant_open[c][0] + RESEND_LEAD <= cycle) begin
        error_count++;
        $error("[home] cycle %0d: new request %s went out %0d cycles after the %s CreditGrant of cycle %0d, ahead of its re-send",
               cycle, txt, cycle - grant_open[c][0], (c == 1) ? "write" : "read", grant_open[c][0]);
      end
    end
  endfunction

  // Queue a Retry in request order of its class and open an owed credit
  function automatic void new_retry(line_t line, logic [TXN_ID_W-1:0] txn_id, req_class_e cls,
                                    int credit_delay);
    owed_t owed;
    longint due;
    bit is_write;
    is_write = (cls == CLASS_WRITE);
    due = cycle + longint'(urange(retry_min, retry_max));
    foreach (rsp_q[i]) begin
      if (rsp_q[i].rsp.kind == RSP_RETRY && rsp_q[i].rsp.cls == cls && rsp_q[i].due >= due)
        due = rsp_q[i].due + ((read_retry_pairs && !is_write) ? 0 : 1);
    end
    owed.id = owed_next_id++;
    owed.cls = cls;
    owed.retry_sent = 0;
    owed.retry_cycle = 0;
    owed.trk = -1;
    owed.reserve_cycle = 0;
    owed.grant_queued = 0;
    owed.credit_delay = credit_delay;
    owed_q.push_back(owed);
    push_rsp(RSP_RETRY, cls, txn_id, '0, 1'b0, due, owed.id, -1);
    retried_txn[txn_id] = 1;
    if (is_write) begin
      if (retried_line_wr.exists(line)) retried_line_wr[line]++;
      else retried_line_wr[line] = 1;
    end
    stat_retries++;
  endfunction

  // Check and merge one write data flit
  function automatic void take_data(txdat_t hdr, logic [DATA_W-1:0] data, logic [STRB_W-1:0] be);
    int t;
    log_txdat(hdr);
    t = dbid_trk[hdr.dbid];
    if (dat_cur_dbid >= 0 && dat_cur_dbid != int'(hdr.dbid))
      fail($sformatf("TXDAT dbid 0x%02h interleaved with unfinished dbid 0x%02h", hdr.dbid, dat_cur_dbid));
    if (t < 0) begin
      fail($sformatf("TXDAT for unknown dbid 0x%02h", hdr.dbid));
      return;
    end
    if (trk[t].state != TRK_WR_DATA) begin
      fail($sformatf("TXDAT for dbid 0x%02h in state %s (grant not sent or data complete)", hdr.dbid,
                     trk[t].state.name()));
      return;
    end
    if (int'(hdr.beat) != trk[t].beats)
      fail($sformatf("TXDAT dbid 0x%02h beat %0d, expected beat %0d", hdr.dbid, hdr.beat, trk[t].beats));
    if (hdr.last != (trk[t].beats == BEATS - 1))
      fail($sformatf("TXDAT dbid 0x%02h beat %0d with last %0b", hdr.dbid, hdr.beat, hdr.last));
    trk[t].data[trk[t].beats*DATA_W+:DATA_W] = data;
    trk[t].be[trk[t].beats*STRB_W+:STRB_W] = be;
    trk[t].beats++;
    dat_cur_dbid = int'(hdr.dbid);
    if (trk[t].beats == BEATS) begin
      dat_cur_dbid = -1;
      trk[t].err = in_error_range(1, trk[t].req.line);
      trk[t].state = TRK_WR_COMPING;
      push_rsp(RSP_COMP, CLASS_WRITE, trk[t].req.txn_id, trk[t].dbid, trk[t].err,
               cycle + longint'(urange(comp_min, comp_max)), -1, t);
      if (comp_batch > 0) begin
        rsp_q[$].held = 1;
        rsp_q[$].due = cycle + longint'(comp_hold_max);
      end
    end
  endfunction

  // Check one CompAck and make its write visible
  function automatic void take_ack(txrsp_t rsp);
    int t;
    ack_rec_t rec;
    logic [LINE_W-1:0] line_data;
    t = dbid_trk[rsp.dbid];
    if (t < 0) begin
      fail($sformatf("CompAck for unknown dbid 0x%02h (never granted or acknowledged twice)", rsp.dbid));
      return;
    end
    if (trk[t].state != TRK_WR_ACK) begin
      fail($sformatf("CompAck for dbid 0x%02h txn 0x%02h in state %s (before all data or before Comp)",
                     rsp.dbid, trk[t].req.txn_id, trk[t].state.name()));
      if (trk[t].state != TRK_WR_COMPING) return;
    end

    // Apply the enabled bytes, also for a write that had Comp err, as the reference model does
    line_data = line_read(trk[t].req.line);
    for (int b = 0; b < LINE_BYTES; b++) if (trk[t].be[b]) line_data[8*b+:8] = trk[t].data[8*b+:8];
    mem[trk[t].req.line] = line_data;
    rec.cycle = cycle;
    rec.line = trk[t].req.line;
    rec.be = trk[t].be;
    rec.data = trk[t].data;
    rec.txn_id = trk[t].req.txn_id;
    rec.opcode = trk[t].req.op;
    rec.tag = trk[t].req.tag;
    rec.master = trk[t].req.master;
    rec.non_secure = trk[t].req.non_secure;
    rec.err = trk[t].err;
    ack_log.push_back(rec);
    if (verbose) $display("[home] %0d ack txn 0x%02h line 0x%09h", cycle, rec.txn_id, rec.line);

    // Drop a Comp still queued for it
    foreach (rsp_q[i]) if (rsp_q[i].trk == t && rsp_q[i].rsp.kind == RSP_COMP) begin
      rsp_q.delete(i);
      break;
    end
    dbid_trk[rsp.dbid] = -1;
    trk[t].state = TRK_FREE;
    release_line(trk[t].req.line);
  endfunction

  // Move trackers whose latency has passed
  function automatic void run_timers();
    for (int t = 0; t < MAX_TRACKERS; t++) begin
      if (trk[t].state == TRK_RD_WAIT && trk[t].due <= cycle) begin
        trk[t].state = TRK_RD_READY;
        rd_ready.push_back(t);
      end else if (trk[t].state == TRK_WR_WAIT && trk[t].due <= cycle) begin
        int d;
        d = alloc_dbid();
        if (d >= 0) begin
          trk[t].dbid = DBID_W'(d);
          dbid_trk[d] = t;
          trk[t].state = TRK_WR_GRANTING;
          push_rsp(RSP_WRITE_GRANT, CLASS_WRITE, trk[t].req.txn_id, DBID_W'(d), 1'b0, cycle, -1, t);
        end
      end
    end
  endfunction

  // Give freed trackers to owed credits, oldest first, and queue their grants
  function automatic void serve_owed();
    foreach (owed_q[i]) begin
      if (owed_q[i].trk < 0) begin
        int t;
        t = free_tracker();
        if (t < 0) break;
        owed_q[i].trk = t;
        owed_q[i].reserve_cycle = cycle;
        trk[t].state = TRK_RESERVED;
      end
    end
    foreach (owed_q[i]) begin
      if (owed_q[i].trk >= 0 && owed_q[i].retry_sent && !owed_q[i].grant_queued) begin
        longint start;
        int delay;
        start = (owed_q[i].reserve_cycle > owed_q[i].retry_cycle) ? owed_q[i].reserve_cycle
                                                                    : owed_q[i].retry_cycle;
        delay = (owed_q[i].credit_delay >= 0) ? owed_q[i].credit_delay : urange(credit_min, credit_max);
        if (delay < 1) delay = 1;
        owed_q[i].grant_queued = 1;
        push_rsp(RSP_CREDIT_GRANT, owed_q[i].cls, '0, '0, 1'b0, start + longint'(delay), owed_q[i].id,
                 owed_q[i].trk);
      end
    end
  endfunction

  // Release the held Comps together once enough of them wait
  function automatic void release_comps();
    int held;
    held = 0;
    foreach (rsp_q[i]) if (rsp_q[i].held) held++;
    if (comp_batch == 0 || held < comp_batch) return;
    foreach (rsp_q[i]) begin
      if (rsp_q[i].held) begin
        rsp_q[i].held = 0;
        rsp_q[i].due = cycle;
      end
    end
    stat_comp_batches++;
    if (verbose) $display("[home] %0d released %0d Comps", cycle, held);
  endfunction

  function automatic int find_owed(int id);
    foreach (owed_q[i]) if (owed_q[i].id == id) return i;
    return -1;
  endfunction

  // Pick the responses of this cycle, at most one per lane with a credit
  function automatic void send_responses(output logic [RSP_LANES-1:0] valid,
                                         output rxrsp_t [RSP_LANES-1:0] flits,
                                         output logic [RSP_LANES-1:0] injected);
    int lanes[$];
    bit read_retry_sent;
    int read_retry_lane;
    bit retry_blocked[2];
    int sent;
    valid = '0;
    flits = '0;
    injected = '0;
    for (int l = 0; l < RSP_LANES; l++) if (rx_rsp_crd[l] > 0) lanes.push_back(l);
    if (lanes.size() == 2 && urange(0, 1) == 1) begin
      lanes[0] = 1;
      lanes[1] = 0;
    end
    sent = 0;

    // Send a forged flit due at the coming edge first. Like an injected flit it only spends a credit.
    begin
      forged_t entry;
      if (take_forged(1'b0, entry)) begin
        if (lanes.size() == 0) begin
          fail($sformatf("forged %s txn 0x%02h for edge %0d found no RXRSP lane with a credit",
                         entry.rsp.kind.name(), entry.rsp.txn_id, entry.sample_edge));
        end else begin
          rsp_rec_t rec;
          int lane;
          lane = lanes.pop_front();
          valid[lane] = 1'b1;
          flits[lane] = entry.rsp;
          injected[lane] = 1'b1;
          rx_rsp_crd[lane]--;
          sent++;
          rec.cycle = cycle;
          rec.rsp = entry.rsp;
          rec.lane = lane;
          rec.injected = 1'b1;
          rsp_log.push_back(rec);
          if (verbose)
            $display("[home] %0d forged rsp lane %0d %s cls %0d txn 0x%02h dbid 0x%02h", cycle, lane,
                     entry.rsp.kind.name(), entry.rsp.cls, entry.rsp.txn_id, entry.rsp.dbid);
        end
      end
    end

    // Send an injected flit ahead of the queue. It only spends a link credit.
    if (inject_q.size() > 0 && lanes.size() > 0) begin
      rsp_rec_t rec;
      int lane;
      lane = lanes.pop_front();
      valid[lane] = 1'b1;
      flits[lane] = inject_q.pop_front();
      injected[lane] = 1'b1;
      rx_rsp_crd[lane]--;
      sent++;
      inject_sent++;
      rec.cycle = cycle;
      rec.rsp = flits[lane];
      rec.lane = lane;
      rec.injected = 1'b1;
      rsp_log.push_back(rec);
      if (verbose)
        $display("[home] %0d injected rsp lane %0d %s cls %0d txn 0x%02h dbid 0x%02h err %0b", cycle, lane,
                 flits[lane].kind.name(), flits[lane].cls, flits[lane].txn_id, flits[lane].dbid, flits[lane].err);
    end

    for (int i = 0; i < rsp_q.size() && lanes.size() > 0; i++) begin
      pend_rsp_t entry;
      bit ok;
      int lane;
      int oi;
      entry = rsp_q[i];
      ok = (entry.due <= cycle);

      // Retries of one class leave in request order. Two read Retries share a cycle only when enabled
      // and the older one took lane 0, because the read on lane 0 takes the next read credit.
      if (entry.rsp.kind == RSP_RETRY) begin
        if (retry_blocked[entry.rsp.cls]) ok = 0;
        if (entry.rsp.cls == CLASS_READ && read_retry_sent && !(read_retry_pairs && read_retry_lane == 0)) ok = 0;
        if (!ok) retry_blocked[entry.rsp.cls] = 1;
      end
      if (!ok) continue;

      lane = lanes.pop_front();
      valid[lane] = 1'b1;
      flits[lane] = entry.rsp;
      rx_rsp_crd[lane]--;
      sent++;
      begin
        rsp_rec_t rec;
        rec.cycle = cycle;
        rec.rsp = entry.rsp;
        rec.lane = lane;
        rec.injected = 1'b0;
        rsp_log.push_back(rec);
      end
      if (verbose)
        $display("[home] %0d rsp lane %0d %s cls %0d txn 0x%02h dbid 0x%02h err %0b", cycle, lane,
                 entry.rsp.kind.name(), entry.rsp.cls, entry.rsp.txn_id, entry.rsp.dbid, entry.rsp.err);
      case (entry.rsp.kind)
        RSP_RETRY: begin
          if (entry.rsp.cls == CLASS_READ) begin
            if (read_retry_sent) stat_read_retry_pairs++;
            read_retry_sent = 1;
            read_retry_lane = lane;
          end
          oi = find_owed(entry.owed_id);
          owed_q[oi].retry_sent = 1;
          owed_q[oi].retry_cycle = cycle;
          if (entry.rsp.cls == CLASS_READ) retried_rd.push_back(int'(entry.rsp.txn_id));
        end
        RSP_CREDIT_GRANT: begin
          if (resend_early[entry.rsp.cls] > 0) resend_early[entry.rsp.cls]--;
          else grant_open[entry.rsp.cls].push_back(cycle + 1);
          oi = find_owed(entry.owed_id);
          resv_pool[entry.rsp.cls].push_back(owed_q[oi].trk);
          owed_q.delete(oi);
        end
        RSP_WRITE_GRANT: begin
          grant_rec_t rec;
          trk[entry.trk].state = TRK_WR_DATA;
          rec.cycle = cycle;
          rec.line = trk[entry.trk].req.line;
          rec.txn_id = entry.rsp.txn_id;
          rec.dbid = entry.rsp.dbid;
          grant_log.push_back(rec);
          if (!trk[entry.trk].req.allow_retry && retried_line_wr.exists(rec.line)) begin
            retried_line_wr[rec.line]--;
            if (retried_line_wr[rec.line] == 0) retried_line_wr.delete(rec.line);
          end
        end
        RSP_COMP: begin
          trk[entry.trk].state = TRK_WR_ACK;
          trk[entry.trk].comp_cycle = cycle;
        end
        default: ;
      endcase
      rsp_q.delete(i);
      i--;
    end
    if (sent == 2) stat_dual_rsp++;
  endfunction

  // Send the next read data flit, one line at a time
  function automatic void send_read_data(output logic valid, output rxdat_t hdr,
                                         output logic [DATA_W-1:0] data, output logic forged);
    int t;
    forged_t entry;
    valid = 1'b0;
    hdr = '0;
    data = '0;
    forged = 1'b0;

    // Send a forged flit due at the coming edge in place of the home's own
    if (take_forged(1'b1, entry)) begin
      if (rx_dat_crd == 0) begin
        fail($sformatf("forged RXDAT txn 0x%02h beat %0d for edge %0d found no RXDAT credit", entry.hdr.txn_id,
                       entry.hdr.beat, entry.sample_edge));
        return;
      end
      valid = 1'b1;
      hdr = entry.hdr;
      data = entry.data;
      forged = 1'b1;
      rx_dat_crd--;
      log_rxdat(hdr, 1'b1);
      if (verbose) $display("[home] %0d forged rxdat txn 0x%02h beat %0d", cycle, hdr.txn_id, hdr.beat);
      return;
    end

    // Take two reads at once when asked to interleave them
    if (rd_cur < 0 && interleave_left > 0) begin
      if (rd_ready.size() < 2) return;
      rd_cur = rd_ready.pop_front();
      rd_pair = rd_ready.pop_front();
      rd_beat = 0;
      rd_turn = 0;
      interleave_left--;
    end
    if (rd_cur < 0 && rd_ready.size() > 0) begin
      rd_cur = rd_ready.pop_front();
      rd_beat = 0;
    end
    if (rd_cur < 0 || rx_dat_crd == 0) return;
    t = (rd_pair >= 0 && rd_turn) ? rd_pair : rd_cur;
    valid = 1'b1;
    hdr.txn_id = trk[t].req.txn_id;
    hdr.beat = BEAT_NUM_W'(rd_beat);
    hdr.err = trk[t].err;
    hdr.last = (rd_beat == BEATS - 1);
    data = trk[t].data[rd_beat*DATA_W+:DATA_W];
    rx_dat_crd--;
    log_rxdat(hdr, 1'b0);
    if (rd_beat == 0) begin
      read_rec_t rec;
      rec.cycle = cycle;
      rec.line = trk[t].req.line;
      rec.txn_id = trk[t].req.txn_id;
      rec.op = trk[t].req.op;
      rec.tag = trk[t].req.tag;
      rec.master = trk[t].req.master;
      rec.non_secure = trk[t].req.non_secure;
      rec.err = trk[t].err;
      rec.data = trk[t].data;
      read_log.push_back(rec);
    end

    // Step the beat after the second read of a pair
    if (rd_pair >= 0 && !rd_turn) begin
      rd_turn = 1;
      return;
    end
    rd_turn = 0;
    rd_beat++;
    if (rd_beat == BEATS) begin
      trk[rd_cur].state = TRK_FREE;
      if (rd_pair >= 0) trk[rd_pair].state = TRK_FREE;
      rd_cur = -1;
      rd_pair = -1;
    end
  endfunction

  // Add the armed read Retry to this cycle's responses once it is due
  function automatic void place_data_retry(inout logic [RSP_LANES-1:0] valid, inout rxrsp_t [RSP_LANES-1:0] flits,
                                           inout logic [RSP_LANES-1:0] injected);
    rsp_rec_t rec;
    if (!data_retry_armed) return;

    // Start the count at the cycle of the line's first flit
    if (data_retry_due < 0) begin
      if (read_log.size() == 0 || read_log[$].cycle != cycle || read_log[$].line != data_retry_line) return;
      data_retry_due = cycle + longint'(data_retry_offset);
      data_retry_pending = '0;
      data_retry_pending.kind = RSP_RETRY;
      data_retry_pending.cls = CLASS_READ;
      data_retry_pending.txn_id = read_log[$].txn_id;
    end
    if (data_retry_due > cycle) return;

    // Take the first lane left free with a credit
    for (int l = 0; l < RSP_LANES; l++) begin
      if (valid[l] || rx_rsp_crd[l] == 0) continue;
      valid[l] = 1'b1;
      flits[l] = data_retry_pending;
      injected[l] = 1'b1;
      rx_rsp_crd[l]--;
      rec.cycle = cycle;
      rec.rsp = data_retry_pending;
      rec.lane = l;
      rec.injected = 1'b1;
      rsp_log.push_back(rec);
      data_retry_sent = cycle;
      data_retry_armed = 1'b0;
      if (verbose)
        $display("[home] %0d read Retry lane %0d txn 0x%02h, %0d cycles after the first data flit", cycle, l,
                 rec.rsp.txn_id, cycle - data_retry_due + longint'(data_retry_offset));
      return;
    end
  endfunction

  // Clock step
  task automatic step();
    logic [RSP_LANES-1:0] rsp_valid;
    rxrsp_t [RSP_LANES-1:0] rsp_flits;
    logic [RSP_LANES-1:0] rsp_injected;
    logic dat_valid;
    rxdat_t dat_hdr;
    logic [DATA_W-1:0] dat_data;
    logic dat_forged;
    logic [2:0] lcrd;

    cycle++;
    if (!i_rst_n) begin
      // Check the bridge is quiet in every reset cycle, the first included
      if ({i_txreq_valid, i_txdat_valid, i_txrsp_valid} !== 3'b0) fail("link valid during reset");
      if ({i_rxrsp_lcrd, i_rxdat_lcrd} !== '0) fail("link credit returned during reset");
      reset_state();
      o_txreq_lcrd <= 1'b0;
      o_txdat_lcrd <= 1'b0;
      o_txrsp_lcrd <= 1'b0;
      o_rxrsp_valid <= '0;
      o_rxrsp <= '0;
      rxrsp_injected <= '0;
      rxdat_injected <= 1'b0;
      o_rxdat_valid <= 1'b0;
      o_rxdat <= '0;
      o_rxdat_data <= '0;
    end else begin
      // Count receive credits of the bridge
      for (int l = 0; l < RSP_LANES; l++) begin
        if (i_rxrsp_lcrd[l] === 1'b1) begin
          rx_rsp_crd[l]++;
          if (rx_rsp_crd[l] > RXRSP_CREDITS)
            fail($sformatf("RXRSP lane %0d credits exceed %0d", l, RXRSP_CREDITS));
        end
      end
      if (i_rxdat_lcrd === 1'b1) begin
        rx_dat_crd++;
        if (rx_dat_crd > RXDAT_CREDITS) fail($sformatf("RXDAT credits exceed %0d", RXDAT_CREDITS));
      end

      // Take the flits of the bridge against the credits it holds
      if (i_txrsp_valid === 1'b1) begin
        take_credit(CH_RSP, "TXRSP");
        log_txrsp(i_txrsp);
        take_ack(i_txrsp);
      end
      if (i_txdat_valid === 1'b1) begin
        take_credit(CH_DAT, "TXDAT");
        take_data(i_txdat, i_txdat_data, i_txdat_be);
      end
      if (i_txreq_valid === 1'b1) begin
        take_credit(CH_REQ, "TXREQ");
        if (req_credit_max > 0) req_credit_due.push_back(cycle + longint'(urange(req_credit_min, req_credit_max)));
        take_request(i_txreq);
      end

      // Advance the home
      run_timers();
      serve_owed();
      release_comps();
      send_responses(rsp_valid, rsp_flits, rsp_injected);
      send_read_data(dat_valid, dat_hdr, dat_data, dat_forged);
      place_data_retry(rsp_valid, rsp_flits, rsp_injected);

      // Return transmit credits, one a cycle per channel, up to the setting
      if (tx_out[CH_RSP] == 0) rsp_empty_cycles++;
      else rsp_empty_cycles = 0;
      for (int c = 0; c < 3; c++) begin
        lcrd[c] = (tx_out[c] < credit_cfg[c]);
        if (c == CH_RSP && rsp_credit_on_empty) lcrd[c] = (tx_out[c] == 0) && (rsp_empty_cycles > rsp_credit_delay);
        if (c == CH_REQ && lcrd[c] && req_credit_due.size() > 0) begin
          if (req_credit_due[0] > cycle) lcrd[c] = 1'b0;
          else void'(req_credit_due.pop_front());
        end
        if (c == CH_REQ && req_credit_edges.size() > 0) begin
          if (req_credit_edges[0] <= cycle) begin
            fail($sformatf("TXREQ credit for edge %0d not given in time", req_credit_edges[0]));
            void'(req_credit_edges.pop_front());
          end else if (req_credit_edges[0] == cycle + 1) begin
            if (lcrd[c] || tx_out[c] >= LCRD_MAX) fail("TXREQ credit asked for beside a full or a regular one");
            lcrd[c] = 1'b1;
            void'(req_credit_edges.pop_front());
          end
        end
        if (lcrd[c]) tx_out[c]++;
        tx_fresh[c] = lcrd[c];
      end

      o_rxrsp_valid <= rsp_valid;
      o_rxrsp <= rsp_flits;
      rxrsp_injected <= rsp_injected;
      rxdat_injected <= dat_forged;
      o_rxdat_valid <= dat_valid;
      o_rxdat <= dat_hdr;
      o_rxdat_data <= dat_data;
      o_txreq_lcrd <= lcrd[CH_REQ];
      o_txdat_lcrd <= lcrd[CH_DAT];
      o_txrsp_lcrd <= lcrd[CH_RSP];
    end
  endtask

  always @(posedge i_clk) step();

  initial begin
    cycle = 0;
    error_count = 0;
    inject_queued = 0;
    inject_sent = 0;
    rsp_credit_on_empty = 0;
    rsp_credit_delay = 0;
    comp_batch = 0;
    comp_hold_max = 1;
    stat_comp_batches = 0;
    stat_resends = '{0, 0};
    req_credit_min = 0;
    req_credit_max = 0;
    verbose = $test$plusargs("HOME_VERBOSE");
    reset_state();
    o_txreq_lcrd = 1'b0;
    o_txdat_lcrd = 1'b0;
    o_txrsp_lcrd = 1'b0;
    o_rxrsp_valid = '0;
    o_rxrsp = '0;
    rxrsp_injected = '0;
    rxdat_injected = 1'b0;
    o_rxdat_valid = 1'b0;
    o_rxdat = '0;
    o_rxdat_data = '0;
  end

endmodule

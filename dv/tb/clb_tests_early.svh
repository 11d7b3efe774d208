// Early response tests

  // Edges are numbered by the home's cycle count: the home samples the ports at edge n while it
  // counts n, and a flit that it drives then is sampled by the bridge at edge n + 1.
  localparam bit [39:0] EARLY_BASE = 40'h00_5200_0000;
  localparam int EARLY_ANSWER = 40;
  localparam int EARLY_CREDIT_AT = 60;
  localparam int EARLY_RESEND_CREDIT_AT = 160;

  // One request of a case, as the home saw it
  typedef struct {
    longint   start;
    longint   credit;
    longint   req;
    bit [7:0] txn;
  } early_req_t;

  // Forged line, with the beat number in every word
  function automatic logic [DATA_W-1:0] early_forged_beat(int beat);
    return {(DATA_W / 32){32'hBAD0_0000 | 32'(beat)}};
  endfunction

  // Home log index of the first request to the line after start, -1 when absent
  function automatic int early_req_index(bit [39:0] addr, bit allow_retry, longint start);
    foreach (u_home.req_log[i])
      if (u_home.req_log[i].line == link_line(addr) && u_home.req_log[i].allow_retry == allow_retry &&
          u_home.req_log[i].cycle > start)
        return i;
    return -1;
  endfunction

  // Edges at which the bridge sampled the responses of a kind for txn after start, forged or the home's own
  function automatic void early_rsp_edges(rsp_kind_e kind, bit [7:0] txn, bit forged, longint start,
                                          ref longint edges[$]);
    edges.delete();
    foreach (u_home.rsp_log[i])
      if (u_home.rsp_log[i].rsp.kind == kind && u_home.rsp_log[i].rsp.txn_id == txn &&
          u_home.rsp_log[i].injected == forged && u_home.rsp_log[i].cycle >= start)
        edges.push_back(u_home.rsp_log[i].cycle + 1);
  endfunction

  // Edges of the RXDAT flits of txn after start, forged or the home's own
  function automatic void early_rxdat_edges(bit [7:0] txn, bit forged, longint start, ref longint edges[$]);
    edges.delete();
    foreach (u_home.rxdat_log[i])
      if (u_home.rxdat_log[i].txn_id == txn && u_home.rxdat_log[i].forged == forged &&
          u_home.rxdat_log[i].sample_edge > start)
        edges.push_back(u_home.rxdat_log[i].sample_edge);
  endfunction

  // CompAcks the home has seen for a line
  function automatic int early_ack_count(bit [39:0] addr);
    int n;
    n = 0;
    foreach (u_home.ack_log[i]) if (u_home.ack_log[i].line == link_line(addr)) n++;
    return n;
  endfunction

  // Reset the bridge and the home together, with no TXREQ credit for the bridge, and queue one line
  task automatic early_reset_and_queue(input bit is_write, input bit [39:0] addr, input bit retried,
                                       output longint start);
    link_home_default();
    u_home.set_grant_latency(EARLY_ANSWER, EARLY_ANSWER);
    u_home.set_retry(0, 4, 4, 10, 10);
    u_home.set_credits(0, 8, 8);
    do_reset(4);
    @(negedge clk);
    start = cycle;
    if (retried) u_home.force_retry(addr, 1, 10);
    if (is_write) link_write(8'h01, addr, 1);
    else link_read(8'h01, addr, 1);
  endtask

  // Stop at the falling edge two edges before the TXREQ credit of the measured request. A retried line
  // gets the credit of its first request on the way, and its Retry and CreditGrant come before the
  // credit of its re-send.
  task automatic early_to_credit(input bit retried, input longint start, output longint credit);
    while (cycle < start + EARLY_CREDIT_AT - 2) @(negedge clk);
    credit = start + EARLY_CREDIT_AT;
    if (!retried) return;
    u_home.give_txreq_credit(credit);
    credit = start + EARLY_RESEND_CREDIT_AT;
    while (cycle < credit - 2) @(negedge clk);
  endtask

  // Wait for the measured request after its credit and set the link credits back to normal
  task automatic early_take_req(input string what, input bit [39:0] addr, input bit retried, inout early_req_t r);
    int i;
    i = -1;
    for (int waited = 0; waited < 200 && i < 0; waited++) begin
      @(negedge clk);
      i = early_req_index(addr, !retried, r.start);
    end
    u_home.set_credits(8, 8, 8);
    if (i < 0) begin
      tb_error($sformatf("%s: no %s reached the home after the TXREQ credit of edge %0d", what,
                         retried ? "re-send" : "request", r.credit));
      r.req = -1;
      return;
    end
    r.req = u_home.req_log[i].cycle;
    r.txn = u_home.req_log[i].txn_id;
    if (r.req < r.credit + 2)
      tb_error($sformatf("%s: request sampled at edge %0d, before the TXREQ credit of edge %0d could pay for it", what,
                         r.req, r.credit));

    // Show the Retry and CreditGrant that the re-send answers
    if (retried) begin
      longint retries[$];
      longint grants[$];
      early_rsp_edges(RSP_RETRY, r.txn, 1'b0, r.start, retries);
      early_rsp_edges(RSP_CREDIT_GRANT, 8'h00, 1'b0, r.start, grants);
      if (retries.size() != 1 || grants.size() != 1 || grants[0] >= r.credit)
        tb_error($sformatf("%s: stimulus off: %0d Retries and %0d CreditGrants of the home before the re-send", what,
                           retries.size(), grants.size()));
      else
        $display("[%0d] early: %s: Retry at edge %0d, CreditGrant at edge %0d, re-send credit at edge %0d", cycle,
                 what, retries[0], grants[0], r.credit);
    end
  endtask

  // Run a case without forged flits to learn when the request reaches the home and with which txn
  task automatic early_calibrate(input string what, input bit is_write, input bit [39:0] addr, input bit retried,
                                 output longint latency, output bit [7:0] txn);
    early_req_t r;
    early_reset_and_queue(is_write, addr, retried, r.start);
    early_to_credit(retried, r.start, r.credit);
    u_home.give_txreq_credit(r.credit);
    early_take_req(what, addr, retried, r);
    latency = r.req - r.credit;
    txn = r.txn;
    $display("[%0d] early: %s calibration: credit at edge %0d, %s txn 0x%02h sampled at edge %0d, %0d edges later", cycle,
             what, r.credit, retried ? "re-send" : "request", r.txn, r.req, latency);
    ext_wait_idle(3000, what);
    link_status_expect({what, " calibration"}, 1'b0);
  endtask

  // Check that the case's request came where the calibration put it
  function automatic bit early_check_req(string what, early_req_t r, longint latency, bit [7:0] txn);
    if (r.req < 0) return 0;
    if (r.req != r.credit + latency || r.txn != txn) begin
      tb_error($sformatf("%s: stimulus off: request txn 0x%02h sampled at edge %0d, but the calibration gave txn 0x%02h at edge %0d",
                         what, r.txn, r.req, txn, r.credit + latency));
      return 0;
    end
    return 1;
  endfunction

  // Check that a read completed with the home's own line and nothing before it
  task automatic early_read_done(input string what, input early_req_t r);
    longint real_edges[$];
    longint first_r;
    int r_beats;
    ext_wait_idle(3000, what);
    early_rxdat_edges(r.txn, 1'b0, r.start, real_edges);
    if (real_edges.size() != BEATS_PER_LINE)
      tb_error($sformatf("%s: the home sent %0d flits of its own line, expected %0d", what, real_edges.size(),
                         BEATS_PER_LINE));
    first_r = -1;
    r_beats = 0;
    foreach (r_cycles[i]) begin
      if (r_cycles[i] + 1 <= r.start || r_ids[i] != 8'h01) continue;
      if (first_r < 0) first_r = r_cycles[i] + 1;
      r_beats++;
    end
    if (r_beats != BEATS_PER_LINE)
      tb_error($sformatf("%s: %0d R beats, expected %0d", what, r_beats, BEATS_PER_LINE));
    else if (real_edges.size() > 0 && first_r <= real_edges[0])
      tb_error($sformatf("%s: R beat at edge %0d, no later than the home's first own flit at edge %0d", what, first_r,
                         real_edges[0]));
    else
      $display("[%0d] early: %s: home's line sampled from edge %0d, R from edge %0d", cycle, what, real_edges[0],
               first_r);
    link_status_expect({what, ", after the home's line"}, 1'b0);
  endtask

  // Forged read data: a whole line with beat 0 sampled offset edges after the home samples the request
  // (or the re-send), the beats after it on the following edges
  task automatic early_read_data(input string what, input bit [39:0] addr, input bit retried, input int offset,
                                 input longint latency, input bit [7:0] txn);
    early_req_t r;
    longint forged[$];
    early_reset_and_queue(1'b0, addr, retried, r.start);
    early_to_credit(retried, r.start, r.credit);
    for (int b = 0; b < BEATS_PER_LINE; b++)
      u_home.forge_dat(r.credit + latency + offset + b, txn, b, b == BEATS_PER_LINE - 1, early_forged_beat(b));
    u_home.give_txreq_credit(r.credit);
    early_take_req(what, addr, retried, r);
    if (!early_check_req(what, r, latency, txn)) return;

    // Measure the forged flits against the request
    while (cycle < r.req + BEATS_PER_LINE + 6) @(negedge clk);
    early_rxdat_edges(r.txn, 1'b1, r.start, forged);
    if (forged.size() != BEATS_PER_LINE || forged[0] != r.req + offset)
      tb_error($sformatf("%s: stimulus off: %0d forged flits, the first at edge %0d, expected %0d from edge %0d", what,
                         forged.size(), (forged.size() > 0) ? forged[0] : -1, BEATS_PER_LINE, r.req + offset));
    else
      $display("[%0d] early: %s: %s sampled at edge %0d, forged flits at edges %0d to %0d", cycle, what,
               retried ? "re-send" : "request", r.req, forged[0], forged[$]);
    link_status_expect({what, ", after the forged line"}, 1'b1);
    early_read_done(what, r);
  endtask

  // Forged read Retry sampled offset edges after the home samples the request
  task automatic early_read_retry(input string what, input bit [39:0] addr, input int offset, input longint latency,
                                  input bit [7:0] txn);
    early_req_t r;
    longint forged[$];
    int resends;
    early_reset_and_queue(1'b0, addr, 1'b0, r.start);
    early_to_credit(1'b0, r.start, r.credit);
    u_home.forge_rsp(r.credit + latency + offset, RSP_RETRY, CLASS_READ, txn, 8'h00, 1'b0);
    u_home.give_txreq_credit(r.credit);
    early_take_req(what, addr, 1'b0, r);
    if (!early_check_req(what, r, latency, txn)) return;

    while (cycle < r.req + 6) @(negedge clk);
    early_rsp_edges(RSP_RETRY, r.txn, 1'b1, r.start, forged);
    if (forged.size() != 1 || forged[0] != r.req + offset)
      tb_error($sformatf("%s: stimulus off: %0d forged Retries, the first at edge %0d, expected one at edge %0d", what,
                         forged.size(), (forged.size() > 0) ? forged[0] : -1, r.req + offset));
    else
      $display("[%0d] early: %s: request sampled at edge %0d, forged Retry at edge %0d", cycle, what, r.req, forged[0]);
    link_status_expect({what, ", after the forged Retry"}, 1'b1);
    early_read_done(what, r);

    // A CreditGrant now finds no Retry to answer, unless the forged one was counted
    u_home.inject_rsp(RSP_CREDIT_GRANT, CLASS_READ, 8'h00, 8'h00, 1'b0);
    repeat (40) @(posedge clk);
    resends = 0;
    foreach (u_home.req_log[i]) if (u_home.req_log[i].cycle > r.start && !u_home.req_log[i].allow_retry) resends++;
    if (resends != 0) tb_error($sformatf("%s: %0d re-sends after the forged Retry", what, resends));
    link_status_expect({what, ", after a CreditGrant with no Retry"}, 1'b1);
  endtask

  // Forged WriteGrant sampled at the edge at which the home samples the write request
  task automatic early_write_grant(input string what, input bit [39:0] addr, input longint latency,
                                   input bit [7:0] txn);
    early_req_t r;
    longint forged[$];
    longint grants[$];
    bit [7:0] fake_dbid;
    int dbid_log;
    int flits;
    longint first_dat;
    early_reset_and_queue(1'b1, addr, 1'b0, r.start);
    early_to_credit(1'b0, r.start, r.credit);

    // Name a dbid that the home's next grant will not use
    fake_dbid = 8'(u_home.dbid_next + 128);
    u_home.forge_rsp(r.credit + latency, RSP_WRITE_GRANT, CLASS_WRITE, txn, fake_dbid, 1'b0);
    u_home.give_txreq_credit(r.credit);
    early_take_req(what, addr, 1'b0, r);
    if (!early_check_req(what, r, latency, txn)) return;

    while (cycle < r.req + 6) @(negedge clk);
    early_rsp_edges(RSP_WRITE_GRANT, r.txn, 1'b1, r.start, forged);
    if (forged.size() != 1 || forged[0] != r.req)
      tb_error($sformatf("%s: stimulus off: %0d forged WriteGrants, the first at edge %0d, expected one at edge %0d",
                         what, forged.size(), (forged.size() > 0) ? forged[0] : -1, r.req));
    else
      $display("[%0d] early: %s: request sampled at edge %0d, forged WriteGrant dbid 0x%02h at edge %0d", cycle, what,
               r.req, fake_dbid, forged[0]);
    link_status_expect({what, ", after the forged WriteGrant"}, 1'b1);
    ext_wait_idle(3000, what);

    // The data goes to the home's dbid only, after the home's WriteGrant
    early_rsp_edges(RSP_WRITE_GRANT, r.txn, 1'b0, r.start, grants);
    dbid_log = -1;
    foreach (u_home.grant_log[i])
      if (u_home.grant_log[i].txn_id == r.txn && u_home.grant_log[i].cycle >= r.start) dbid_log = i;
    if (grants.size() != 1 || dbid_log < 0) begin
      tb_error($sformatf("%s: %0d WriteGrants of the home", what, grants.size()));
      return;
    end
    if (u_home.grant_log[dbid_log].dbid == fake_dbid)
      tb_error($sformatf("%s: stimulus off: the home granted the forged dbid 0x%02h", what, fake_dbid));
    flits = 0;
    first_dat = -1;
    foreach (u_home.txdat_log[i]) begin
      if (u_home.txdat_log[i].sample_edge <= r.start) continue;
      if (u_home.txdat_log[i].dbid != u_home.grant_log[dbid_log].dbid)
        tb_error($sformatf("%s: TXDAT flit to dbid 0x%02h at edge %0d, the home granted dbid 0x%02h", what,
                           u_home.txdat_log[i].dbid, u_home.txdat_log[i].sample_edge, u_home.grant_log[dbid_log].dbid));
      if (first_dat < 0) first_dat = u_home.txdat_log[i].sample_edge;
      flits++;
    end
    if (flits != BEATS_PER_LINE)
      tb_error($sformatf("%s: %0d TXDAT flits, expected %0d", what, flits, BEATS_PER_LINE));
    else if (first_dat <= grants[0])
      tb_error($sformatf("%s: first TXDAT flit at edge %0d, no later than the home's WriteGrant at edge %0d", what,
                         first_dat, grants[0]));
    else
      $display("[%0d] early: %s: home's WriteGrant dbid 0x%02h at edge %0d, data from edge %0d", cycle, what,
               u_home.grant_log[dbid_log].dbid, grants[0], first_dat);
    if (link_ack_cycle(addr, early_ack_count(addr) - 1) <= r.start)
      tb_error($sformatf("%s: the home saw no CompAck for the write", what));
    link_status_expect({what, ", after the home's answer"}, 1'b0);
  endtask

  // Responses sampled no later than the edge at which the home samples their request
  task automatic link_early_response();
    longint rd_latency;
    longint wr_latency;
    longint resend_latency;
    bit [7:0] rd_txn;
    bit [7:0] wr_txn;
    bit [7:0] resend_txn;
    bit [39:0] rd_addr;
    bit [39:0] wr_addr;
    bit [39:0] resend_addr;
    rd_addr = EARLY_BASE;
    wr_addr = EARLY_BASE + 40'h40;
    resend_addr = EARLY_BASE + 40'h80;

    $display("[%0d] early: one read held for its TXREQ credit, without forged flits", cycle);
    early_calibrate("read", 1'b0, rd_addr, 1'b0, rd_latency, rd_txn);
    for (int offset = -2; offset <= 0; offset++) begin
      string what;
      what = $sformatf("read data from %0d edges before its request", -offset);
      $display("[%0d] early: %s", cycle, what);
      early_read_data(what, rd_addr, 1'b0, offset, rd_latency, rd_txn);
    end
    for (int offset = -1; offset <= 0; offset++) begin
      string what;
      what = $sformatf("read Retry %0d edges before its request", -offset);
      $display("[%0d] early: %s", cycle, what);
      early_read_retry(what, rd_addr, offset, rd_latency, rd_txn);
    end

    $display("[%0d] early: one write held for its TXREQ credit, without forged flits", cycle);
    early_calibrate("write", 1'b1, wr_addr, 1'b0, wr_latency, wr_txn);
    $display("[%0d] early: WriteGrant at the edge of its request", cycle);
    early_write_grant("WriteGrant at the edge of its request", wr_addr, wr_latency, wr_txn);

    $display("[%0d] early: one read retried and re-sent, without forged flits", cycle);
    early_calibrate("re-sent read", 1'b0, resend_addr, 1'b1, resend_latency, resend_txn);
    $display("[%0d] early: read data from the edge of its re-send", cycle);
    early_read_data("read data from the edge of its re-send", resend_addr, 1'b1, 0, resend_latency, resend_txn);
  endtask

  // One write of an early Comp case: the home's WriteGrant, the edges of its data, its Comps and CompAck
  typedef struct {
    longint   start;
    longint   grant;
    bit [7:0] txn;
    bit [7:0] dbid;
    longint   first_dat;
    longint   last_dat;
    int       flits;
    longint   comp;
    longint   forged;
    longint   ack;
    int       acks;
  } early_wr_t;

  // Reset, send one write and stop at the falling edge after the edge that sends the home's WriteGrant
  task automatic early_comp_start(input string what, input bit [39:0] addr, input int txdat_credits,
                                  input int comp_latency, output early_wr_t w);
    int hit;
    link_home_default();
    u_home.set_grant_latency(10, 10);
    u_home.set_comp_latency(comp_latency, comp_latency);
    u_home.set_credits(8, txdat_credits, 8);
    do_reset(4);
    @(negedge clk);
    w = '{default: -1};
    w.start = cycle;
    link_write(8'h01, addr, 1);
    hit = -1;
    for (int waited = 0; waited < 200 && hit < 0; waited++) begin
      @(negedge clk);
      foreach (u_home.grant_log[i])
        if (u_home.grant_log[i].line == link_line(addr) && u_home.grant_log[i].cycle > w.start) hit = i;
    end
    if (hit < 0) begin
      tb_error($sformatf("%s: no WriteGrant from the home", what));
      return;
    end
    w.grant = u_home.grant_log[hit].cycle + 1;
    w.txn = u_home.grant_log[hit].txn_id;
    w.dbid = u_home.grant_log[hit].dbid;
    if (cycle != w.grant - 1) tb_error($sformatf("%s: WriteGrant for edge %0d seen late, at edge %0d", what, w.grant, cycle));
  endtask

  // Wait for the end of the write, collect its edges on the link and check the CompAck against them
  task automatic early_comp_finish(input string what, input bit [39:0] addr, inout early_wr_t w);
    longint edges[$];
    ext_wait_idle(3000, what);
    w.flits = 0;
    foreach (u_home.txdat_log[i]) begin
      if (u_home.txdat_log[i].sample_edge <= w.start || u_home.txdat_log[i].dbid != w.dbid) continue;
      if (w.flits == 0) w.first_dat = u_home.txdat_log[i].sample_edge;
      w.last_dat = u_home.txdat_log[i].sample_edge;
      w.flits++;
    end
    early_rsp_edges(RSP_COMP, w.txn, 1'b0, w.start, edges);
    if (edges.size() == 1) w.comp = edges[0];
    else tb_error($sformatf("%s: %0d Comps of the home, expected 1", what, edges.size()));
    early_rsp_edges(RSP_COMP, w.txn, 1'b1, w.start, edges);
    if (edges.size() > 0) w.forged = edges[0];
    w.acks = 0;
    foreach (u_home.txrsp_log[i]) begin
      if (u_home.txrsp_log[i].sample_edge <= w.start || u_home.txrsp_log[i].dbid != w.dbid) continue;
      if (w.acks == 0) w.ack = u_home.txrsp_log[i].sample_edge;
      w.acks++;
    end
    $display("[%0d] early: %s: WriteGrant at edge %0d, TXDAT from %0d to %0d, forged Comp at %0d, Comp at %0d, CompAck at %0d",
             cycle, what, w.grant, w.first_dat, w.last_dat, w.forged, w.comp, w.ack);
    if (w.flits != BEATS_PER_LINE) tb_error($sformatf("%s: %0d TXDAT flits, expected %0d", what, w.flits, BEATS_PER_LINE));
    if (w.acks != 1) tb_error($sformatf("%s: %0d CompAcks on TXRSP, expected 1", what, w.acks));
    if (w.acks == 0) return;
    if (w.ack <= w.last_dat)
      tb_error($sformatf("%s: CompAck at edge %0d, no later than the last TXDAT flit at edge %0d", what, w.ack,
                         w.last_dat));
    if (w.comp < 0 || w.ack <= w.comp)
      tb_error($sformatf("%s: CompAck at edge %0d, no later than the home's Comp at edge %0d", what, w.ack, w.comp));
    foreach (b_cycles[i])
      if (b_cycles[i] + 1 > w.start && b_cycles[i] + 1 <= w.ack)
        tb_error($sformatf("%s: B at edge %0d, no later than the CompAck at edge %0d", what, b_cycles[i] + 1, w.ack));
  endtask

  // Comp sampled one edge after its WriteGrant, before any data; at the edge of the last TXDAT flit; and
  // one edge after that, in the right state
  task automatic link_early_comp();
    early_wr_t w;
    longint data_latency;
    string what;
    bit [39:0] addr;
    addr = EARLY_BASE + 40'h100;

    // Calibration: WriteGrant to the last TXDAT flit
    what = "write";
    $display("[%0d] early: one write, without forged flits", cycle);
    early_comp_start(what, addr, 8, 20, w);
    early_comp_finish(what, addr, w);
    data_latency = w.last_dat - w.grant;
    $display("[%0d] early: write calibration: last TXDAT flit %0d edges after the WriteGrant", cycle, data_latency);
    link_status_expect({what, " calibration"}, 1'b0);

    // Before any data, with the TXDAT credits held back
    what = "Comp one edge after its WriteGrant";
    $display("[%0d] early: %s", cycle, what);
    early_comp_start(what, addr, 0, 20, w);
    u_home.forge_rsp(w.grant + 1, RSP_COMP, CLASS_WRITE, w.txn, 8'h00, 1'b0);
    while (cycle < w.grant + 8) @(negedge clk);
    u_home.set_credits(8, 8, 8);
    link_status_expect({what, ", after the forged Comp"}, 1'b1);
    early_comp_finish(what, addr, w);
    if (w.forged != w.grant + 1 || w.first_dat <= w.forged)
      tb_error($sformatf("%s: stimulus off: forged Comp at edge %0d, WriteGrant at %0d, first TXDAT flit at %0d", what,
                         w.forged, w.grant, w.first_dat));
    link_status_expect({what, ", after the home's Comp"}, 1'b0);

    // At the edge that samples the last TXDAT flit
    what = "Comp at the edge of the last TXDAT flit";
    $display("[%0d] early: %s", cycle, what);
    early_comp_start(what, addr, 8, 20, w);
    u_home.forge_rsp(w.grant + data_latency, RSP_COMP, CLASS_WRITE, w.txn, 8'h00, 1'b0);
    while (cycle < w.grant + data_latency + 4) @(negedge clk);
    link_status_expect({what, ", after the forged Comp"}, 1'b1);
    early_comp_finish(what, addr, w);
    if (w.forged != w.last_dat)
      tb_error($sformatf("%s: stimulus off: forged Comp at edge %0d, last TXDAT flit at %0d", what, w.forged,
                         w.last_dat));
    link_status_expect({what, ", after the home's Comp"}, 1'b0);

    // The home's own Comp one edge after the last TXDAT flit is taken
    what = "Comp one edge after the last TXDAT flit";
    $display("[%0d] early: %s", cycle, what);
    early_comp_start(what, addr, 8, 0, w);
    early_comp_finish(what, addr, w);
    if (w.comp != w.last_dat + 1)
      tb_error($sformatf("%s: stimulus off: Comp at edge %0d, last TXDAT flit at %0d", what, w.comp, w.last_dat));
    link_status_expect({what, ", after the Comp"}, 1'b0);
  endtask

  // Two responses of one write on the two RXRSP lanes in one cycle, one of them in a wrong state
  localparam bit [39:0] PAIR_ADDR = 40'h00_0FA0_0000;
  localparam int PAIR_GRANT_LATENCY = 20;
  localparam int PAIR_COMP_LATENCY = 2;
  localparam int PAIR_ATTEMPTS = 8;
  localparam int PAIR_WAIT = 3000;
  localparam int PAIR_RETRY_LATENCY = 6;
  localparam int PAIR_CREDIT_DELAY = 10;

  // A forged response and the home's own response that it is placed beside
  typedef struct {
    string      name;
    string      what;
    rsp_kind_e  kind;
    req_class_e cls;
    bit         out_of_range;
    rsp_kind_e  beside;
  } pair_case_t;

  // Edges of one run of the write
  typedef struct {
    longint   start;
    longint   req;
    bit [7:0] txn;
    longint   grant;
    bit [7:0] dbid;
    int       grants;
    longint   comp;
    int       comps;
    longint   first_dat;
    longint   last_dat;
    int       flits;
    int       stray_flits;
    longint   ack;
    int       acks;
    longint   b;
    int       bs;
    bit [1:0] bresp;
  } pair_run_t;

  // Home log index of the first response of a kind for txn after start, -1 when absent
  function automatic int pair_rsp_index(rsp_kind_e kind, bit [7:0] txn, bit forged, longint start);
    foreach (u_home.rsp_log[i])
      if (u_home.rsp_log[i].rsp.kind == kind && u_home.rsp_log[i].rsp.txn_id == txn &&
          u_home.rsp_log[i].injected == forged && u_home.rsp_log[i].cycle >= start)
        return i;
    return -1;
  endfunction

  // Reset, queue one write of one line and wait for its request at the home, which retries it when asked
  task automatic pair_start(input string what, input bit retried, output pair_run_t r);
    int i;
    link_home_default();
    u_home.set_grant_latency(PAIR_GRANT_LATENCY, PAIR_GRANT_LATENCY);
    u_home.set_comp_latency(PAIR_COMP_LATENCY, PAIR_COMP_LATENCY);
    if (retried) begin
      u_home.set_retry(0, PAIR_RETRY_LATENCY, PAIR_RETRY_LATENCY, 8, 24);
      u_home.force_retry(PAIR_ADDR, 1, PAIR_CREDIT_DELAY);
    end
    do_reset(4);
    @(negedge clk);
    r = '{default: -1};
    r.start = cycle;
    link_write(8'h01, PAIR_ADDR, 1);
    i = -1;
    for (int waited = 0; waited < 200 && i < 0; waited++) begin
      @(negedge clk);
      i = early_req_index(PAIR_ADDR, 1'b1, r.start);
    end
    if (i < 0) begin
      tb_error($sformatf("%s: no request reached the home", what));
      return;
    end
    r.req = u_home.req_log[i].cycle;
    r.txn = u_home.req_log[i].txn_id;
  endtask

  // Wait for the end of the write and check its data, CompAck and B against the home's own answers
  task automatic pair_finish(input string what, inout pair_run_t r);
    int hit;
    ext_wait_idle(PAIR_WAIT, what);

    // Collect the home's WriteGrant and Comp
    r.grants = 0;
    r.comps = 0;
    foreach (u_home.rsp_log[i]) begin
      if (u_home.rsp_log[i].injected || u_home.rsp_log[i].cycle < r.start || u_home.rsp_log[i].rsp.txn_id != r.txn)
        continue;
      if (u_home.rsp_log[i].rsp.kind == RSP_WRITE_GRANT) begin
        if (r.grants == 0) begin
          r.grant = u_home.rsp_log[i].cycle + 1;
          r.dbid = u_home.rsp_log[i].rsp.dbid;
        end
        r.grants++;
      end else if (u_home.rsp_log[i].rsp.kind == RSP_COMP) begin
        if (r.comps == 0) r.comp = u_home.rsp_log[i].cycle + 1;
        r.comps++;
      end
    end

    // Collect the data, CompAcks and B
    r.flits = 0;
    r.stray_flits = 0;
    foreach (u_home.txdat_log[i]) begin
      if (u_home.txdat_log[i].sample_edge <= r.start) continue;
      if (r.grants == 0 || u_home.txdat_log[i].dbid != r.dbid) begin
        r.stray_flits++;
        continue;
      end
      if (r.flits == 0) r.first_dat = u_home.txdat_log[i].sample_edge;
      r.last_dat = u_home.txdat_log[i].sample_edge;
      r.flits++;
    end
    r.acks = 0;
    foreach (u_home.txrsp_log[i]) begin
      if (u_home.txrsp_log[i].sample_edge <= r.start) continue;
      if (r.acks == 0) r.ack = u_home.txrsp_log[i].sample_edge;
      r.acks++;
      if (r.grants == 0 || u_home.txrsp_log[i].dbid != r.dbid)
        tb_error($sformatf("%s: CompAck to dbid 0x%02h at edge %0d, the home granted dbid 0x%02h", what,
                           u_home.txrsp_log[i].dbid, u_home.txrsp_log[i].sample_edge, r.dbid));
    end
    r.bs = 0;
    foreach (b_cycles[i]) begin
      if (b_cycles[i] + 1 <= r.start) continue;
      if (r.bs == 0) r.b = b_cycles[i] + 1;
      r.bs++;
    end
    r.bresp = link_bresp[8'h01];
    $display("[%0d] pair: %s: request at edge %0d, WriteGrant dbid 0x%02h at %0d, TXDAT from %0d to %0d, Comp at %0d, CompAck at %0d, B %s at %0d",
             cycle, what, r.req, r.dbid, r.grant, r.first_dat, r.last_dat, r.comp, r.ack,
             (r.bs > 0) ? ((r.bresp == 2'b00) ? "OKAY" : "SLVERR") : "none", r.b);

    // Check the write against the link rules and the reference model
    if (r.grants != 1 || r.comps != 1)
      tb_error($sformatf("%s: the home sent %0d WriteGrants and %0d Comps, expected one of each", what, r.grants,
                         r.comps));
    if (r.flits != BEATS_PER_LINE || r.stray_flits != 0)
      tb_error($sformatf("%s: %0d TXDAT flits to the granted dbid and %0d to others, expected %0d and 0", what,
                         r.flits, r.stray_flits, BEATS_PER_LINE));
    else if (r.first_dat <= r.grant)
      tb_error($sformatf("%s: first TXDAT flit at edge %0d, no later than the WriteGrant at edge %0d", what,
                         r.first_dat, r.grant));
    if (r.acks != 1) begin
      tb_error($sformatf("%s: %0d CompAcks on TXRSP, expected 1", what, r.acks));
    end else begin
      if (r.ack <= r.last_dat || r.ack <= r.comp)
        tb_error($sformatf("%s: CompAck at edge %0d, not after both the last TXDAT flit (%0d) and the Comp (%0d)",
                           what, r.ack, r.last_dat, r.comp));
      hit = link_ack_cycle(PAIR_ADDR, early_ack_count(PAIR_ADDR) - 1);
      if (hit <= r.start) tb_error($sformatf("%s: the home took no CompAck for the line", what));
    end
    if (r.bs != 1)
      tb_error($sformatf("%s: %0d B responses, expected 1", what, r.bs));
    else if (r.bresp != 2'b00)
      tb_error($sformatf("%s: BRESP %0d, expected OKAY after a Comp with err clear", what, r.bresp));
    else if (r.acks == 1 && r.b <= r.ack)
      tb_error($sformatf("%s: B at edge %0d, no later than the CompAck at edge %0d", what, r.b, r.ack));
  endtask

  // Run the write alone to learn the edges of the home's WriteGrant and Comp after the request
  task automatic pair_calibrate(output longint grant_offset, output longint comp_offset, output bit [7:0] txn);
    pair_run_t r;
    pair_start("write calibration", 1'b0, r);
    pair_finish("write calibration", r);
    grant_offset = r.grant - r.req;
    comp_offset = r.comp - r.req;
    txn = r.txn;
    if (r.comp <= r.last_dat)
      tb_error($sformatf("write calibration: the home's Comp at edge %0d, no later than the last TXDAT flit at %0d",
                         r.comp, r.last_dat));
    $display("[%0d] pair: write calibration: txn 0x%02h, WriteGrant %0d and Comp %0d edges after the request", cycle,
             txn, grant_offset, comp_offset);
    link_status_expect("write calibration", 1'b0);
  endtask

  // Check that a retried write got one Retry and one CreditGrant and was re-sent once after the grant
  task automatic pair_check_retry(input string what, input pair_run_t r, output longint retry_edge);
    int retries;
    int credits;
    int firsts;
    int resends;
    longint credit_edge;
    longint resend_edge;
    bit [7:0] resend_txn;
    retry_edge = -1;
    credit_edge = -1;
    resend_edge = -1;
    resend_txn = '0;

    // Collect the home's Retry and CreditGrant
    retries = 0;
    credits = 0;
    foreach (u_home.rsp_log[i]) begin
      if (u_home.rsp_log[i].injected || u_home.rsp_log[i].cycle < r.start) continue;
      if (u_home.rsp_log[i].rsp.kind == RSP_RETRY) begin
        if (retries == 0) retry_edge = u_home.rsp_log[i].cycle + 1;
        retries++;
        if (u_home.rsp_log[i].rsp.txn_id != r.txn || u_home.rsp_log[i].rsp.cls != CLASS_WRITE)
          tb_error($sformatf("%s: stimulus off: the home sent a Retry of class %s for txn 0x%02h", what,
                             u_home.rsp_log[i].rsp.cls.name(), u_home.rsp_log[i].rsp.txn_id));
      end else if (u_home.rsp_log[i].rsp.kind == RSP_CREDIT_GRANT) begin
        if (credits == 0) credit_edge = u_home.rsp_log[i].cycle + 1;
        credits++;
      end
    end
    if (retries != 1 || credits != 1 || credit_edge <= retry_edge)
      tb_error($sformatf("%s: stimulus off: the home sent %0d Retries and %0d CreditGrants (edges %0d and %0d)", what,
                         retries, credits, retry_edge, credit_edge));

    // Collect the requests and re-sends of the line
    firsts = 0;
    resends = 0;
    foreach (u_home.req_log[i]) begin
      if (u_home.req_log[i].cycle <= r.start || u_home.req_log[i].line != link_line(PAIR_ADDR)) continue;
      if (u_home.req_log[i].allow_retry) begin
        firsts++;
      end else begin
        if (resends == 0) begin
          resend_edge = u_home.req_log[i].cycle;
          resend_txn = u_home.req_log[i].txn_id;
        end
        resends++;
      end
    end
    $display("[%0d] pair: %s: Retry at edge %0d, CreditGrant at %0d, re-send txn 0x%02h at %0d", cycle, what,
             retry_edge, credit_edge, resend_txn, resend_edge);

    // Expect one re-send with allow-retry clear after the CreditGrant
    if (firsts != 1)
      tb_error($sformatf("%s: %0d requests with allow-retry set, expected 1", what, firsts));
    if (resends != 1)
      tb_error($sformatf("%s: %0d re-sends with allow-retry clear, expected 1 after the CreditGrant", what, resends));
    else if (resend_txn != r.txn || resend_edge <= credit_edge)
      tb_error($sformatf("%s: re-send txn 0x%02h at edge %0d, expected txn 0x%02h after the CreditGrant at edge %0d",
                         what, resend_txn, resend_edge, r.txn, credit_edge));
  endtask

  // Run the retried write alone to learn the edge of the home's Retry after the request
  task automatic pair_calibrate_retry(input bit [7:0] cal_txn, output longint retry_offset);
    pair_run_t r;
    longint retry_edge;
    pair_start("retried write calibration", 1'b1, r);
    pair_finish("retried write calibration", r);
    pair_check_retry("retried write calibration", r, retry_edge);
    retry_offset = retry_edge - r.req;
    if (r.txn != cal_txn)
      tb_error($sformatf("retried write calibration: stimulus off: request txn 0x%02h, the first calibration gave 0x%02h",
                         r.txn, cal_txn));
    $display("[%0d] pair: retried write calibration: Retry %0d edges after the request", cycle, retry_offset);
    link_status_expect("retried write calibration", 1'b0);
  endtask

  // One run of a case, returning the lane of the forged flit and whether every check held
  task automatic pair_attempt(input pair_case_t c, input int attempt, input longint grant_offset,
                              input longint comp_offset, input longint retry_offset, input bit [7:0] cal_txn,
                              output int forged_lane, output bit pass);
    pair_run_t r;
    string what;
    int errors_before;
    int forged;
    int own;
    int resends;
    longint pair_edge;
    longint retry_edge;
    bit [7:0] txn;
    bit [7:0] dbid;
    errors_before = total_errors();
    forged_lane = -1;
    what = $sformatf("%s, run %0d", c.name, attempt);
    pair_start(what, c.beside == RSP_RETRY, r);
    if (r.req < 0 || r.txn != cal_txn) begin
      tb_error($sformatf("%s: stimulus off: request txn 0x%02h, the calibration gave 0x%02h", what, r.txn, cal_txn));
      pass = 1'b0;
      return;
    end

    // Forge the flit for the edge of the home's own response
    case (c.beside)
      RSP_WRITE_GRANT: pair_edge = r.req + grant_offset;
      RSP_RETRY:       pair_edge = r.req + retry_offset;
      default:         pair_edge = r.req + comp_offset;
    endcase
    txn = c.out_of_range ? (r.txn + 8'(NUM_WR)) : r.txn;
    dbid = (c.kind == RSP_WRITE_GRANT) ? 8'(u_home.dbid_next ^ 'h80) : 8'h00;
    u_home.forge_rsp(pair_edge, c.kind, c.cls, txn, dbid, 1'b0);
    while (cycle < pair_edge + 1) @(negedge clk);

    // Find both flits and their lanes
    forged = pair_rsp_index(c.kind, txn, 1'b1, r.start);
    own = pair_rsp_index(c.beside, r.txn, 1'b0, r.start);
    if (forged < 0 || own < 0 || u_home.rsp_log[forged].cycle + 1 != pair_edge ||
        u_home.rsp_log[own].cycle != u_home.rsp_log[forged].cycle) begin
      tb_error($sformatf("%s: stimulus off: forged %s and the home's %s not both sampled at edge %0d", what,
                         c.kind.name(), c.beside.name(), pair_edge));
    end else begin
      forged_lane = u_home.rsp_log[forged].lane;
      $display("[%0d] pair: %s: edge %0d: lane %0d %s cls %s txn 0x%02h dbid 0x%02h (forged), lane %0d %s txn 0x%02h (home)",
               cycle, what, pair_edge, forged_lane, c.kind.name(), c.cls.name(), txn, dbid, u_home.rsp_log[own].lane,
               c.beside.name(), r.txn);
    end
    repeat (4) @(posedge clk);
    link_status_expect({what, ", after the pair"}, 1'b1);

    // Expect the home's write to complete as if the forged flit had not come
    pair_finish(what, r);
    if (c.beside == RSP_RETRY) pair_check_retry(what, r, retry_edge);
    if (c.kind == RSP_WRITE_GRANT && r.dbid == dbid)
      tb_error($sformatf("%s: stimulus off: the home granted the forged dbid 0x%02h", what, dbid));
    link_status_expect({what, ", after the write"}, 1'b0);

    // A dropped Retry is not counted, so a CreditGrant now answers no Retry
    if (c.kind == RSP_RETRY && r.bs == 1) begin
      u_home.inject_rsp(RSP_CREDIT_GRANT, c.cls, 8'h00, 8'h00, 1'b0);
      repeat (40) @(posedge clk);
      resends = 0;
      foreach (u_home.req_log[i]) if (u_home.req_log[i].cycle > r.start && !u_home.req_log[i].allow_retry) resends++;
      if (resends != 0) tb_error($sformatf("%s: %0d re-sends after a CreditGrant of class %s", what, resends, c.cls.name()));
      link_status_expect({what, ", after a CreditGrant with no Retry"}, 1'b1);
    end
    pass = (total_errors() == errors_before);
    $display("[%0d] pair: %s: %s", cycle, what, pass ? "pass" : "FAIL");
  endtask

  // A forged response in a wrong state on one lane beside the same write's right response on the other.
  // The home picks the lane of a forged flit at random, so each case is run again until the forged flit
  // has been on lane 0. Runs with the lanes the other way round are checked the same way. The retried
  // write is calibrated only when its case comes, so that the earlier cases keep their random traffic.
  task automatic link_dropped_lane_pair();
    pair_case_t cases[6];
    longint grant_offset;
    longint comp_offset;
    longint retry_offset;
    bit [7:0] cal_txn;
    int failed;
    cases[0] = '{"a", "second WriteGrant beside the Comp", RSP_WRITE_GRANT, CLASS_WRITE, 1'b0, RSP_COMP};
    cases[1] = '{"b", "Comp beside the first WriteGrant", RSP_COMP, CLASS_WRITE, 1'b0, RSP_WRITE_GRANT};
    cases[2] = '{"c", "write Retry after the WriteGrant beside the Comp", RSP_RETRY, CLASS_WRITE, 1'b0, RSP_COMP};
    cases[3] = '{"d1", "WriteGrant with the index NUM_WR above the write's beside its first WriteGrant",
                 RSP_WRITE_GRANT, CLASS_WRITE, 1'b1, RSP_WRITE_GRANT};
    cases[4] = '{"d2", "read Retry naming the write beside its Comp", RSP_RETRY, CLASS_READ, 1'b0, RSP_COMP};
    cases[5] = '{"e", "Comp before the WriteGrant beside the write's Retry, then the CreditGrant", RSP_COMP,
                 CLASS_WRITE, 1'b0, RSP_RETRY};

    $display("[%0d] pair: one write of one line to 0x%010h, without forged flits", cycle, PAIR_ADDR);
    pair_calibrate(grant_offset, comp_offset, cal_txn);
    retry_offset = -1;
    failed = 0;
    foreach (cases[k]) begin
      int lane;
      bit pass;
      bit case_pass;
      $display("[%0d] pair: case %s: %s", cycle, cases[k].name, cases[k].what);
      case_pass = 1'b1;
      lane = -1;
      if (cases[k].beside == RSP_RETRY && retry_offset < 0) begin
        int errors_before;
        errors_before = total_errors();
        pair_calibrate_retry(cal_txn, retry_offset);
        if (total_errors() != errors_before || retry_offset <= 0) begin
          tb_error($sformatf("case %s: the retried write failed alone, Retry offset %0d", cases[k].name, retry_offset));
          case_pass = 1'b0;
        end
      end
      for (int attempt = 1; attempt <= PAIR_ATTEMPTS && lane != 0; attempt++) begin
        pair_attempt(cases[k], attempt, grant_offset, comp_offset, retry_offset, cal_txn, lane, pass);
        case_pass &= pass;
      end
      if (lane != 0) begin
        tb_error($sformatf("case %s: stimulus off: the forged flit never took lane 0 in %0d runs", cases[k].name,
                           PAIR_ATTEMPTS));
        case_pass = 1'b0;
      end
      if (!case_pass) failed++;
      $display("[%0d] pair: case %s: %s", cycle, cases[k].name, case_pass ? "PASS" : "FAIL");
    end
    $display("[%0d] pair: %0d of %0d cases failed", cycle, failed, $size(cases));
  endtask

  // Dispatcher
  task automatic run_early_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "link_early_response": link_early_response();
      "link_early_comp":     link_early_comp();
      "link_dropped_lane_pair": link_dropped_lane_pair();
      default:               found = 1'b0;
    endcase
    if (found) $display("[%0d] early: test %s done, %0d home errors", cycle, name, u_home.errors());
  endtask

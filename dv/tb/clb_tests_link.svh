// Link and ordering tests

  localparam int LINK_SIZE = $clog2(DATA_W / 8);
  localparam bit [39:0] LINK_BASE = 40'h00_2000_0000;

  longint link_w_beats;
  longint link_r_beats;
  bit [1:0] link_bresp[256];
  bit       link_bresp_seen[256];

  // RXDAT flits, RXDAT credits and read Retries at the link ports, by the edge that sampled them. Flits
  // and credit pulses are counted from reset, so that a flit can be matched with the credit that frees
  // its buffer entry.
  typedef struct {
    longint   at;
    longint   count;
    bit [7:0] txn_id;
    int       beat;
  } link_dat_rec_t;

  typedef struct {
    longint   at;
    bit [7:0] txn_id;
    int       lane;
    bit       injected;
  } link_retry_rec_t;

  typedef struct {
    longint            at;
    bit [7:0]          id;
    bit [1:0]          resp;
    bit [DATA_W-1:0]   data;
    bit                last;
  } link_r_rec_t;

  bit              link_port_log_on;
  longint          link_rxdat_count;
  longint          link_rxdat_lcrd_count;
  link_dat_rec_t   link_rxdat_log[$];
  longint          link_rxdat_lcrd_edge[longint];
  link_retry_rec_t link_retry_log[$];
  link_r_rec_t     link_r_log[$];

  // Count accepted W beats and R beats, and watch RXDAT and read Retries
  always @(posedge clk) begin
    if (!rst_n) begin
      link_rxdat_count = 0;
      link_rxdat_lcrd_count = 0;
    end else begin
      if (wvalid && wready) link_w_beats <= link_w_beats + 1;
      if (rvalid && rready) link_r_beats <= link_r_beats + 1;
      if (bvalid && bready) begin
        link_bresp[bid] <= bresp;
        link_bresp_seen[bid] <= 1'b1;
      end
      if (rxdat_valid) begin
        link_rxdat_count++;
        if (link_port_log_on) link_rxdat_log.push_back('{cycle + 1, link_rxdat_count, rxdat.txn_id, int'(rxdat.beat)});
      end
      if (rxdat_lcrd) begin
        link_rxdat_lcrd_count++;
        if (link_port_log_on) link_rxdat_lcrd_edge[link_rxdat_lcrd_count] = cycle + 1;
      end
      if (link_port_log_on && rvalid && rready) link_r_log.push_back('{cycle + 1, rid, rresp, rdata, rlast});
      for (int lane = 0; lane < RSP_LANES; lane++) begin
        if (link_port_log_on && rxrsp_valid[lane] && rxrsp[lane].kind == RSP_RETRY && rxrsp[lane].cls == CLASS_READ)
          link_retry_log.push_back('{cycle + 1, rxrsp[lane].txn_id, lane, u_home.rxrsp_injected[lane]});
      end
    end
  end

  function automatic bit [39:0] link_addr(int line_index);
    return LINK_BASE + 40'(line_index) * 40'd64;
  endfunction

  function automatic bit [33:0] link_line(bit [39:0] addr);
    return 34'(addr >> 6);
  endfunction

  // Queue one write of whole lines, random data, all strobes set
  task automatic link_write(bit [7:0] id, bit [39:0] addr, int lines, bit [2:0] prot = 3'b000,
                            bit [5:0] axi_user = 6'd0);
    bit [DATA_W-1:0] data[$];
    bit [STRB_W-1:0] strb[$];
    for (int n = 0; n < lines * BEATS_PER_LINE; n++) begin
      bit [DATA_W-1:0] beat;
      for (int k = 0; k < DATA_W / 32; k++) beat[32*k+:32] = $urandom;
      data.push_back(beat);
      strb.push_back('1);
    end
    axi_write(id, addr, lines * BEATS_PER_LINE - 1, LINK_SIZE, 1, prot, axi_user, data, strb);
  endtask

  // Queue one write of whole lines with random strobes
  task automatic link_write_partial(bit [7:0] id, bit [39:0] addr, int lines);
    bit [DATA_W-1:0] data[$];
    bit [STRB_W-1:0] strb[$];
    for (int n = 0; n < lines * BEATS_PER_LINE; n++) begin
      bit [DATA_W-1:0] beat;
      bit [STRB_W-1:0] mask;
      for (int k = 0; k < DATA_W / 32; k++) beat[32*k+:32] = $urandom;
      for (int k = 0; k < STRB_W; k++) mask[k] = ($urandom_range(0, 3) != 0);
      data.push_back(beat);
      strb.push_back(mask);
    end
    axi_write(id, addr, lines * BEATS_PER_LINE - 1, LINK_SIZE, 1, 3'b000, 6'd0, data, strb);
  endtask

  task automatic link_read(bit [7:0] id, bit [39:0] addr, int lines);
    axi_read(id, addr, lines * BEATS_PER_LINE - 1, LINK_SIZE, 1, 3'b000, 6'd0);
  endtask

  // Home log queries, -1 when absent
  function automatic longint link_req_cycle(bit [39:0] addr, bit allow_retry, int nth = 0);
    int seen = 0;
    foreach (u_home.req_log[i]) begin
      if (u_home.req_log[i].line == link_line(addr) && u_home.req_log[i].allow_retry == allow_retry) begin
        if (seen == nth) return u_home.req_log[i].cycle;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic longint link_grant_cycle(bit [39:0] addr, int nth = 0);
    int seen = 0;
    foreach (u_home.grant_log[i]) begin
      if (u_home.grant_log[i].line == link_line(addr)) begin
        if (seen == nth) return u_home.grant_log[i].cycle;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic longint link_ack_cycle(bit [39:0] addr, int nth = 0);
    int seen = 0;
    foreach (u_home.ack_log[i]) begin
      if (u_home.ack_log[i].line == link_line(addr)) begin
        if (seen == nth) return u_home.ack_log[i].cycle;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic int link_req_op(bit [39:0] addr);
    foreach (u_home.req_log[i]) if (u_home.req_log[i].line == link_line(addr)) return int'(u_home.req_log[i].op);
    return -1;
  endfunction

  // Check a before b, both present
  function automatic void link_expect_before(string what_a, longint a, string what_b, longint b);
    if (a < 0 || b < 0) tb_error($sformatf("%s (cycle %0d) or %s (cycle %0d) never happened", what_a, a, what_b, b));
    else if (!(a < b)) tb_error($sformatf("%s at cycle %0d is not before %s at cycle %0d", what_a, a, what_b, b));
    else $display("[%0d] link: %s (%0d) before %s (%0d)", cycle, what_a, a, what_b, b);
  endfunction

  task automatic link_wait_grant(bit [39:0] addr);
    while (link_grant_cycle(addr) < 0) @(posedge clk);
  endtask

  // Re-sent writes against allocation order: when a CreditGrant arrives, no older retried write may be
  // passed over. Writes are given by address in allocation order, a repeated address meaning its next write.
  task automatic link_check_credit_age(bit [39:0] order[]);
    bit [7:0] txn[$];
    longint retry_at[$];
    longint resent_at[$];
    int checked;
    foreach (order[k]) begin
      int nth;
      nth = 0;
      for (int m = 0; m < k; m++) if (order[m] == order[k]) nth++;
      txn.push_back(8'hFF);
      foreach (u_home.req_log[i]) begin
        if (u_home.req_log[i].line == link_line(order[k]) && u_home.req_log[i].allow_retry) begin
          if (nth == 0) begin
            txn[k] = u_home.req_log[i].txn_id;
            break;
          end
          nth--;
        end
      end
      retry_at.push_back(-1);
      resent_at.push_back(-1);
      foreach (u_home.rsp_log[i])
        if (u_home.rsp_log[i].rsp.kind == RSP_RETRY && u_home.rsp_log[i].rsp.txn_id == txn[k] && retry_at[k] < 0)
          retry_at[k] = u_home.rsp_log[i].cycle;
      foreach (u_home.req_log[i])
        if (!u_home.req_log[i].allow_retry && u_home.req_log[i].txn_id == txn[k] && resent_at[k] < 0)
          resent_at[k] = u_home.req_log[i].cycle;
      $display("[%0d] link: write %0d line %0h txn %02h retried at %0d, re-sent at %0d", cycle, k,
               link_line(order[k]), txn[k], retry_at[k], resent_at[k]);
    end
    checked = 0;
    foreach (order[k]) begin
      longint grant_at;
      if (resent_at[k] < 0) continue;
      grant_at = -1;
      foreach (u_home.rsp_log[i])
        if (u_home.rsp_log[i].rsp.kind == RSP_CREDIT_GRANT && u_home.rsp_log[i].rsp.cls == CLASS_WRITE &&
            u_home.rsp_log[i].cycle < resent_at[k])
          grant_at = u_home.rsp_log[i].cycle;
      for (int m = 0; m < k; m++) begin
        if (retry_at[m] >= 0 && retry_at[m] < grant_at && (resent_at[m] < 0 || resent_at[m] > resent_at[k]))
          tb_error($sformatf("write %0d re-sent at %0d ahead of older retried write %0d (Retry at %0d)", k,
                             resent_at[k], m, retry_at[m]));
      end
      checked++;
    end
    if (checked == 0) tb_error("no write was re-sent");
  endtask

  // Registers
  task automatic link_commit(bit strong_mode);
    bit slverr;
    bit [31:0] value;
    apb_write(12'h008, {31'd0, strong_mode}, 3'b000, slverr);
    if (slverr) tb_error("CTRL write returned PSLVERR");
    apb_write(12'h00C, 32'd1, 3'b000, slverr);
    do apb_read(12'h00C, value, 3'b000, slverr);
    while (value[0]);
    apb_read(12'h010, value, 3'b000, slverr);
    if (value != {29'd0, strong_mode, 2'b00})
      tb_error($sformatf("STATUS %08h after commit, expected STRONG_ACTIVE %0b and no LINK_ERR", value, strong_mode));
    $display("[%0d] link: commit done, strong mode %0b", cycle, strong_mode);
  endtask

  task automatic link_region(int n, bit [39:0] base, bit [39:0] size, bit [31:0] region_attr);
    bit slverr;
    bit [11:0] at;
    bit [31:0] words[5];
    at = 12'h400 + 12'(n * 32);
    words = '{32'(base) & 32'hFFFF_FFC0, 32'(base >> 32), 32'(size) & 32'hFFFF_FFC0, 32'(size >> 32), region_attr};
    foreach (words[k]) begin
      apb_write(at + 12'(4 * k), words[k], 3'b000, slverr);
      if (slverr) tb_error($sformatf("region register %03h write returned PSLVERR", at + 12'(4 * k)));
    end
  endtask

  // Home settings shared by the directed tests
  task automatic link_home_default();
    u_home.set_trackers(16);
    u_home.set_grant_latency(10, 20);
    u_home.set_comp_latency(2, 6);
    u_home.set_retry(0, 4, 12, 8, 24);
    u_home.set_credits(8, 8, 8);
  endtask

  // Oldest write retried after three younger writes of its chain are granted
  task automatic link_oldest_retried();
    bit [39:0] a[4];
    link_home_default();
    foreach (a[k]) a[k] = link_addr(k);
    u_home.force_retry(a[0], 1, 300);
    $display("[%0d] link: four writes on id 1, the first retried with a late credit", cycle);
    foreach (a[k]) link_write(8'h01, a[k], 1);
    wait_idle();
    if (link_req_cycle(a[0], 0) < 0) tb_error("the oldest write was never re-sent");
    for (int k = 1; k < 4; k++) begin
      link_expect_before($sformatf("first request of younger write %0d", k), link_req_cycle(a[k], 1),
                         "re-sent oldest write", link_req_cycle(a[0], 0));
      link_expect_before($sformatf("grant of younger write %0d", k), link_grant_cycle(a[k]),
                         "re-sent oldest write", link_req_cycle(a[0], 0));
      link_expect_before($sformatf("CompAck of write %0d", k - 1), link_ack_cycle(a[k-1]),
                         $sformatf("CompAck of write %0d", k), link_ack_cycle(a[k]));
    end
  endtask

  // A failing write between two passing writes of one chain
  task automatic link_fail_middle();
    bit [39:0] a[3];
    link_home_default();
    foreach (a[k]) a[k] = link_addr(16 + k);
    link_region(0, a[1], 40'd64, 32'h0000_FF03);
    link_commit(1'b0);
    u_home.force_retry(a[0], 1, 80);
    $display("[%0d] link: pass, fail (non-secure to a secure region), pass on id 2", cycle);
    link_write(8'h02, a[0], 1);
    link_write(8'h02, a[1], 1, 3'b010);
    link_write(8'h02, a[2], 1);
    wait_idle();
    if (link_req_cycle(a[1], 1) >= 0 || link_req_cycle(a[1], 0) >= 0)
      tb_error("the failing write sent a request");
    link_expect_before("CompAck of the first write", link_ack_cycle(a[0]), "CompAck of the third write",
                       link_ack_cycle(a[2]));
    link_expect_before("first request of the third write", link_req_cycle(a[2], 1),
                       "re-sent first write", link_req_cycle(a[0], 0));
  endtask

  // Two writes to one line, the first retried, in one chain or two
  task automatic link_same_line(bit two_chains);
    bit [39:0] a;
    link_home_default();
    a = link_addr(32);
    u_home.force_retry(a, 1, 60);
    $display("[%0d] link: two writes to one line on %s, the first retried", cycle,
             two_chains ? "ids 3 and 4" : "id 3");
    link_write(8'h03, a, 1);
    link_write(two_chains ? 8'h04 : 8'h03, a, 1);
    wait_idle();
    link_expect_before("grant of the first write", link_grant_cycle(a, 0), "request of the second write",
                       link_req_cycle(a, 1, 1));
    link_expect_before("CompAck of the first write", link_ack_cycle(a, 0), "CompAck of the second write",
                       link_ack_cycle(a, 1));
  endtask

  // Strong-mode read to a line that an older write still holds
  task automatic link_strong_read_held();
    bit [39:0] a;
    bit [39:0] b;
    link_home_default();
    a = link_addr(40);
    b = link_addr(41);
    link_commit(1'b1);
    u_home.force_retry(b, 1, 200);
    $display("[%0d] link: strong mode, write B retried, write A granted and held, then read A", cycle);
    link_write(8'h05, b, 1);
    link_write(8'h06, a, 1);
    link_wait_grant(a);
    link_read(8'h07, a, 1);
    wait_idle();
    link_expect_before("CompAck of the older retried write", link_ack_cycle(b), "CompAck of the held write",
                       link_ack_cycle(a));
    link_expect_before("CompAck of the held write", link_ack_cycle(a), "read request to its line",
                       link_req_cycle(a, 1, 1));
    link_commit(1'b0);
  endtask

  // Many chains, retries and same-line collisions on a 4-tracker home
  task automatic link_stress(bit strong_mode);
    int bursts;
    link_home_default();
    u_home.set_trackers(4);
    u_home.set_grant_latency(2, 30);
    u_home.set_comp_latency(0, 8);
    u_home.set_retry(35, 2, 12, 2, 24);
    u_home.set_credits(3, 2, 2);
    if (strong_mode) link_commit(1'b1);
    bursts = 0;
    $display("[%0d] link: stress, 4 trackers, 35%% retries, 4 write ids, 2 read ids, 24 lines", cycle);
    for (int n = 0; n < 160; n++) begin
      int kind;
      int line;
      int lines;
      kind = $urandom_range(0, 9);
      line = $urandom_range(0, 23);
      lines = $urandom_range(1, 3);
      if (kind < 4) link_write(8'(16 + kind), link_addr(64 + line), lines);
      else if (kind < 7) link_write_partial(8'(16 + kind - 4), link_addr(64 + line), lines);
      else link_read(8'(32 + kind % 2), link_addr(64 + line), 1);
      bursts++;
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 20)) @(posedge clk);
    end
    wait_idle();
    u_home.report();
    if (u_home.stat_retries == 0) tb_error("stress run made no retries");
    if (strong_mode) link_commit(1'b0);
  endtask

  // Tight link credits, error injection and retries on a 4-tracker home
  task automatic link_stress_tight();
    int comp_errors;
    int read_errors;
    link_home_default();
    u_home.set_trackers(4);
    u_home.set_grant_latency(1, 12);
    u_home.set_comp_latency(0, 3);
    u_home.set_retry(50, 1, 6, 1, 10);
    u_home.set_credits(1, 1, 1);
    u_home.set_error_range(1'b1, link_addr(64), link_addr(68));
    u_home.set_error_range(1'b0, link_addr(300), link_addr(420));
    $display("[%0d] link: one credit per channel, 50%% retries, write errors on 4 of 24 lines, read errors on 8 shared lines",
             cycle);

    // Reads of both ids share lines, the failing lines included
    for (int n = 0; n < 120; n++) begin
      int kind;
      int line;
      kind = $urandom_range(0, 6);
      line = $urandom_range(0, 23);
      if (kind < 3) link_write(8'(16 + kind), link_addr(64 + line), $urandom_range(1, 2));
      else if (kind < 4) link_write_partial(8'h13, link_addr(64 + line), 1);
      else if (kind < 6) link_read(8'(32 + kind % 2), link_addr(64 + line), 1);
      else link_read(8'(32 + n % 2), link_addr(300 + line % 8), 1);
    end
    wait_idle();
    u_home.set_error_range(1'b1, 40'd0, 40'd0);
    u_home.set_error_range(1'b0, 40'd0, 40'd0);
    u_home.report();

    // Make sure both kinds of injected error were seen
    comp_errors = 0;
    read_errors = 0;
    foreach (u_home.rsp_log[i]) if (u_home.rsp_log[i].rsp.kind == RSP_COMP && u_home.rsp_log[i].rsp.err) comp_errors++;
    foreach (u_home.read_log[i]) if (u_home.read_log[i].err) read_errors++;
    $display("[%0d] link: %0d Comp errors, %0d read lines with errors", cycle, comp_errors, read_errors);
    if (comp_errors == 0 || read_errors == 0) tb_error("error injection did not reach both directions");
  endtask

  // Write credits go to the oldest retried write by allocation age
  task automatic link_credit_by_age();
    bit [39:0] a;
    bit [39:0] w[4];
    link_home_default();
    u_home.set_trackers(4);
    a = link_addr(100);
    foreach (w[k]) w[k] = link_addr(101 + k);
    u_home.force_retry(a, 1, 150);
    foreach (w[k]) u_home.force_retry(w[k], 1, 10);
    $display("[%0d] link: W0 to A retried, W1 to A held, W2..W5 retried and granted first", cycle);
    link_write(8'h30, a, 1);
    link_write(8'h31, a, 1);
    foreach (w[k]) link_write(8'h32, w[k], 1);
    wait_idle();

    // Each write credit goes to the oldest retried write in allocation order
    begin
      bit [39:0] order[6];
      order = '{a, a, w[0], w[1], w[2], w[3]};
      link_check_credit_age(order);
    end
    link_expect_before("grant of W0", link_grant_cycle(a, 0), "request of W1", link_req_cycle(a, 1, 1));
  endtask

  // A retried non-snooped write and snooped younger writes of its chain, 4 trackers
  task automatic link_owed_credit_class();
    bit [39:0] a;
    bit [39:0] w[4];
    link_home_default();
    u_home.set_trackers(4);
    u_home.set_retry(20, 4, 12, 8, 24);
    a = link_addr(120);
    foreach (w[k]) w[k] = link_addr(121 + k);
    link_region(1, a, 40'd64, 32'h0000_FF01);
    link_commit(1'b0);
    u_home.force_retry(a, 1, 60);
    $display("[%0d] link: non-snooped W1 retried, snooped W2..W5 behind it on id 8", cycle);
    link_write(8'h08, a, 1);
    foreach (w[k]) link_write(8'h08, w[k], 1);
    wait_idle();
    if (link_req_op(a) != int'(clb_link_pkg::OP_WRITE_NO_SNOOP)) tb_error($sformatf("W1 sent as op %0d, expected WriteNoSnoop", link_req_op(a)));
    foreach (w[k]) begin
      if (link_req_op(w[k]) != int'(clb_link_pkg::OP_WRITE_UNIQUE_FULL))
        tb_error($sformatf("W%0d sent as op %0d, expected WriteUniqueFull", k + 2, link_req_op(w[k])));
      link_expect_before("CompAck of W1", link_ack_cycle(a), $sformatf("CompAck of W%0d", k + 2), link_ack_cycle(w[k]));
    end
  endtask

  // A held write and its younger chain members must not fill the home
  task automatic link_inorder_send();
    bit [39:0] l;
    bit [39:0] x[4];
    link_home_default();
    u_home.set_trackers(4);
    l = link_addr(140);
    foreach (x[k]) x[k] = link_addr(141 + k);
    u_home.force_retry(l, 1, 200);
    $display("[%0d] link: Y0 to L retried on id 9, O to L and X1..X4 on id 10", cycle);
    link_write(8'h09, l, 1);
    link_write(8'h0A, l, 1);
    foreach (x[k]) link_write(8'h0A, x[k], 1);
    wait_idle();
    link_expect_before("grant of Y0", link_grant_cycle(l, 0), "request of O", link_req_cycle(l, 1, 1));
    foreach (x[k])
      link_expect_before("request of O", link_req_cycle(l, 1, 1), $sformatf("request of X%0d", k + 1),
                         link_req_cycle(x[k], 1));
  endtask

  // Two responses in one cycle on both RXRSP lanes
  task automatic link_dual_lane_rsp();
    int dual_before;
    int both_lanes;
    link_home_default();
    u_home.set_trackers(64);
    u_home.set_grant_latency(1, 6);
    u_home.set_comp_latency(0, 2);
    u_home.set_retry(10, 1, 6, 1, 8);
    dual_before = u_home.stat_dual_rsp;
    $display("[%0d] link: 4 ids of short writes with fast grants and Comps", cycle);
    for (int n = 0; n < 120; n++) link_write(8'(64 + n % 4), link_addr(200 + n), 1);
    wait_idle();

    // Count cycles with a flit on both lanes
    both_lanes = 0;
    for (int i = 1; i < u_home.rsp_log.size(); i++)
      if (u_home.rsp_log[i].cycle == u_home.rsp_log[i-1].cycle && u_home.rsp_log[i].lane != u_home.rsp_log[i-1].lane)
        both_lanes++;
    $display("[%0d] link: %0d cycles carried two responses", cycle, u_home.stat_dual_rsp - dual_before);
    if (both_lanes == 0 || u_home.stat_dual_rsp == dual_before) tb_error("no cycle carried responses on both lanes");
  endtask

  // A commit that changes the mode in mid-burst keeps the burst's error
  task automatic link_mode_change_mid_burst();
    bit [39:0] a;
    bit slverr;
    bit [31:0] value;
    longint done;
    int lines_before;
    int lines_after;
    link_home_default();
    u_home.set_trackers(128);
    u_home.set_grant_latency(150, 200);
    a = link_addr(512);
    link_region(2, a, 40'd64, 32'h0000_FF03);
    link_commit(1'b0);
    $display("[%0d] link: 256-beat burst whose first line fails, mode change committed in mid-burst", cycle);
    link_write(8'h0B, a, 256 / BEATS_PER_LINE, 3'b010);
    repeat (40) @(posedge clk);
    apb_write(12'h008, 32'd1, 3'b000, slverr);
    if (slverr) tb_error("CTRL write returned PSLVERR");
    apb_write(12'h00C, 32'd1, 3'b000, slverr);
    if (slverr) tb_error("COMMIT write returned PSLVERR");
    apb_read(12'h00C, value, 3'b000, slverr);
    if (!value[0]) tb_error("commit was not busy while a burst was in flight");
    while (value[0]) apb_read(12'h00C, value, 3'b000, slverr);
    done = cycle;
    wait_idle();
    apb_read(12'h010, value, 3'b000, slverr);
    if (value != 32'h4) tb_error($sformatf("STATUS %08h after the burst, expected only STRONG_ACTIVE", value));

    // The burst must straddle the commit and end with SLVERR
    lines_before = 0;
    lines_after = 0;
    foreach (u_home.req_log[i]) begin
      if (u_home.req_log[i].line > link_line(a) && u_home.req_log[i].line < link_line(a) + 34'(256 / BEATS_PER_LINE)) begin
        if (u_home.req_log[i].cycle < done) lines_before++;
        else lines_after++;
      end
    end
    $display("[%0d] link: commit done at %0d, %0d line requests before it and %0d after", cycle, done, lines_before, lines_after);
    if (lines_before == 0 || lines_after == 0) tb_error("the commit did not cut the burst");
    if (!link_bresp_seen[8'h0B] || link_bresp[8'h0B] != 2'b10)
      tb_error($sformatf("BRESP of the cut burst is %0d (seen %0b), expected SLVERR", link_bresp[8'h0B],
                         link_bresp_seen[8'h0B]));
    link_commit(1'b0);
  endtask

  // A retried write does not hold back the requests of younger writes
  task automatic link_retry_no_block();
    bit [39:0] a[6];
    link_home_default();
    foreach (a[k]) a[k] = link_addr(160 + k);
    u_home.force_retry(a[0], 1, 250);
    $display("[%0d] link: W0 retried with a late credit, W1..W5 on id 12 and reads on id 13", cycle);
    foreach (a[k]) link_write(8'h0C, a[k], 1);
    link_read(8'h0D, link_addr(170), 4);
    wait_idle();
    for (int k = 1; k < 6; k++)
      link_expect_before($sformatf("request of W%0d", k), link_req_cycle(a[k], 1), "re-sent W0",
                         link_req_cycle(a[0], 0));
    link_expect_before("read request", link_req_cycle(link_addr(170), 1), "re-sent W0", link_req_cycle(a[0], 0));
  endtask

  // Measure beats per cycle over a window after warm-up
  task automatic link_measure(bit is_write, longint warm, longint window, output real ratio,
                              output longint beats, output longint cycles);
    longint b0;
    longint c0;
    if (is_write) begin
      while (link_w_beats < warm) @(posedge clk);
      b0 = link_w_beats;
      c0 = cycle;
      while (link_w_beats < warm + window) @(posedge clk);
      beats = link_w_beats - b0;
    end else begin
      while (link_r_beats < warm) @(posedge clk);
      b0 = link_r_beats;
      c0 = cycle;
      while (link_r_beats < warm + window) @(posedge clk);
      beats = link_r_beats - b0;
    end
    cycles = cycle - c0;
    ratio = real'(beats) / real'(cycles);
  endtask

  function automatic void link_report_target(string name, real ratio, longint beats, longint cycles,
                                             real target, string conditions);
    if (target > 0.0) begin
      $display("PERF %s: %0.1f%% of peak (%0d beats in %0d cycles, DATA_W %0d; %s), target %0.0f%%: target %s",
               name, 100.0 * ratio, beats, cycles, DATA_W, conditions, 100.0 * target,
               (ratio >= target) ? "met" : "missed");
      if (ratio < target) tb_error($sformatf("%s %0.1f%% below the target %0.0f%%", name, 100.0 * ratio, 100.0 * target));
    end else begin
      $display("PERF %s: %0.1f%% of peak (%0d beats in %0d cycles, DATA_W %0d; %s), no target", name,
               100.0 * ratio, beats, cycles, DATA_W, conditions);
    end
  endfunction

  // Read bandwidth: 8 IDs, aligned INCR16, latency 60 to 140, no retries
  task automatic perf_read_bw();
    real ratio;
    longint beats;
    longint cycles;
    int bursts;
    u_home.set_trackers(256);
    u_home.set_grant_latency(60, 140);
    u_home.set_retry(0, 4, 12, 8, 24);
    u_home.set_credits(15, 15, 15);
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);
    bursts = 12000 / 16;
    $display("[%0d] perf: %0d INCR16 reads on 8 ids", cycle, bursts);
    for (int n = 0; n < bursts; n++) axi_read(8'(n % 8), LINK_BASE + 40'(n) * 40'(16 * DATA_W / 8), 15, LINK_SIZE, 1, 3'b000, 6'd0);
    link_measure(1'b0, 2000, 8000, ratio, beats, cycles);
    link_report_target("read bandwidth", ratio, beats, cycles, 0.95,
                       "8 ids, aligned INCR16, read latency 60-140, no retries, RREADY high");
    wait_idle();
  endtask

  // CompAck wait of one watched write, counted at the link ports as the interface specifies it:
  // cycles from its Comp to its CompAck in which the bridge holds a TXRSP credit and sends no other CompAck
  localparam int LINK_ACK_BOUND = 4;

  bit            link_watch_on;
  bit [7:0]      link_watch_txn;
  longint        link_watch_comp;
  int            link_watch_wait;
  bit [7:0]      link_dbid_txn[256];
  longint        link_txn_ack[256];
  int            link_txrsp_credits;
  longint        link_b_at[256];

  always @(posedge clk) begin
    if (!rst_n) begin
      link_txrsp_credits <= 0;
    end else begin
      for (int l = 0; l < RSP_LANES; l++) begin
        if (rxrsp_valid[l] && rxrsp[l].kind == RSP_WRITE_GRANT) begin
          link_dbid_txn[rxrsp[l].dbid] = rxrsp[l].txn_id;
          link_txn_ack[rxrsp[l].txn_id] = -1;
        end
        if (rxrsp_valid[l] && rxrsp[l].kind == RSP_COMP && link_watch_on && rxrsp[l].txn_id == link_watch_txn)
          link_watch_comp = cycle;
      end
      if (txrsp_valid) link_txn_ack[link_dbid_txn[txrsp.dbid]] = cycle;
      if (link_watch_on && link_watch_comp >= 0 && link_txn_ack[link_watch_txn] < 0 && link_txrsp_credits > 0 &&
          !txrsp_valid)
        link_watch_wait++;
      if (bvalid && bready) link_b_at[bid] = cycle;
      link_txrsp_credits <= link_txrsp_credits + int'(txrsp_lcrd) - int'(txrsp_valid);
    end
  end

  // Transaction of the first request of a line, 255 when absent
  function automatic bit [7:0] link_req_txn(bit [39:0] addr);
    foreach (u_home.req_log[i])
      if (u_home.req_log[i].line == link_line(addr) && u_home.req_log[i].allow_retry) return u_home.req_log[i].txn_id;
    return 8'hFF;
  endfunction

  // A write of another chain gets its Comp while a stream of failing lines finishes, and its CompAck must
  // still leave within the bound. The failing lines wait behind a retried elder, so all of them become
  // ready together once that elder's CompAck is sent.
  task automatic link_ack_beside_failing();
    bit [39:0] elder;
    bit [39:0] fail_base;
    bit [39:0] other;
    int fail_lines;
    bit [7:0] elder_txn;
    bit [7:0] other_txn;
    longint elder_ack;
    link_home_default();
    u_home.set_grant_latency(10, 10);
    u_home.set_comp_latency(2, 2);
    fail_lines = NUM_WR / 2;
    elder = link_addr(100);
    fail_base = link_addr(128);
    other = link_addr(104);
    link_region(0, fail_base, 40'(fail_lines) * 40'd64, 32'h0000_FF03);
    link_commit(1'b0);
    u_home.force_retry(elder, 1, 150);
    link_watch_on = 1'b0;
    link_watch_comp = -1;
    link_watch_wait = 0;
    link_b_at[2] = -1;
    $display("[%0d] link: id 2 writes one line, retried, then %0d lines that fail the check", cycle, fail_lines);
    link_write(8'h02, elder, 1);
    link_write(8'h02, fail_base, fail_lines, 3'b010);

    // Start the other chain as the elder is re-sent, so its Comp meets the failing stream
    while (link_req_cycle(elder, 0) < 0) @(posedge clk);
    $display("[%0d] link: elder re-sent, id 3 writes one line", cycle);
    link_write(8'h03, other, 1);
    while (link_req_cycle(other, 1) < 0) @(posedge clk);
    other_txn = link_req_txn(other);
    elder_txn = link_req_txn(elder);
    link_watch_txn = other_txn;
    link_watch_on = 1'b1;
    wait_idle();
    link_watch_on = 1'b0;

    // The failing lines must still have been finishing when the Comp arrived
    elder_ack = link_txn_ack[elder_txn];
    $display("[%0d] link: elder CompAck at %0d, other Comp at %0d and CompAck at %0d, failing burst B at %0d", cycle,
             elder_ack, link_watch_comp, link_txn_ack[other_txn], link_b_at[2]);
    if (link_watch_comp < 0 || link_txn_ack[other_txn] < 0 || elder_ack < 0 || link_b_at[2] < 0)
      tb_error("a Comp, CompAck or B response of the scenario never happened");
    else if (!(elder_ack < link_watch_comp && link_txn_ack[other_txn] < link_b_at[2]))
      tb_error("the Comp of the other chain did not arrive while the failing lines were finishing");
    if (link_watch_wait > LINK_ACK_BOUND)
      tb_error($sformatf("CompAck of the other chain waited %0d cycles with credit, bound %0d", link_watch_wait,
                         LINK_ACK_BOUND));
    else
      $display("[%0d] link: CompAck of the other chain waited %0d cycles with credit, bound %0d", cycle,
               link_watch_wait, LINK_ACK_BOUND);
  endtask

  // Ordered write bandwidth: one ID in strong mode with 5% retries
  task automatic perf_write_bw();
    real ratio;
    longint beats;
    longint cycles;
    int bursts;
    int window;
    if (!$value$plusargs("PERF_BEATS=%d", window)) window = 48000;
    u_home.set_trackers(256);
    u_home.set_grant_latency(40, 100);
    u_home.set_comp_latency(1, 4);
    u_home.set_retry(5, 4, 12, 8, 24);
    u_home.set_credits(15, 15, 15);
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);
    link_commit(1'b1);
    bursts = (window + 4000) / 16;
    $display("[%0d] perf: %0d aligned full-line INCR16 writes on one id, strong mode, %0d beats measured", cycle,
             bursts, window);
    for (int n = 0; n < bursts; n++) begin
      bit [DATA_W-1:0] data[$];
      bit [STRB_W-1:0] strb[$];
      for (int k = 0; k < 16; k++) begin
        data.push_back({DATA_W / 32{32'(n * 16 + k)}});
        strb.push_back('1);
      end
      axi_write(8'h01, LINK_BASE + 40'(n) * 40'(16 * DATA_W / 8), 15, LINK_SIZE, 1, 3'b000, 6'd0, data, strb);
    end
    while (link_w_beats < 2000) @(posedge clk);
`ifndef CLB_NETLIST
    u_wr_occ.start();
`endif
    link_measure(1'b1, 2000, window, ratio, beats, cycles);
`ifndef CLB_NETLIST
    u_wr_occ.stop();
    u_wr_occ.report();
`endif
    link_report_target("ordered write bandwidth", ratio, beats, cycles, 0.90,
                       "one id, strong mode, full lines, grant 40-100, Comp 1-4, 5% retried, Retry 4-12, CreditGrant 8-24, link credits 15");
    wait_idle();
    u_home.report();
  endtask

  // Full duplex at full rate, figure only
  task automatic perf_duplex();
    real read_ratio;
    real write_ratio;
    longint beats;
    longint cycles;
    int bursts;
    u_home.set_trackers(256);
    u_home.set_grant_latency(60, 100);
    u_home.set_comp_latency(1, 4);
    u_home.set_retry(5, 4, 12, 8, 24);
    u_home.set_credits(15, 15, 15);
    set_gaps(0, 0, 0);
    set_backpressure(0, 0);
    bursts = 6000 / 16;
    $display("[%0d] perf: full duplex, %0d INCR16 reads on 8 ids and %0d INCR16 writes on 4 ids", cycle, bursts,
             bursts);
    for (int n = 0; n < bursts; n++) begin
      bit [DATA_W-1:0] data[$];
      bit [STRB_W-1:0] strb[$];
      for (int k = 0; k < 16; k++) begin
        data.push_back({DATA_W / 32{32'(n * 16 + k)}});
        strb.push_back('1);
      end
      axi_read(8'(n % 8), LINK_BASE + 40'(n) * 40'(16 * DATA_W / 8), 15, LINK_SIZE, 1, 3'b000, 6'd0);
      axi_write(8'(16 + n % 4), 40'h00_4000_0000 + 40'(n) * 40'(16 * DATA_W / 8), 15, LINK_SIZE, 1, 3'b000,
                6'd0, data, strb);
    end
    fork
      begin
        longint read_beats;
        longint read_cycles;
        link_measure(1'b0, 1000, 3000, read_ratio, read_beats, read_cycles);
        link_report_target("full-duplex read bandwidth", read_ratio, read_beats, read_cycles, 0.0,
                           "8 ids INCR16 reads with 4 ids INCR16 writes, latency 60-100, 5% retried");
      end
      begin
        link_measure(1'b1, 1000, 3000, write_ratio, beats, cycles);
        link_report_target("full-duplex write bandwidth", write_ratio, beats, cycles, 0.0,
                           "4 ids INCR16 writes with 8 ids INCR16 reads, latency 60-100, 5% retried");
      end
    join
    wait_idle();
  endtask

  // Home cycle in which the bridge sampled the nth response of a kind and class, -1 when absent. The
  // home logs a response one cycle before the bridge samples it.
  function automatic longint link_rsp_edge(rsp_kind_e kind, req_class_e cls, longint after, int nth = 0);
    foreach (u_home.rsp_log[i]) begin
      if (u_home.rsp_log[i].injected || u_home.rsp_log[i].rsp.kind != kind || u_home.rsp_log[i].rsp.cls != cls ||
          u_home.rsp_log[i].cycle < after)
        continue;
      if (nth == 0) return u_home.rsp_log[i].cycle + 1;
      nth--;
    end
    return -1;
  endfunction

  // Re-sent requests go ahead of new ones on a home that keeps one TXREQ credit
  task automatic link_resend_first();
    bit [39:0] rd_addr[6];
    bit [39:0] wr_addr[6];
    int after[2];
    link_home_default();
    u_home.set_credits(1, 8, 8);
    u_home.set_txreq_credit_delay(0, 6);
    u_home.set_retry(0, 4, 12, 5, 30);
    foreach (rd_addr[k]) begin
      rd_addr[k] = link_addr(600 + k);
      wr_addr[k] = link_addr(620 + k);
    end
    u_home.force_retry(rd_addr[0], 1, -1);
    u_home.force_retry(wr_addr[0], 1, -1);
    $display("[%0d] link: six writes and six reads on ids 0 to 5, one TXREQ credit, the first of each retried",
             cycle);
    for (int k = 0; k < 6; k++) begin
      link_write(8'(k), wr_addr[k], 1);
      link_read(8'(k), rd_addr[k], 1);
    end
    wait_idle();

    // Both re-sends went out, each with new requests still behind it
    after = '{0, 0};
    for (int c = 0; c < 2; c++) begin
      bit [39:0] addr;
      longint retry_at;
      longint grant_at;
      longint resent_at;
      addr = (c == 1) ? wr_addr[0] : rd_addr[0];
      resent_at = link_req_cycle(addr, 0);
      retry_at = link_rsp_edge(RSP_RETRY, req_class_e'(c), 0);
      grant_at = link_rsp_edge(RSP_CREDIT_GRANT, req_class_e'(c), 0);
      foreach (u_home.req_log[i]) if (u_home.req_log[i].allow_retry && u_home.req_log[i].cycle > resent_at) after[c]++;
      $display("[%0d] link: %s Retry at %0d, CreditGrant at %0d, re-send at %0d, %0d new requests after it", cycle,
               (c == 1) ? "write" : "read", retry_at, grant_at, resent_at, after[c]);
      if (resent_at < 0 || grant_at < 0)
        tb_error($sformatf("the first %s was not retried and re-sent", (c == 1) ? "write" : "read"));
      else if (resent_at <= grant_at)
        tb_error($sformatf("the %s re-send at %0d comes before its CreditGrant at %0d", (c == 1) ? "write" : "read",
                           resent_at, grant_at));
      if (after[c] == 0)
        tb_error($sformatf("no new request waited behind the %s re-send", (c == 1) ? "write" : "read"));
    end
    if (u_home.stat_resends[0] != 1 || u_home.stat_resends[1] != 1)
      tb_error($sformatf("the home took %0d read and %0d write re-sends, expected one each", u_home.stat_resends[0],
                         u_home.stat_resends[1]));
  endtask

  // Wait for the first request to a line and return its transaction ID
  task automatic link_wait_txn(input string what, input bit [39:0] addr, input bit allow_retry,
                               output bit [7:0] txn_id);
    for (int waited = 0; waited < 2000 && link_req_cycle(addr, allow_retry) < 0; waited++) @(posedge clk);
    txn_id = link_req_txn(addr);
    if (link_req_cycle(addr, allow_retry) < 0)
      tb_error($sformatf("%s: no request with allow-retry %0b for line 0x%09h", what, allow_retry, link_line(addr)));
  endtask

  // Check STATUS.LINK_ERR and clear it when set
  task automatic link_status_expect(input string what, input bit link_err);
    bit [31:0] value;
    reg_read(12'h010, value);
    if (value[1] != link_err)
      tb_error($sformatf("%s: STATUS %08h, LINK_ERR %0b, expected %0b", what, value, value[1], link_err));
    else
      $display("[%0d] link: %s: LINK_ERR %0b", cycle, what, link_err);
    if (!value[1]) return;
    reg_write(12'h010, 32'h2);
    reg_read(12'h010, value);
    if (value[1]) tb_error($sformatf("%s: STATUS %08h, LINK_ERR still set after writing 1", what, value));
  endtask

  // Follow a dropped Retry: it sets LINK_ERR, a CreditGrant with no Retry left is dropped as well, and
  // the next retried request waits for the CreditGrant of the home
  task automatic link_after_dropped_retry(input string what, input bit is_write, input bit [39:0] next_addr);
    req_class_e cls;
    longint retried_at;
    longint grant_at;
    longint resent_at;
    cls = is_write ? CLASS_WRITE : CLASS_READ;
    repeat (4) @(posedge clk);
    link_status_expect({what, ", after the Retry"}, 1'b1);
    ext_wait_idle(3000, what);

    // Extra CreditGrant
    $display("[%0d] link: %s: CreditGrant of class %s with no Retry outstanding", cycle, what, cls.name());
    u_home.inject_rsp(RSP_CREDIT_GRANT, cls, 8'h00, 8'h00, 1'b0);
    repeat (20) @(posedge clk);
    link_status_expect({what, ", after the extra CreditGrant"}, 1'b1);

    // Next retried request, with a late CreditGrant
    u_home.force_retry(next_addr, 1, 200);
    if (is_write) link_write(8'h01, next_addr, 1);
    else link_read(8'h01, next_addr, 1);
    ext_wait_idle(3000, what);
    retried_at = link_req_cycle(next_addr, 1);
    resent_at = link_req_cycle(next_addr, 0);
    grant_at = link_rsp_edge(RSP_CREDIT_GRANT, cls, retried_at);
    $display("[%0d] link: %s: next request at %0d, CreditGrant at %0d, re-send at %0d", cycle, what, retried_at, grant_at,
             resent_at);
    if (retried_at < 0 || grant_at < 0 || resent_at < 0)
      tb_error($sformatf("%s: the next request was not retried, granted and re-sent", what));
    else if (resent_at <= grant_at)
      tb_error($sformatf("%s: re-send at %0d does not wait for the CreditGrant of the home at %0d", what, resent_at,
                         grant_at));
    link_status_expect({what, ", after the next request"}, 1'b0);
  endtask

  // Retries in the wrong state are dropped and not counted
  task automatic link_retry_dropped(input bit is_write);
    string name;
    req_class_e cls;
    bit [39:0] addr;
    bit [7:0] txn_id;
    int line;
    link_home_default();
    cls = is_write ? CLASS_WRITE : CLASS_READ;
    name = is_write ? "write" : "read";
    line = 700;

    // Second Retry of one request
    addr = link_addr(line++);
    u_home.force_retry(addr, 1, 60);
    $display("[%0d] link: one %s on id 1, retried, then a second Retry for it", cycle, name);
    if (is_write) link_write(8'h01, addr, 1);
    else link_read(8'h01, addr, 1);
    link_wait_txn("second Retry", addr, 1'b1, txn_id);
    for (int waited = 0; waited < 2000 && link_rsp_edge(RSP_RETRY, cls, 0) < 0; waited++) @(posedge clk);
    if (link_rsp_edge(RSP_RETRY, cls, 0) < 0) tb_error("second Retry: the home sent no Retry");
    u_home.inject_rsp(RSP_RETRY, cls, txn_id, 8'h00, 1'b0);
    link_after_dropped_retry({"second ", name, " Retry"}, is_write, link_addr(line++));

    // Retry of a re-sent request
    addr = link_addr(line++);
    u_home.set_grant_latency(40, 50);
    u_home.force_retry(addr, 1, 10);
    $display("[%0d] link: one %s on id 1, retried, then a Retry of its re-send", cycle, name);
    if (is_write) link_write(8'h01, addr, 1);
    else link_read(8'h01, addr, 1);
    link_wait_txn("Retry of a re-send", addr, 1'b0, txn_id);
    u_home.inject_rsp(RSP_RETRY, cls, txn_id, 8'h00, 1'b0);
    link_home_default();
    link_after_dropped_retry({"Retry of a re-sent ", name}, is_write, link_addr(line++));

    // Retry after the WriteGrant, or after the read data while R is held back
    addr = link_addr(line++);
    if (is_write) begin
      u_home.set_comp_latency(40, 50);
      $display("[%0d] link: one write on id 1, a Retry after its WriteGrant", cycle);
      link_write(8'h01, addr, 1);
      link_wait_txn("Retry after WriteGrant", addr, 1'b1, txn_id);
      for (int waited = 0; waited < 2000 && link_grant_cycle(addr) < 0; waited++) @(posedge clk);
      if (link_grant_cycle(addr) < 0) tb_error("Retry after WriteGrant: no WriteGrant");
      repeat (2) @(posedge clk);
      u_home.inject_rsp(RSP_RETRY, cls, txn_id, 8'h00, 1'b0);
      link_home_default();
      link_after_dropped_retry("Retry after WriteGrant", is_write, link_addr(line++));
    end else begin
      int reads;
      reads = u_home.read_log.size();
      set_backpressure(100, 0);
      $display("[%0d] link: one read on id 1 with RREADY low, a Retry after its data", cycle);
      link_read(8'h01, addr, 1);
      link_wait_txn("Retry after read data", addr, 1'b1, txn_id);
      for (int waited = 0; waited < 2000 && u_home.read_log.size() == reads; waited++) @(posedge clk);
      if (u_home.read_log.size() == reads) tb_error("Retry after read data: no read data");
      repeat (BEATS_PER_LINE + 4) @(posedge clk);
      u_home.inject_rsp(RSP_RETRY, cls, txn_id, 8'h00, 1'b0);
      set_backpressure(0, 0);
      link_after_dropped_retry("Retry after read data", is_write, link_addr(line++));
    end
  endtask

  // One read on id 1 whose Retry the home places offset edges after the read's first RXDAT flit. A
  // crowded case holds R back and has four lines of id 2 streamed just ahead of the read's line. Edges
  // are those at which the ports were sampled, as the monitors above log them.
  task automatic link_retry_answered_case(input string what, input int offset, input bit crowded,
                                          input bit [39:0] addr, input bit [39:0] ahead_addr,
                                          input bit [39:0] next_addr);
    bit [7:0] txn_id;
    bit [LINE_W-1:0] line_data;
    longint req_at;
    longint first_at;
    longint first_credit_at;
    longint last_at;
    longint last_credit_at;
    longint ahead_at;
    longint retry_at;
    int retry_lane;
    int retries;
    int beats;
    int resends;

    // Start from reset, so that a Retry counted in error by the case before cannot move this one
    do_reset(4);
    repeat (20) @(posedge clk);
    link_home_default();
    link_status_expect({what, ", before the read"}, 1'b0);

    // Arm the Retry and send the read
    link_rxdat_log.delete();
    link_rxdat_lcrd_edge.delete();
    link_retry_log.delete();
    link_r_log.delete();
    link_port_log_on = 1'b1;
    u_home.retry_after_data(addr, offset);
    if (crowded) begin
      u_home.set_grant_latency(20, 20);
      set_backpressure(100, 0);
      $display("[%0d] link: %s: RREADY low, four lines on id 2, then one read on id 1", cycle, what);
      link_read(8'h02, ahead_addr, 4);
    end else begin
      $display("[%0d] link: %s: one read on id 1", cycle, what);
    end
    link_read(8'h01, addr, 1);
    link_wait_txn(what, addr, 1'b1, txn_id);
    for (int waited = 0; waited < 2000 && u_home.data_retry_sent < 0; waited++) @(posedge clk);
    if (u_home.data_retry_sent < 0) tb_error($sformatf("%s: the home sent no Retry", what));
    repeat (2) @(posedge clk);
    set_backpressure(0, 0);
    ext_wait_idle(3000, what);

    // Measure the read's flits, their credits and its Retry
    req_at = link_req_cycle(addr, 1);
    first_at = -1;
    first_credit_at = -1;
    last_at = -1;
    last_credit_at = -1;
    ahead_at = -1;
    foreach (link_rxdat_log[i]) begin
      longint credit;
      if (link_rxdat_log[i].txn_id != txn_id || link_rxdat_log[i].at <= req_at) continue;

      // Flits leave the buffer in the order they came, so the nth flit after reset is freed by the
      // credit that follows the eight handed out after reset
      credit = link_rxdat_log[i].count + RXDAT_CREDITS;
      credit = link_rxdat_lcrd_edge.exists(credit) ? link_rxdat_lcrd_edge[credit] : -1;
      if (link_rxdat_log[i].beat == 0 && first_at < 0) begin
        first_at = link_rxdat_log[i].at;
        first_credit_at = credit;
        if (i > 0 && link_rxdat_log[i-1].txn_id != txn_id && link_rxdat_log[i-1].beat == BEATS_PER_LINE - 1)
          ahead_at = link_rxdat_log[i-1].at;
      end
      if (link_rxdat_log[i].beat == BEATS_PER_LINE - 1 && first_at >= 0 && last_at < 0) begin
        last_at = link_rxdat_log[i].at;
        last_credit_at = credit;
      end
    end
    retries = 0;
    retry_at = -1;
    retry_lane = -1;
    foreach (link_retry_log[i]) begin
      if (link_retry_log[i].txn_id != txn_id || link_retry_log[i].at <= req_at) continue;
      retries++;
      if (!link_retry_log[i].injected) tb_error($sformatf("%s: the home sent a Retry of its own for txn %02h", what, txn_id));
      retry_at = link_retry_log[i].at;
      retry_lane = link_retry_log[i].lane;
    end
    $display("[%0d] link: %s: txn %02h requested at edge %0d, first flit at %0d (credit back at %0d), last flit at %0d (credit back at %0d), Retry at %0d on lane %0d",
             cycle, what, txn_id, req_at, first_at, first_credit_at, last_at, last_credit_at, retry_at, retry_lane);

    // Check the stimulus against the case
    if (link_req_op(addr) != int'(clb_link_pkg::OP_READ_ONCE))
      tb_error($sformatf("%s: the read went out as op %0d, expected ReadOnce", what, link_req_op(addr)));
    if (first_at < 0 || last_at < 0 || retry_at < 0)
      tb_error($sformatf("%s: the read's flits or its Retry were not seen on the link", what));
    else if (retries != 1)
      tb_error($sformatf("%s: %0d Retries of txn %02h were sampled, expected one", what, retries, txn_id));
    else if (retry_at != first_at + offset)
      tb_error($sformatf("%s: Retry sampled at edge %0d, %0d edges after the first flit at %0d, expected %0d", what,
                         retry_at, retry_at - first_at, first_at, offset));
    else
      $display("[%0d] link: %s: Retry sampled at the first flit's edge + %0d, as intended", cycle, what, offset);
    if (crowded) begin
      if (last_at != first_at + BEATS_PER_LINE - 1 || retry_at != last_at + 1)
        tb_error($sformatf("%s: the Retry at %0d does not follow the line's last flit at %0d by one edge", what,
                           retry_at, last_at));
      if (ahead_at < 0 || ahead_at != first_at - 1)
        tb_error($sformatf("%s: no line of another read ended one edge before the first flit at %0d", what, first_at));

      // A credit is returned once its flit leaves the buffer, so a credit sampled two edges after the
      // Retry or later shows that the flit was still held when the Retry was sampled
      if (last_credit_at < retry_at + 2)
        tb_error($sformatf("%s: the line's last flit had left the RXDAT buffer (credit back at %0d) before the Retry at %0d",
                           what, last_credit_at, retry_at));
      foreach (link_r_log[i])
        if (link_r_log[i].at <= retry_at) begin
          tb_error($sformatf("%s: an R beat of id %0h was taken at %0d, before the Retry at %0d", what, link_r_log[i].id,
                             link_r_log[i].at, retry_at));
          break;
        end
      $display("[%0d] link: %s: another line ended at %0d, the last flit's credit came back at %0d, no R beat up to %0d",
               cycle, what, ahead_at, last_credit_at, retry_at);
    end

    // The read returns its line with OKAY
    line_data = u_home.line_read(link_line(addr));
    beats = 0;
    foreach (link_r_log[i]) begin
      if (link_r_log[i].id != 8'h01) continue;
      if (beats == BEATS_PER_LINE) begin
        beats++;
        break;
      end
      if (link_r_log[i].resp != 2'b00)
        tb_error($sformatf("%s: R beat %0d has RRESP %0d, expected OKAY", what, beats, link_r_log[i].resp));
      if (link_r_log[i].data != line_data[beats*DATA_W+:DATA_W])
        tb_error($sformatf("%s: R beat %0d data differs from the home's line", what, beats));
      if (link_r_log[i].last != (beats == BEATS_PER_LINE - 1))
        tb_error($sformatf("%s: R beat %0d has RLAST %0b", what, beats, link_r_log[i].last));
      beats++;
    end
    if (beats != BEATS_PER_LINE)
      tb_error($sformatf("%s: %0s R beats on id 1, expected %0d", what,
                         (beats > BEATS_PER_LINE) ? "too many" : $sformatf("%0d", beats), BEATS_PER_LINE));
    else
      $display("[%0d] link: %s: %0d R beats returned", cycle, what, beats);
    link_port_log_on = 1'b0;

    // LINK_ERR, the stray CreditGrant and the next retried read
    link_after_dropped_retry(what, 1'b0, next_addr);

    // No re-send after the Retry except that of the next read
    resends = 0;
    foreach (u_home.req_log[i]) begin
      if (u_home.req_log[i].allow_retry || u_home.req_log[i].cycle < retry_at) continue;
      if (u_home.req_log[i].line == link_line(next_addr) && u_home.req_log[i].cycle > link_req_cycle(next_addr, 1) &&
          resends == 0) begin
        resends++;
        continue;
      end
      tb_error($sformatf("%s: request with allow-retry clear for txn %02h line 0x%09h at edge %0d, after the dropped Retry at %0d",
                         what, u_home.req_log[i].txn_id, u_home.req_log[i].line, u_home.req_log[i].cycle, retry_at));
    end
  endtask

  // Retries of a read whose data has been sampled are dropped
  task automatic link_retry_answered_read();
    link_retry_answered_case("Retry one edge after the first flit", 1, 1'b0, link_addr(760), '0, link_addr(761));
    link_retry_answered_case("Retry with the first flit", 0, 1'b0, link_addr(762), '0, link_addr(763));
    link_retry_answered_case("Retry after the last flit, R held", BEATS_PER_LINE, 1'b1, link_addr(764),
                             link_addr(770), link_addr(765));
  endtask

  // Reset in a cycle with outputs high, and at power-up
  task automatic link_reset_first_cycle();
    string what[5];
    int resets;
    what = '{"a write request and a TXDAT beat", "a CompAck", "BVALID", "RVALID", "RXRSP and RXDAT credits"};
    link_home_default();
    u_home.set_grant_latency(2, 10);
    u_home.set_comp_latency(0, 4);
    $display("[%0d] link: power-up reset, %0d cycles checked", cycle, reset_watch_cycles);
    if (reset_watch_first != 1 || reset_watch_cycles < 5)
      tb_error($sformatf("power-up reset: %0d resets and %0d cycles checked", reset_watch_first, reset_watch_cycles));
    resets = 1;

    for (int round = 0; round < 5; round++) begin
      bit hit;

      // Queue traffic, except for the credits that the bridge hands out after reset
      if (round < 4) begin
        for (int n = 0; n < 12; n++) begin
          link_write(8'(n % 4), link_addr(800 + 64 * round + 4 * n), 2);
          link_read(8'(4 + n % 4), link_addr(802 + 64 * round + 4 * n), 1);
        end
      end

      // Wait for the outputs in the middle of a cycle
      hit = 1'b0;
      for (int waited = 0; waited < 4000 && !hit; waited++) begin
        @(negedge clk);
        case (round)
          0: hit = txreq_valid && op_is_write(txreq.op) && txdat_valid;
          1: hit = txrsp_valid;
          2: hit = bvalid;
          3: hit = rvalid;
          default: hit = (rxrsp_lcrd != '0) && rxdat_lcrd;
        endcase
      end
      if (!hit) begin
        tb_error($sformatf("no cycle with %s to reset in", what[round]));
        continue;
      end

      // Drop the reset at once, so that this cycle is the first of the reset. The check comes at the
      // next rising edge, before any edge has sampled the reset.
      $display("[%0d] link: reset with %s on the ports (txreq %0b txdat %0b txrsp %0b b %0b r %0b rxrsp_lcrd %b rxdat_lcrd %0b)",
               cycle, what[round], txreq_valid, txdat_valid, txrsp_valid, bvalid, rvalid, rxrsp_lcrd, rxdat_lcrd);
      rst_n = 1'b0;
      u_axi.flush();
      repeat (4) @(posedge clk);
      model.reset();
      sb_reset();
      rst_n <= 1'b1;
      resets++;
      @(posedge clk);
    end

    // Traffic after the last reset runs to the end
    for (int n = 0; n < 8; n++) begin
      link_write(8'(n % 4), link_addr(1100 + 2 * n), 1);
      link_read(8'(4 + n % 4), link_addr(1101 + 2 * n), 1);
    end
    wait_idle();
    $display("[%0d] link: %0d resets, %0d reset cycles checked", cycle, reset_watch_first, reset_watch_cycles);
    if (reset_watch_first != resets) tb_error($sformatf("%0d resets checked, expected %0d", reset_watch_first, resets));
  endtask

  // Dispatcher
  task automatic run_link_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "link_oldest_retried":     link_oldest_retried();
      "link_fail_middle":        link_fail_middle();
      "link_same_line_chain":    link_same_line(1'b0);
      "link_same_line_chains":   link_same_line(1'b1);
      "link_strong_read_held":   link_strong_read_held();
      "link_stress":             link_stress(1'b0);
      "link_stress_strong":      link_stress(1'b1);
      "link_stress_tight":       link_stress_tight();
      "link_credit_by_age":      link_credit_by_age();
      "link_owed_credit_class":  link_owed_credit_class();
      "link_inorder_send":       link_inorder_send();
      "link_dual_lane_rsp":      link_dual_lane_rsp();
      "link_mode_change_mid_burst": link_mode_change_mid_burst();
      "link_retry_no_block":     link_retry_no_block();
      "link_ack_beside_failing": link_ack_beside_failing();
      "link_resend_first":       link_resend_first();
      "link_retry_dropped_read": link_retry_dropped(1'b0);
      "link_retry_dropped_write": link_retry_dropped(1'b1);
      "link_reset_first_cycle":  link_reset_first_cycle();
      "link_retry_answered_read": link_retry_answered_read();
      "perf_read_bw":            perf_read_bw();
      "perf_write_bw":           perf_write_bw();
      "perf_duplex":             perf_duplex();
      default:                   found = 1'b0;
    endcase
    if (found) $display("[%0d] link: test %s done, %0d home errors", cycle, name, u_home.errors());
  endtask

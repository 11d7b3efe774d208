// Commit tests with a held credit grant

  typedef struct {
    bit [DATA_W-1:0] data;
    bit [1:0]        resp;
    bit              last;
  } watch_r_rec_t;

  // Link events of one watched line, cycles are -1 until seen
  bit           watch_active;
  bit           watch_is_write;
  bit [33:0]    watch_line;
  bit [7:0]     watch_id;
  bit [7:0]     watch_txn;
  int           watch_requests;
  longint       watch_req_cycle;
  longint       watch_retry_cycle;
  longint       watch_credit_cycle;
  longint       watch_resend_cycle;
  longint       watch_accept_cycle;
  bit [1:0]     watch_b_log[$];
  watch_r_rec_t watch_r_log[$];

  initial watch_active = 1'b0;

  // Follow the watched line on the link and collect its AXI responses
  always @(posedge clk) begin
    if (watch_active && rst_n) begin
      if (txreq_valid && txreq.line == watch_line && op_is_write(txreq.op) == watch_is_write) begin
        watch_requests++;
        if (txreq.allow_retry && watch_req_cycle < 0) begin
          watch_req_cycle = cycle;
          watch_txn = txreq.txn_id;
        end else if (!txreq.allow_retry && watch_retry_cycle >= 0 && watch_resend_cycle < 0 &&
                     txreq.txn_id == watch_txn) begin
          watch_resend_cycle = cycle;
        end
      end

      for (int lane = 0; lane < RSP_LANES; lane++) begin
        if (rxrsp_valid[lane] && !u_home.rxrsp_injected[lane]) begin
          if (rxrsp[lane].kind == RSP_RETRY && rxrsp[lane].cls == req_class_e'(watch_is_write) &&
              rxrsp[lane].txn_id == watch_txn && watch_req_cycle >= 0 && watch_retry_cycle < 0)
            watch_retry_cycle = cycle;
          else if (rxrsp[lane].kind == RSP_CREDIT_GRANT && rxrsp[lane].cls == req_class_e'(watch_is_write) &&
                   watch_retry_cycle >= 0 && watch_credit_cycle < 0)
            watch_credit_cycle = cycle;
          else if (rxrsp[lane].kind == RSP_WRITE_GRANT && watch_is_write && rxrsp[lane].txn_id == watch_txn &&
                   watch_resend_cycle >= 0 && watch_accept_cycle < 0)
            watch_accept_cycle = cycle;
        end
      end
      if (rxdat_valid && !watch_is_write && rxdat.txn_id == watch_txn && watch_resend_cycle >= 0 &&
          watch_accept_cycle < 0)
        watch_accept_cycle = cycle;

      if (bvalid && bready && bid == watch_id) watch_b_log.push_back(bresp);
      if (rvalid && rready && rid == watch_id) watch_r_log.push_back('{rdata, rresp, rlast});
    end
  end

  task automatic watch_start(input bit is_write, input bit [39:0] addr, input bit [7:0] id);
    watch_is_write = is_write;
    watch_line = addr[39:6];
    watch_id = id;
    watch_txn = '0;
    watch_requests = 0;
    watch_req_cycle = -1;
    watch_retry_cycle = -1;
    watch_credit_cycle = -1;
    watch_resend_cycle = -1;
    watch_accept_cycle = -1;
    watch_b_log.delete();
    watch_r_log.delete();
    watch_active = 1'b1;
  endtask

  // Wait for a watched event, failing after limit cycles
  task automatic watch_wait(input string what, input string event_name, input int limit, ref longint at);
    int waited;
    waited = 0;
    while (at < 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (at < 0) tb_error($sformatf("%s: no %s within %0d cycles", what, event_name, limit));
  endtask

  // Wait for the AXI response of the watched burst of one line
  task automatic watch_wait_response(input string what, input int limit, output bit done);
    int waited;
    waited = 0;
    done = 1'b0;
    while (!done && waited < limit) begin
      @(posedge clk);
      waited++;
      done = watch_is_write ? (watch_b_log.size() > 0) : (watch_r_log.size() >= BEATS_PER_LINE);
    end
    if (!done) tb_error($sformatf("%s: no AXI response within %0d cycles", what, limit));
  endtask

  function automatic bit [511:0] home_line(bit [39:0] addr);
    bit [511:0] value;
    for (int b = 0; b < 64; b++) value[8*b+:8] = u_home.mem_peek({addr[39:6], 6'(b)});
    return value;
  endfunction

  // Check one busy bit read at the edge before cycle, against the accept of the re-sent request
  function automatic void check_busy_bit(string what, string reg_name, bit busy, ref int busy_before);
    longint sampled;
    sampled = cycle - 1;
    if (busy) begin
      if (watch_accept_cycle < 0 || watch_accept_cycle >= sampled) busy_before++;
    end else if (watch_accept_cycle < 0 || watch_accept_cycle >= sampled) begin
      tb_error($sformatf("%s: %s reads 0 at cycle %0d before the re-sent request was accepted (%s)", what, reg_name,
                         sampled, (watch_accept_cycle < 0) ? "not yet" : $sformatf("at %0d", watch_accept_cycle)));
    end
  endfunction

  // Poll COMMIT and STATUS until the commit ends
  task automatic poll_commit(input string what, input int gap, input int limit, output int busy_before);
    bit [31:0] commit_value;
    bit [31:0] status_value;
    int busy_status;
    bit finished;
    longint start;
    start = cycle;
    busy_before = 0;
    busy_status = 0;
    finished = 1'b0;
    while (!finished && cycle - start < limit) begin
      reg_read(12'h00C, commit_value);
      check_busy_bit(what, "COMMIT", commit_value[0], busy_before);
      reg_read(12'h010, status_value);
      check_busy_bit(what, "STATUS.COMMIT_BUSY", status_value[0], busy_status);
      finished = !commit_value[0] && !status_value[0];
      if (!finished) repeat (gap) @(posedge clk);
    end
    if (!finished) tb_error($sformatf("%s: commit still busy after %0d cycles", what, limit));
    $display("[%0d] %s: commit done, %0d COMMIT and %0d STATUS polls read busy before the accept", cycle, what,
             busy_before, busy_status);
    if (busy_status < busy_before) busy_before = busy_status;
  endtask

  // Expect PSLVERR and no change from a shadow write while the commit is busy
  task automatic expect_refused(input string what, input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit slverr;
    reg_read(addr, old_value);
    apb_write(addr, data, PROT_SEC, slverr);
    reg_read(addr, new_value);
    if (!slverr) tb_error($sformatf("%s: write of %03h while COMMIT is busy did not return PSLVERR", what, addr));
    if (new_value != old_value)
      tb_error($sformatf("%s: write of %03h while COMMIT is busy changed it from %08h to %08h", what, addr, old_value,
                         new_value));
  endtask

  // A line retried with a late credit while the table is changed and committed
  task automatic credit_wait_case(input bit is_write, input bit [39:0] addr, input int region,
                                  input bit [39:0] region_base, input bit [31:0] new_attr, input bit [2:0] prot,
                                  input int master, input int tag);
    string what;
    bit [7:0] id;
    bit [11:0] region_addr;
    int delay;
    int busy_before;
    int requests_before;
    bit done;
    bit [511:0] value;
    bit [511:0] unused;
    bit [31:0] fault_status;
    bit [31:0] fault_lo;
    bit [31:0] fault_hi;
    bit [31:0] fault_info;
    bit [31:0] expected_info;
    longint commit_cycle;

    what = is_write ? "credit wait, write" : "credit wait, read";
    id = is_write ? 8'h21 : 8'h22;
    region_addr = 12'(12'h400 + 12'h20 * region);
    delay = $urandom_range(500, 700);
    $display("[%0d] %s: line %010h retried, CreditGrant %0d cycles after the Retry", cycle, what, addr, delay);

    // Force one Retry with a late credit and send the line
    watch_start(is_write, addr, id);
    u_home.force_retry(addr, 1, delay);
    if (is_write) begin
      bit [DATA_W-1:0] beats[$];
      bit [STRB_W-1:0] strobes[$];
      for (int b = 0; b < 16; b++) value[32*b+:32] = $urandom;
      for (int n = 0; n < BEATS_PER_LINE; n++) begin
        beats.push_back(value[n*DATA_W+:DATA_W]);
        strobes.push_back('1);
      end
      axi_write(id, addr, BEATS_PER_LINE - 1, MAX_SIZE, 1, prot, user(master, tag), beats, strobes);
    end else begin
      value = home_line(addr);
      read_lines(id, addr, 1, prot, user(master, tag));
    end
    watch_wait(what, "Retry", 2000, watch_retry_cycle);
    if (watch_retry_cycle < 0) begin
      watch_active = 1'b0;
      return;
    end

    // Change the region and start the commit
    set_region(region, region_base, 40'h1000, new_attr);
    reg_write(12'h00C, 32'h1);
    commit_cycle = cycle;
    $display("[%0d] %s: COMMIT written, Retry at %0d", cycle, what, watch_retry_cycle);

    // Shadow writes are refused while busy
    expect_refused(what, region_addr + 12'h10, 32'h0);
    expect_refused(what, region_addr + 12'h0, 32'h00FF_0000);
    expect_refused(what, 12'h008, 32'h1);
    if (watch_accept_cycle >= 0)
      tb_error($sformatf("%s: re-sent request accepted at %0d before the refused writes were done", what,
                         watch_accept_cycle));

    // The commit stays busy while the credit is held
    poll_commit(what, 40, 8000, busy_before);
    if (watch_credit_cycle < 0 || watch_resend_cycle < 0 || watch_accept_cycle < 0)
      tb_error($sformatf("%s: credit %0d, re-send %0d, accept %0d, expected all three", what, watch_credit_cycle,
                         watch_resend_cycle, watch_accept_cycle));
    if (watch_credit_cycle >= 0 &&
        (watch_credit_cycle <= commit_cycle || watch_credit_cycle - watch_retry_cycle < delay))
      tb_error($sformatf("%s: CreditGrant at %0d, Retry at %0d, COMMIT at %0d, the credit was not held", what,
                         watch_credit_cycle, watch_retry_cycle, commit_cycle));
    if (busy_before < 5)
      tb_error($sformatf("%s: only %0d polls read busy before the accept, expected 5 or more", what, busy_before));

    // The retried line completes under the old table
    watch_wait_response(what, 4000, done);
    if (done && is_write) begin
      if (watch_b_log[0] != RESP_OKAY)
        tb_error($sformatf("%s: retried write returned BRESP %0d, expected OKAY", what, watch_b_log[0]));
    end else if (done) begin
      for (int n = 0; n < BEATS_PER_LINE; n++) begin
        if (watch_r_log[n].resp != RESP_OKAY)
          tb_error($sformatf("%s: retried read beat %0d returned RRESP %0d, expected OKAY", what, n,
                             watch_r_log[n].resp));
        if (watch_r_log[n].data != value[n*DATA_W+:DATA_W])
          tb_error($sformatf("%s: retried read beat %0d data differs from the home line", what, n));
      end
    end
    wait_idle();
    if (is_write && home_line(addr) != value)
      tb_error($sformatf("%s: home line %010h does not hold the retried write data", what, addr));

    // A burst after the commit fails the new table
    clear_fault();
    requests_before = watch_requests;
    watch_b_log.delete();
    watch_r_log.delete();
    $display("[%0d] %s: same line again under the new table", cycle, what);
    if (is_write) begin
      bit [DATA_W-1:0] beats[$];
      bit [STRB_W-1:0] strobes[$];
      for (int n = 0; n < BEATS_PER_LINE; n++) begin
        beats.push_back(~value[n*DATA_W+:DATA_W]);
        strobes.push_back('1);
      end
      axi_write(id, addr, BEATS_PER_LINE - 1, MAX_SIZE, 1, prot, user(master, tag), beats, strobes);
    end else begin
      read_lines(id, addr, 1, prot, user(master, tag));
    end
    watch_wait_response(what, 4000, done);
    if (done && is_write) begin
      if (watch_b_log[0] != RESP_SLVERR)
        tb_error($sformatf("%s: write under the new table returned BRESP %0d, expected SLVERR", what,
                           watch_b_log[0]));
    end else if (done) begin
      for (int n = 0; n < BEATS_PER_LINE; n++) begin
        if (watch_r_log[n].resp != RESP_SLVERR)
          tb_error($sformatf("%s: read under the new table beat %0d returned RRESP %0d, expected SLVERR", what, n,
                             watch_r_log[n].resp));
        if (watch_r_log[n].data != '0)
          tb_error($sformatf("%s: read under the new table beat %0d returned nonzero data", what, n));
      end
    end
    wait_idle();
    if (watch_requests != requests_before)
      tb_error($sformatf("%s: %0d requests sent for a line that fails the new table", what,
                         watch_requests - requests_before));
    if (is_write && home_line(addr) != value)
      tb_error($sformatf("%s: home line %010h changed by a write that failed its check", what, addr));

    // Fault record names the failing line
    reg_read(12'h020, fault_status);
    reg_read(12'h024, fault_lo);
    reg_read(12'h028, fault_hi);
    reg_read(12'h02C, fault_info);
    expected_info = (32'(prot[1]) << 9) | (32'(is_write) << 8) | (32'(tag) << 4) | 32'(master);
    if (fault_status != 32'h1) tb_error($sformatf("%s: FAULT_STATUS %08h, expected 00000001", what, fault_status));
    if (fault_lo != {addr[31:6], 6'h0} || fault_hi != 32'(addr[39:32]))
      tb_error($sformatf("%s: FAULT_ADDR %08h_%08h, expected line %010h", what, fault_hi, fault_lo, addr));
    if (fault_info != expected_info)
      tb_error($sformatf("%s: FAULT_INFO %08h, expected %08h", what, fault_info, expected_info));
    watch_active = 1'b0;
  endtask

  task automatic test_commit_credit_wait();
    bit [39:0] write_base;
    bit [39:0] read_base;
    write_base = 40'h00_3600_0000;
    read_base = 40'h00_3700_0000;
    home_fast();

    // Old table passes both lines
    set_region(2, write_base, 40'h1000, attr(0, 1, 3, 8'hFF));
    set_region(3, read_base, 40'h1000, attr(0, 1, 1, 8'hFF));
    commit();

    // New table drops master 1 from the write region
    credit_wait_case(1'b1, write_base + 40'h140, 2, write_base, attr(0, 1, 3, 8'hFD), PROT_SEC, 1, 2);

    // New table makes the read region secure
    credit_wait_case(1'b0, read_base + 40'h280, 3, read_base, attr(1, 1, 1, 8'hFF), PROT_NS, 2, 1);
  endtask

  task automatic run_commit_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "test_commit_credit_wait": test_commit_credit_wait();
      default: found = 1'b0;
    endcase
  endtask

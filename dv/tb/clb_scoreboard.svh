// Port monitors and scoreboard

  int     ack_seen;
  longint aw_hs_cycles[$];
  longint ar_hs_cycles[$];
  longint w_hs_cycles[$];
  longint txreq_cycles[$];
  bit     txreq_is_write[$];
  longint r_cycles[$];
  bit [7:0] r_ids[$];
  longint b_cycles[$];
  bit     check_reset_outputs = 1'b1;

  // Reset cycles checked: in all, in the current reset, and the first cycles of resets
  int     reset_watch_cycles;
  int     reset_watch_run;
  int     reset_watch_first;

  function automatic void sb_reset();
    ack_seen = u_home.ack_log.size();
  endfunction

  function automatic void sb_clear_timing();
    aw_hs_cycles.delete();
    ar_hs_cycles.delete();
    w_hs_cycles.delete();
    txreq_cycles.delete();
    txreq_is_write.delete();
    r_cycles.delete();
    r_ids.delete();
    b_cycles.delete();
  endfunction

  always @(posedge clk) begin
    model.cycle = cycle;
    if (!rst_n) begin
      // Check outputs low in every reset cycle, the first included. Unknown values fail too, as the
      // power-up state is X in four-state runs and random in the randinit runs.
      if (check_reset_outputs) begin
        reset_watch_run++;
        reset_watch_cycles++;
        if (reset_watch_run == 1) reset_watch_first++;
        if ({awready, wready, arready, pready} !== 4'b0)
          tb_error($sformatf("a ready is high in reset (aw %0b w %0b ar %0b p %0b)", awready, wready,
                             arready, pready));
        if ({bvalid, rvalid, txreq_valid, txdat_valid, txrsp_valid} !== 5'b0)
          tb_error($sformatf("a valid is high in reset (b %0b r %0b txreq %0b txdat %0b txrsp %0b)", bvalid,
                             rvalid, txreq_valid, txdat_valid, txrsp_valid));
        if ({rxrsp_lcrd, rxdat_lcrd} !== '0)
          tb_error($sformatf("a link credit is returned in reset (rxrsp %b rxdat %b)", rxrsp_lcrd, rxdat_lcrd));
      end
    end else begin
      reset_watch_run = 0;

      // Address handshakes, writes first so that a same-cycle write counts as older
      if (awvalid && awready) begin
        aw_hs_cycles.push_back(cycle);
        model.aw_accept(awid, awaddr, int'(awlen), int'(awsize), int'(awburst), awprot, awuser);
      end
      if (arvalid && arready) begin
        ar_hs_cycles.push_back(cycle);
        model.ar_accept(arid, araddr, int'(arlen), int'(arsize), int'(arburst), arprot, aruser);
      end
      if (wvalid && wready) begin
        w_hs_cycles.push_back(cycle);
        model.w_beat(wlast);
      end

      // Link
      if (txreq_valid) begin
        txreq_cycles.push_back(cycle);
        txreq_is_write.push_back(op_is_write(txreq.op));
        model.txreq(3'(txreq.op), txreq.txn_id, txreq.line, txreq.tag, txreq.master, txreq.non_secure,
                    txreq.allow_retry);
      end
      // Skip injected and forged flits, which the bridge must drop
      for (int lane = 0; lane < RSP_LANES; lane++) begin
        if (rxrsp_valid[lane] && !u_home.rxrsp_injected[lane])
          model.rxrsp(2'(rxrsp[lane].kind), 1'(rxrsp[lane].cls), rxrsp[lane].txn_id, rxrsp[lane].dbid,
                      rxrsp[lane].err);
      end
      if (rxdat_valid && !u_home.rxdat_injected)
        model.rxdat(rxdat.txn_id, int'(rxdat.beat), rxdat.err, 256'(rxdat_data));
      if (txrsp_valid) model.compack(txrsp.dbid);

      // Observations at the home
      while (ack_seen < u_home.ack_log.size()) begin
        model.observe(u_home.ack_log[ack_seen].line, 64'(u_home.ack_log[ack_seen].be),
                      512'(u_home.ack_log[ack_seen].data), u_home.ack_log[ack_seen].tag,
                      u_home.ack_log[ack_seen].master, u_home.ack_log[ack_seen].non_secure);
        ack_seen++;
      end

      // Responses
      if (rvalid && rready) begin
        r_cycles.push_back(cycle);
        r_ids.push_back(rid);
        model.r_beat(rid, 256'(rdata), rresp, rlast);
      end
      if (bvalid && bready) begin
        b_cycles.push_back(cycle);
        model.b_resp(bid, bresp);
      end

      // Registers
      if (psel && penable && pready)
        model.apb(pwrite, paddr, pwdata, pstrb, pprot, prdata, pslverr);
    end
  end

  // Read the fault record and compare it with the model
  task automatic check_fault_record();
    bit [31:0] status;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    bit [31:0] info;
    bit slverr;
    apb_read(12'h020, status, 3'b000, slverr);
    apb_read(12'h024, addr_lo, 3'b000, slverr);
    apb_read(12'h028, addr_hi, 3'b000, slverr);
    apb_read(12'h02C, info, 3'b000, slverr);
    model.check_fault(status, addr_lo, addr_hi, info, irq);
  endtask

  // Home memory against the model image, every line touched
  task automatic check_memory();
    int lines;
    int bad;
    lines = 0;
    bad = 0;
    foreach (model.touched[line]) begin
      lines++;
      for (int b = 0; b < 64; b++) begin
        bit [39:0] a;
        byte_t v;
        a = {line, 6'(b)};
        v = u_home.mem_peek(a);
        if (!model.mem_allows(a, v)) begin
          bad++;
          if (bad <= 8) tb_error($sformatf("memory %010h holds %02h, model %02h", a, v, model.mem(a)));
        end
      end
    end
    if (bad > 8) tb_error($sformatf("%0d more memory bytes differ", bad - 8));
    $display("[%0d] memory check: %0d lines, %0d bytes differ", cycle, lines, bad);
  endtask

  // Checks at the end of every test
  task automatic end_checks();
    if (model.outstanding != 0) tb_error($sformatf("%0d bursts still without a response", model.outstanding));
    if (model.unreturned_reads() > 0)
      tb_error($sformatf("%0d read requests were never returned on R", model.unreturned_reads()));
    check_memory();
    if (rst_n) check_fault_record();
    $display("[%0d] checked: %0d R beats, %0d B responses, %0d requests, %0d observed writes, %0d failing lines",
             cycle, model.n_r_beats, model.n_b, model.n_req, model.n_obs, model.n_fail_lines);
  endtask

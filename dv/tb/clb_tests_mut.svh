// Tests added by the mutation runs

  longint mut_aw_seen[bit [39:0]];
  longint mut_r_done[bit [7:0]];

  // Record AW handshakes and the last R beat of each ID
  always @(posedge clk) begin
    if (awvalid && awready) mut_aw_seen[awaddr] = cycle;
    if (rvalid && rready && rlast) mut_r_done[rid] = cycle;
  end

  task automatic mut_wait_aw(input bit [39:0] addr, input int limit, input string what);
    int waited;
    for (waited = 0; waited < limit && !mut_aw_seen.exists(addr); waited++) @(posedge clk);
    if (!mut_aw_seen.exists(addr)) tb_error($sformatf("%s: AW at %h not accepted after %0d cycles", what, addr, limit));
  endtask

  // A strong read next to a burst that waits for trackers and W data is not held, and one inside it is
  task automatic test_read_past_burst_end();
    bit [39:0] a;
    bit [39:0] burst;
    bit [39:0] above;
    bit [39:0] below;
    a = 40'h00_4800_0000;
    burst = a + 40'h800;
    above = a + 40'h1000;
    below = a + 40'h400;
    u_home.set_grant_latency(5, 20);
    set_strong(1);

    // Fill all write trackers but two with writes whose data is held
    $display("[%0d] read past burst: %0d lines of writes with W held", cycle, NUM_WR - 2);
    u_axi.w_hold = 1;
    for (int left = NUM_WR - 2, n = 0; left > 0; left -= 16, n++)
      write_lines(8'h7, a + 40'h10000 + 40'(n) * 40'h400, (left > 16) ? 16 : left, PROT_SEC, 6'h0);

    // Issue an eight-line burst that cannot be split to its end
    write_lines(8'h1, burst, 8, PROT_SEC, 6'h0);
    mut_wait_aw(burst, 5000, "read past burst");
    repeat (10) @(posedge clk);

    // Read the lines above and below the burst
    $display("[%0d] read past burst: reads at %h and %h beside the burst at %h", cycle, above, below, burst);
    read_lines(8'h21, above, 1, PROT_SEC, 6'h0);
    read_lines(8'h22, below, 1, PROT_SEC, 6'h0);
    for (int waited = 0; waited < 3000 && !(mut_r_done.exists(8'h21) && mut_r_done.exists(8'h22)); waited++)
      @(posedge clk);
    if (!mut_r_done.exists(8'h21)) tb_error("read past burst: the read above a burst with held W data is held");
    if (!mut_r_done.exists(8'h22)) tb_error("read past burst: the read below a burst with held W data is held");
    foreach (mut_r_done[id])
      $display("[%0d] read past burst: R of id %0h ended at %0d", cycle, id, mut_r_done[id]);

    // Read a line inside the burst, which must wait for its data
    $display("[%0d] read past burst: read inside the burst", cycle);
    read_lines(8'h23, burst + 40'h140, 1, PROT_SEC, 6'h0);
    repeat (500) @(posedge clk);
    if (mut_r_done.exists(8'h23)) tb_error("read past burst: a read inside a burst with held W data returned");
    foreach (u_home.req_log[i])
      if (op_is_write(u_home.req_log[i].op)) tb_error("read past burst: a write request reached the home while W was held");

    // Release the data and check every response
    u_axi.w_hold = 0;
    wait_idle();
    if (!mut_r_done.exists(8'h23)) tb_error("read past burst: the read inside the burst never returned");
  endtask

  task automatic run_mut_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "test_read_past_burst_end": test_read_past_burst_end();
      default: found = 1'b0;
    endcase
  endtask

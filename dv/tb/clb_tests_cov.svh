// Coverage tests

  localparam bit [39:0] COV_BASE = 40'h00_3000_0000;

  // Fill every read tracker, then every write tracker, behind a slow home
  task automatic cov_trackers_full();
    u_home.set_trackers(NUM_RD + NUM_WR + 32);
    u_home.set_grant_latency(300, 400);
    u_home.set_comp_latency(1, 4);
    u_home.set_retry(0, 4, 12, 8, 24);

    // Issue more single-line reads than there are read trackers
    $display("[%0d] cov: %0d reads behind a 300 to 400 cycle home", cycle, NUM_RD + 16);
    for (int n = 0; n < NUM_RD + 16; n++) read_lines(8'(n % 8), COV_BASE + 40'(n) * 40'h40, 1, PROT_SEC, 6'h0);
    wait_idle();

    // Issue more single-line writes than there are write trackers
    $display("[%0d] cov: %0d writes behind a 300 to 400 cycle home", cycle, NUM_WR + 16);
    for (int n = 0; n < NUM_WR + 16; n++) write_lines(8'(n % 8), COV_BASE + 40'(n) * 40'h40, 1, PROT_SEC, 6'h0);
    wait_idle();

    // Read the written lines back
    home_fast();
    $display("[%0d] cov: read back", cycle);
    for (int n = 0; n < NUM_WR + 16; n++) read_lines(8'(n % 8), COV_BASE + 40'(n) * 40'h40, 1, PROT_SEC, 6'h0);
    wait_idle();
  endtask

  // Mixed traffic with one link credit per channel and ready held low most of the time. Each write
  // ID keeps to its own lines, and every read has lines of its own.
  task automatic cov_backpressure();
    u_home.set_trackers(16);
    u_home.set_grant_latency(5, 40);
    u_home.set_comp_latency(0, 8);
    u_home.set_retry(10, 2, 12, 2, 24);
    u_home.set_credits(1, 1, 1);
    set_backpressure(80, 80);
    $display("[%0d] cov: one link credit per channel, RREADY and BREADY low 80%% of cycles", cycle);
    for (int n = 0; n < 120; n++) begin
      int id;
      int line;
      id = $urandom_range(0, 3);
      line = id * 16 + $urandom_range(0, 15);
      if ($urandom_range(0, 1) == 0) begin
        write_rand(8'(id), COV_BASE + 40'h10_0000 + 40'(line) * 40'h40, BEATS_PER_LINE - 1, MAX_SIZE, 1, PROT_SEC,
                   6'h0, $urandom_range(0, 1));
      end else begin
        read_lines(8'(4 + id), COV_BASE + 40'h20_0000 + 40'(n) * 40'h80, 2, PROT_SEC, 6'h0);
      end
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 8)) @(posedge clk);
    end
    wait_idle();
    set_backpressure(0, 0);
    u_home.set_credits(8, 8, 8);
    home_fast();

    // Read back the lines that were written
    for (int line = 0; line < 64; line += 8) begin
      read_lines(8'h9, COV_BASE + 40'h10_0000 + 40'(line) * 40'h40, 8, PROT_SEC, 6'h0);
    end
    wait_idle();
  endtask

  task automatic run_cov_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "cov_trackers_full": cov_trackers_full();
      "cov_backpressure": cov_backpressure();
      default: found = 1'b0;
    endcase
  endtask

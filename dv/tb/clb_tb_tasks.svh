// Bridge testbench tasks

  // Write and read bursts
  task automatic axi_write(input bit [7:0] id, input bit [39:0] addr, input int len, input int size,
                           input int burst, input bit [2:0] prot, input bit [5:0] user,
                           input bit [DATA_W-1:0] data[$], input bit [STRB_W-1:0] strb[$]);
    clb_burst t;
    logic [DATA_W-1:0] d[$];
    logic [STRB_W-1:0] s[$];
    t = new();
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.kind = burst;
    t.prot = prot;
    t.user = user;
    for (int n = 0; n <= len; n++) begin
      bit [DATA_W-1:0] dn;
      bit [STRB_W-1:0] sn;
      dn = (n < data.size()) ? data[n] : '0;
      sn = (n < strb.size()) ? strb[n] : '0;
      t.wdata.push_back(256'(dn));
      t.wstrb.push_back(32'(sn));
      d.push_back(dn);
      s.push_back(sn);
    end
    model.submit_write(t);
    u_axi.push_write(id, addr, 8'(len), 3'(size), 2'(burst), prot, user, d, s);
  endtask

  task automatic axi_read(input bit [7:0] id, input bit [39:0] addr, input int len, input int size,
                          input int burst, input bit [2:0] prot, input bit [5:0] user);
    clb_burst t;
    t = new();
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.kind = burst;
    t.prot = prot;
    t.user = user;
    model.submit_read(t);
    u_axi.push_read(id, addr, 8'(len), 3'(size), 2'(burst), prot, user);
  endtask

  task automatic set_gaps(int aw_pct, int w_pct, int ar_pct);
    u_axi.aw_gap = aw_pct;
    u_axi.w_gap = w_pct;
    u_axi.ar_gap = ar_pct;
  endtask

  task automatic set_backpressure(int r_pct, int b_pct);
    u_axi.r_backpressure = r_pct;
    u_axi.b_backpressure = b_pct;
  endtask

  // Wait until every response is in and the home is idle
  task automatic wait_idle();
    do @(posedge clk);
    while (u_axi.busy() || model.outstanding != 0 || !u_home.idle());
    repeat (4) @(posedge clk);
  endtask

  // Bridge APB accesses; a missing PREADY counts as an error
  task automatic apb_write(input bit [11:0] addr, input bit [31:0] data, input bit [2:0] prot,
                           output bit slverr);
    bit [31:0] rdata;
    bit timeout;
    u_apb.transfer(1'b1, addr, data, 4'hF, prot, rdata, slverr, timeout);
    if (timeout) tb_error($sformatf("APB write of %03h got no PREADY", addr));
  endtask

  task automatic apb_write_strb(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                                input bit [2:0] prot, output bit slverr);
    bit [31:0] rdata;
    bit timeout;
    u_apb.transfer(1'b1, addr, data, strb, prot, rdata, slverr, timeout);
    if (timeout) tb_error($sformatf("APB write of %03h got no PREADY", addr));
  endtask

  task automatic apb_read(input bit [11:0] addr, output bit [31:0] data, input bit [2:0] prot,
                          output bit slverr);
    bit timeout;
    u_apb.transfer(1'b0, addr, 32'h0, 4'h0, prot, data, slverr, timeout);
    if (timeout) tb_error($sformatf("APB read of %03h got no PREADY", addr));
  endtask

  // Reset the bridge and the home together
  task automatic do_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    u_axi.flush();
    repeat (cycles) @(posedge clk);
    model.reset();
    sb_reset();
    rst_n <= 1'b1;
  endtask

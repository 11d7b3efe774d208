// Control output check on the MMU testbench

bind clb_mmu_tb clb_x_check #(
  .WIDTH(15)
) u_x_check (
  .i_clk    (clk),
  .i_rst_n  (rst_n),
  .i_control({
    s_awready,
    s_wready,
    s_bvalid,
    s_arready,
    s_rvalid,
    d_awvalid,
    d_wvalid,
    d_bready,
    d_arvalid,
    d_rready,
    w_arvalid,
    w_rready,
    pready,
    pslverr,
    irq
  })
);

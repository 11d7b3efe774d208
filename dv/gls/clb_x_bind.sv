// Control output check on the bridge testbench

bind clb_tb clb_x_check #(
  .WIDTH(14)
) u_x_check (
  .i_clk    (clk),
  .i_rst_n  (rst_n),
  .i_control({
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    pready,
    pslverr,
    irq,
    txreq_valid,
    txdat_valid,
    txrsp_valid,
    rxrsp_lcrd,
    rxdat_lcrd
  })
);

// Control output check on the bridge testbench

// Every output but pslverr and irq must be low in reset
bind clb_tb clb_x_check #(
  .WIDTH   (14),
  .LOW_MASK(14'b11_1111_0011_1111)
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

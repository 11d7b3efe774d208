rtl/clb_pkg.sv
rtl/clb_onehot_pkg.sv
rtl/clb_link_pkg.sv
rtl/clb_fifo.sv
rtl/clb_wr_age.sv
rtl/clb_wr_rr.sv
rtl/clb_wr_ack.sv
rtl/clb_wr_rsp.sv
rtl/clb_wr_req.sv
rtl/clb_wr_trk.sv
dv/unit/clb_wr_trk_tb.sv

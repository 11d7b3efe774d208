rtl/clb_pkg.sv
rtl/clb_onehot_pkg.sv
rtl/clb_link_pkg.sv
rtl/clb_fifo.sv
rtl/clb_ram_1p.sv
rtl/clb_split.sv
rtl/clb_axi_req.sv
rtl/clb_axi_wdat.sv
rtl/clb_axi_resp.sv
rtl/clb_axi_in.sv
rtl/clb_check_match.sv
rtl/clb_check_regs.sv
rtl/clb_check_commit.sv
rtl/clb_check.sv
rtl/clb_hazard.sv
rtl/clb_rd_rob.sv
rtl/clb_rd_receive.sv
rtl/clb_rd_free.sv
rtl/clb_rd_pend.sv
rtl/clb_rd_order.sv
rtl/clb_rd_trk.sv
rtl/clb_wr_age.sv
rtl/clb_wr_rr.sv
rtl/clb_wr_ack.sv
rtl/clb_wr_rsp.sv
rtl/clb_wr_req.sv
rtl/clb_wr_trk.sv
rtl/clb_link_lcrd.sv
rtl/clb_link_return.sv
rtl/clb_link_rsp.sv
rtl/clb_link.sv
rtl/clb_top.sv

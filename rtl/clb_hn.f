rtl/clb_pkg.sv
rtl/clb_onehot_pkg.sv
rtl/clb_link_pkg.sv
rtl/clb_hn_pkg.sv
rtl/clb_fifo.sv
rtl/clb_ram_1p.sv
rtl/clb_reg_slice.sv
rtl/clb_link_lcrd.sv
rtl/clb_hn_io_credit.sv
rtl/clb_hn_io_beat.sv
rtl/clb_hn_io_port.sv
rtl/clb_hn_cpu_port.sv
rtl/clb_hn_ingress_park.sv
rtl/clb_hn_ingress.sv
rtl/clb_hn_sf.sv
rtl/clb_hn_pipe_plan.sv
rtl/clb_hn_pipe.sv
rtl/clb_hn_trk_age.sv
rtl/clb_hn_trk_cam.sv
rtl/clb_hn_trk.sv
rtl/clb_hn_snp.sv
rtl/clb_hn_dbuf_src.sv
rtl/clb_hn_dbuf_bank.sv
rtl/clb_hn_dbuf_sink.sv
rtl/clb_hn_dbuf.sv
rtl/clb_hn_mem.sv
rtl/clb_hn_rsp_line.sv
rtl/clb_hn_rsp.sv
rtl/clb_hn_regs.sv
rtl/clb_hn_top.sv

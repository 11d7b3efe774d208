rtl/clb_pkg.sv
rtl/clb_link_pkg.sv
rtl/clb_hn_pkg.sv
rtl/clb_ram_1p.sv
rtl/clb_hn_dbuf_src.sv
rtl/clb_hn_dbuf_bank.sv
rtl/clb_hn_dbuf_sink.sv
rtl/clb_hn_dbuf.sv
dv/unit/clb_hn_dbuf_tb.sv

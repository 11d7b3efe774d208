+incdir+dv/tb
dv/tb/clb_ref_model.sv
dv/tb/clb_axi_master.sv
dv/tb/clb_apb_master.sv
dv/hn/clb_hn_chain_mem.sv
dv/sva/clb_top_sva.sv
-f dv/hn/clb_hn_sva.f
dv/hn/clb_hn_chain_tb.sv

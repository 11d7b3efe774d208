+incdir+dv/tb
dv/tb/clb_ref_model.sv
dv/tb/clb_axi_master.sv
dv/tb/clb_apb_master.sv
dv/tb/clb_home.sv
dv/tb/clb_wr_occupancy.sv
dv/tb/clb_cover.sv
dv/tb/clb_tb.sv
dv/sva/clb_top_sva.sv

+incdir+dv/hn
dv/hn/clb_hn_ref_pkg.sv
dv/hn/clb_hn_agent_pkg.sv
dv/tb/clb_apb_master.sv
dv/mmu/clb_mmu_hs_check.sv
dv/hn/clb_hn_tb.sv
-f dv/hn/clb_hn_sva.f

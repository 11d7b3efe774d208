+incdir+dv/mmu
dv/mmu/clb_mmu_ref_pkg.sv
dv/tb/clb_axi_master.sv
dv/mmu/clb_mmu_walk_mem.sv
dv/mmu/clb_mmu_hs_check.sv
dv/mmu/clb_mmu_cover.sv
dv/tb/clb_apb_master.sv
dv/tb/clb_home.sv
dv/mmu/clb_mmu_chain_tb.sv

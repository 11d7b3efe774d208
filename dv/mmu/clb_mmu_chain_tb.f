+incdir+dv/mmu
dv/mmu/clb_mmu_ref_pkg.sv
dv/tb/clb_axi_master.sv
dv/mmu/clb_mmu_walk_mem.sv
dv/mmu/clb_mmu_hs_check.sv
dv/sva/clb_mmu_tlb_sva.sv
dv/sva/clb_mmu_req_sva.sv
dv/mmu/clb_mmu_cover.sv
dv/tb/clb_apb_master.sv
dv/tb/clb_home.sv
dv/sva/clb_mmu_resp_sva.sv
dv/mmu/clb_mmu_chain_tb.sv
dv/sva/clb_mmu_ptw_sva.sv

rtl/clb_onehot_pkg.sv
rtl/clb_mmu_pkg.sv
rtl/clb_mmu_ptw_rr.sv
rtl/clb_mmu_ptw_cfg.sv
rtl/clb_mmu_ptw_step.sv
rtl/clb_mmu_ptw_fill.sv
rtl/clb_mmu_ptw_slot.sv
rtl/clb_mmu_ptw_prefetch.sv
rtl/clb_mmu_ptw_port.sv
rtl/clb_mmu_ptw.sv
dv/unit/clb_mmu_ptw_tb.sv
dv/sva/clb_mmu_ptw_sva.sv

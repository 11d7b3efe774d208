rtl/clb_mmu_pkg.sv
rtl/clb_mmu_wdat.sv

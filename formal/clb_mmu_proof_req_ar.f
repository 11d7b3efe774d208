rtl/clb_onehot_pkg.sv
rtl/clb_mmu_pkg.sv
rtl/clb_mmu_req_idt.sv
rtl/clb_mmu_req_age.sv
rtl/clb_mmu_req_oldest.sv
rtl/clb_mmu_req_walk.sv
rtl/clb_mmu_req_entry.sv
rtl/clb_mmu_req_issue.sv
rtl/clb_mmu_req_fault.sv
rtl/clb_mmu_req.sv

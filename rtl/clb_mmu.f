rtl/clb_onehot_pkg.sv
rtl/clb_mmu_pkg.sv
rtl/clb_mmu_tlb_alloc.sv
rtl/clb_mmu_tlb_port.sv
rtl/clb_mmu_fill.sv
rtl/clb_mmu_tlb.sv
rtl/clb_mmu_wcache.sv
rtl/clb_mmu_ptw_rr.sv
rtl/clb_mmu_ptw_cfg.sv
rtl/clb_mmu_ptw_step.sv
rtl/clb_mmu_ptw_fill.sv
rtl/clb_mmu_ptw_slot.sv
rtl/clb_mmu_ptw_prefetch.sv
rtl/clb_mmu_ptw_port.sv
rtl/clb_mmu_ptw.sv
rtl/clb_mmu_req_idt.sv
rtl/clb_mmu_req_age.sv
rtl/clb_mmu_req_oldest.sv
rtl/clb_mmu_req_walk.sv
rtl/clb_mmu_req_entry.sv
rtl/clb_mmu_req_issue.sv
rtl/clb_mmu_req_fault.sv
rtl/clb_mmu_req.sv
rtl/clb_reg_slice.sv
rtl/clb_mmu_wdat.sv
rtl/clb_mmu_resp.sv
rtl/clb_mmu_regs_fault.sv
rtl/clb_mmu_regs.sv
rtl/clb_mmu_top.sv

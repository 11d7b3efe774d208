`verilator_config

// Count coverage of the MMU's RTL only
coverage_off -file "*dv/mmu/*"
coverage_off -file "*dv/tb/clb_axi_master.sv"
coverage_off -file "*dv/tb/clb_apb_master.sv"

// The testbench mixes integer widths freely
lint_off -rule WIDTHEXPAND -file "*dv/mmu/*"
lint_off -rule WIDTHTRUNC -file "*dv/mmu/*"
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// The secure stream assertion takes $past of ctx_ns, which is a pure function of its arguments
lint_off -rule SIDEEFFECT -file "*rtl/clb_mmu_regs.sv"

// Checker flags of the assertions at the end of these modules. The flagged branch runs only when
// its assertion fails, or during a reset from a random state, when the assertion is off.
coverage_off -file "*rtl/clb_mmu_req.sv" -lines 558-559
coverage_off -file "*rtl/clb_mmu_tlb.sv" -lines 250-251
coverage_off -file "*rtl/clb_mmu_wcache.sv" -lines 327-328
coverage_off -file "*rtl/clb_mmu_req_idt.sv" -lines 328-329

// Every context number of the 3-bit field exists, because both MMU builds have NUM_CTX = 8, so the
// branch for a missing context is never taken. Only the formal build has fewer contexts.
coverage_off -file "*rtl/clb_mmu_regs.sv" -lines 224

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

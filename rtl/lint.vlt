`verilator_config

// The AR and AW translation queues share one module, and each instance leaves the outputs of the
// other channel's role unconnected
lint_off -rule PINCONNECTEMPTY -file "*rtl/clb_mmu_top.sv"

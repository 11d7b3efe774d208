`verilator_config

// The AR and AW translation queues share one module, and each instance leaves the outputs of the
// other channel's role unconnected
lint_off -rule PINCONNECTEMPTY -file "*rtl/clb_mmu_top.sv"

// The home never sends Retry, so a request's allow-retry bit is not looked at
lint_off -rule UNUSEDSIGNAL -file "*rtl/clb_hn_io_port.sv" -match "*'i_txreq'*"

// Only the memory source keeps the error of a partial line, so the other sources leave the clear
// vector unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/clb_hn_dbuf_src.sv" -match "*'i_clear'*"

// The write job queue of the memory port needs no occupancy count
lint_off -rule PINCONNECTEMPTY -file "*rtl/clb_hn_mem.sv" -match "*'o_count'*"

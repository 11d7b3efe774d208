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

// The home node takes only part of the bridge's packages
lint_off -rule UNUSEDPARAM -file "*rtl/clb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/clb_link_pkg.sv"

// The memory port counts its own W beats, so the beat number of the buffer's memory sink is unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/clb_hn_top.sv" -match "*'buf_out_beat'*"

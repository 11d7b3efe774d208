`verilator_config

// Count coverage of the RTL only
coverage_off -file "*dv/tb/clb_tb.sv"
coverage_off -file "*dv/tb/clb_tests*.svh"
coverage_off -file "*dv/tb/clb_scoreboard.svh"
coverage_off -file "*dv/tb/clb_ref_model.sv"
coverage_off -file "*dv/tb/clb_axi_master.sv"
coverage_off -file "*dv/tb/clb_apb_master.sv"
coverage_off -file "*dv/tb/clb_home.sv"

// FAULT_STATUS.COUNT holding at 0xFFFF needs 65,537 failing lines. The test that reaches it,
// cov_fault_count_saturate, runs 66,000 cycles and took 137 s in the simulator on a loaded machine,
// over the minute that a listed test may take, so it runs by hand and the saturating if is left out
coverage_off -file "*rtl/clb_check_regs.sv" -lines 491

// The testbench mixes integer widths freely
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// The home model sets a timescale and the RTL leaves it to the simulator
lint_off -rule TIMESCALEMOD

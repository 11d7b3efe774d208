`verilator_config

// Count coverage of the RTL only
coverage_off -file "*dv/tb/clb_tb.sv"
coverage_off -file "*dv/tb/clb_tests*.svh"
coverage_off -file "*dv/tb/clb_scoreboard.svh"
coverage_off -file "*dv/tb/clb_tb_tasks.svh"
coverage_off -file "*dv/tb/clb_ref_model.sv"
coverage_off -file "*dv/tb/clb_axi_master.sv"
coverage_off -file "*dv/tb/clb_apb_master.sv"
coverage_off -file "*dv/tb/clb_home.sv"

// The testbench mixes integer widths freely
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// The home model sets a timescale and the RTL leaves it to the simulator
lint_off -rule TIMESCALEMOD

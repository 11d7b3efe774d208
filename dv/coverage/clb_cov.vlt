`verilator_config

// Count coverage of the RTL only
coverage_off -file "*dv/tb/clb_tb.sv"
coverage_off -file "*dv/tb/clb_tests*.svh"
coverage_off -file "*dv/tb/clb_scoreboard.svh"
coverage_off -file "*dv/tb/clb_ref_model.sv"
coverage_off -file "*dv/tb/clb_axi_master.sv"
coverage_off -file "*dv/tb/clb_apb_master.sv"
coverage_off -file "*dv/tb/clb_home.sv"

// Keep testbench tasks out of line. Inlined into their callers, they make
// functions of millions of C++ lines that the compiler cannot build in reasonable time.
// The patterns leave out functions and tasks that return more than 64 bits, which cannot be public.
public -module "clb_tb" -task "test_*"
public -module "clb_tb" -task "link_*"
public -module "clb_tb" -task "perf_*"
public -module "clb_tb" -task "run_*"
public -module "clb_tb" -task "watch_*"
public -module "clb_tb" -task "poll_*"
public -module "clb_tb" -task "apb_*"
public -module "clb_tb" -task "reg_*"
public -module "clb_tb" -task "set_*"
public -module "clb_tb" -task "axi_*"
public -module "clb_tb" -task "write_*"
public -module "clb_tb" -task "read_*"
public -module "clb_tb" -task "wait_*"
public -module "clb_tb" -task "random_*"
public -module "clb_tb" -task "measure_*"
public -module "clb_tb" -task "copy_*"
public -module "clb_tb" -task "burst_*"
public -module "clb_tb" -task "credit_*"
public -module "clb_tb" -task "commit*"
public -module "clb_tb" -task "do_reset"
public -module "clb_tb" -task "end_checks"
public -module "clb_tb" -task "mut_*"
public -module "clb_tb" -task "cov_*"
public -module "clb_tb" -task "ext_write_line"
public -module "clb_tb" -task "ext_wait_addr"
public -module "clb_tb" -task "ext_wait_idle"
public -module "clb_tb" -task "ext_z*"
public -module "clb_tb" -task "ext_fault_expect"
public -module "clb_tb" -task "ext_irq_expect"
public -module "clb_tb" -task "ext_apb"
public -module "clb_tb" -task "ext_reset"
public -module "clb_tb" -task "pend_*"

// The testbench mixes integer widths freely
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// The home model sets a timescale and the RTL leaves it to the simulator
lint_off -rule TIMESCALEMOD

[tasks]
units

[options]
mode bmc
timeout 1500
aigsmt none
depth 10

[engines]
abc bmc3

[script]
read_slang -U SYNTHESIS clb_pkg.sv clb_onehot_pkg.sv clb_link_pkg.sv clb_fifo.sv clb_ram_1p.sv clb_split.sv clb_axi_req.sv clb_axi_wdat.sv clb_axi_resp.sv clb_axi_in.sv clb_check_match.sv clb_check_regs.sv clb_check_commit.sv clb_check.sv clb_hazard.sv clb_rd_rob.sv clb_rd_receive.sv clb_rd_free.sv clb_rd_pend.sv clb_rd_order.sv clb_rd_trk.sv clb_wr_age.sv clb_wr_rr.sv clb_wr_ack.sv clb_wr_rsp.sv clb_wr_req.sv clb_wr_trk.sv clb_link_lcrd.sv clb_link_return.sv clb_link_rsp.sv clb_link.sv clb_top.sv clb_formal_env.sv clb_formal_mon.sv clb_formal_top.sv --top clb_formal_top -G HOLD_WDATA=1
prep -top clb_formal_top
flatten
cutpoint w:u_dut.u_check.u_regs.active_*
memory_map
opt -fast
techmap
opt -fast
splitnets
select -set coi t:$check %ci*
select -set drop * @coi %d
delete @drop
opt_clean

[files]
../build/formal/unit_rtl/clb_pkg.sv
../build/formal/unit_rtl/clb_onehot_pkg.sv
../build/formal/unit_rtl/clb_link_pkg.sv
../build/formal/unit_rtl/clb_fifo.sv
../build/formal/unit_rtl/clb_ram_1p.sv
../build/formal/unit_rtl/clb_split.sv
../build/formal/unit_rtl/clb_axi_req.sv
../build/formal/unit_rtl/clb_axi_wdat.sv
../build/formal/unit_rtl/clb_axi_resp.sv
../build/formal/unit_rtl/clb_axi_in.sv
../build/formal/unit_rtl/clb_check_match.sv
../build/formal/unit_rtl/clb_check_regs.sv
../build/formal/unit_rtl/clb_check_commit.sv
../build/formal/unit_rtl/clb_check.sv
../build/formal/unit_rtl/clb_hazard.sv
../build/formal/unit_rtl/clb_rd_rob.sv
../build/formal/unit_rtl/clb_rd_receive.sv
../build/formal/unit_rtl/clb_rd_free.sv
../build/formal/unit_rtl/clb_rd_pend.sv
../build/formal/unit_rtl/clb_rd_order.sv
../build/formal/unit_rtl/clb_rd_trk.sv
../build/formal/unit_rtl/clb_wr_age.sv
../build/formal/unit_rtl/clb_wr_rr.sv
../build/formal/unit_rtl/clb_wr_ack.sv
../build/formal/unit_rtl/clb_wr_rsp.sv
../build/formal/unit_rtl/clb_wr_req.sv
../build/formal/unit_rtl/clb_wr_trk.sv
../build/formal/unit_rtl/clb_link_lcrd.sv
../build/formal/unit_rtl/clb_link_return.sv
../build/formal/unit_rtl/clb_link_rsp.sv
../build/formal/unit_rtl/clb_link.sv
../build/formal/unit_rtl/clb_top.sv
clb_formal_env.sv
clb_formal_mon.sv
clb_formal_top.sv

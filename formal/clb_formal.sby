[tasks]
order prop
fail prop
resp_wr prop
resp_rd prop
rorder prop
tag_wr prop
tag_rd prop
acktime prop
reach_order_weak reach
reach_order_strong reach
reach_fail reach
reach_resp_wr reach
reach_resp_rd reach
reach_rorder reach
reach_rorder_own reach
reach_tag_wr reach
reach_tag_rd reach
reach_ack_time reach

[options]
mode bmc
timeout 1500
aigsmt none
order: depth 23
fail: depth 18
resp_wr: depth 15
resp_rd: depth 20
rorder: depth 26
tag_wr: depth 20
tag_rd: depth 20
acktime: depth 28
reach: depth 30

[engines]
abc bmc3

[script]
order: read_slang -D CLB_PROP_ORDER -F clb_formal.f --top clb_formal_top -G READS=0
fail: read_slang -D CLB_PROP_FAIL -F clb_formal.f --top clb_formal_top -G READS=0
resp_wr: read_slang -D CLB_PROP_RESP -F clb_formal.f --top clb_formal_top -G READS=0
resp_rd: read_slang -D CLB_PROP_RESP -F clb_formal.f --top clb_formal_top -G WRITES=0
rorder: read_slang -D CLB_PROP_RORDER -D CLB_RAM_KEEP_W=4 -F clb_formal.f --top clb_formal_top -G WRITES=0 -G DATA_TAGS=1
tag_wr: read_slang -D CLB_PROP_TAG -F clb_formal.f --top clb_formal_top -G READS=0
tag_rd: read_slang -D CLB_PROP_TAG -F clb_formal.f --top clb_formal_top -G WRITES=0
acktime: read_slang -D CLB_PROP_ACK_TIME -F clb_formal.f --top clb_formal_top -G READS=0 -G BOUNDED=1
reach_order_weak: read_slang -D CLB_REACH=reach_order_weak -F clb_formal.f --top clb_formal_top -G READS=0
reach_order_strong: read_slang -D CLB_REACH=reach_order_strong -F clb_formal.f --top clb_formal_top -G READS=0
reach_fail: read_slang -D CLB_REACH=reach_fail -F clb_formal.f --top clb_formal_top -G READS=0
reach_resp_wr: read_slang -D CLB_REACH=reach_resp_wr -F clb_formal.f --top clb_formal_top -G READS=0
reach_resp_rd: read_slang -D CLB_REACH=reach_resp_rd -F clb_formal.f --top clb_formal_top -G WRITES=0
reach_rorder: read_slang -D CLB_REACH=reach_rorder -F clb_formal.f --top clb_formal_top -G WRITES=0
reach_rorder_own: read_slang -D CLB_REACH=reach_rorder_own -F clb_formal.f --top clb_formal_top -G WRITES=0
reach_tag_wr: read_slang -D CLB_REACH=reach_tag_wr -F clb_formal.f --top clb_formal_top -G READS=0
reach_tag_rd: read_slang -D CLB_REACH=reach_tag_rd -F clb_formal.f --top clb_formal_top -G WRITES=0
reach_ack_time: read_slang -D CLB_REACH=reach_ack_time -F clb_formal.f --top clb_formal_top -G READS=0 -G BOUNDED=1
prep -top clb_formal_top
flatten
setundef -undriven -anyseq a:anyseq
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

[file clb_formal.f]
clb_pkg.sv
clb_onehot_pkg.sv
clb_link_pkg.sv
clb_fifo.sv
clb_formal_ram.sv
clb_split.sv
clb_axi_req.sv
clb_axi_wdat.sv
clb_axi_resp.sv
clb_axi_in.sv
clb_check_match.sv
clb_check_regs.sv
clb_check_commit.sv
clb_check.sv
clb_hazard.sv
clb_rd_rob.sv
clb_rd_receive.sv
clb_rd_free.sv
clb_rd_pend.sv
clb_rd_order.sv
clb_rd_trk.sv
clb_wr_age.sv
clb_wr_rr.sv
clb_wr_ack.sv
clb_wr_rsp.sv
clb_wr_req.sv
clb_wr_trk.sv
clb_link_lcrd.sv
clb_link_return.sv
clb_link_rsp.sv
clb_link.sv
clb_top.sv
clb_formal_env.sv
clb_formal_mon.sv
clb_formal_top.sv

[files]
../rtl/clb_pkg.sv
../rtl/clb_onehot_pkg.sv
../rtl/clb_link_pkg.sv
../rtl/clb_fifo.sv
clb_formal_ram.sv
../rtl/clb_split.sv
../rtl/clb_axi_req.sv
../rtl/clb_axi_wdat.sv
../rtl/clb_axi_resp.sv
../rtl/clb_axi_in.sv
../rtl/clb_check_match.sv
../rtl/clb_check_regs.sv
../rtl/clb_check_commit.sv
../rtl/clb_check.sv
../rtl/clb_hazard.sv
../rtl/clb_rd_rob.sv
../rtl/clb_rd_receive.sv
../rtl/clb_rd_free.sv
../rtl/clb_rd_pend.sv
../rtl/clb_rd_order.sv
../rtl/clb_rd_trk.sv
../rtl/clb_wr_age.sv
../rtl/clb_wr_rr.sv
../rtl/clb_wr_ack.sv
../rtl/clb_wr_rsp.sv
../rtl/clb_wr_req.sv
../rtl/clb_wr_trk.sv
../rtl/clb_link_lcrd.sv
../rtl/clb_link_return.sv
../rtl/clb_link_rsp.sv
../rtl/clb_link.sv
../rtl/clb_top.sv
clb_formal_env.sv
clb_formal_mon.sv
clb_formal_top.sv

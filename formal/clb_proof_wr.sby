[tasks]
wr_order prove trk order
wr_fail prove trk fail
wr_acktime prove trk acktime
wr_bresp prove bt bresp
wr_btime prove bt btime
wr_link prove lnk link
wr_ackgap prove lnk ackgap
wr_wdat prove wd
wr_wdone prove wd2
wr_chk prove ck
wr_lane prove trk lane
wr_lane_cover cover trk lane
wr_split prove sp
wr_acktime_failing prove trk failing
wr_done prove trk done
wr_failtime prove trk failtime
wr_failtime_cover cover trk failtime
wr_dstime prove trk dstime
wr_dstime_cover cover trk dstime
wr_reqtime prove trk reqtime
wr_acktime_chk prove trk chk2
wr_acktime_chk_cover cover trk chk2
wr_order_cover cover trk order
wr_fail_cover cover trk fail
wr_acktime_cover cover trk acktime
wr_bresp_cover cover bt bresp
wr_btime_cover cover bt btime
wr_link_cover cover lnk link
wr_ackgap_cover cover lnk ackgap
wr_wdat_cover cover wd
wr_chk_cover cover ck
wr_split_cover cover sp

[options]
prove: mode prove
cover: mode cover
timeout 300
order: depth 8
fail: depth 8
bt: depth 8
lnk: depth 8
wd: depth 8
wd2: depth 8
ck: depth 8
lane: depth 8
sp: depth 8
wr_failtime: depth 14
wr_dstime: depth 16
wr_reqtime: depth 26
cover: depth 24
wr_acktime: depth 16
wr_acktime_chk: depth 16
wr_acktime_failing: depth 16
wr_done: timeout 360
wr_acktime_chk_cover: depth 28
wr_failtime_cover: depth 28
wr_dstime_cover: depth 28

[engines]
cover: smtbmc yices
wr_order: smtbmc yices
wr_fail: smtbmc yices
wr_acktime: smtbmc yices
wr_acktime_chk: smtbmc yices
wr_done: abc pdr
wr_bresp: smtbmc yices
wr_btime: smtbmc yices
wr_link: smtbmc yices
wr_ackgap: smtbmc yices
wr_acktime_failing: smtbmc yices
wr_wdat: smtbmc yices
wr_wdone: smtbmc yices
wr_chk: smtbmc yices
wr_lane: smtbmc yices
wr_split: smtbmc yices
wr_failtime: smtbmc yices
wr_dstime: smtbmc yices
wr_reqtime: smtbmc yices

[script]
order: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_ORDER -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
fail: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_FAIL -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
acktime: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_ACKTIME -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
failing: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_ACKTIME -D CLB_PROOF_WR_ACK_FAILING -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk -G ACK_BOUND=12
failtime: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_FAILTIME -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk -G FAIL_BOUND=10 -G FAIL_REACH=8
dstime: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_FAIR -D CLB_PROOF_WR_DSTIME -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk -G DSEND_BOUND=12
reqtime: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_FAIR -D CLB_PROOF_WR_REQTIME -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk -G REQ_BOUND=24
lane: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_LANE -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
done: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_DONE -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
chk2: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_ACKTIME -D CLB_PROOF_WR_ACK_CHK2 -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk -G ACK_BOUND=12
bresp: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_BRESP -f rtl/clb.f clb_proof_wr_bt.sv --top clb_proof_wr_bt
btime: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_BTIME -f rtl/clb.f clb_proof_wr_bt.sv --top clb_proof_wr_bt
link: read_slang -D CLB_PROOF_WR_LINK -f rtl/clb.f clb_proof_wr_link.sv --top clb_proof_wr_link
ackgap: read_slang -D CLB_PROOF_WR_ACKGAP -f rtl/clb.f clb_proof_wr_link.sv --top clb_proof_wr_link
wd: read_slang -D CLB_PROOF_WR_WDAT -f rtl/clb.f clb_proof_wr_wdat.sv --top clb_proof_wr_wdat
wd2: read_slang -D CLB_PROOF_WR_WDONE -f rtl/clb.f clb_proof_wr_wdat.sv --top clb_proof_wr_wdat
ck: read_slang -D CLB_PROOF_WR_CHK -f rtl/clb.f clb_proof_wr_chk.sv --top clb_proof_wr_chk
sp: read_slang -D CLB_PROOF_WR_SPLIT -f rtl/clb.f clb_proof_wr_split.sv --top clb_proof_wr_split
trk: prep -top clb_proof_wr_trk
bt: prep -top clb_proof_wr_bt
lnk: prep -top clb_proof_wr_link
wd: prep -top clb_proof_wr_wdat
wd2: prep -top clb_proof_wr_wdat
ck: prep -top clb_proof_wr_chk
sp: prep -top clb_proof_wr_split
flatten
memory_map
opt -fast

[files]
rtl ../rtl
clb_proof_wr_trk.sv
clb_proof_wr_bt.sv
clb_proof_wr_link.sv
clb_proof_wr_wdat.sv
clb_proof_wr_chk.sv
clb_proof_wr_split.sv

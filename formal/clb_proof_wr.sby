[tasks]
wr_order prove trk order
wr_fail prove trk fail
wr_acktime prove trk acktime
wr_bresp prove bt bresp
wr_btime prove bt btime
wr_order_cover cover trk order
wr_fail_cover cover trk fail
wr_acktime_cover cover trk acktime
wr_bresp_cover cover bt bresp
wr_btime_cover cover bt btime

[options]
prove: mode prove
cover: mode cover
timeout 300
order: depth 8
fail: depth 8
acktime: depth 16
bt: depth 8
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_ORDER -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
fail: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_FAIL -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
acktime: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_ACKTIME -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
bresp: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_BRESP -f rtl/clb.f clb_proof_wr_bt.sv --top clb_proof_wr_bt
btime: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_BTIME -f rtl/clb.f clb_proof_wr_bt.sv --top clb_proof_wr_bt
trk: prep -top clb_proof_wr_trk
bt: prep -top clb_proof_wr_bt
flatten
memory_map
opt -fast

[files]
rtl ../rtl
clb_proof_wr_trk.sv
clb_proof_wr_bt.sv

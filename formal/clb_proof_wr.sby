[tasks]
wr_order prove order
wr_fail prove fail
wr_order_cover cover order
wr_fail_cover cover fail

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 300
prove: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_ORDER -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
fail: read_slang -D CLB_PROOF_WR_INV -D CLB_PROOF_WR_FAIL -f rtl/clb.f clb_proof_wr_trk.sv --top clb_proof_wr_trk
prep -top clb_proof_wr_trk
flatten
memory_map
opt -fast

[files]
rtl ../rtl
clb_proof_wr_trk.sv

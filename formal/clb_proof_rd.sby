[tasks]
rd_order kind list
rd_order_cover cover list
rd_tag kind order tag
rd_tag_cover cover order tag
rd_retry kind order retry
rd_retry_cover cover order retry
rd_resp kind resp
rd_resp_cover cover resp
rd_live kind live
rd_live_cover cover live
rd_lane kind lane
rd_lane_cover cover lane
rd_recv kind recv
rd_recv_cover cover recv
rd_split kind split
rd_split_cover cover split

[options]
kind: mode prove
order: depth 4
list: depth 4
resp: depth 2
live: depth 4
lane: depth 4
recv: depth 4
split: depth 4
cover: mode cover
cover: depth 30
timeout 300

[engines]
kind: smtbmc bitwuzla
cover: smtbmc yices

[script]
list: read_slang -U SYNTHESIS -f rtl/clb.f clb_proof_rd_order.sv --top clb_proof_rd_order
list: prep -top clb_proof_rd_order
tag: read_slang -U SYNTHESIS -D CLB_PROOF_RD_ORDER -D CLB_PROOF_RD_TAG -f rtl/clb.f clb_proof_rd_trk.sv --top clb_proof_rd_trk
retry: read_slang -U SYNTHESIS -D CLB_PROOF_RD_ORDER -D CLB_PROOF_RD_RETRY -f rtl/clb.f clb_proof_rd_trk.sv --top clb_proof_rd_trk
order: prep -top clb_proof_rd_trk
order: cutpoint w:u_dut.retry_vec w:u_dut.resend_pending w:u_dut.resend_idx w:u_dut.rx_done_vec w:u_dut.written_vec w:u_dut.written_err w:u_dut.ret_space
order: delete t:$check n:u_dut.u_receive.* %i
resp: read_slang -U SYNTHESIS -D CLB_PROOF_RD_RESP -f rtl/clb.f clb_proof_rd_resp.sv --top clb_proof_rd_resp
resp: prep -top clb_proof_rd_resp
recv: read_slang -U SYNTHESIS -D CLB_PROOF_RD_RECV -f rtl/clb.f clb_proof_rd_recv.sv --top clb_proof_rd_recv
recv: prep -top clb_proof_rd_recv
split: read_slang -U SYNTHESIS -D CLB_PROOF_RD_SPLIT -f rtl/clb.f clb_proof_rd_split.sv --top clb_proof_rd_split
split: prep -top clb_proof_rd_split
live: read_slang -U SYNTHESIS -D CLB_PROOF_RD_RESP -D CLB_PROOF_RD_LIVE -f rtl/clb.f clb_proof_rd_resp.sv --top clb_proof_rd_resp
live: prep -top clb_proof_rd_resp
live: delete t:$check n:*rline_stable_a n:*r_stable_a %u %i
lane: read_slang -U SYNTHESIS -D CLB_PROOF_RD_RESP -D CLB_PROOF_RD_LANE -f rtl/clb.f clb_proof_rd_resp.sv --top clb_proof_rd_resp
lane: prep -top clb_proof_rd_resp
lane: delete t:$check n:*r_stable_a %i
flatten
setundef -undriven -anyseq
order: delete t:$check n:*req_stable_a n:*resend_retried_a %u %i
resp: delete t:$check n:*rline_stable_a n:*r_stable_a %u %i
recv: delete t:$check n:*rline_stable_a %i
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
rtl ../build/formal/unit_rtl
rtl/clb.f ../rtl/clb.f
clb_proof_rd_trk.sv
clb_proof_rd_order.sv
clb_proof_rd_resp.sv
clb_proof_rd_recv.sv
clb_proof_rd_split.sv

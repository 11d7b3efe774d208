[tasks]
mmu_ptw_end pdr pr
mmu_ptw_end_cover cover prc
mmu_ptw_glue prove gl
mmu_ptw_wcache prove wc
mmu_ptw_wcache_cover cover wcc
mmu_ptw_walker bmc inv
mmu_ptw_walker_cover cover pwc
mmu_sync_regs prove rg
mmu_sync_regs_cover cover rgc
mmu_sync_walk prove sw
mmu_sync_walk_cover cover swc
mmu_sync_ar bmc rq qar
mmu_sync_ar_cover cover cqar
mmu_sync_aw bmc rq qaw
mmu_sync_aw_cover cover cqaw
mmu_sync_ar_ind prove rqi
[options]
prove: mode prove
pdr: mode prove
bmc: mode bmc
cover: mode cover
timeout 300
inv: depth 18
rg: depth 4
wc: depth 4
gl: depth 4
rq: depth 10
rqi: depth 6
sw: depth 4
cover: depth 24
pwc: depth 26
prc: depth 30

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
inv: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_PTW_END -D CLB_MMU_PROOF_PTW_INV -f rtl/clb_mmu.f clb_mmu_proof_ptw.sv --top clb_mmu_proof_ptw
pwc: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_PTW_END -D CLB_MMU_PROOF_PTW_COVER -f rtl/clb_mmu.f clb_mmu_proof_ptw.sv --top clb_mmu_proof_ptw
inv: prep -top clb_mmu_proof_ptw
pwc: prep -top clb_mmu_proof_ptw
pr: read_slang -U SYNTHESIS -f rtl/clb_mmu.f clb_mmu_proof_ptw_pair.sv --top clb_mmu_proof_ptw_pair
prc: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_PTW_COVER -f rtl/clb_mmu.f clb_mmu_proof_ptw_pair.sv --top clb_mmu_proof_ptw_pair
pr: prep -top clb_mmu_proof_ptw_pair
prc: prep -top clb_mmu_proof_ptw_pair
gl: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_PTW_GLUE -f rtl/clb_mmu.f clb_mmu_proof_ptw.sv --top clb_mmu_proof_ptw
gl: prep -top clb_mmu_proof_ptw
wc: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_PTW_INV -f rtl/clb_mmu.f clb_mmu_proof_ptw_wcache.sv --top clb_mmu_proof_ptw_wcache
wcc: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_PTW_COVER -f rtl/clb_mmu.f clb_mmu_proof_ptw_wcache.sv --top clb_mmu_proof_ptw_wcache
wc: prep -top clb_mmu_proof_ptw_wcache
wcc: prep -top clb_mmu_proof_ptw_wcache
sw: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_SYNC_WALK -f rtl/clb_mmu.f clb_mmu_proof_ptw.sv --top clb_mmu_proof_ptw
swc: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_SYNC_WALK -D CLB_MMU_PROOF_PTW_COVER -f rtl/clb_mmu.f clb_mmu_proof_ptw.sv --top clb_mmu_proof_ptw
sw: prep -top clb_mmu_proof_ptw
swc: prep -top clb_mmu_proof_ptw
rg: read_slang -U SYNTHESIS -f rtl/clb_mmu.f clb_mmu_proof_sync_regs.sv --top clb_mmu_proof_sync_regs
rgc: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_SYNC_COVER -f rtl/clb_mmu.f clb_mmu_proof_sync_regs.sv --top clb_mmu_proof_sync_regs
rg: prep -top clb_mmu_proof_sync_regs
qar: read_slang -U SYNTHESIS -f rtl/clb_mmu.f clb_mmu_proof_sync_req.sv --top clb_mmu_proof_sync_req
qaw: read_slang -U SYNTHESIS -f rtl/clb_mmu.f clb_mmu_proof_sync_req.sv --top clb_mmu_proof_sync_req -G IS_WRITE=1
cqar: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_SYNC_COVER -f rtl/clb_mmu.f clb_mmu_proof_sync_req.sv --top clb_mmu_proof_sync_req
cqaw: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_SYNC_COVER -f rtl/clb_mmu.f clb_mmu_proof_sync_req.sv --top clb_mmu_proof_sync_req -G IS_WRITE=1
qar: prep -top clb_mmu_proof_sync_req
rqi: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_SYNC_INV -f rtl/clb_mmu.f clb_mmu_proof_sync_req.sv --top clb_mmu_proof_sync_req
rqi: prep -top clb_mmu_proof_sync_req
qaw: prep -top clb_mmu_proof_sync_req
cqar: prep -top clb_mmu_proof_sync_req
cqaw: prep -top clb_mmu_proof_sync_req
rgc: prep -top clb_mmu_proof_sync_regs
flatten
setundef -undriven -anyseq
gl: delete t:$check n:u_dut.g_slot* %i
gl: delete t:$check n:*walk_end_bound_a n:*walk_step_bound_a %u %i
sw: delete t:$check n:u_dut.* %i n:*start_free_a %d
swc: delete t:$check n:u_dut.* %i
memory_map
opt -fast
techmap
opt -fast
prove: splitnets
select -set coi t:$check %ci*
select -set drop * @coi %d
delete @drop
opt_clean

[files]
rtl ../build/formal/unit_rtl_mmu
rtl/clb_mmu.f ../rtl/clb_mmu.f
clb_mmu_proof_ptw.sv
clb_mmu_proof_ptw_pair.sv
clb_mmu_proof_ptw_wcache.sv
clb_mmu_proof_sync_regs.sv
clb_mmu_proof_sync_req.sv

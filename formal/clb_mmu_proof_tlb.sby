[tasks]
mmu_tlb_overlap prove tlb overlap
mmu_tlb_overlap_cover cover tlb overlap
mmu_inv_tlb prove tlb tinv
mmu_inv_tlb_cover cover tlb tinv

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
overlap: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_TLB_OVERLAP -f rtl/clb_mmu.f clb_mmu_proof_tlb.sv --top clb_mmu_proof_tlb
tinv: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_TLB_INV -f rtl/clb_mmu.f clb_mmu_proof_tlb.sv --top clb_mmu_proof_tlb
tlb: prep -top clb_mmu_proof_tlb
flatten
setundef -undriven -anyseq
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
rtl ../build/formal/unit_rtl_mmu
rtl/clb_mmu.f ../rtl/clb_mmu.f
clb_mmu_proof_tlb.sv

[tasks]
mmu_tlb_overlap prove tlb overlap
mmu_tlb_overlap_cover cover tlb overlap
mmu_inv_tlb prove tlb tinv
mmu_inv_tlb_cover cover tlb tinv
mmu_inv_req_rd prove req rd
mmu_inv_req_rd_cover cover req rd
mmu_inv_req_wr prove req wr
mmu_inv_req_wr_cover cover req wr
mmu_inv_wc prove wc
mmu_inv_wc_cover cover wc
mmu_inv_wdec prove wdat
mmu_inv_wdec_cover cover wdat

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
rd: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_INV_REQ -f rtl/clb_mmu.f clb_mmu_proof_inv.sv --top clb_mmu_proof_inv -G IS_WRITE=0
wr: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_INV_REQ -f rtl/clb_mmu.f clb_mmu_proof_inv.sv --top clb_mmu_proof_inv -G IS_WRITE=1
req: prep -top clb_mmu_proof_inv
wc: read_slang -U SYNTHESIS -f rtl/clb_mmu.f clb_mmu_proof_inv_wc.sv --top clb_mmu_proof_inv_wc
wc: prep -top clb_mmu_proof_inv_wc
wdat: read_slang -U SYNTHESIS -f rtl/clb_mmu.f clb_mmu_proof_inv_wdat.sv --top clb_mmu_proof_inv_wdat
wdat: prep -top clb_mmu_proof_inv_wdat
req: delete t:$check n:u_dut.* %i n:u_dut.u_age.age_ok_a n:u_dut.write_excl_a n:u_dut.u_issue.write_pending_a n:u_dut.u_entry.lookup_entry_a n:u_dut.lookup_sent_a %u %u %u %u %d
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
clb_mmu_proof_inv.sv
clb_mmu_proof_inv_wc.sv
clb_mmu_proof_inv_wdat.sv

[tasks]
mmu_req_order_ar prove ar order
mmu_req_order_aw prove aw order
mmu_req_once_ar prove ar once
mmu_req_once_aw prove aw once
mmu_req_fault_ar prove ar fault
mmu_req_fault_aw prove aw fault
mmu_req_inv_ar prove ar inv
mmu_req_inv_aw prove aw inv
mmu_req_order_ar_cover cover ar order
mmu_req_order_aw_cover cover aw order
mmu_req_once_ar_cover cover ar once
mmu_req_once_aw_cover cover aw once
mmu_req_fault_ar_cover cover ar fault
mmu_req_fault_aw_cover cover aw fault
mmu_req_inv_ar_cover cover ar inv
mmu_req_inv_aw_cover cover aw inv

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
order: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_REQ_ORDER -D CLB_MMU_PROOF_REQ_INV -f files.f clb_mmu_proof_req.sv --top clb_mmu_proof_req
once: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_REQ_ONCE -D CLB_MMU_PROOF_REQ_INV -f files.f clb_mmu_proof_req.sv --top clb_mmu_proof_req
fault: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_REQ_FAULT -D CLB_MMU_PROOF_REQ_INV -f files.f clb_mmu_proof_req.sv --top clb_mmu_proof_req
inv: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_REQ_INV -f files.f clb_mmu_proof_req.sv --top clb_mmu_proof_req
ar: prep -top clb_mmu_proof_req
aw: prep -top clb_mmu_proof_req
flatten
setundef -undriven -anyseq
memory_map
opt -fast

[files]
rtl ../build/formal/unit_rtl_mmu
ar: files.f clb_mmu_proof_req_ar.f
aw: files.f clb_mmu_proof_req_aw.f
clb_mmu_proof_req.sv

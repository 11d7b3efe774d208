[tasks]
mmu_resp_b prove kind rs rb
mmu_resp_b_cover cover rs rb
mmu_resp_r prove kind rs rr
mmu_resp_r_cover cover rs rr
mmu_resp_units prove kind rs ru units
mmu_resp_units_cover cover rs ru units
mmu_resp_live prove kind rs rl
mmu_resp_live_cover cover rs rl
mmu_wdat_beats prove pdr wd ww
mmu_wdat_beats_cover cover wd ww
mmu_wdat_units prove pdr wd wu units
mmu_wdat_units_cover cover wd wu units
mmu_wdat_live prove pdr wd wl
mmu_wdat_live_cover cover wd wl

[options]
prove: mode prove
cover: mode cover
timeout 300
prove: depth 8
cover: depth 24

[engines]
cover: smtbmc yices
kind: smtbmc yices
pdr: abc pdr

[script]
rb: read_slang -D CLB_MMU_PROOF_RESP_B clb_onehot_pkg.sv clb_mmu_pkg.sv clb_reg_slice.sv clb_mmu_resp.sv clb_mmu_proof_resp.sv --top clb_mmu_proof_resp
rr: read_slang -D CLB_MMU_PROOF_RESP_R clb_onehot_pkg.sv clb_mmu_pkg.sv clb_reg_slice.sv clb_mmu_resp.sv clb_mmu_proof_resp.sv --top clb_mmu_proof_resp
ru: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_UNITS -D CLB_MMU_PROOF_RESP_B -D CLB_MMU_PROOF_RESP_R clb_onehot_pkg.sv clb_mmu_pkg.sv clb_reg_slice.sv clb_mmu_resp.sv clb_mmu_proof_resp.sv --top clb_mmu_proof_resp
rl: read_slang -D CLB_MMU_PROOF_RESP_LIVE -D CLB_MMU_PROOF_RESP_B -D CLB_MMU_PROOF_RESP_R clb_onehot_pkg.sv clb_mmu_pkg.sv clb_reg_slice.sv clb_mmu_resp.sv clb_mmu_proof_resp.sv --top clb_mmu_proof_resp
wl: read_slang -D CLB_MMU_PROOF_WDAT_LIVE -D CLB_MMU_PROOF_WDAT_BEATS clb_onehot_pkg.sv clb_mmu_pkg.sv clb_reg_slice.sv clb_mmu_wdat.sv clb_mmu_proof_wdat.sv --top clb_mmu_proof_wdat
ww: read_slang -D CLB_MMU_PROOF_WDAT_BEATS clb_onehot_pkg.sv clb_mmu_pkg.sv clb_reg_slice.sv clb_mmu_wdat.sv clb_mmu_proof_wdat.sv --top clb_mmu_proof_wdat
wu: read_slang -U SYNTHESIS -D CLB_MMU_PROOF_UNITS -D CLB_MMU_PROOF_WDAT_BEATS clb_onehot_pkg.sv clb_mmu_pkg.sv clb_reg_slice.sv clb_mmu_wdat.sv clb_mmu_proof_wdat.sv --top clb_mmu_proof_wdat
rs: prep -top clb_mmu_proof_resp
wd: prep -top clb_mmu_proof_wdat
flatten
memory_map
opt -fast
techmap
opt -fast
opt_clean

[files]
clb_mmu_proof_resp.sv
clb_mmu_proof_wdat.sv
~units: ../rtl/clb_onehot_pkg.sv
~units: ../rtl/clb_mmu_pkg.sv
~units: ../rtl/clb_reg_slice.sv
~units: ../rtl/clb_mmu_resp.sv
~units: ../rtl/clb_mmu_wdat.sv
units: ../build/formal/unit_rtl_mmu/clb_onehot_pkg.sv
units: ../build/formal/unit_rtl_mmu/clb_mmu_pkg.sv
units: ../build/formal/unit_rtl_mmu/clb_reg_slice.sv
units: ../build/formal/unit_rtl_mmu/clb_mmu_resp.sv
units: ../build/formal/unit_rtl_mmu/clb_mmu_wdat.sv

[tasks]
chk_wr_tag kind wr_tag
chk_wr_tag_cover cover wr_tag
chk_link kind link
chk_link_cover cover link
chk_commit kind commit
chk_commit_cover cover commit

[options]
kind: mode prove
kind: depth 4
cover: mode cover
cover: depth 20
timeout 300

[engines]
kind: smtbmc bitwuzla
cover: smtbmc yices

[script]
wr_tag: read_slang -U SYNTHESIS -f rtl/clb.f clb_proof_chk_wr_tag.sv --top clb_proof_chk_wr_tag
wr_tag: prep -top clb_proof_chk_wr_tag
wr_tag: delete t:$check n:u_dut.* %i
link: read_slang -U SYNTHESIS -f rtl/clb.f clb_proof_chk_link.sv --top clb_proof_chk_link
link: prep -top clb_proof_chk_link
link: delete t:$check n:u_dut.* %i
commit: read_slang -U SYNTHESIS -D CLB_PROOF_CHK_COMMIT -f rtl/clb.f clb_proof_chk_commit.sv --top clb_proof_chk_commit
commit: prep -top clb_proof_chk_commit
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
rtl ../build/formal/unit_rtl
rtl/clb.f ../rtl/clb.f
clb_proof_chk_wr_tag.sv
clb_proof_chk_link.sv
clb_proof_chk_commit.sv

[tasks]
prove split
desc_ram split
desc_ring split
desc_read split
cover

[options]
split: mode prove
split: depth 1
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
~cover: read_slang -f defines_xpoint.f +incdir+rtl/include -f rtl/common/common.f -f rtl/xpoint/xpoint.f mcq_formal_xpoint.sv --top mcq_formal_xpoint
cover: read_slang -D MCQ_FORMAL_COVER -f defines_xpoint.f +incdir+rtl/include -f rtl/common/common.f -f rtl/xpoint/xpoint.f mcq_formal_xpoint.sv --top mcq_formal_xpoint
prep -top mcq_formal_xpoint
flatten
# Split the induction by assertion group
# Each split task proves its own group one cycle after every group held, with
# the other groups turned into assumptions delayed by one cycle. The four
# tasks together make the whole set inductive. One task with every group
# asserted at once did not finish within 5 minutes.
select -set desc c:*l_desc_entry c:*l_ring_desc c:*l_stage_desc %u %u
prove: select -set others @desc
desc_ram: select -set others t:$check c:*l_desc_entry %d
desc_ring: select -set others t:$check c:*l_ring_desc %d
desc_read: select -set others t:$check c:*l_stage_desc %d
split: chformal -assert2assume @others
split: chformal -delay 1 @others
memory_map
setundef -anyseq
opt -fast

[files]
rtl ../../rtl
defines_xpoint.f
mcq_formal_xpoint.sv

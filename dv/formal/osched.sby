[tasks]
order order_defs induction_short
once once_defs induction_short
progress0 progress0_defs induction_long
progress0_base progress0_defs base
progress1 progress1_defs induction_long
progress1_base progress1_defs base
cover cover_defs

[options]
order: mode prove
order: depth 3
once: mode prove
once: depth 3
progress0: mode prove
progress0: depth 22
progress0_base: mode bmc
progress0_base: depth 22
progress1: mode prove
progress1: depth 22
progress1_base: mode bmc
progress1_base: depth 22
cover: mode cover
cover: depth 20

[engines]
induction_short: smtbmc yices
induction_long: smtbmc --induction yices
base: abc bmc3
cover: smtbmc yices

[script]
order_defs: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_MAX_WORDS=3 -D MCQ_FORMAL_LEMMAS -D MCQ_FORMAL_ORDER -f rtl/common/common.f -f rtl/osched/osched.f +incdir+rtl/include mcq_formal_osched.sv --top mcq_formal_osched
once_defs: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_MAX_WORDS=3 -D MCQ_FORMAL_LEMMAS -D MCQ_FORMAL_ONCE -f rtl/common/common.f -f rtl/osched/osched.f +incdir+rtl/include mcq_formal_osched.sv --top mcq_formal_osched
progress0_defs: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_MAX_WORDS=3 -D MCQ_FORMAL_LEMMAS -D MCQ_FORMAL_PROGRESS -D MCQ_FORMAL_PROGRESS_CLASS=0 -D MCQ_FORMAL_BOUND=30 -D MCQ_FORMAL_EGRESS_RETURN=15 -f rtl/common/common.f -f rtl/osched/osched.f +incdir+rtl/include mcq_formal_osched.sv --top mcq_formal_osched
progress1_defs: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_MAX_WORDS=3 -D MCQ_FORMAL_LEMMAS -D MCQ_FORMAL_PROGRESS -D MCQ_FORMAL_PROGRESS_ONE -D MCQ_FORMAL_PROGRESS_CLASS=1 -D MCQ_FORMAL_BOUND=30 -D MCQ_FORMAL_EGRESS_RETURN=15 -f rtl/common/common.f -f rtl/osched/osched.f +incdir+rtl/include mcq_formal_osched.sv --top mcq_formal_osched
cover_defs: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_MAX_WORDS=3 -D MCQ_FORMAL_PROGRESS -D MCQ_FORMAL_PROGRESS_CLASS=0 -D MCQ_FORMAL_BOUND=30 -D MCQ_FORMAL_EGRESS_RETURN=15 -D MCQ_FORMAL_COVER -f rtl/common/common.f -f rtl/osched/osched.f +incdir+rtl/include mcq_formal_osched.sv --top mcq_formal_osched
prep -top mcq_formal_osched
flatten
memory_map
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
opt -fast

[files]
rtl ../../rtl
mcq_formal_osched.sv

[tasks]
order order_defs prove
once once_defs prove
once_ind once_defs induct
order_ind order_defs induct
progress0 progress0_defs prove
progress1 progress1_defs prove
cover cover_defs
order_bmc order_defs bmc
once_bmc once_defs bmc
progress0_bmc progress0_defs bmc
progress1_bmc progress1_defs bmc

[options]
prove: mode prove
induct: mode prove
induct: depth 3
bmc: mode bmc
order_bmc: depth 20
once_bmc: depth 20
progress0_bmc: depth 40
progress1_bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
induct: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
order_defs: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_MAX_WORDS=3 -D MCQ_FORMAL_ORDER -D MCQ_FORMAL_LEMMAS -f rtl/common/common.f -f rtl/osched/osched.f +incdir+rtl/include mcq_formal_osched.sv --top mcq_formal_osched
once_defs: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_MAX_WORDS=3 -D MCQ_FORMAL_ONCE -D MCQ_FORMAL_LEMMAS -f rtl/common/common.f -f rtl/osched/osched.f +incdir+rtl/include mcq_formal_osched.sv --top mcq_formal_osched
progress0_defs: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_MAX_WORDS=3 -D MCQ_FORMAL_PROGRESS -D MCQ_FORMAL_PROGRESS_CLASS=0 -D MCQ_FORMAL_BOUND=30 -D MCQ_FORMAL_EGRESS_RETURN=15 -f rtl/common/common.f -f rtl/osched/osched.f +incdir+rtl/include mcq_formal_osched.sv --top mcq_formal_osched
progress1_defs: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_MAX_WORDS=3 -D MCQ_FORMAL_PROGRESS -D MCQ_FORMAL_PROGRESS_ONE -D MCQ_FORMAL_PROGRESS_CLASS=1 -D MCQ_FORMAL_BOUND=30 -D MCQ_FORMAL_EGRESS_RETURN=15 -f rtl/common/common.f -f rtl/osched/osched.f +incdir+rtl/include mcq_formal_osched.sv --top mcq_formal_osched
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

[tasks]
order
once
cut_through
gap
progress0
progress1

[options]
mode bmc
order: depth 22
once: depth 13
cut_through: depth 13
gap: depth 26
progress0: depth 30
progress1: depth 30

[engines]
abc bmc3

[script]
order: read_slang -D MCQ_FORMAL_ORDER -f defines_small.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
once: read_slang -D MCQ_FORMAL_ONCE -f defines.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
cut_through: read_slang -D MCQ_FORMAL_CUT_THROUGH -f defines.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
gap: read_slang -D MCQ_FORMAL_GAP -D MCQ_FORMAL_NO_GAPS -f defines_small.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
progress0: read_slang -D MCQ_FORMAL_PROGRESS -D MCQ_FORMAL_PROGRESS_CLASS=0 -D MCQ_FORMAL_NO_GAPS -f defines_small.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
progress1: read_slang -D MCQ_FORMAL_PROGRESS -D MCQ_FORMAL_PROGRESS_CLASS=1 -D MCQ_FORMAL_NO_GAPS -f defines_small.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
prep -top mcq_formal_column
flatten
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
opt -fast

[files]
rtl ../../rtl
defines.f
defines_small.f
mcq_formal_column.sv

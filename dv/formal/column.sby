[tasks]
order: order_harness bmc
once: once_harness bmc
cut_through: cut_through_harness bmc
gap: gap_harness bmc
progress0: progress0_harness bmc
progress1: progress1_harness bmc
order_cover: order_harness cover
once_cover: once_harness cover
cut_through_cover: cut_through_harness cover
gap_cover: gap_harness cover
progress0_cover: progress0_harness cover
progress1_cover: progress1_harness cover

[options]
bmc: mode bmc
cover: mode cover
order_harness: depth 21
once_harness: depth 14
cut_through_harness: depth 15
gap_harness: depth 30
progress0_harness: depth 40
progress1_harness: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
order_harness: read_slang -D MCQ_FORMAL_ORDER -D MCQ_RAM_KEEP_W=72 -f mode.f -f defines.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
once_harness: read_slang -D MCQ_RAM_KEEP_W=21 -D MCQ_FORMAL_ONCE -f mode.f -f defines.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
cut_through_harness: read_slang -D MCQ_RAM_KEEP_W=21 -D MCQ_FORMAL_CUT_THROUGH -f mode.f -f defines.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
gap_harness: read_slang -D MCQ_RAM_KEEP_W=21 -D MCQ_FORMAL_GAP -D MCQ_FORMAL_NO_GAPS -f mode.f -f defines.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
progress0_harness: read_slang -D MCQ_RAM_KEEP_W=21 -D MCQ_FORMAL_PROGRESS -D MCQ_FORMAL_PROGRESS_CLASS=0 -D MCQ_FORMAL_NO_GAPS -f mode.f -f defines.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
progress1_harness: read_slang -D MCQ_RAM_KEEP_W=21 -D MCQ_FORMAL_PROGRESS -D MCQ_FORMAL_PROGRESS_CLASS=1 -D MCQ_FORMAL_NO_GAPS -f mode.f -f defines.f -f rtl/mcq.f mcq_formal_column.sv --top mcq_formal_column
prep -top mcq_formal_column
flatten
techmap -map +/techmap.v t:$shiftx
# Resolve the undefined mux inputs of part-select writes as synthesis does,
# so that only real undriven bits become free inputs
opt -full
setundef -anyseq
opt -fast
# Map the RAMs to flops, because yices stalls on the SMT array encoding
memory_map
opt -fast

[files]
rtl ../../rtl
defines.f
mcq_formal_column.sv

[file mode.f]
cover: -D MCQ_FORMAL_COVER

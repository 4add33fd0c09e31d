[tasks]
input: input_harness input_bounded bmc
output: output_harness output_bounded bmc
input_cover: input_harness input_bounded cover
output_cover: output_harness output_bounded cover
input_departure: input_harness prove lemmas
output_sets: output_harness prove lemmas

[options]
bmc: mode bmc
cover: mode cover
prove: mode prove
prove: depth 1
input_bounded: depth 15
output_bounded: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices
prove: smtbmc yices

[script]
input_harness: read_slang -D MCQ_RAM_KEEP_W=21 -f mode.f -f defines_gang.f -f rtl/mcq.f mcq_formal_gang.sv --top mcq_formal_gang
output_harness: read_slang -D MCQ_RAM_KEEP_W=72 -D MCQ_FORMAL_GANG_OUTPUT -f mode.f -f defines_gang.f -f rtl/mcq.f mcq_formal_gang.sv --top mcq_formal_gang
prep -top mcq_formal_gang
flatten
# Leave out what the induction does not close
# The set of an input gang agrees on a first beat only while the adapter's
# credit holds, and the egress numbering rests on the data path. Both stay
# bounded in the input and output tasks.
input_departure: chformal -remove c:*a_set_open c:*a_set_used c:*a_set_descriptor c:*a_member_queue
output_sets: chformal -remove c:*a_lane_*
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
defines_gang.f
mcq_formal_gang.sv

[file mode.f]
cover: -D MCQ_FORMAL_COVER
lemmas: -D MCQ_FORMAL_GANG_LEMMAS

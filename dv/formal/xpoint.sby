[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
cover: read_slang -D MCQ_FORMAL_COVER -f defines_xpoint.f +incdir+rtl/include -f rtl/common/common.f -f rtl/xpoint/xpoint.f mcq_formal_xpoint.sv --top mcq_formal_xpoint
~cover: read_slang -f defines_xpoint.f +incdir+rtl/include -f rtl/common/common.f -f rtl/xpoint/xpoint.f mcq_formal_xpoint.sv --top mcq_formal_xpoint
prep -top mcq_formal_xpoint
flatten
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
opt -fast

[files]
rtl ../../rtl
defines_xpoint.f
mcq_formal_xpoint.sv

# Gang lane beat count reset value, m39

# The mutant resets beats_reg to all ones. The register is read only in
# last_beat, as the end of the beat count beat_reg. Every start of a packet
# loads it, and until the first start beat_reg keeps its reset value of 0,
# so the compare is false in both designs. The beat registers, the open
# flags and the steps that move them are left unmatched, so PDR carries them
# from their reset values instead of taking the steps as free cut points.

[gold]
read_verilog -Igold/rtl/include gold/rtl/ingress/mcq_ingress_gang.v
chparam -set NUM_PORTS 4 mcq_ingress_gang
prep -top mcq_ingress_gang -flatten
sim -clock core_clk -reset core_rst -n 1 -rstlen 1 -w mcq_ingress_gang

[gate]
read_verilog -Igate/rtl/include gate/rtl/ingress/mcq_ingress_gang.v
chparam -set NUM_PORTS 4 mcq_ingress_gang
prep -top mcq_ingress_gang -flatten
sim -clock core_clk -reset core_rst -n 1 -rstlen 1 -w mcq_ingress_gang

# Leave the beat count path unmatched
[match mcq_ingress_gang]
gold-nomatch beats_reg
gold-nomatch beats_next
gold-nomatch beat_reg
gold-nomatch beat_next
gold-nomatch open_reg
gold-nomatch open_next
gold-nomatch close_reg
gold-nomatch close_next
gold-nomatch last_beat
gold-nomatch step_*
gold-nomatch start_kept

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

# Column age tick reset value, m56

# The mutant resets the column's copy of the age tick to one, so the
# crosspoints see a tick in the first cycle after a core reset. The same
# reset has just cleared the three counts of every age guard, and a tick
# only moves the counts along, so the tick moves zeros and every count stays
# as it is. The proof reads the crosspoints as they are, with their RAMs, the
# scheduler and the column reader as black boxes, none of which takes the
# tick. sim cannot run a black box, so expose turns their outputs into
# inputs of the column and their inputs into outputs. Of those outputs only
# the read data and its valid into the column reader are kept, because the
# read data carries the aged bit of every crosspoint. Only the ports, the
# nets of the column itself and the registers of the crosspoints are
# matched, which keeps the partitions to a few hundred. The tick copy and the
# guard counts are left unmatched, so PDR carries them from their reset
# values into the aged bit registers.

[gold]
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/common/mcq_ram_1r1w.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/osched/mcq_osched.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/colread/mcq_colread.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/common/mcq_secded_enc.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/common/mcq_secded_dec.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/xpoint/mcq_xpoint_class.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/xpoint/mcq_xpoint_age.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/xpoint/mcq_xpoint_guard.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/xpoint/mcq_xpoint_mark.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/xpoint/mcq_xpoint_push.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/xpoint/mcq_xpoint.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/top/mcq_column.v
prep -top mcq_column -flatten
expose -evert mcq_column/t:*mcq_*
delete -port mcq_column/o:*u_*.* mcq_column/w:u_colread.s_rd_* %d
sim -clock core_clk -reset core_rst -n 1 -rstlen 1 -w mcq_column

[gate]
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/common/mcq_ram_1r1w.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/osched/mcq_osched.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/colread/mcq_colread.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/common/mcq_secded_enc.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/common/mcq_secded_dec.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/xpoint/mcq_xpoint_class.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/xpoint/mcq_xpoint_age.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/xpoint/mcq_xpoint_guard.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/xpoint/mcq_xpoint_mark.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/xpoint/mcq_xpoint_push.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/xpoint/mcq_xpoint.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/top/mcq_column.v
prep -top mcq_column -flatten
expose -evert mcq_column/t:*mcq_*
delete -port mcq_column/o:*u_*.* mcq_column/w:u_colread.s_rd_* %d
sim -clock core_clk -reset core_rst -n 1 -rstlen 1 -w mcq_column

# Leave the tick copy and the guard counts unmatched
[match mcq_column]
gold-nomatch age_tick_reg
gold-nomatch /.*\.u_guard\..*/
gold-nomatch /(?!u_colread\.s_rd_(data|valid)$).+\..+(?<!_reg)/

# Prove the read data into the reader as one partition
[partition mcq_column]
merge u_colread.s_rd_data u_colread.s_rd_valid

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

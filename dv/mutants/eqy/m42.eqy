# Member column lane row, m42

# The mutant sets the upper bits of lane_row, which only reaches meta_row of
# a member column. The column reader leaves s_meta_row unread, so
# the mutated logic drives no output or register. The crosspoints, the
# scheduler and the egress FIFO are identical in both designs and are read
# as black boxes, which keeps the proof to the column's own logic and one
# clock.

[gold]
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/xpoint/mcq_xpoint.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/osched/mcq_osched.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/common/mcq_async_fifo.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/common/mcq_pipe.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/common/mcq_secded_dec.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/colread/mcq_colread.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/top/mcq_column.v
prep -top mcq_column -flatten

[gate]
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/xpoint/mcq_xpoint.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/osched/mcq_osched.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/common/mcq_async_fifo.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/common/mcq_pipe.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/common/mcq_secded_dec.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/colread/mcq_colread.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/top/mcq_column.v
prep -top mcq_column -flatten

# Leave out the member row, which drives nothing
[match mcq_column]
gold-nomatch lane_row
gold-nomatch member_row
gold-nomatch meta_row
gold-nomatch u_colread.s_meta_row

# Prove the column as one partition
# Split at every matched net, the column reader alone gives about 4,000
# partitions, each run as its own Yosys process, which took longer than the
# proof time limit on a loaded machine. One partition cuts at fewer nets, so
# its proof is, if anything, stronger.
[collect mcq_column]
group *

[strategy sat]
use sat
depth 2

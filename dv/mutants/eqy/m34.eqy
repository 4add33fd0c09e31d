# Strobe loop bound, m34

# The extra pass of the strobe loop writes bits past the end of write_mask,
# and an out-of-range write has no effect in Verilog, so the unit is
# unchanged. The proof runs at four ports to stay small.

[gold]
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/stats/mcq_stats_sum.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/stats/mcq_stats_port.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/stats/mcq_stats.v
chparam -set NUM_PORTS 4 mcq_stats
prep -top mcq_stats

[gate]
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/stats/mcq_stats_sum.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/stats/mcq_stats_port.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/stats/mcq_stats.v
chparam -set NUM_PORTS 4 mcq_stats
prep -top mcq_stats

[strategy sat]
use sat
depth 2

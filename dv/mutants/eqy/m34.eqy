# Strobe loop bound, m34

# The extra pass of the strobe loop writes bits past the end of write_mask,
# and an out-of-range write has no effect in Verilog, so the unit is
# unchanged. The proof runs at four ports to stay small, since the loop
# depends on the data width and not on the port count.

[gold]
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/stats/mcq_stats_sum.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/stats/mcq_stats_port.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/stats/mcq_stats.v
chparam -set NUM_PORTS 4 mcq_stats
prep -top mcq_stats -flatten

[gate]
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/stats/mcq_stats_sum.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/stats/mcq_stats_port.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/stats/mcq_stats.v
chparam -set NUM_PORTS 4 mcq_stats
prep -top mcq_stats -flatten

[strategy sat]
use sat
depth 2

# Match only the ports, the nets of mcq_stats itself and the registers of
# its submodules. Every matched net is proved alone, in a yosys run of its
# own, so the wires inside the submodules are folded into the cones of the
# registers they feed. This cuts the proof from over 3,000 partitions to
# about 700, and every register and output is still compared.
[match mcq_stats]
gold-nomatch /.+\..+(?<!_reg)/

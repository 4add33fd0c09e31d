# Switch-wide ECC sum width, m33

# The mutant sizes the uncorrected sum for 3 * NUM_PORTS inputs on a
# 2 * NUM_PORTS wide bus. The port is zero-extended, so the extra groups add
# zeros, and the sum keeps its two register stages. Flatten before the
# partition because eqy drops the resized part of the port otherwise.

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

# Leave out the loop variables, which end at the group count
[match mcq_stats]
gold-nomatch u_uncorr.group
gold-nomatch u_uncorr.total_group

# Match only the ports, the nets of mcq_stats itself and the registers of
# its submodules. Every matched net is proved alone, in a yosys run of its
# own, so the wires inside the submodules are folded into the cones of the
# registers they feed. This cuts the proof from over 2,000 partitions to
# about 700, and every register and output is still compared.
gold-nomatch /.+\..+(?<!_reg)/

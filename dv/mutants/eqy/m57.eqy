# Port lane select width, m57

# The mutant selects LANE[2:0] instead of LANE[1:0] for the 2-bit lane input
# of a port. LANE is the port's place in its group of four, so bit 2 is zero,
# and the connection drops it. The units below the top are the same in both
# designs and are read as black boxes. eqy compares no input of a black box,
# so expose turns the ports of every mcq_port into ports of the top, and the
# lane inputs are kept as outputs there. The other inputs of mcq_port are
# dropped, because one partition per bit of them takes thousands of Yosys
# runs, and a collected partition does not compare an output driven by a
# constant.

[gold]
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/top/mcq_reset.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/top/mcq_port.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/top/mcq_column.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/cfg/mcq_cfg.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/stats/mcq_stats.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include -lib gold/rtl/contain/mcq_contain.v
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/top/mcq_top.v
prep -top mcq_top -flatten
expose -evert mcq_top/t:mcq_port
delete -port mcq_top/o:*.u_port.* mcq_top/w:*.u_port.cfg_lane %d

[gate]
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/top/mcq_reset.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/top/mcq_port.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/top/mcq_column.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/cfg/mcq_cfg.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/stats/mcq_stats.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include -lib gate/rtl/contain/mcq_contain.v
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/top/mcq_top.v
prep -top mcq_top -flatten
expose -evert mcq_top/t:mcq_port
delete -port mcq_top/o:*.u_port.* mcq_top/w:*.u_port.cfg_lane %d

# Leave out the names that the dropped inputs leave on their nets
[match mcq_top]
gold-nomatch /g_port\[\d+\]\.u_port\.(?!cfg_lane$).*/

[strategy sat]
use sat
depth 2

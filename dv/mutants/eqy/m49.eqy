# Ingress gang acknowledge reset value, m49

# The mutant resets ack_reg to one. The register loads the compare of the
# taken gang block vector with the committed one in every cycle, so the two
# designs differ only in the first cycle after reset. mcq_contain reads the
# acknowledge only while a gang change is pending, and a change needs a
# GLOBAL_COMMIT write, which cannot complete in that cycle, so the view shows
# the acknowledge from the second cycle after reset on. The gang ports are
# tied to port mode as in the other ingress proofs.

[gold]
read_verilog -Igold/rtl/include gold/rtl/common/mcq_pipe.v
read_verilog -Igold/rtl/include gold/rtl/common/mcq_crc16.v
read_verilog -Igold/rtl/include gold/rtl/common/mcq_secded_enc.v
read_verilog -Igold/rtl/include gold/rtl/ingress/mcq_ingress_gang.v
read_verilog -Igold/rtl/include gold/rtl/ingress/mcq_ingress_core.v
read_verilog -Igold/rtl/include gold/dv/mutants/eqy/mcq_ingress_core_view.v
chparam -set NUM_PORTS 4 mcq_ingress_core_view
prep -top mcq_ingress_core_view -flatten
sim -clock core_clk -reset core_rst -n 1 -rstlen 1 -w mcq_ingress_core_view

[gate]
read_verilog -Igate/rtl/include gate/rtl/common/mcq_pipe.v
read_verilog -Igate/rtl/include gate/rtl/common/mcq_crc16.v
read_verilog -Igate/rtl/include gate/rtl/common/mcq_secded_enc.v
read_verilog -Igate/rtl/include gate/rtl/ingress/mcq_ingress_gang.v
read_verilog -Igate/rtl/include gate/rtl/ingress/mcq_ingress_core.v
read_verilog -Igold/rtl/include gold/dv/mutants/eqy/mcq_ingress_core_view.v
chparam -set NUM_PORTS 4 mcq_ingress_core_view
prep -top mcq_ingress_core_view -flatten
sim -clock core_clk -reset core_rst -n 1 -rstlen 1 -w mcq_ingress_core_view

# Leave the acknowledge register unmatched
[match mcq_ingress_core_view]
gold-nomatch u_core.ack_reg
gold-nomatch u_core.m_gang_ack
gold-nomatch gang_ack
gold-nomatch started_reg

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

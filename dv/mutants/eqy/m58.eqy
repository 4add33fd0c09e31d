# Ingress stamped flag reset value, m58

# The mutant changes the reset value of pkt_stamped_reg, the residence
# decision kept for the words after the first. The register is read only in
# port mode, for a word that is not the first of its packet, which needs a
# kept first word that loads it, except that it is copied onto the row bus in
# idle cycles and onto a word that selects no crosspoint. Row bus fields are
# sampled only with valid, and the stamp fields only with a crosspoint
# selected, so the proof compares the ingress core through the view of the
# m24 proof, with the gang ports tied to port mode. The registers on the path
# from pkt_stamped_reg to the row bus are left unmatched, and the row outputs
# form one partition with the valid chain, so PDR carries them from their
# reset values. The gang lane registers are left unmatched too, so that PDR
# carries them from reset with the gang ports tied off instead of taking them
# as free cut points.

[gold]
read_verilog -Igold/rtl/include gold/rtl/common/mcq_pipe.v
read_verilog -Igold/rtl/include gold/rtl/common/mcq_crc16.v
read_verilog -Igold/rtl/include gold/rtl/common/mcq_secded_enc.v
read_verilog -Igold/rtl/include gold/rtl/ingress/mcq_ingress_gang.v
read_verilog -Igold/rtl/include gold/rtl/ingress/mcq_ingress_core.v
read_verilog -Igold/rtl/include gold/dv/mutants/eqy/mcq_ingress_core_view.v
prep -top mcq_ingress_core_view -flatten
sim -clock core_clk -reset core_rst -n 1 -rstlen 1 -w mcq_ingress_core_view

[gate]
read_verilog -Igate/rtl/include gate/rtl/common/mcq_pipe.v
read_verilog -Igate/rtl/include gate/rtl/common/mcq_crc16.v
read_verilog -Igate/rtl/include gate/rtl/common/mcq_secded_enc.v
read_verilog -Igate/rtl/include gate/rtl/ingress/mcq_ingress_gang.v
read_verilog -Igate/rtl/include gate/rtl/ingress/mcq_ingress_core.v
read_verilog -Igold/rtl/include gold/dv/mutants/eqy/mcq_ingress_core_view.v
prep -top mcq_ingress_core_view -flatten
sim -clock core_clk -reset core_rst -n 1 -rstlen 1 -w mcq_ingress_core_view

# Leave the stamped flag path unmatched
[match mcq_ingress_core_view]
gold-nomatch row_*
gold-nomatch u_core.m_row_*
gold-nomatch u_core.row_*
gold-nomatch u_core.u_row_pipe.*
gold-nomatch u_core.pkt_stamped_reg
gold-nomatch u_core.out_stamped_reg
gold-nomatch u_core.out_valid_reg
gold-nomatch u_core.open_reg
gold-nomatch u_core.open_next
gold-nomatch u_core.cur_words
gold-nomatch u_core.at_declared
gold-nomatch u_core.start
gold-nomatch u_core.start_kept
gold-nomatch u_core.cont
gold-nomatch u_core.emit
gold-nomatch u_core.emit_last
gold-nomatch u_core.close_disabled
gold-nomatch u_core.start_disabled
gold-nomatch u_core.u_gang.*

# Check the row outputs together with their valid
[partition mcq_ingress_core_view]
merge m_row_*

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

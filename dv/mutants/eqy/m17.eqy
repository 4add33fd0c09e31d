# Scheduler start without cand_valid, m17

# The mutant differs only when cand_valid is low while the chosen class shows
# a mark or a ready first word. That cannot happen after reset. A class is
# chosen only if its next register will hold a packet, and with no choice the
# class is 0 and every next register is empty. An empty next register has its
# mark, complete and select bits clear. The proof leaves the registers of this
# argument unmatched, so each partition that reads them carries them from
# their reset values and PDR finds the invariant. Flip-flops with a reset
# start from their reset value, which one simulated reset cycle writes back
# as the initial state. The proof is run at the 4-port build.

[gold]
read_verilog -Igold/rtl/include gold/rtl/common/mcq_rr_arbiter.v
read_verilog -Igold/rtl/include gold/rtl/osched/mcq_osched_window.v
read_verilog -Igold/rtl/include gold/rtl/osched/mcq_osched_tracker.v
read_verilog -Igold/rtl/include gold/rtl/osched/mcq_osched_class.v
read_verilog -Igold/rtl/include gold/rtl/osched/mcq_osched.v
chparam -set NUM_PORTS 4 mcq_osched
prep -top mcq_osched -flatten
memory_map
sim -clock clk -reset rst -n 1 -rstlen 1 -w mcq_osched

[gate]
read_verilog -Igate/rtl/include gate/rtl/common/mcq_rr_arbiter.v
read_verilog -Igate/rtl/include gate/rtl/osched/mcq_osched_window.v
read_verilog -Igate/rtl/include gate/rtl/osched/mcq_osched_tracker.v
read_verilog -Igate/rtl/include gate/rtl/osched/mcq_osched_class.v
read_verilog -Igate/rtl/include gate/rtl/osched/mcq_osched.v
chparam -set NUM_PORTS 4 mcq_osched
prep -top mcq_osched -flatten
memory_map
sim -clock clk -reset rst -n 1 -rstlen 1 -w mcq_osched

# Keep the start decision and the registers it depends on in one partition
[match mcq_osched]
gold-nomatch start
gold-nomatch cand_*
gold-nomatch choice_*
gold-nomatch consume
gold-nomatch fill
gold-nomatch pick_any
gold-nomatch next_ready
gold-nomatch first_ready
gold-nomatch next_valid_reg
gold-nomatch next_sel_reg
gold-nomatch next_mark_reg
gold-nomatch next_complete_reg
gold-nomatch g_stage1*.grant
gold-nomatch g_stage1*.request
gold-nomatch g_stage1*.pick_*
gold-nomatch g_stage1*.held_*
gold-nomatch g_stage1*.u_arbiter.grant*
gold-nomatch g_stage1*.u_arbiter.req*
gold-nomatch g_stage1*.u_arbiter.advance
gold-nomatch u_class.choice_valid_*
gold-nomatch u_class.choice_class_*
gold-nomatch u_class.m_choice_*
gold-nomatch u_class.s_ready
gold-nomatch u_class.s_take
gold-nomatch u_class.candidate
gold-nomatch u_class.found
gold-nomatch u_class.positive
gold-nomatch u_class.pick_*

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

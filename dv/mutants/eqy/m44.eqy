# Side discard last flag, m44

# The mutant clears the last flag of a side discard command in
# mcq_osched_cmd, the only module it changes. The flag leaves the scheduler
# on m_cmd_last, which only the crosspoints take, directly in the
# scheduler's column and through the gang command port in a member column,
# and they leave it unread because their class state keeps its own framing
# and the free ends a packet. The proof therefore turns the flag's port into
# an internal wire and compares every other output and register of
# mcq_osched_cmd at four ports.

[gold]
read_verilog -DMCQ_NUM_PORTS=4 -Igold/rtl/include gold/rtl/osched/mcq_osched_cmd.v
chparam -set NUM_PORTS 4 mcq_osched_cmd
prep -top mcq_osched_cmd
delete -port mcq_osched_cmd/m_cmd_last

[gate]
read_verilog -DMCQ_NUM_PORTS=4 -Igate/rtl/include gate/rtl/osched/mcq_osched_cmd.v
chparam -set NUM_PORTS 4 mcq_osched_cmd
prep -top mcq_osched_cmd
delete -port mcq_osched_cmd/m_cmd_last

# Leave out the last flag
[match mcq_osched_cmd]
gold-nomatch m_cmd_last
gold-nomatch cmd_last_reg
gold-nomatch cmd_last_next

[strategy sat]
use sat
depth 2

# Class pick loop bound, m14

# The refill search starts past the pointer and visits all three shared
# classes in its first three steps, and a ready shared class exists on that
# branch, so a fourth step never finds anything new.

[gold]
read_verilog -Igold/rtl/include gold/rtl/osched/mcq_osched_class.v
prep -top mcq_osched_class

[gate]
read_verilog -Igate/rtl/include gate/rtl/osched/mcq_osched_class.v
prep -top mcq_osched_class

[strategy sat]
use sat
depth 2

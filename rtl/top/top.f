rtl/top/mcq_reset.v
rtl/top/mcq_column.v
rtl/top/mcq_port.v
rtl/top/mcq_top.v

rtl/stats/mcq_stats_sum.v
rtl/stats/mcq_stats_port.v
rtl/stats/mcq_stats.v

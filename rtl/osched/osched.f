rtl/osched/mcq_osched_window.v
rtl/osched/mcq_osched_tracker.v
rtl/osched/mcq_osched_class.v
rtl/osched/mcq_osched_next.v
rtl/osched/mcq_osched_side.v
rtl/osched/mcq_osched_cmd.v
rtl/osched/mcq_osched.v

rtl/xpoint/mcq_xpoint_class.v
rtl/xpoint/mcq_xpoint_age.v
rtl/xpoint/mcq_xpoint_guard.v
rtl/xpoint/mcq_xpoint_mark.v
rtl/xpoint/mcq_xpoint_push.v
rtl/xpoint/mcq_xpoint.v

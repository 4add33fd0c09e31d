rtl/cfg/mcq_cfg.v

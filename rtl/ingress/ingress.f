rtl/ingress/mcq_ingress_link.v
rtl/ingress/mcq_ingress_gang.v
rtl/ingress/mcq_ingress_core.v
rtl/ingress/mcq_ingress.v

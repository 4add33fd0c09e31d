+incdir+rtl/include
-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/xpoint/xpoint.f
-f rtl/osched/osched.f
-f rtl/colread/colread.f
-f rtl/credit/credit.f
-f rtl/cfg/cfg.f
-f rtl/contain/contain.f
-f rtl/top/top.f

rtl/credit/mcq_credit.v

rtl/contain/mcq_contain.v

rtl/colread/mcq_colread.v

rtl/common/mcq_sync2.v
rtl/common/mcq_pipe.v
rtl/common/mcq_ram_1r1w.v
rtl/common/mcq_async_fifo.v
rtl/common/mcq_secded_enc.v
rtl/common/mcq_secded_dec.v
rtl/common/mcq_crc16.v
rtl/common/mcq_rr_arbiter.v
rtl/common/fakeregfile_128x64.v

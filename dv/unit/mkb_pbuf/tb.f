rtl/mkb_secded_enc.v
rtl/mkb_secded_dec.v
rtl/mkb_ram_1r1w.v
rtl/mkb_pbuf_ring.v
rtl/mkb_pbuf_slots.v
rtl/mkb_pbuf_credit.v
rtl/mkb_pbuf.v
rtl/sva/mkb_pbuf_sva.sv
dv/unit/mkb_pbuf/tb_mkb_pbuf.sv

rtl/mkb_secded_enc.v
rtl/mkb_secded_dec.v
rtl/mkb_ram_1r1w.v
rtl/mkb_pbuf_ring.v
rtl/mkb_pbuf_slots.v
rtl/mkb_pbuf_credit.v
rtl/mkb_pbuf.v
rtl/sva/mkb_pbuf_sva.sv
rtl/mkb_rx.v
rtl/mkb_rx_dec.v
rtl/mkb_rx_fifo.v
rtl/mkb_rx_ido.v
rtl/mkb_rx_align.v
rtl/mkb_rx_cpl.v
rtl/sva/mkb_rx_sva.sv
dv/unit/mkb_pbuf/pbuf_rx_pair.sv
dv/unit/mkb_pbuf/tb_mkb_pbuf.sv

rtl/mkb_rx.v
rtl/mkb_rx_dec.v
rtl/mkb_rx_fifo.v
rtl/mkb_rx_ido.v
rtl/mkb_rx_align.v
rtl/mkb_rx_cpl.v
rtl/sva/mkb_rx_sva.sv
dv/unit/mkb_rx/tb_mkb_rx.sv

rtl/mkb_tx.v
rtl/mkb_tx_disp.v
rtl/mkb_tx_pack.v
rtl/mkb_ram_1r1w.v
rtl/sva/mkb_tx_sva.sv
dv/unit/mkb_tx/tb_mkb_tx.sv

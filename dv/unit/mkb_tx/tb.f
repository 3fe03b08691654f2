rtl/mkb_tx.v
rtl/mkb_tx_pack.v
rtl/sva/mkb_tx_sva.sv
dv/unit/mkb_tx/tb_mkb_tx.sv

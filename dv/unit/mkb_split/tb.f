rtl/mkb_split.v
rtl/sva/mkb_split_sva.sv
dv/unit/mkb_split/tb_mkb_split.sv

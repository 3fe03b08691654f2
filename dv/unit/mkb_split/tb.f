+incdir+dv/unit/mkb_split
rtl/mkb_ram_1r1w.v
rtl/mkb_secded_enc.v
rtl/mkb_secded_dec.v
rtl/mkb_split_read.v
rtl/mkb_split.v
rtl/sva/mkb_split_sva.sv
rtl/sva/mkb_split_read_sva.sv
dv/unit/mkb_split/tb_mkb_split.sv

rtl/mkb_db.v
rtl/sva/mkb_db_sva.sv
dv/unit/mkb_db/tb_mkb_db.sv

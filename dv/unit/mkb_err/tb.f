rtl/mkb_err.v
rtl/sva/mkb_err_sva.sv
dv/unit/mkb_err/err_model.sv
dv/unit/mkb_err/tb_mkb_err.sv

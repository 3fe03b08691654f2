rtl/mkb_cfg.v
rtl/mkb_cfg_apb.v
rtl/mkb_cfg_arb.v
rtl/mkb_cfg_func.v
rtl/mkb_cfg_bar0.v
rtl/mkb_cfg_glob.v
rtl/mkb_cfg_occ.v
rtl/mkb_cfg_count.v
rtl/mkb_err.v
rtl/sva/mkb_cfg_sva.sv
rtl/sva/mkb_cfg_apb_sva.sv
rtl/sva/mkb_cfg_count_sva.sv
rtl/sva/mkb_err_sva.sv
dv/unit/mkb_cfg/cfg_model.sv
dv/unit/mkb_cfg/tb_mkb_cfg.sv

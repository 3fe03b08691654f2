+incdir+dv/unit/mkb_xlat
rtl/mkb_ram_1rw.v
rtl/mkb_xlat_tbl.v
rtl/mkb_xlat_npc.v
rtl/mkb_xlat_class.v
rtl/mkb_xlat_win.v
rtl/mkb_xlat_lrec.v
rtl/mkb_xlat.v
rtl/sva/mkb_xlat_sva.sv
dv/unit/mkb_xlat/tb_mkb_xlat.sv

rtl/mkb_edit_irq.v
rtl/mkb_edit.v
rtl/sva/mkb_edit_sva.sv
dv/unit/mkb_edit/tb_mkb_edit.sv

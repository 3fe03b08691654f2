rtl/mkb_ram_1r1w.v
rtl/mkb_tag_ram.v
rtl/mkb_tag_search.v
rtl/mkb_tag_sweep.v
rtl/mkb_tag_count.v
rtl/mkb_tag_entry.v
rtl/mkb_tag_state.v
rtl/mkb_tag_decode.v
rtl/mkb_tag_cpl.v
rtl/mkb_tag_emit.v
rtl/mkb_tag.v
rtl/sva/mkb_tag_sva.sv
rtl/sva/mkb_tag_emit_sva.sv
rtl/sva/mkb_tag_port_sva.sv
dv/unit/mkb_tag/tb_mkb_tag.sv

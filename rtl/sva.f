rtl/sva/mkb_cfg_apb_sva.sv
rtl/sva/mkb_cfg_count_sva.sv
rtl/sva/mkb_cfg_sva.sv
rtl/sva/mkb_cplbuf_emit_sva.sv
rtl/sva/mkb_cplbuf_out_sva.sv
rtl/sva/mkb_cplbuf_sva.sv
rtl/sva/mkb_db_sva.sv
rtl/sva/mkb_edit_sva.sv
rtl/sva/mkb_err_sva.sv
rtl/sva/mkb_order_queue_sva.sv
rtl/sva/mkb_order_ramq_sva.sv
rtl/sva/mkb_order_posted_sva.sv
rtl/sva/mkb_order_sva.sv
rtl/sva/mkb_order_progress_sva.sv
rtl/sva/mkb_pbuf_sva.sv
rtl/sva/mkb_rx_sva.sv
rtl/sva/mkb_split_read_sva.sv
rtl/sva/mkb_split_sva.sv
rtl/sva/mkb_tag_port_sva.sv
rtl/sva/mkb_tag_sva.sv
rtl/sva/mkb_tag_emit_sva.sv
rtl/sva/mkb_tx_sva.sv
rtl/sva/mkb_xlat_sva.sv

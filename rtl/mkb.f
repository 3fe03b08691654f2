rtl/mkb_cfg.v
rtl/mkb_cfg_apb.v
rtl/mkb_cfg_arb.v
rtl/mkb_cfg_bar0.v
rtl/mkb_cfg_count.v
rtl/mkb_cfg_func.v
rtl/mkb_cfg_glob.v
rtl/mkb_cfg_occ.v
rtl/mkb_cplbuf.v
rtl/mkb_cplbuf_column.v
rtl/mkb_cplbuf_emit.v
rtl/mkb_cplbuf_fill.v
rtl/mkb_cplbuf_out.v
rtl/mkb_db.v
rtl/mkb_edit.v
rtl/mkb_edit_irq.v
rtl/mkb_err.v
rtl/mkb_order.v
rtl/mkb_order_arb.v
rtl/mkb_order_credit.v
rtl/mkb_order_ledger.v
rtl/mkb_order_queue.v
rtl/mkb_order_ramq.v
rtl/mkb_order_posted.v
rtl/mkb_order_head.v
rtl/mkb_order_report.v
rtl/mkb_pbuf.v
rtl/mkb_pbuf_credit.v
rtl/mkb_pbuf_ring.v
rtl/mkb_pbuf_slots.v
rtl/mkb_ram_1r1w.v
rtl/mkb_ram_1rw.v
rtl/mkb_rx.v
rtl/mkb_rx_align.v
rtl/mkb_rx_cpl.v
rtl/mkb_rx_dec.v
rtl/mkb_rx_fifo.v
rtl/mkb_rx_ido.v
rtl/mkb_secded_dec.v
rtl/mkb_secded_enc.v
rtl/mkb_split.v
rtl/mkb_split_read.v
rtl/mkb_tag.v
rtl/mkb_tag_cpl.v
rtl/mkb_tag_search.v
rtl/mkb_tag_sweep.v
rtl/mkb_tag_count.v
rtl/mkb_tag_entry.v
rtl/mkb_tag_state.v
rtl/mkb_tag_decode.v
rtl/mkb_tag_ram.v
rtl/mkb_tag_emit.v
rtl/mkb_tx.v
rtl/mkb_tx_disp.v
rtl/mkb_tx_pack.v
rtl/mkb_xlat.v
rtl/mkb_xlat_class.v
rtl/mkb_xlat_lrec.v
rtl/mkb_xlat_npc.v
rtl/mkb_xlat_tbl.v
rtl/mkb_xlat_win.v
rtl/mkb_top.v

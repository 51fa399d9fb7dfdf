rtl/jun_pkg.sv
+incdir+rtl/common
rtl/common/jun_fifo.sv
rtl/common/jun_fifo_head.sv
rtl/common/jun_rr_arb.sv
rtl/common/jun_secded_enc.sv
rtl/common/jun_secded_dec.sv
rtl/common/jun_ram_sp.sv
rtl/common/jun_ram_1r1w.sv
rtl/common/jun_link_rx.sv
rtl/common/jun_link_rx_stage.sv
rtl/common/jun_link_tx.sv
rtl/common/jun_reset_sync.sv
rtl/units/jun_rxreq_excl.sv
rtl/units/jun_rxreq_retry.sv
rtl/units/jun_rxreq.sv
rtl/units/jun_pocq_pick.sv
rtl/units/jun_pocq_held.sv
rtl/units/jun_pocq.sv
rtl/units/jun_buffer_offer.sv
rtl/units/jun_lookup_check.sv
rtl/units/jun_buffer_queue.sv
rtl/units/jun_sf_victim.sv
rtl/units/jun_sf.sv
rtl/units/jun_slc_tag_evict.sv
rtl/units/jun_slc_tag_store.sv
rtl/units/jun_slc_tag.sv
rtl/units/jun_pass_sf.sv
rtl/units/jun_pass_flow.sv
rtl/units/jun_pass.sv
rtl/units/jun_wflow_offer.sv
rtl/units/jun_wflow_victim.sv
rtl/units/jun_wflow_errors.sv
rtl/units/jun_wflow_rx.sv
rtl/units/jun_wflow_place.sv
rtl/units/jun_wflow_sn_next.sv
rtl/units/jun_wflow_entry.sv
rtl/units/jun_wflow_down.sv
rtl/units/jun_wflow_snoop_req.sv
rtl/units/jun_wflow.sv
rtl/units/jun_slc_scrub.sv
rtl/units/jun_slc_data_fetch.sv
rtl/units/jun_slc_data_return.sv
rtl/units/jun_slc_data.sv
rtl/units/jun_dbuf_bank.sv
rtl/units/jun_dbuf_merge.sv
rtl/units/jun_dbuf_errors.sv
rtl/units/jun_dbuf.sv
rtl/units/jun_snp_collect.sv
rtl/units/jun_snp.sv
rtl/units/jun_sn_issue.sv
rtl/units/jun_sn_txdat.sv
rtl/units/jun_sn_report.sv
rtl/units/jun_sn_errors.sv
rtl/units/jun_sn_slot.sv
rtl/units/jun_sn_rx.sv
rtl/units/jun_sn_wait.sv
rtl/units/jun_sn_event.sv
rtl/units/jun_sn_put_back.sv
rtl/units/jun_sn.sv
rtl/units/jun_tx_arb.sv
rtl/units/jun_tx.sv
rtl/units/jun_ras_timer.sv
rtl/units/jun_ras_wdog.sv
rtl/units/jun_ras.sv
rtl/units/jun_regs.sv
rtl/units/jun_hn_errors.sv
rtl/units/jun_hn.sv

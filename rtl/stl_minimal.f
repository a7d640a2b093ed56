// ============================================================================
// stl_minimal.f : file list of the minimal build
// ============================================================================
+incdir+rtl
+define+STL_MINIMAL
rtl/stl_age.v
rtl/stl_conn.v
rtl/stl_conn_cfg.v
rtl/stl_conn_lane.v
rtl/stl_conn_maps.v
rtl/stl_conn_pair.v
rtl/stl_conn_store.v
rtl/stl_conn_walk.v
rtl/stl_csr.v
rtl/stl_csr_axil.v
rtl/stl_csr_check.v
rtl/stl_csr_edit.v
rtl/stl_csr_engine.v
rtl/stl_csr_pools.v
rtl/stl_csr_store.v
rtl/stl_csr_walk.v
rtl/stl_fifo.v
rtl/stl_ftab.v
rtl/stl_ftab_merge.v
rtl/stl_ftab_store.v
rtl/stl_hash.v
rtl/stl_ingress.v
rtl/stl_load.v
rtl/stl_load_bank.v
rtl/stl_load_feeder.v
rtl/stl_out.v
rtl/stl_out_cbank.v
rtl/stl_out_evq.v
rtl/stl_out_gcnt.v
rtl/stl_out_snap.v
rtl/stl_p2c.v
rtl/stl_p2c_key.v
rtl/stl_p2c_ring.v
rtl/stl_ram_1r1w.v
rtl/stl_recip.v
rtl/stl_secded_dec.v
rtl/stl_secded_enc.v
rtl/stl_sel.v
rtl/stl_sel_chg.v
rtl/stl_sel_conn.v
rtl/stl_sel_place.v
rtl/stl_sel_view.v
rtl/stl_sync.v
rtl/stl_sync_crc.v
rtl/stl_sync_emit.v
rtl/stl_sync_proto.v
rtl/stl_sync_queue.v
rtl/stl_sync_rx.v
rtl/stl_tel.v
rtl/stl_tel_avg.v
rtl/stl_tel_slot.v
rtl/stl_tick.v
rtl/stl_top.v
rtl/stl_ttree.v

rtl/fb_pkg.sv
rtl/fb_secded_pkg.sv
rtl/fb_ram_sp.sv
rtl/fb_secded_enc.sv
rtl/fb_secded_dec.sv
rtl/fb_sharer_enc.sv
rtl/fb_migratory.sv
rtl/fb_fifo.sv
rtl/fb_rr_arb.sv
rtl/fb_rst_sync.sv
rtl/fb_req_ingress.sv
rtl/fb_trk_pkg.sv
rtl/fb_trk_arb.sv
rtl/fb_trk_entry.sv
rtl/fb_trk_cam.sv
rtl/fb_trk_port.sv
rtl/fb_trk_rsp.sv
rtl/fb_trk_out.sv
rtl/fb_trk_link.sv
rtl/fb_trk_lsnp.sv
rtl/fb_tracker.sv
rtl/fb_sf_victim.sv
rtl/fb_sf_stash.sv
rtl/fb_sf_decide.sv
rtl/fb_sf_sweep.sv
rtl/fb_sf_array.sv
rtl/fb_sf_arb.sv
rtl/fb_sf_report.sv
rtl/fb_sf_bi_req.sv
rtl/fb_sf_monitor.sv
rtl/fb_sf_front.sv
rtl/fb_sf_history.sv
rtl/fb_sf_stash_view.sv
rtl/fb_sf_link_view.sv
rtl/fb_sf_link.sv
rtl/fb_sf_pipe.sv
rtl/fb_snoop.sv
rtl/fb_bi_sweep.sv
rtl/fb_backinv.sv
rtl/fb_mem_wtable.sv
rtl/fb_mem_wdata.sv
rtl/fb_mem_if.sv
rtl/fb_databuf_banks.sv
rtl/fb_databuf.sv
rtl/fb_atomic_alu.sv
rtl/fb_atomic.sv
rtl/fb_cfg_offline.sv
rtl/fb_cfg.sv
rtl/fb_link_snq.sv
rtl/fb_link.sv
rtl/fb_home_slice.sv

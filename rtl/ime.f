rtl/ime_pkg.sv
rtl/ime_aes_pkg.sv
rtl/ime_ghash_pkg.sv
rtl/ime_secded_pkg.sv
rtl/ime_clock_gate.sv
rtl/ime_ram_1rw.sv
rtl/ime_ram_1r1w.sv
rtl/ime_secded_enc.sv
rtl/ime_secded_dec.sv
rtl/ime_pick_first.sv
rtl/ime_rr_pick.sv
rtl/ime_rr_candidate.sv
rtl/ime_key_expander.sv
rtl/ime_key_store.sv
rtl/ime_key_unit.sv
rtl/ime_aes_enc_round.sv
rtl/ime_aes_enc_pipe.sv
rtl/ime_ghash_mul.sv
rtl/ime_ghash_map.sv
rtl/ime_mac_core.sv
rtl/ime_mac_gen.sv
rtl/ime_tweak_engine.sv
rtl/ime_write_data_buffer.sv
rtl/ime_write_lanes.sv
rtl/ime_aes_dec_round.sv
rtl/ime_read_pipe.sv
rtl/ime_read_lanes.sv
rtl/ime_mac_check.sv
rtl/ime_resp_order.sv
rtl/ime_intake_rresp.sv
rtl/ime_intake_bresp.sv
rtl/ime_intake.sv
rtl/ime_regulator.sv
rtl/ime_rekey.sv
rtl/ime_tag_pool.sv
rtl/ime_tag_queue.sv
rtl/ime_hazard_cam_array.sv
rtl/ime_hazard_cam_spare.sv
rtl/ime_hazard_cam_tags.sv
rtl/ime_hazard_cam_wake.sv
rtl/ime_hazard_cam_fwd.sv
rtl/ime_hazard_cam.sv
rtl/ime_tracker_ar.sv
rtl/ime_tracker_done.sv
rtl/ime_tracker_fwd.sv
rtl/ime_tracker.sv
rtl/ime_rmw_engine.sv
rtl/ime_ds_port.sv
rtl/ime_csr.sv
rtl/ime_top.sv

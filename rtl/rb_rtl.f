+incdir+rtl/include
rtl/rb_pkg.sv
rtl/rb_ram_1p.sv
rtl/rb_ram_1r1w.sv
rtl/rb_fifo.sv
rtl/rb_link_tx.sv
rtl/rb_link_rx.sv
rtl/rb_data_buffer.sv
rtl/rb_mem_port.sv
rtl/rb_mesh_in.sv
rtl/rb_egress.sv
rtl/rb_ram_fifo.sv
rtl/rb_ingress_charges.sv
rtl/rb_ingress.sv
rtl/rb_req_lists.sv
rtl/rb_req_buffer.sv
rtl/rb_arbiter.sv
rtl/rb_filter_scrub.sv
rtl/rb_secded_enc.sv
rtl/rb_secded_dec.sv
rtl/rb_line_cam.sv
rtl/rb_filter_bank.sv
rtl/rb_filter_wq.sv
rtl/rb_filter_victim.sv
rtl/rb_filter_decide.sv
rtl/rb_filter_commit.sv
rtl/rb_filter.sv
rtl/rb_regs.sv
rtl/rb_regulator.sv
rtl/rb_rr_arb.sv
rtl/rb_group_arb.sv
rtl/rb_trk_sched.sv
rtl/rb_stream_merge.sv
rtl/rb_tracker_pool.sv
rtl/rb_trk_read.sv
rtl/rb_trk_upgrade.sv
rtl/rb_trk_copy_back.sv
rtl/rb_trk_error.sv
rtl/rb_trk_io.sv
rtl/rb_trk_stash.sv
rtl/rb_trk_atomic.sv
rtl/rb_trk_entry.sv
rtl/rb_trk_park.sv
rtl/rb_bi_engine.sv
rtl/rb_snoop_engine.sv
rtl/rb_atomic_alu.sv
rtl/rb_atomic.sv
rtl/rb_io_check.sv
rtl/rb_io_intake.sv
rtl/rb_io_read.sv
rtl/rb_io_write.sv
rtl/rb_io_slot_pool.sv
rtl/rb_io_pick.sv
rtl/rb_io_order.sv
rtl/rb_io_read_out.sv
rtl/rb_io_line_store.sv
rtl/rb_io_write_retire.sv
rtl/rb_io_port.sv
rtl/rb_io_ports.sv
rtl/rb_io_mask.sv
rtl/rb_trk_resources.sv
rtl/rb_trk_gift.sv
rtl/rb_trk_check.sv
rtl/rb_tracker.sv
rtl/rb_home_slice.sv

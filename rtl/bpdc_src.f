// =============================================================================
// bpdc_src.f : every RTL source, in compile order
// =============================================================================

+incdir+rtl/common
rtl/pkg/bpdc_pkg.sv
rtl/rx_parser/bpdc_rx_pkg.sv
rtl/rx_transport/bpdc_rxt_pkg.sv
rtl/time/bpdc_time_pkg.sv
rtl/crypto/bpdc_crypto_pkg.sv
rtl/aligner/bpdc_aligner_pkg.sv
rtl/common/bpdc_ram_macro_pkg.sv
rtl/common/bpdc_fifo_async.sv
rtl/common/bpdc_fifo_sync.sv
rtl/common/bpdc_mul_pipe.sv
rtl/common/bpdc_ram_1r1w.sv
rtl/common/bpdc_ram_macro_1r1w.sv
rtl/common/bpdc_ram_macro_sp.sv
rtl/common/bpdc_ram_pipe_stage.sv
rtl/common/bpdc_ram_read_stage.sv
rtl/common/bpdc_ram_sp.sv
rtl/common/bpdc_rst_stage.sv
rtl/common/bpdc_rst_sync.sv
rtl/common/bpdc_secded_dec.sv
rtl/common/bpdc_secded_enc.sv
rtl/common/bpdc_sync.sv
rtl/rx_parser/bpdc_rx_align.sv
rtl/rx_parser/bpdc_rx_csum.sv
rtl/rx_parser/bpdc_rx_header.sv
rtl/rx_parser/bpdc_rx_mac_side.sv
rtl/rx_parser/bpdc_rx_parser.sv
rtl/time/bpdc_time.sv
rtl/time/bpdc_time_phc.sv
rtl/time/bpdc_time_shadow.sv
rtl/time/bpdc_time_snap.sv
rtl/crypto/bpdc_aes_sbox.sv
rtl/crypto/bpdc_aes_round.sv
rtl/crypto/bpdc_aes_pipe.sv
rtl/crypto/bpdc_gf128_mul.sv
rtl/crypto/bpdc_crypto_ghash.sv
rtl/crypto/bpdc_crypto.sv
rtl/crypto/bpdc_crypto_drain.sv
rtl/crypto/bpdc_crypto_hold.sv
rtl/crypto/bpdc_crypto_keys.sv
rtl/crypto/bpdc_crypto_rx.sv
rtl/crypto/bpdc_crypto_rx_front.sv
rtl/crypto/bpdc_crypto_seal.sv
rtl/rx_transport/bpdc_rx_transport.sv
rtl/rx_transport/bpdc_rxt_ctl_build.sv
rtl/rx_transport/bpdc_rxt_rules.sv
rtl/timer_wheel/bpdc_close_track.sv
rtl/timer_wheel/bpdc_timer_wheel.sv
rtl/timer_wheel/bpdc_tmr_buckets.sv
rtl/record_store/bpdc_record_store.sv
rtl/record_store/bpdc_record_store_free.sv
rtl/record_store/bpdc_record_store_write.sv
rtl/record_store/bpdc_record_store_read.sv
rtl/aligner/bpdc_aligner_intake.sv
rtl/aligner/bpdc_aligner_horizon.sv
rtl/aligner/bpdc_aligner_refs.sv
rtl/aligner/bpdc_aligner.sv
rtl/aligner/bpdc_aligner_table.sv
rtl/aligner/bpdc_aligner_walks.sv
rtl/aligner/bpdc_aligner_store.sv
rtl/aligner/bpdc_aligner_gap.sv
rtl/aligner/bpdc_aligner_walk.sv
rtl/aligner/bpdc_slot_back.sv
rtl/aligner/bpdc_slot_delay.sv
rtl/aligner/bpdc_slot_map.sv
rtl/subst/bpdc_subst_add.sv
rtl/subst/bpdc_subst_cordic_stage.sv
rtl/subst/bpdc_subst_rotate.sv
rtl/subst/bpdc_subst_vector.sv
rtl/subst/bpdc_subst_interp.sv
rtl/subst/bpdc_subst_front.sv
rtl/subst/bpdc_subst_back.sv
rtl/subst/bpdc_subst_angle.sv
rtl/subst/bpdc_subst_issue.sv
rtl/subst/bpdc_subst_copy.sv
rtl/subst/bpdc_subst_out.sv
rtl/subst/bpdc_subst.sv
rtl/subst/bpdc_subst_fill.sv
rtl/out_builder/bpdc_out_builder.sv
rtl/tx_transport/bpdc_tx_retx_ack.sv
rtl/tx_transport/bpdc_tx_retx_read.sv
rtl/tx_transport/bpdc_tx_retx_epoch.sv
rtl/tx_transport/bpdc_tx_retx_walk.sv
rtl/tx_transport/bpdc_tx_retx_search.sv
rtl/tx_transport/bpdc_tx_retx_timer.sv
rtl/tx_transport/bpdc_tx_retx.sv
rtl/tx_transport/bpdc_tx_transport.sv
rtl/tx_path/bpdc_tx_csum_acc.sv
rtl/tx_path/bpdc_tx_ctlbuf.sv
rtl/tx_path/bpdc_tx_framer.sv
rtl/tx_path/bpdc_tx_mac_side.sv
rtl/tx_path/bpdc_tx_path.sv
rtl/tx_path/bpdc_tx_reader.sv
rtl/tx_path/bpdc_tx_len_verdict.sv
rtl/tx_path/bpdc_tx_sched.sv
rtl/tx_path/bpdc_tx_sealbuf.sv
rtl/tx_path/bpdc_tx_segbuf.sv
rtl/tx_path/bpdc_tx_settle.sv
rtl/ctrl/bpdc_ctrl.sv
rtl/ctrl/bpdc_ctrl_cfg.sv
rtl/ctrl/bpdc_ctrl_events.sv
rtl/ctrl/bpdc_ctrl_host_rx.sv
rtl/ctrl/bpdc_ctrl_host_tx.sv
rtl/ctrl/bpdc_ctrl_slot_ticks.sv
rtl/ctrl/bpdc_ctrl_stream.sv
rtl/ctrl/bpdc_ctrl_time.sv
rtl/top/bpdc_align_path.sv
rtl/top/bpdc_top.sv

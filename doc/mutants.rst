..
   ===========================================================================
   mutants.rst : drawn RTL mutants, written by scripts/mutants.py
   ===========================================================================

Mutants
=======

The rows below are deliberate test bugs. Each is a one-line change to
the RTL that scripts/mutants.py applies to a copy of the tree, never to
the product, and runs against the named unit test. A row is killed when
that test fails, including by its cycle watchdog. A build error or a
wall-clock time-out is not a kill. Rows are drawn once with shuf, half
of them on control lines, and no row is removed. A row whose line is
no longer in the RTL is marked line gone, and a row whose line moves
into another file when a module is split follows it there. Later draws
only add rows. A survivor gets a new test, or its result names the
equivalence proof (equivalent) or the reason for one of at most two
waivers (waived). Rows 49 and 50 are chosen, not drawn. Each removes the
reset hold of one side of the clock-crossing FIFO.

The table lists every drawn mutant and its last result.

.. csv-table:: Drawn mutants
   :header: "No.", "Unit", "Line", "Old text", "New text", "Test", "Result"
   :widths: 4, 10, 24, 28, 28, 12, 10

   1, "record_store", "rtl/record_store/bpdc_record_store_write.sv:189", "if (rec_wr_valid_i && !wr_odd) begin", "if (rec_wr_valid_i \|\| !wr_odd) begin", "test-record_store", "killed"
   2, "rx_transport", "rtl/rx_transport/bpdc_rxt_rules.sv:128", "state_o.tail_pend = 1'b0;", "state_o.tail_pend = 1'b1;", "test-rx_transport", "killed"
   3, "timer_wheel", "rtl/timer_wheel/bpdc_timer_wheel.sv:364", "st_loading_q <= enabled && (st_load \|\| (st_loading_q && !st_ready));", "st_loading_q <= enabled && (st_load && (st_loading_q && !st_ready));", "test-timer_wheel", "killed"
   4, "rx_parser", "rtl/rx_parser/bpdc_rx_mac_side.sv:49", "assign push_marker = !rx_tvalid_i && !in_frame_q && (drop_cnt_q != '0) && !peer_rst_i;", "assign push_marker = !rx_tvalid_i \|\| !in_frame_q && (drop_cnt_q != '0) && !peer_rst_i;", "test-rx_parser", "line gone"
   5, "aligner", "rtl/aligner/bpdc_slot_map.sv:119", "end else if (derive_step_q == 6'(DivSteps)) begin", "end else if (derive_step_q != 6'(DivSteps)) begin", "test-aligner", "waived: the slot mapper reports ready 8 cycles sooner after a slot register change, and the start-up time is specified only as about 35 cycles. Every mapped value is unchanged, because the per-second product settles before a query reaches the stage that reads it"
   6, "record_store", "rtl/record_store/bpdc_record_store_write.sv:144", "assign wr_take = rec_wr_valid_i && rec_wr_ready_o;", "assign wr_take = rec_wr_valid_i \|\| rec_wr_ready_o;", "test-record_store", "killed"
   7, "time", "rtl/time/bpdc_time_phc.sv:65", "valid: 1'b0,", "valid: 1'b1,", "test-time", "killed"
   8, "rx_parser", "rtl/rx_parser/bpdc_rx_csum.sv:189", "if (fold2_done_q && !fin.cut) begin", "if (fold2_done_q && fin.cut) begin", "test-rx_parser", "killed"
   9, "record_store", "rtl/record_store/bpdc_record_store_write.sv:169", "row_valid_q <= 1'b0;", "row_valid_q <= 1'b1;", "test-record_store", "killed"
   10, "timer_wheel", "rtl/timer_wheel/bpdc_tmr_buckets.sv:363", "info_we     = (32'(sweep_q) < Entries);", "info_we     = (32'(sweep_q) <= Entries);", "test-timer_wheel", "equivalent: eqy proof eqy-tmr_buckets_10 (dv/formal/eqy/bpdc_tmr_buckets.eqy) at 512 streams, where sweep_q never reaches Entries. At 256 streams and below the extra write puts zero into entry 0 during the clear, which already holds zero, and no arm is taken until the clear ends"
   11, "rx_parser", "rtl/rx_parser/bpdc_rx_header.sv:323", "end else if ((ip4_udp \|\| ip6_udp) && (ip_local \|\| ip_mcast) && ptp_port) begin", "end else if ((ip4_udp && ip6_udp) && (ip_local \|\| ip_mcast) && ptp_port) begin", "test-rx_parser", "killed"
   12, "tx_path", "rtl/tx_path/bpdc_tx_segbuf.sv:156", "if (seg_fire && seg_beat_i.eop) begin", "if (seg_fire \|\| seg_beat_i.eop) begin", "test-tx_path", "killed"
   13, "tx_path", "rtl/tx_path/bpdc_tx_framer.sv:521", "assign done_ctl_o     = (state_q == FR_TAIL) && !is_rt_q;", "assign done_ctl_o     = (state_q == FR_TAIL) && is_rt_q;", "test-tx_path", "killed"
   14, "out_builder", "rtl/out_builder/bpdc_out_builder.sv:161", "if (sub_take && segment_start) begin", "if (sub_take \|\| segment_start) begin", "test-subst", "line gone"
   15, "tx_path", "rtl/tx_path/bpdc_tx_framer.sv:267", "if (start \|\| ctl_step_q[1]) begin", "if (start && ctl_step_q[1]) begin", "test-tx_path", "killed"
   16, "tx_path", "rtl/tx_path/bpdc_tx_sched.sv:233", "start_ctl_o = 1'b1;", "start_ctl_o = 1'b0;", "test-tx_path", "killed"
   17, "rx_transport", "rtl/rx_transport/bpdc_rx_transport.sv:476", "assign arm_data[k].cancel = 1'b0;", "assign arm_data[k].cancel = 1'b1;", "test-rx_transport", "killed"
   18, "ctrl", "rtl/ctrl/bpdc_ctrl_host_tx.sv:129", "frame_words_q <= frame_words_q + 1'b1;", "frame_words_q <= frame_words_q + 1'b0;", "test-ctrl", "killed"
   19, "ctrl", "rtl/ctrl/bpdc_ctrl_host_rx.sv:131", "for (int b = 0; b < KeepW; b++) begin", "for (int b = 0; b <= KeepW; b++) begin", "test-ctrl", "equivalent: eqy proof eqy-host_rx_19 (dv/formal/eqy/bpdc_ctrl_host_rx.eqy): the extra pass writes past beat_data and reads past keep, which changes no bit"
   20, "time", "rtl/time/bpdc_time_phc.sv:232", "carry_up_q <= 1'b0;", "carry_up_q <= 1'b1;", "test-time", "killed"
   21, "rx_parser", "rtl/rx_parser/bpdc_rx_csum.sv:110", "udp_acc_a_q <= (pair_first_q ? '0 : udp_acc_a_q) + AccW'(udp_pair_a_q);", "udp_acc_a_q <= (pair_first_q ? '0 : udp_acc_a_q) - AccW'(udp_pair_a_q);", "test-rx_parser", "killed"
   22, "aligner", "rtl/aligner/bpdc_aligner_horizon.sv:83", "p1_high_gt_q <= phc_i.sec[SecW-1:32] > in_sec_i[SecW-1:32];", "p1_high_gt_q <= phc_i.sec[SecW-1:32] >= in_sec_i[SecW-1:32];", "test-aligner", "line gone"
   23, "tx_path", "rtl/tx_path/bpdc_tx_mac_side.sv:238", "frame_end_q <= 1'b0;", "frame_end_q <= 1'b1;", "test-tx_path", "equivalent: sequential proof mutant-equiv-23 (dv/formal/eqy/bpdc_mutant_23.sby), k-induction from one reset on a miter of the original and the mutated copy. The flag's reset value shows only while the end beat register holds zero, where no stamp is valid, and is overwritten at the next edge"
   24, "ctrl", "rtl/ctrl/bpdc_ctrl_host_rx.sv:138", "ptp: in_beat_q.sop ? (in_beat_q.hclass == HCLASS_PTP) : ptp_q,", "ptp: in_beat_q.sop ? (in_beat_q.hclass != HCLASS_PTP) : ptp_q,", "test-ctrl", "killed"
   25, "rx_transport", "rtl/rx_transport/bpdc_rxt_rules.sv:64", "assign behind_in  = behind_i < 32'(WINDOW);", "assign behind_in  = behind_i <= 32'(WINDOW);", "test-rx_transport", "killed"
   26, "rx_parser", "rtl/rx_parser/bpdc_rx_header.sv:378", "&& ((payload_len[2:0] != '0) \|\| (payload_len < 16'(MinTransportPayload))));", "\|\| ((payload_len[2:0] != '0) \|\| (payload_len < 16'(MinTransportPayload))));", "test-rx_parser", "killed"
   27, "timer_wheel", "rtl/timer_wheel/bpdc_timer_wheel.sv:251", "assign found_skip = !(found_sec_gt_q \|\| (found_sec_eq_q", "assign found_skip = (found_sec_gt_q \|\| (found_sec_eq_q", "test-timer_wheel", "line gone"
   28, "record_store", "rtl/record_store/bpdc_record_store_read.sv:380", "double_lo_q  <= read_row && double_lo;", "double_lo_q  <= read_row \|\| double_lo;", "test-record_store", "line gone"
   29, "rx_transport", "rtl/rx_transport/bpdc_rx_transport.sv:449", "verdict_o.accept <= (s4_class_q == CLS_ACCEPT) && s4_granted;", "verdict_o.accept <= (s4_class_q == CLS_ACCEPT) \|\| s4_granted;", "test-rx_transport", "killed"
   30, "rx_transport", "rtl/rx_transport/bpdc_rx_transport.sv:177", "init_addr_q <= init_addr_q + AddrW'(1);", "init_addr_q <= init_addr_q - AddrW'(1);", "test-rx_transport", "killed"
   31, "crypto", "rtl/crypto/bpdc_crypto_ghash.sv:112", "flush_pending_q <= 1'b0;", "flush_pending_q <= 1'b1;", "test-crypto", "equivalent: sequential proof mutant-equiv-31 (dv/formal/eqy/bpdc_mutant_31.sby), k-induction from one reset on a miter of the original and the mutated copy. The flag's reset value shows only while no packet is open, where it issues nothing and is cleared at the next edge"
   32, "crypto", "rtl/crypto/bpdc_crypto_keys.sv:208", "end else if (state_q == COMMIT_IDLE && key_wr_valid_i) begin", "end else if (state_q != COMMIT_IDLE && key_wr_valid_i) begin", "test-crypto", "killed"
   33, "crypto", "rtl/crypto/bpdc_crypto_seal.sv:454", "hash_flush_o <= cur_q.sealed && (out_state_q == OUT_LENGTH);", "hash_flush_o <= cur_q.sealed && (out_state_q != OUT_LENGTH);", "test-crypto", "killed"
   34, "crypto", "rtl/crypto/bpdc_crypto_ghash.sv:131", "remaining_q <= remaining_q - COUNT_W'(1);", "remaining_q <= remaining_q + COUNT_W'(1);", "test-crypto", "killed"
   35, "crypto", "rtl/crypto/bpdc_crypto_rx.sv:116", "slot_ok0 = 32'(hdr0.stream) < NUM_STREAMS;", "slot_ok0 = 32'(hdr0.stream) <= NUM_STREAMS;", "test-crypto", "killed"
   36, "subst", "rtl/subst/bpdc_subst_out.sv:158", "assign sub_take    = sub_valid_o && sub_ready_i;", "assign sub_take    = sub_valid_o \|\| sub_ready_i;", "test-subst", "killed"
   37, "subst", "rtl/subst/bpdc_subst_front.sv:198", "assign context_pop = vec_a_valid && (vec_a_word == LastWord);", "assign context_pop = vec_a_valid && (vec_a_word != LastWord);", "test-subst", "killed"
   38, "subst", "rtl/subst/bpdc_subst.sv:416", "&& (emit_word_q != '0 \|\| !jobs_full);", "&& (emit_word_q == '0 \|\| !jobs_full);", "test-subst", "line gone"
   39, "subst", "rtl/subst/bpdc_subst.sv:484", "drain_q <= drain_q - DrainW'(1);", "drain_q <= drain_q + DrainW'(1);", "test-subst", "killed"
   40, "subst", "rtl/subst/bpdc_subst_angle.sv:88", "assign span = SpanW'(ns_d1_q) + second_ns;", "assign span = SpanW'(ns_d1_q) - second_ns;", "test-subst", "killed"
   41, "tx_transport", "rtl/tx_transport/bpdc_tx_retx_timer.sv:52", "assign exp_take = exp_i && !(arm_pend_q && !arm_cancel_q);", "assign exp_take = exp_i \|\| !(arm_pend_q && !arm_cancel_q);", "test-tx_transport", "killed"
   42, "tx_transport", "rtl/tx_transport/bpdc_tx_retx_walk.sv:146", "if (base_pipe_q[READ_LATENCY-1] && !base_walk_q[READ_LATENCY-1] && !(alloc_i && empty)) begin", "if (base_pipe_q[READ_LATENCY-1] && base_walk_q[READ_LATENCY-1] && !(alloc_i && empty)) begin", "test-tx_transport", "killed"
   43, "tx_transport", "rtl/tx_transport/bpdc_tx_retx_search.sv:71", "group_hit[Groups] = \|(resend_q[tail_group\*GroupBits+:GroupBits] & ~tail_high_mask);", "group_hit[Groups] = \|(resend_q[tail_group\*GroupBits+:GroupBits] \| ~tail_high_mask);", "test-tx_transport", "killed"
   44, "tx_transport", "rtl/tx_transport/bpdc_tx_retx.sv:397", "assign take      = take_rs \|\| take_fs;", "assign take      = take_rs && take_fs;", "test-tx_transport", "killed"
   45, "tx_path", "rtl/tx_path/bpdc_tx_framer.sv:554", "assign idle_o         = (state_q == FR_IDLE);", "assign idle_o         = (state_q != FR_IDLE);", "test-tx_path", "killed"
   46, "tx_path", "rtl/tx_path/bpdc_tx_framer.sv:241", "ip_len_q <= {1'b0, words, 3'd0} + 16'd28;", "ip_len_q <= {1'b1, words, 3'd0} + 16'd28;", "test-tx_path", "killed"
   47, "out_builder", "rtl/out_builder/bpdc_out_builder.sv:129", "assign sub_take = sub_valid_i && sub_ready_o;", "assign sub_take = sub_valid_i \|\| sub_ready_o;", "test-out_builder", "killed"
   48, "aligner", "rtl/aligner/bpdc_aligner.sv:518", "close_busy_q[k] <= 1'b1;", "close_busy_q[k] <= 1'b0;", "test-aligner", "line gone"
   49, "common", "rtl/common/bpdc_fifo_async.sv:91", "assign wr_held = wr_hold_q == WrHoldW'(WR_HOLD);", "assign wr_held = 1'b1;", "test-common", "killed"
   50, "common", "rtl/common/bpdc_fifo_async.sv:92", "assign rd_held = rd_hold_q == RdHoldW'(RD_HOLD);", "assign rd_held = 1'b1;", "test-common", "killed"

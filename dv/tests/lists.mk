# The full list runs every test in Verilator. The 1 MiB transfers are too slow in
# Icarus, which runs the short variants instead. CI runs a subset that fits its
# time budget on the machine's cores (see the Testbench chapter of the manual).
DV_TESTS_VERILATOR := \
  test_power_on \
  test_train \
  test_enumerate \
  test_bulk_out_1m \
  test_bulk_in_1m \
  test_bulk_out_short \
  test_bulk_in_short \
  test_reset_pipe \
  test_reset_core \
  test_reset_utmi \
  test_reset_aon \
  test_prot_busy_out \
  test_credit_one \
  test_axi_gaps \
  test_cut_through_underrun \
  test_axi_error_in \
  test_random_1 \
  test_random_2 \
  test_random_3
DV_TESTS_ICARUS := \
  test_power_on \
  test_train \
  test_enumerate \
  test_bulk_out_short \
  test_bulk_in_short \
  test_reset_core \
  test_axi_error_in \
  test_random_1
DV_CI_VERILATOR ?= \
  test_power_on \
  test_train \
  test_enumerate \
  test_bulk_out_short \
  test_bulk_in_short \
  test_credit_one \
  test_reset_core \
  test_reset_utmi \
  test_reset_aon \
  test_axi_gaps \
  test_cut_through_underrun \
  test_random_1
DV_CI_ICARUS ?= test_power_on

# link-layer error paths and model counterexamples, in a model of their own
DV_TESTS_LINK += \
  test_link_forced_recovery \
  test_lost_lgood_credit_returned \
  test_recovery_request_with_credit_arrival \
  test_lbad_at_recovery_entry \
  test_lbad_then_recovery \
  test_link_three_errors \
  test_link_pending_timer \
  test_link_pending_timer_dpp \
  test_link_credit_timer \
  test_link_lc_faults \
  test_link_symbol_errors \
  test_link_error_target_short \
  test_link_error_target_in_1m \
  test_link_error_target_out_1m \
  test_link_dpp_babble
DV_CI_LINK += \
  test_link_forced_recovery \
  test_lost_lgood_credit_returned \
  test_recovery_request_with_credit_arrival \
  test_lbad_at_recovery_entry \
  test_lbad_then_recovery \
  test_link_three_errors \
  test_link_pending_timer \
  test_link_lc_faults \
  test_link_error_target_short \
  test_link_dpp_babble

# Gen 1x1, in the link model and on the x2 build
DV_TESTS_LINK += \
  test_gen1_train \
  test_gen1_bulk_short \
  test_gen1_credit_wrap \
  test_gen1_cut_through_underrun
DV_CI_LINK += test_gen1_bulk_short

# Loopback and Compliance; the Compliance run waits out the first Polling.LFPS timeout, so it stays out of CI
DV_TESTS_LINK += \
  test_link_loopback \
  test_link_compliance
DV_CI_LINK += test_link_loopback

# ordered sets damaged in Polling
DV_TESTS_LINK += test_link_train_os_errors
DV_CI_LINK += test_link_train_os_errors
DV_TESTS_VERILATOR_X2 += \
  test_gen1_train \
  test_gen1_bulk_short

# lanes, training and power states, in a model of their own; the x2 lists run on the x2 build
DV_TESTS_PHY += \
  test_x1_host_x2 \
  test_host_lgo_u1_accept \
  test_lgo_during_advertisement \
  test_u1_doorbell \
  test_u2_doorbell \
  test_u1_entry_doorbell \
  test_u1_credit_type1_zero \
  test_lgo_header_in_flight \
  test_lgo_unacked_header \
  test_u3_entry_time \
  test_u3_exit \
  test_apb_in_u3 \
  test_u1_toggle \
  test_u2_toggle
DV_CI_PHY += \
  test_host_lgo_u1_accept \
  test_u3_entry_time

# resets of one domain in U1, U2 and U3
DV_TESTS_PHY += \
  test_reset_pipe_u1 \
  test_reset_pipe_u2 \
  test_reset_pipe_u3 \
  test_reset_core_u1 \
  test_reset_core_u2 \
  test_reset_core_u3 \
  test_reset_utmi_aon_u1 \
  test_reset_utmi_aon_u2 \
  test_reset_utmi_aon_u3
DV_CI_PHY += test_reset_utmi_aon_u1
DV_TESTS_VERILATOR_X2 += \
  test_x2_train \
  test_x2_train_flip \
  test_x2_host_x1 \
  test_x2_lane_fail_polling \
  test_x2_lane_loss_u0 \
  test_x2_bulk_short \
  test_x2_bulk_in_1m \
  test_x2_bulk_out_1m \
  test_x2_bulk_concurrent \
  test_x2_error_target_short \
  test_x2_error_target_in_1m \
  test_x2_error_target_out_1m \
  test_link_forced_recovery \
  test_link_three_errors \
  test_link_lc_faults \
  test_x2_restart_skew
DV_CI_VERILATOR_X2 += \
  test_x2_train \
  test_x2_bulk_short \
  test_x2_error_target_short \
  test_link_forced_recovery \
  test_link_three_errors

# power targets and exit latencies at Gen 2x2
DV_TESTS_VERILATOR_X2 += \
  test_u1_toggle \
  test_u2_toggle \
  test_u3_entry_time \
  test_u3_exit

# power corner cases at Gen 2x2
DV_TESTS_VERILATOR_X2 += \
  test_u1_doorbell \
  test_u2_doorbell \
  test_lgo_header_in_flight \
  test_apb_in_u3 \
  test_reset_core_u2 \
  test_reset_pipe_u2 \
  test_reset_core_u3 \
  test_reset_utmi_aon_u3
DV_CI_VERILATOR_X2 += test_u1_toggle
# storage-like traffic on the x2 build
DV_TESTS_VERILATOR_X2 += test_x2_storage_1m

# data path, endpoints and resets
DV_TESTS_VERILATOR += \
  test_hot_reset_in \
  test_hot_reset_out \
  test_warm_reset_in \
  test_disconnect_in \
  test_reset_core_in \
  test_axi_error_desc \
  test_axi_error_out \
  test_axi_error_event \
  test_control_data \
  test_in_end_of_burst \
  test_all_endpoints \
  test_bulk_concurrent_short \
  test_bulk_concurrent_1m \
  test_out_quota_limit \
  test_stream_basic \
  test_stream_switch_prefetched \
  test_stream_unconfigured \
  test_stream_context_error \
  test_stream_empty_ring \
  test_stream_hot_reset \
  test_device_notifications
DV_CI_VERILATOR += \
  test_device_notifications \
  test_hot_reset_in \
  test_axi_error_out \
  test_control_data \
  test_all_endpoints \
  test_bulk_concurrent_short \
  test_out_quota_limit

# the other resets of one domain in U1, U2 and U3, so that every one runs on the x2 build too
DV_TESTS_VERILATOR_X2 += \
  test_reset_pipe_u1 \
  test_reset_pipe_u3 \
  test_reset_core_u1 \
  test_reset_utmi_aon_u1 \
  test_reset_utmi_aon_u2

# a rate change from Gen 2x2 to Gen 1 with device headers outstanding; only the x2 build leaves U0
# for Polling without a USB reset (Recovery with lane 1 silent), so it runs on that build
DV_TESTS_VERILATOR_X2 += test_gen1_rate_change

# bulk streams in CI: prime, device and host selection, switch with prefetch, refusals, context error and
# Hot Reset, each about 25 s
DV_CI_VERILATOR += \
  test_stream_basic \
  test_stream_switch_prefetched \
  test_stream_unconfigured \
  test_stream_context_error \
  test_stream_empty_ring \
  test_stream_hot_reset

# AXI errors on single beats of IN payload reads
DV_TESTS_VERILATOR += test_axi_error_in_beats
DV_CI_VERILATOR += test_axi_error_in_beats

# USB 2.0 at high and full speed; the full-speed run spends about 12 ms at 12 Mb/s, so it stays out of CI
DV_TESTS_VERILATOR += \
  test_hs_enumerate \
  test_hs_bulk_short \
  test_hs_bulk_1m \
  test_hs_fs_attach \
  test_hs_bus_reset \
  test_hs_reset_utmi \
  test_hs_fallback
# The slower USB 2.0 runs (bus reset, fallback, test modes, isochronous and PHY delays) stay in the full list,
# for the CI time on two cores.
DV_CI_VERILATOR += \
  test_hs_enumerate \
  test_hs_bulk_short \
  test_hs_reset_utmi
DV_TESTS_VERILATOR_X2 += test_hs_enumerate
DV_CI_VERILATOR_X2 += test_hs_enumerate

# SuperSpeed isochronous transfers and ITP on both builds; the long runs move 16 service intervals of 1 and 8
# of 4 bus intervals each way (about 7 ms of bus time, 3 minutes of processor time), so only the short ones
# are in CI
DV_TESTS_VERILATOR += \
  test_iso_itp \
  test_iso_in_short \
  test_iso_out_short \
  test_iso_in \
  test_iso_out \
  test_iso_ping \
  test_iso_missed \
  test_iso_out_lpf_lost \
  test_iso_bulk_mix
DV_TESTS_VERILATOR_X2 += \
  test_iso_itp \
  test_iso_in_short \
  test_iso_out_short \
  test_iso_in \
  test_iso_out \
  test_iso_ping \
  test_iso_missed \
  test_iso_out_lpf_lost \
  test_iso_bulk_mix
DV_CI_VERILATOR += \
  test_iso_in_short \
  test_iso_missed
# the x2 isochronous run stays in the full list, for the CI time on two cores

# the full AXI write window, from OUT packets drained once their descriptor is posted
DV_TESTS_VERILATOR += test_out_write_window
DV_CI_VERILATOR += test_out_write_window
# USB 2.0 suspend, remote wake, LPM, isochronous, test modes and the review rows of the hs engine; the
# full-speed runs spend milliseconds at 12 Mb/s, so they stay out of CI
DV_TESTS_VERILATOR += \
  test_hs_suspend_resume \
  test_hs_remote_wake \
  test_hs_lpm \
  test_hs_iso_in \
  test_hs_iso_out \
  test_hs_iso_fs \
  test_hs_test_mode \
  test_hs_late_phy \
  test_hs_late_handshake_fs \
  test_hs_short_utmi_rst \
  test_hs_stale_ep0_in \
  test_hs_reset_clears_address \
  test_hs_k_glitch \
  test_hs_ping_status_stage \
  test_hs_attach_after_failed_training \
  test_hs_speed_switch_out \
  test_hs_utmi_rst_out_packet \
  test_hs_turnaround_fast_phy \
  test_hs_turnaround_slow_phy \
  test_hs_turnaround_squelch_skew
# of these only suspend and resume is in CI, for the CI time on two cores
DV_CI_VERILATOR += test_hs_suspend_resume
DV_TESTS_VERILATOR_X2 += \
  test_hs_suspend_resume \
  test_hs_remote_wake \
  test_hs_lpm \
  test_hs_iso_in \
  test_hs_iso_out \
  test_hs_test_mode \
  test_hs_bulk_1m

# every field of every register against the register table, on both builds (the x2 run in the full list)
DV_TESTS_VERILATOR += test_regs
DV_CI_VERILATOR += test_regs
DV_TESTS_VERILATOR_X2 += test_regs

# the full AXI write window, from OUT packets drained once their descriptor is posted
DV_TESTS_VERILATOR += test_out_write_window
DV_CI_VERILATOR += test_out_write_window

# link power policy (device-initiated U1 and U2, Set Link Function, U2 Inactivity Timeout, Function
# Wake after U3) and bulk streams (moves on OUT and IN, a core reset with dirty contexts), on the x1
# lane and power model and on the x2 build at Gen 2x2
DV_TESTS_PHY += \
  test_u1_device_timeout \
  test_u2_device_timeout \
  test_set_link_function \
  test_u2_inactivity_lmp \
  test_function_wake_u3 \
  test_stream_out_switch \
  test_stream_in_switch \
  test_stream_core_reset
DV_TESTS_VERILATOR_X2 += \
  test_u1_device_timeout \
  test_u2_device_timeout \
  test_set_link_function \
  test_u2_inactivity_lmp \
  test_function_wake_u3 \
  test_stream_out_switch \
  test_stream_in_switch \
  test_stream_core_reset \
  test_x2_storage_streams_short \
  test_x2_storage_streams_1m
DV_CI_PHY += \
  test_u1_device_timeout \
  test_set_link_function \
  test_u2_inactivity_lmp \
  test_function_wake_u3 \
  test_stream_out_switch \
  test_stream_in_switch \
  test_stream_core_reset
DV_CI_VERILATOR_X2 += test_x2_storage_streams_short

# isochronous limits from MAX_BURST and MULT, and OUT DPs past them, at Gen 2 on both builds
DV_TESTS_VERILATOR += \
  test_iso_mult_in \
  test_iso_mult_out
DV_TESTS_VERILATOR_X2 += \
  test_iso_mult_in \
  test_iso_mult_out
DV_CI_VERILATOR += \
  test_iso_mult_in \
  test_iso_mult_out

# isochronous IN and OUT with ITPs and the MULT limits at Gen 1x1, on the x1 link model and the x2 build
DV_TESTS_LINK += \
  test_iso_gen1_in \
  test_iso_gen1_out \
  test_iso_gen1_mult_in \
  test_iso_gen1_mult_out
DV_TESTS_VERILATOR_X2 += \
  test_iso_gen1_in \
  test_iso_gen1_out \
  test_iso_gen1_mult_in \
  test_iso_gen1_mult_out
# of these only the Gen 1 IN run is in CI, for the CI time on two cores
DV_CI_LINK += test_iso_gen1_in

# device notification rules N1 to N12 of the prot chapter, on the x1 lane and power model and the x2 build
DV_NOTIFY_TESTS := \
  test_notify_fields \
  test_notify_pending \
  test_notify_type \
  test_notify_link_down \
  test_notify_enables \
  test_notify_u1 \
  test_notify_u2 \
  test_notify_recovery \
  test_notify_u3_wake \
  test_notify_u3_entry_wake \
  test_notify_pending_u3 \
  test_notify_pending_u3_wake \
  test_notify_reset_drop
DV_TESTS_PHY += $(DV_NOTIFY_TESTS)
DV_TESTS_VERILATOR_X2 += $(DV_NOTIFY_TESTS)
DV_CI_PHY += $(DV_NOTIFY_TESTS)

# PINGs sent back to back, one PING_RESPONSE each
DV_TESTS_VERILATOR += test_iso_ping_burst
DV_TESTS_VERILATOR_X2 += test_iso_ping_burst

# constrained-random mix of endpoints, sizes, link faults and power states; the short run is in CI on the
# x1 lane and power model and on the x2 build, the long one in the full lists
DV_TESTS_PHY += \
  test_random_mix \
  test_random_mix_long
DV_CI_PHY += test_random_mix
DV_TESTS_VERILATOR_X2 += \
  test_random_mix \
  test_random_mix_long
DV_CI_VERILATOR_X2 += test_random_mix

# Warm Reset in U1, U2 and U3, the cable pulled in U0 with transfers both ways, and three failed trainings
# to SS.Disabled, at a large timer shift with a short transfer after each, on both builds. The short
# Compliance and lane-loss runs put their transitions into CI.
DV_TESTS_PHY += \
  test_warm_reset_low_power \
  test_cable_pull_u0 \
  test_failed_training_short
DV_CI_PHY += \
  test_warm_reset_low_power \
  test_cable_pull_u0 \
  test_failed_training_short
DV_TESTS_LINK += test_link_compliance_short
DV_CI_LINK += test_link_compliance_short
DV_TESTS_VERILATOR_X2 += \
  test_warm_reset_low_power \
  test_cable_pull_u0 \
  test_failed_training_short \
  test_link_compliance_short \
  test_x2_lane_loss_short
# the x2 runs of the failed trainings and of Compliance (about 105 s and 55 s) stay in the full list, for
# the CI time; the x1 runs hit the same transitions in CI
DV_CI_VERILATOR_X2 += \
  test_warm_reset_low_power \
  test_cable_pull_u0 \
  test_x2_lane_loss_short
# a pipe_clk reset in U0 holds the link in Rx.Detect (lane chapter), which takes U0 straight to Rx.Detect
DV_CI_VERILATOR += test_reset_pipe
# the same reset in U1 and in U2 takes either state straight to Rx.Detect
DV_CI_PHY += \
  test_reset_pipe_u1 \
  test_reset_pipe_u2
# LTSSM timeouts to Rx.Detect and SS.Inactive, each followed by training and traffic, and Loopback entered
# from Recovery, on the x1 lane and power model and on the x2 build. The whole walk of timeouts (about 10 ms of
# bus time with two unscaled 2 ms exits) is in CI on the x1 build only, for the CI time on two cores.
DV_TESTS_PHY += \
  test_link_timeouts \
  test_link_timeouts_short \
  test_link_hot_reset_timeout \
  test_link_idle_then_hot_reset \
  test_link_recovery_loopback
DV_TESTS_VERILATOR_X2 += \
  test_link_timeouts \
  test_link_timeouts_short \
  test_link_hot_reset_timeout \
  test_link_idle_then_hot_reset \
  test_link_recovery_loopback
DV_CI_PHY += \
  test_link_timeouts \
  test_link_hot_reset_timeout \
  test_link_recovery_loopback
DV_CI_VERILATOR_X2 += \
  test_link_hot_reset_timeout \
  test_link_recovery_loopback
# Recovery on a header out of sequence, on length field replicas that differ and on a DPP with no DPPEND;
# every Rx header buffer of a Type held or owing its LCRD_x; and the device's own LGO_U1 and LGO_U2 refused
# by the host with LXU or left unanswered until PM_LC_TIMER, on both builds
DV_LINK_FLOW_TESTS := \
  test_link_rx_recovery_causes \
  test_link_rx_credits_zero \
  test_link_lgo_refused
DV_TESTS_LINK += $(DV_LINK_FLOW_TESTS)
DV_TESTS_VERILATOR_X2 += $(DV_LINK_FLOW_TESTS)
DV_CI_LINK += $(DV_LINK_FLOW_TESTS)
DV_CI_VERILATOR_X2 += $(DV_LINK_FLOW_TESTS)
# CREDIT_HP_TIMER runs its full 5 ms, about 3 processor minutes, so CI runs it on the x1 link model only and
# the x2 run is in the full list
DV_CI_LINK += test_link_credit_timer
DV_TESTS_VERILATOR_X2 += test_link_credit_timer
# AXI errors on descriptor reads, evictions of dirty stream contexts with streams put back into the pending
# bitmap, and USB 2.0 discarded transactions with the L1 wakes, as short runs on both builds
DV_TESTS_VERILATOR += \
  test_axi_error_desc_short \
  test_hs_discard_wake
DV_CI_VERILATOR += \
  test_axi_error_desc_short \
  test_hs_discard_wake
DV_TESTS_PHY += test_stream_cache_evict
DV_CI_PHY += test_stream_cache_evict
DV_TESTS_VERILATOR_X2 += \
  test_axi_error_desc_short \
  test_stream_cache_evict \
  test_hs_discard_wake
DV_CI_VERILATOR_X2 += \
  test_axi_error_desc_short \
  test_stream_cache_evict \
  test_hs_discard_wake
# data path at the ports: an OUT packet over five descriptors, OUT completions behind a full event
# ring, read data outstanding at a Hot Reset, work dropped by SET_DEQ and by CLEAR_HALT with and
# without streams, DMA_FATAL across RUN 0, and stream moves and ERDYs after a transfer ends
DV_PORT_DATA_TESTS := \
  test_out_fifth_descriptor \
  test_out_event_ring_full \
  test_hot_reset_in_realign \
  test_stream_hot_reset_realign \
  test_in_set_deq_prefetched \
  test_stream_set_deq_prefetched \
  test_in_clear_halt_burst \
  test_fatal_run_restart \
  test_stream_resume_after_brief \
  test_stream_erdy_after_end
DV_TESTS_VERILATOR += $(DV_PORT_DATA_TESTS)
DV_CI_VERILATOR += $(DV_PORT_DATA_TESTS)

# link-layer rules at the PIPE port: logical idle and tU0RecoveryTimeout, the LCRD layout at Gen 2x1, an
# OUT retry answer queued behind one Type 1 credit, a DPP cut by pipe_rst or CTRL.RUN, a crossed LGO_U1,
# dry cut-through DPs and Gen 1 DPHs taken alone
DV_PORT_LINK_TESTS := \
  test_port_link_idle_timeouts \
  test_port_link_idle_warm_reset \
  test_port_link_lcrd_gen2x1 \
  test_port_link_out_retry_queued \
  test_port_link_pipe_reset_mid_dp \
  test_port_link_run_off_mid_dp \
  test_port_link_lgo_crossed \
  test_port_link_gen1_dph_alone
DV_TESTS_LINK += $(DV_PORT_LINK_TESTS)
DV_TESTS_VERILATOR_X2 += $(DV_PORT_LINK_TESTS) test_port_link_cut_through_dry
DV_CI_LINK += \
  test_port_link_lcrd_gen2x1 \
  test_port_link_out_retry_queued \
  test_port_link_pipe_reset_mid_dp \
  test_port_link_run_off_mid_dp \
  test_port_link_lgo_crossed \
  test_port_link_gen1_dph_alone
DV_CI_VERILATOR_X2 += \
  test_port_link_idle_timeouts \
  test_port_link_lcrd_gen2x1 \
  test_port_link_out_retry_queued \
  test_port_link_cut_through_dry

# PIPE and UTMI+ port cases: crossed receive pairs, one-cycle PhyStatus, LFPS bursts, failed trainings,
# isolation in U3, EP0 toggles, Test_Packet and the change of speed
DV_TESTS_PHY += \
  test_port_rx_inverted_gen2 \
  test_port_rx_inverted_gen1 \
  test_port_phy_status_pulse \
  test_port_lfps_bursts \
  test_port_three_failed_trainings \
  test_port_u3_outputs_hold
DV_CI_PHY += \
  test_port_rx_inverted_gen2 \
  test_port_rx_inverted_gen1 \
  test_port_lfps_bursts \
  test_port_u3_outputs_hold
DV_TESTS_VERILATOR_X2 += \
  test_port_rx_inverted_gen2 \
  test_port_rx_inverted_gen1 \
  test_port_phy_status_pulse \
  test_port_u3_outputs_hold
DV_CI_VERILATOR_X2 += \
  test_port_rx_inverted_gen2 \
  test_port_rx_inverted_gen1
DV_TESTS_VERILATOR += \
  test_port_hs_ep0_toggle \
  test_port_hs_test_packet_detach \
  test_port_hs_ss_appears_in
DV_CI_VERILATOR += test_port_hs_ep0_toggle
# protocol and DMA cases at the ports: EP0 halted and cleared inside a SuperSpeed control data stage, an
# isochronous DPH with LPF taken alone at Gen 2 and Gen 1, and a stream-context eviction held while DMA_FATAL
# across RUN 0
DV_TESTS_VERILATOR += \
  test_ep0_clear_halt_data_stage \
  test_iso_lpf_dph_alone \
  test_stream_fatal_eviction
DV_TESTS_LINK += test_iso_gen1_lpf_dph_alone
DV_TESTS_VERILATOR_X2 += test_iso_gen1_lpf_dph_alone
# the owed end of an isochronous OUT interval whose LPF DPH came alone at Gen 1: nothing after it, STOP
# and SET_DEQ after its boundary, write addresses (and write data) held across the next interval, and STOP with SET_DEQ or
# HALT with CLEAR_HALT and SET_DEQ inside its bus interval, then two such intervals in a row owed at once, with
# read addresses held from before the doorbell or write addresses held from before the first
DV_TESTS_LINK += \
  test_iso_owed_end_idle \
  test_iso_owed_end_set_deq \
  test_iso_owed_end_aw_held \
  test_iso_owed_end_axi_held \
  test_iso_owed_end_stop_early \
  test_iso_owed_end_clear_halt \
  test_iso_owed_end_two \
  test_iso_owed_end_two_aw_held
DV_TESTS_VERILATOR_X2 += \
  test_iso_owed_end_idle \
  test_iso_owed_end_set_deq \
  test_iso_owed_end_aw_held \
  test_iso_owed_end_axi_held \
  test_iso_owed_end_stop_early \
  test_iso_owed_end_clear_halt \
  test_iso_owed_end_two \
  test_iso_owed_end_two_aw_held
# the case with nothing after the interval and both cases of two owed ends take about 25 s of processor time
# each on the link model and 30 to 35 s on x2
DV_CI_LINK += \
  test_iso_owed_end_idle \
  test_iso_owed_end_two \
  test_iso_owed_end_two_aw_held
DV_CI_VERILATOR_X2 += \
  test_iso_owed_end_idle \
  test_iso_owed_end_two \
  test_iso_owed_end_two_aw_held
# the EP0 case takes about 30 s of processor time; the stream case (about 50 s) and the isochronous runs (1.5 to 3
# minutes) stay in the full list
DV_CI_VERILATOR += test_ep0_clear_halt_data_stage

# USB 2.0 IN packets queued before STOP with SET_DEQ, or before HALT with CLEAR_HALT, at high and full
# speed, and CLEAR_HALT and SET_DEQ at swept delays while the host polls or reads; each run takes more
# than a minute of processor time, so they stay in the full list
DV_TESTS_VERILATOR += \
  test_port_hs_in_set_deq \
  test_port_hs_in_clear_halt \
  test_port_hs_in_clear_halt_race \
  test_port_hs_in_set_deq_race \
  test_port_fs_in_flush

# Compliance stepped through CP0 to CP16 and back to CP0, then left by Warm Reset, on the x2 build with
# lane 1 in electrical idle
DV_TESTS_VERILATOR_X2 += test_compliance_exit_x2
DV_CI_VERILATOR_X2 += test_compliance_exit_x2

# bulk IN at Gen 2x2 halted by SLVERR or by HALT around the ACK TP that grants its credits, swept over
# the offset between the two
DV_TESTS_VERILATOR_X2 += \
  test_in_halt_granted_slverr \
  test_in_halt_granted_command
DV_CI_VERILATOR_X2 += \
  test_in_halt_granted_slverr \
  test_in_halt_granted_command

// Coari-TOE RTL sources
coa_ram_sp.v
coa_ram_1r1w.v
coa_fifo.v
coa_session_table.v
coa_template_store.v
coa_csum.v
coa_launch_fields.v
coa_launch_results.v
coa_launch_reader.v
coa_launch_beat.v
coa_launch.v
coa_rtx_pick.v
coa_rtx_resolve.v
coa_rtx_sched.v
coa_rtx_builder.v
coa_rtx.v
coa_timer_tick.v
coa_timer_slots.v
coa_timer_state.v
coa_timer_expiry.v
coa_timer_rtt.v
coa_timer_wheel.v
coa_tx_ctrl_frame.v
coa_tx_arbiter.v
coa_rx_cam.v
coa_rx_header.v
coa_rx_fifo.v
coa_rx_segment_decide.v
coa_rx_segment.v
coa_rx_parser.v
coa_ctrl_config.v
coa_ctrl_regs.v
coa_ctrl_open.v
coa_ctrl_state.v
coa_ctrl_cmd.v
coa_ctrl_counters.v
coa_ctrl.v
coa_toe.v

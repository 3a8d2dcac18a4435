// Coari-TOE test plan cover points

module coa_toe_cover #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    input wire        result_valid,
    input wire [ 3:0] result_code,
    input wire [31:0] result_seq,
    input wire [ 8:0] result_length,

    input wire       command_busy,
    input wire       command_busy_next,
    input wire [3:0] command_result_next,

    input wire       arbiter_pick,
    input wire [2:0] arbiter_pick_kind,
    input wire       arbiter_line_boundary,
    input wire       arbiter_order_wait,
    input wire       arbiter_ctrl_start,
    input wire       arbiter_rtx_start,

    input wire        rtx_tvalid,
    input wire        rtx_tready,
    input wire        rtx_tlast,
    input wire [10:0] cfg_bg_cap,
    input wire        rto_valid,
    input wire        rtx_fast_valid,

    input wire       timer_request_valid,
    input wire [2:0] timer_request_type,
    input wire       expire_valid,
    input wire [1:0] expire_code,

    input wire       drop_valid,
    input wire [3:0] drop_reason,

    input wire        rx_option_write,
    input wire [10:0] rx_effective_mss,
    input wire [ 3:0] rx_peer_scale,
    input wire        init_valid,
    input wire [ 3:0] init_receive_scale
);

    `include "coa_defs.vh"

    localparam [2:0] KIND_RST_SEQ = 3'd6;

    // Command results
    localparam [3:0] COMMAND_DONE = 4'd0;
    localparam [3:0] COMMAND_NOT_CLOSED = 4'd1;
    localparam [3:0] COMMAND_NOT_OPEN = 4'd2;
    localparam [3:0] COMMAND_BAD_PARAMETER = 4'd3;
    localparam [3:0] COMMAND_UNSUPPORTED = 4'd4;
    localparam [3:0] COMMAND_WRONG_STATE = 4'd5;

    // Sequence wrap inside a committed order
    wire [32:0] result_end = {1'b0, result_seq} + {24'd0, result_length};
    cover_sequence_wrap: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_COMMITTED && result_end[32] && result_end[31:0] != 32'd0);

    // Order results
    cover_result_committed: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_COMMITTED);
    cover_result_aborted: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_ABORTED);
    cover_result_refused_state: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_REFUSED_STATE);
    cover_result_refused_closing: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_REFUSED_CLOSING);
    cover_result_refused_template: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_REFUSED_TEMPLATE);
    cover_result_refused_mss: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_REFUSED_MSS);
    cover_result_refused_credit: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_REFUSED_CREDIT);
    cover_result_forced_deadline: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_FORCED_DEADLINE);
    cover_result_forced_range: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_FORCED_RANGE);
    cover_result_forced_overlap: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_FORCED_OVERLAP);
    cover_result_forced_pad: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_FORCED_PAD);
    cover_result_forced_count: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_FORCED_COUNT);
    cover_result_forced_undecided: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_FORCED_UNDECIDED);
    cover_result_forced_reset: cover property (@(posedge clk) disable iff (rst)
        result_valid && result_code == RESULT_FORCED_RESET);

    // Command results, taken when a command ends
    wire command_end = command_busy && !command_busy_next;
    cover_command_done: cover property (@(posedge clk) disable iff (rst)
        command_end && command_result_next == COMMAND_DONE);
    cover_command_not_closed: cover property (@(posedge clk) disable iff (rst)
        command_end && command_result_next == COMMAND_NOT_CLOSED);
    cover_command_not_open: cover property (@(posedge clk) disable iff (rst)
        command_end && command_result_next == COMMAND_NOT_OPEN);
    cover_command_bad_parameter: cover property (@(posedge clk) disable iff (rst)
        command_end && command_result_next == COMMAND_BAD_PARAMETER);
    cover_command_unsupported: cover property (@(posedge clk) disable iff (rst)
        command_end && command_result_next == COMMAND_UNSUPPORTED);
    cover_command_wrong_state: cover property (@(posedge clk) disable iff (rst)
        command_end && command_result_next == COMMAND_WRONG_STATE);

    // Frame classes at the arbiter
    cover_frame_order: cover property (@(posedge clk) disable iff (rst)
        arbiter_line_boundary && arbiter_order_wait);
    cover_frame_rst: cover property (@(posedge clk) disable iff (rst)
        arbiter_pick && arbiter_pick_kind == REQUEST_RST);
    cover_frame_rst_at_sequence: cover property (@(posedge clk) disable iff (rst)
        arbiter_pick && arbiter_pick_kind == KIND_RST_SEQ);
    cover_frame_syn: cover property (@(posedge clk) disable iff (rst)
        arbiter_pick && arbiter_pick_kind == REQUEST_SYN);
    cover_frame_fin: cover property (@(posedge clk) disable iff (rst)
        arbiter_pick && arbiter_pick_kind == REQUEST_FIN);
    cover_frame_ack: cover property (@(posedge clk) disable iff (rst)
        arbiter_pick && arbiter_pick_kind == REQUEST_ACK);
    cover_frame_probe: cover property (@(posedge clk) disable iff (rst)
        arbiter_pick && arbiter_pick_kind == REQUEST_PROBE);
    cover_frame_control_start: cover property (@(posedge clk) disable iff (rst) arbiter_ctrl_start);
    cover_frame_retransmission: cover property (@(posedge clk) disable iff (rst) arbiter_rtx_start);

    // Timer expiries
    cover_timer_rto: cover property (@(posedge clk) disable iff (rst) rto_valid);
    cover_timer_delayed_ack: cover property (@(posedge clk) disable iff (rst)
        timer_request_valid && timer_request_type == REQUEST_ACK);
    cover_timer_probe: cover property (@(posedge clk) disable iff (rst)
        timer_request_valid && timer_request_type == REQUEST_PROBE);
    cover_timer_keepalive: cover property (@(posedge clk) disable iff (rst)
        timer_request_valid && timer_request_type == REQUEST_KEEPALIVE);
    cover_timer_time_wait: cover property (@(posedge clk) disable iff (rst)
        expire_valid && expire_code == EXPIRE_TIME_WAIT);
    cover_timer_retransmission_give_up: cover property (@(posedge clk) disable iff (rst)
        expire_valid && expire_code == EXPIRE_RTX_GIVE_UP);
    cover_timer_keepalive_give_up: cover property (@(posedge clk) disable iff (rst)
        expire_valid && expire_code == EXPIRE_KEEPALIVE_GIVE_UP);

    // Retransmission
    cover_fast_retransmit: cover property (@(posedge clk) disable iff (rst) rtx_fast_valid);
    cover_cap_64: cover property (@(posedge clk) disable iff (rst)
        rtx_tvalid && rtx_tready && rtx_tlast && cfg_bg_cap == 11'd64);
    cover_cap_1518: cover property (@(posedge clk) disable iff (rst)
        rtx_tvalid && rtx_tready && rtx_tlast && cfg_bg_cap == 11'd1518);

    // Receive drops
    cover_drop_mac_error: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_MAC_ERROR);
    cover_drop_dest_mac: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_DEST_MAC);
    cover_drop_ethertype: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_ETHERTYPE);
    cover_drop_ip_header: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_IP_HEADER);
    cover_drop_dest_ip: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_DEST_IP);
    cover_drop_ip_checksum: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_IP_CHECKSUM);
    cover_drop_length: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_LENGTH);
    cover_drop_tcp_checksum: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_TCP_CHECKSUM);
    cover_drop_no_session: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_NO_SESSION);
    cover_drop_sequence: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_SEQUENCE);
    cover_drop_fifo_full: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_FIFO_FULL);
    cover_drop_state: cover property (@(posedge clk) disable iff (rst)
        drop_valid && drop_reason == DROP_STATE);

    // Options at the ends of the parameter range
    cover_peer_scale_14: cover property (@(posedge clk) disable iff (rst)
        rx_option_write && rx_peer_scale == 4'd14);
    cover_receive_scale_14: cover property (@(posedge clk) disable iff (rst)
        init_valid && init_receive_scale == 4'd14);
    cover_mss_64: cover property (@(posedge clk) disable iff (rst)
        rx_option_write && rx_effective_mss == 11'd64);
    cover_mss_1460: cover property (@(posedge clk) disable iff (rst)
        rx_option_write && rx_effective_mss == 11'd1460);

endmodule

module coa_launch_cover #(
    parameter BEAT_W = 8
) (
    input wire clk,
    input wire rst,

    input wire              do_load,
    input wire              load_slot,
    input wire [BEAT_W-1:0] load_beat,
    input wire              natural_last,
    input wire [       1:0] abort_now,
    input wire [       1:0] slot_decided,
    input wire [       1:0] reset_hit,
    input wire              field_active,
    input wire [       3:0] field_code,
    input wire              field_fail,
    input wire [BEAT_W-1:0] field_loaded,
    input wire [BEAT_W-1:0] field_beat,
    input wire              field_pad_mode
);

    `include "coa_defs.vh"

    localparam [BEAT_W-1:0] DEADLINE_SLACK = 3;
    localparam [BEAT_W-1:0] CHECKSUM_BEAT = 12;

    // Strategy abort in the cycle the last beat is loaded
    cover_abort_on_last_beat: cover property (@(posedge clk) disable iff (rst)
        do_load && natural_last && abort_now[load_slot]);

    // Late field exactly one cycle past its deadline, which forces an abort
    wire deadline_fail = field_active && field_fail && field_code == RESULT_FORCED_DEADLINE;
    cover_field_one_cycle_late_pad: cover property (@(posedge clk) disable iff (rst)
        deadline_fail && field_pad_mode && field_loaded + DEADLINE_SLACK == field_beat);
    cover_field_one_cycle_late_in_order: cover property (@(posedge clk) disable iff (rst)
        deadline_fail && !field_pad_mode && field_loaded + DEADLINE_SLACK == CHECKSUM_BEAT);

    // Session reset while an undecided frame streams
    cover_reset_during_speculative_frame: cover property (@(posedge clk) disable iff (rst)
        reset_hit[load_slot] && !slot_decided[load_slot] && load_beat != {BEAT_W{1'b0}});

endmodule

module coa_rtx_cover #(
    parameter RING_WIDTH = 13
) (
    input wire clk,
    input wire rst,

    input wire        job_discard,
    input wire [ 2:0] build_state,
    input wire [ 2:0] plan_state,
    input wire        plan_abandon,
    input wire        plan_empty,
    input wire        window_first,
    input wire [ 1:0] resolve_stage,
    input wire [31:0] resolve_una,
    input wire [31:0] resolve_outstanding
);

    localparam [2:0] BUILD_READ = 3'd2;
    localparam [2:0] PLAN_LENGTH = 3'd4;
    localparam [1:0] RESOLVE_APPLY = 2'd3;
    localparam [31:0] RING_BYTES = 32'd1 << RING_WIDTH;

    // An ACK covers the segment that the builder is reading from the ring
    cover_ack_during_read: cover property (@(posedge clk) disable iff (rst)
        job_discard && build_state == BUILD_READ);

    // A go-back segment cut short by the peer's window
    cover_go_back_cut_by_window: cover property (@(posedge clk) disable iff (rst)
        plan_state == PLAN_LENGTH && !plan_abandon && !plan_empty && window_first);

    // A timeout or third duplicate ACK on a full ring
    cover_full_ring: cover property (@(posedge clk) disable iff (rst)
        resolve_stage == RESOLVE_APPLY && resolve_outstanding + {30'd0, resolve_una[1:0]} == RING_BYTES);

endmodule

module coa_timer_cover (
    input wire clk,
    input wire rst,

    input wire        rto_out,
    input wire [19:0] rto_current,
    input wire [19:0] rto_high
);

    // A backoff that reaches the configured maximum
    cover_rto_max_after_backoff: cover property (@(posedge clk) disable iff (rst)
        rto_out && {rto_current, 1'b0} > {1'b0, rto_high});

endmodule

module coa_rx_fifo_cover #(
    parameter PACKET_ADDR_WIDTH = 5
) (
    input wire clk,
    input wire rst,

    input wire [PACKET_ADDR_WIDTH:0] held_count
);

    // Every packet slot of the receive FIFO held, so no segment has room
    cover_receive_fifo_full: cover property (@(posedge clk) disable iff (rst)
        held_count == (1 << PACKET_ADDR_WIDTH));

endmodule

module coa_rx_parser_cover (
    input wire clk,
    input wire rst,

    input wire       lost_result,
    input wire       drop_valid,
    input wire [3:0] drop_reason
);

    `include "coa_defs.vh"

    // A segment dropped because its session was closed or opened after the lookup
    cover_drop_session_lost: cover property (@(posedge clk) disable iff (rst)
        lost_result && drop_valid && drop_reason == DROP_NO_SESSION);

endmodule

bind coa_toe coa_toe_cover #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_cover (
    .clk                  (clk),
    .rst                  (rst),
    .result_valid         (result_valid),
    .result_code          (result_code),
    .result_seq           (result_seq),
    .result_length        (result_length),
    .command_busy         (u_ctrl.u_cmd.busy_reg),
    .command_busy_next    (u_ctrl.u_cmd.busy_next),
    .command_result_next  (u_ctrl.u_cmd.command_result_next),
    .arbiter_pick         (u_tx_arbiter.pick),
    .arbiter_pick_kind    (u_tx_arbiter.pick_kind),
    .arbiter_line_boundary(u_tx_arbiter.line_boundary),
    .arbiter_order_wait   (order_wait),
    .arbiter_ctrl_start   (u_tx_arbiter.ctrl_start),
    .arbiter_rtx_start    (u_tx_arbiter.rtx_start),
    .rtx_tvalid           (rtx_tvalid),
    .rtx_tready           (rtx_tready),
    .rtx_tlast            (rtx_tlast),
    .cfg_bg_cap           (cfg_bg_cap),
    .rto_valid            (rto_valid),
    .rtx_fast_valid       (rtx_fast_valid),
    .timer_request_valid  (tmr_req_valid),
    .timer_request_type   (tmr_req_type),
    .expire_valid         (expire_valid),
    .expire_code          (expire_code),
    .drop_valid           (drop_valid),
    .drop_reason          (drop_reason),
    .rx_option_write      (rx_wr_valid && rx_wr_opt_en),
    .rx_effective_mss     (rx_wr_eff_mss),
    .rx_peer_scale        (rx_wr_peer_scale),
    .init_valid           (init_valid),
    .init_receive_scale   (init_rcv_scale)
);

bind coa_launch coa_launch_cover #(
    .BEAT_W(BEAT_W)
) u_cover (
    .clk           (clk),
    .rst           (rst),
    .do_load       (do_load),
    .load_slot     (load_slot_reg),
    .load_beat     (load_beat_reg),
    .natural_last  (natural_last),
    .abort_now     (abort_now),
    .slot_decided  (slot_decided_reg),
    .reset_hit     (reset_hit),
    .field_active  (field_active),
    .field_code    (field_code),
    .field_fail    (field_fail),
    .field_loaded  (field_loaded),
    .field_beat    (field_beat),
    .field_pad_mode(field_pad_mode)
);

bind coa_rtx coa_rtx_cover #(
    .RING_WIDTH(RING_WIDTH)
) u_cover (
    .clk                (clk),
    .rst                (rst),
    .job_discard        (job_discard),
    .build_state        (u_builder.build_state_reg),
    .plan_state         (u_sched.plan_state_reg),
    .plan_abandon       (u_sched.plan_abandon),
    .plan_empty         (u_sched.plan_empty),
    .window_first       (u_sched.window_first_reg),
    .resolve_stage      (u_sched.u_resolve.stage_reg),
    .resolve_una        (u_sched.u_resolve.una_reg),
    .resolve_outstanding(u_sched.u_resolve.outstanding_reg)
);

bind coa_timer_wheel coa_timer_cover u_cover (
    .clk        (clk),
    .rst        (rst),
    .rto_out    (u_expiry.act_rto_out),
    .rto_current(u_expiry.two_rto_reg),
    .rto_high   (u_tick.rto_high_reg)
);

bind coa_rx_fifo coa_rx_fifo_cover #(
    .PACKET_ADDR_WIDTH(PACKET_ADDR_WIDTH)
) u_cover (
    .clk       (clk),
    .rst       (rst),
    .held_count(held_count_reg)
);

// The parser checker follows the key writes from the lookup to the start
bind coa_rx_parser coa_rx_parser_cover u_cover (
    .clk        (clk),
    .rst        (rst),
    .lost_result(u_checker.lost_result),
    .drop_valid (drop_valid),
    .drop_reason(drop_reason)
);

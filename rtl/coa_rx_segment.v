// Receive segment processing

module coa_rx_segment #(
    parameter SESSION_WIDTH = 6,
    parameter RING_WIDTH    = 13
) (
    input wire clk,
    input wire rst,

    // Segment at its end
    input wire                     start,
    input wire [              3:0] frame_reason,
    input wire                     lookup_hit,
    input wire [SESSION_WIDTH-1:0] lookup_session,
    input wire [              3:0] st_state,
    input wire [             31:0] st_snd_una,
    input wire [             31:0] st_snd_nxt,
    input wire [             31:0] st_snd_wnd,
    input wire [             31:0] st_wl1,
    input wire [             31:0] st_wl2,
    input wire [             31:0] st_rcv_nxt,
    input wire [              1:0] st_dup_count,
    input wire [             10:0] st_loc_mss,
    input wire                     st_ws_ok,
    input wire [              3:0] st_peer_scale,
    input wire [              3:0] st_rcv_scale,
    input wire [             15:0] st_rcv_wnd,
    input wire [             15:0] st_syn_wnd,
    input wire                     st_fin_sent,
    input wire [             31:0] seg_seq,
    input wire [             31:0] seg_ack,
    input wire [             15:0] seg_wnd,
    input wire [              7:0] seg_flags,
    input wire [             10:0] seg_payload,
    input wire                     opt_mss_seen,
    input wire [             15:0] opt_mss,
    input wire                     opt_ws_seen,
    input wire [              7:0] opt_ws,
    input wire                     front_in_order,
    input wire                     front_seq_equal,
    input wire [             10:0] front_delivered,
    input wire                     front_fit,

    // SND.NXT writes from launch
    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,
    input wire                     nxt_wr_fin,

    // Session table write
    output reg                     rx_wr_valid,
    output reg [SESSION_WIDTH-1:0] rx_wr_session,
    output reg                     rx_wr_una_en,
    output reg [             31:0] rx_wr_una,
    output reg                     rx_wr_wnd_en,
    output reg [             31:0] rx_wr_wnd,
    output reg [             31:0] rx_wr_wl1,
    output reg [             31:0] rx_wr_wl2,
    output reg                     rx_wr_re_en,
    output reg [             31:0] rx_wr_re,
    output reg                     rx_wr_rcv_nxt_en,
    output reg [             31:0] rx_wr_rcv_nxt,
    output reg                     rx_wr_dup_en,
    output reg [              1:0] rx_wr_dup,
    output reg                     rx_wr_opt_en,
    output reg [             10:0] rx_wr_eff_mss,
    output reg [              3:0] rx_wr_peer_scale,
    output reg                     rx_wr_ws_ok,

    // Events, requests and drops
    output reg                     ev_valid,
    output reg [SESSION_WIDTH-1:0] ev_session,
    output reg [              2:0] ev_code,
    output reg                     req_valid,
    output reg [SESSION_WIDTH-1:0] req_session,
    output reg [              2:0] req_type,
    output reg                     req_seq_valid,
    output reg [             31:0] req_seq,
    output reg                     drop_valid,
    output reg [              3:0] drop_reason,
    output reg                     drop_session_valid,
    output reg [SESSION_WIDTH-1:0] drop_session,

    // Segment report
    output reg                     seg_valid,
    output reg [SESSION_WIDTH-1:0] seg_session,
    output reg                     seg_una_en,
    output reg [             31:0] seg_una,
    output reg                     seg_dup,
    output reg                     seg_dup_third,
    output reg                     seg_ack_delay,
    output reg                     seg_ack_full,
    output reg [             31:0] seg_rcv_nxt,
    output reg [             10:0] seg_delivered,
    output reg                     seg_fin,

    // Payload kept in the receive FIFO
    output reg                     commit_valid,
    output reg [SESSION_WIDTH-1:0] commit_session,
    output reg [             10:0] commit_bytes,
    output reg [              8:0] commit_words
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam [31:0] RING_BYTES = 32'd1 << RING_WIDTH;
    localparam [10:0] DEFAULT_MSS = 11'd536;
    localparam [7:0] SCALE_MAX = 8'd14;
    localparam [3:0] REASON_NONE = 4'd0;

    // Snapshot of the entry and the segment
    reg           snap_valid_reg;
    reg  [   3:0] snap_reason_reg;
    reg           snap_hit_reg;
    reg  [SW-1:0] snap_session_reg;
    reg  [   3:0] snap_state_reg;
    reg  [  31:0] snap_una_reg;
    reg  [  31:0] snap_nxt_reg;
    reg  [  31:0] snap_wnd_reg;
    reg  [  31:0] snap_wl1_reg;
    reg  [  31:0] snap_wl2_reg;
    reg  [  31:0] snap_rcv_reg;
    reg  [   1:0] snap_dup_reg;
    reg  [  10:0] snap_loc_mss_reg;
    reg           snap_ws_ok_reg;
    reg  [   3:0] snap_peer_scale_reg;
    reg  [   3:0] snap_rcv_scale_reg;
    reg  [  15:0] snap_rcv_wnd_reg;
    reg  [  15:0] snap_syn_wnd_reg;
    reg           snap_fin_sent_reg;
    reg  [  31:0] snap_seq_reg;
    reg  [  31:0] snap_ack_reg;
    reg  [  15:0] snap_seg_wnd_reg;
    reg  [   7:0] snap_flags_reg;
    reg  [  10:0] snap_payload_reg;
    reg           snap_mss_seen_reg;
    reg  [  15:0] snap_mss_reg;
    reg           snap_ws_seen_reg;
    reg  [   7:0] snap_ws_reg;
    reg           snap_in_order_reg;
    reg           snap_seq_equal_reg;
    reg  [  10:0] snap_delivered_reg;
    reg           snap_fit_reg;

    wire          session_closed = !lookup_hit || st_state == STATE_CLOSED;

    // Take the entry and the segment fields
    always @(posedge clk) begin
        if (rst) begin
            snap_valid_reg <= 1'b0;
        end else begin
            snap_valid_reg <= start;
        end
    end

    always @(posedge clk) begin
        if (start) begin
            snap_reason_reg     <= frame_reason != REASON_NONE ? frame_reason :
                session_closed ? DROP_NO_SESSION : REASON_NONE;
            snap_hit_reg <= lookup_hit;
            snap_session_reg <= lookup_session;
            snap_state_reg <= st_state;
            snap_una_reg <= st_snd_una;
            snap_wnd_reg <= st_snd_wnd;
            snap_wl1_reg <= st_wl1;
            snap_wl2_reg <= st_wl2;
            snap_rcv_reg <= st_rcv_nxt;
            snap_dup_reg <= st_dup_count;
            snap_loc_mss_reg <= st_loc_mss;
            snap_ws_ok_reg <= st_ws_ok;
            snap_peer_scale_reg <= st_peer_scale;
            snap_rcv_scale_reg <= st_rcv_scale;
            snap_rcv_wnd_reg <= st_rcv_wnd;
            snap_syn_wnd_reg <= st_syn_wnd;
            snap_seq_reg <= seg_seq;
            snap_ack_reg <= seg_ack;
            snap_seg_wnd_reg <= seg_wnd;
            snap_flags_reg <= seg_flags;
            snap_payload_reg <= seg_payload;
            snap_mss_seen_reg <= opt_mss_seen;
            snap_mss_reg <= opt_mss;
            snap_ws_seen_reg <= opt_ws_seen;
            snap_ws_reg <= opt_ws;
            snap_in_order_reg <= front_in_order;
            snap_seq_equal_reg <= front_seq_equal;
            snap_delivered_reg <= front_delivered;
            snap_fit_reg <= front_fit;
        end
    end

    // Follow launch's SND.NXT writes until the segment is written back
    // The entry read in the start cycle misses a write of that cycle, so it is forwarded here too.
    wire start_nxt_hit = nxt_wr_valid && nxt_wr_session == lookup_session;
    wire live_nxt_hit = nxt_wr_valid && nxt_wr_session == snap_session_reg;

    always @(posedge clk) begin
        if (start) begin
            snap_nxt_reg      <= start_nxt_hit ? nxt_wr_value : st_snd_nxt;
            snap_fin_sent_reg <= st_fin_sent || (start_nxt_hit && nxt_wr_fin);
        end else if (live_nxt_hit) begin
            snap_nxt_reg      <= nxt_wr_value;
            snap_fin_sent_reg <= snap_fin_sent_reg || nxt_wr_fin;
        end
    end

    // Differences and sums
    reg diff_valid_reg;
    reg [3:0] diff_reason_reg;
    reg diff_hit_reg;
    reg [SW-1:0] diff_session_reg;
    reg [3:0] diff_state_reg;
    reg [31:0] diff_ack_una_reg;
    reg [31:0] diff_seq_wl1_reg;
    reg diff_wl2_after_reg;
    reg [31:0] diff_seq_rcv_reg;
    reg [31:0] diff_wnd_scaled_reg;
    reg [31:0] diff_rcv_window_reg;
    reg [31:0] diff_seq_end_reg;
    reg [31:0] diff_seq_fin_reg;
    reg [31:0] diff_seq_syn_reg;
    reg [31:0] diff_una_reg;
    reg [31:0] diff_wnd_reg;
    reg [31:0] diff_seq_reg;
    reg [31:0] diff_ack_reg;
    reg [15:0] diff_seg_wnd_reg;
    reg [1:0] diff_dup_reg;
    reg [10:0] diff_eff_mss_reg;
    reg [3:0] diff_peer_scale_reg;
    reg diff_ws_seen_reg;
    reg [7:0] diff_flags_reg;
    reg diff_payload_zero_reg;
    reg diff_in_order_reg;
    reg diff_seq_equal_reg;
    reg [10:0] diff_delivered_reg;
    reg diff_fit_reg;

    wire [3:0] wnd_shift = snap_ws_ok_reg ? snap_peer_scale_reg : 4'd0;
    wire [31:0] rcv_window = snap_ws_ok_reg ?
        {16'd0, snap_rcv_wnd_reg} << snap_rcv_scale_reg : {16'd0, snap_syn_wnd_reg};
    wire [10:0] peer_mss = snap_mss_seen_reg ?
        (snap_mss_reg[15:11] != 5'd0 ? 11'h7ff : snap_mss_reg[10:0]) : DEFAULT_MSS;

    always @(posedge clk) begin
        if (rst) begin
            diff_valid_reg <= 1'b0;
        end else begin
            diff_valid_reg <= snap_valid_reg;
        end
    end

    always @(posedge clk) begin
        diff_reason_reg <= snap_reason_reg;
        diff_hit_reg <= snap_hit_reg;
        diff_session_reg <= snap_session_reg;
        diff_state_reg <= snap_state_reg;
        diff_ack_una_reg <= snap_ack_reg - snap_una_reg;
        diff_seq_wl1_reg <= snap_seq_reg - snap_wl1_reg;
        diff_wl2_after_reg <= $signed(snap_ack_reg - snap_wl2_reg) < 0;
        diff_seq_rcv_reg <= snap_seq_reg - snap_rcv_reg;
        diff_wnd_scaled_reg <= {16'd0, snap_seg_wnd_reg} << wnd_shift;
        diff_rcv_window_reg <= rcv_window;
        diff_seq_end_reg <= snap_seq_reg + {21'd0, snap_payload_reg};
        diff_seq_fin_reg <= snap_seq_reg + {21'd0, snap_payload_reg} + 32'd1;
        diff_seq_syn_reg <= snap_seq_reg + 32'd1;
        diff_una_reg <= snap_una_reg;
        diff_wnd_reg <= snap_wnd_reg;
        diff_seq_reg <= snap_seq_reg;
        diff_ack_reg <= snap_ack_reg;
        diff_seg_wnd_reg <= snap_seg_wnd_reg;
        diff_dup_reg <= snap_dup_reg;
        diff_eff_mss_reg <= peer_mss < snap_loc_mss_reg ? peer_mss : snap_loc_mss_reg;
        diff_peer_scale_reg   <= snap_ws_seen_reg ?
            (snap_ws_reg > SCALE_MAX ? SCALE_MAX[3:0] : snap_ws_reg[3:0]) : 4'd0;
        diff_ws_seen_reg <= snap_ws_seen_reg;
        diff_flags_reg <= snap_flags_reg;
        diff_payload_zero_reg <= snap_payload_reg == 11'd0;
        diff_in_order_reg <= snap_in_order_reg;
        diff_seq_equal_reg <= snap_seq_equal_reg;
        diff_delivered_reg <= snap_delivered_reg;
        diff_fit_reg <= snap_fit_reg;
    end

    // Sequence tests
    reg           test_valid_reg;
    reg  [   3:0] test_reason_reg;
    reg           test_hit_reg;
    reg  [SW-1:0] test_session_reg;
    reg  [   3:0] test_state_reg;
    reg           test_ack_gt_una_reg;
    reg           test_ack_eq_una_reg;
    reg           test_window_reg;
    reg           test_rst_window_reg;
    reg           test_wnd_same_reg;
    reg  [  31:0] test_wnd_scaled_reg;
    reg  [  31:0] test_seq_end_reg;
    reg  [  31:0] test_seq_fin_reg;
    reg  [  31:0] test_seq_syn_reg;
    reg  [  31:0] test_una_reg;
    reg  [  31:0] test_wnd_reg;
    reg  [  31:0] test_seq_reg;
    reg  [  31:0] test_ack_reg;
    reg  [  15:0] test_seg_wnd_reg;
    reg  [   1:0] test_dup_reg;
    reg  [  10:0] test_eff_mss_reg;
    reg  [   3:0] test_peer_scale_reg;
    reg           test_ws_seen_reg;
    reg  [   7:0] test_flags_reg;
    reg           test_payload_zero_reg;
    reg           test_in_order_reg;
    reg           test_seq_equal_reg;
    reg  [  10:0] test_delivered_reg;
    reg           test_fit_reg;

    wire          ack_una_zero = diff_ack_una_reg == 32'd0;
    wire          seq_wl1_zero = diff_seq_wl1_reg == 32'd0;
    wire          seq_rcv_zero = diff_seq_rcv_reg == 32'd0;
    wire          ack_ge_una = !diff_ack_una_reg[31];
    wire          wl1_before = !diff_seq_wl1_reg[31] && !seq_wl1_zero;
    wire          wl2_not_after = !diff_wl2_after_reg;

    always @(posedge clk) begin
        if (rst) begin
            test_valid_reg <= 1'b0;
        end else begin
            test_valid_reg <= diff_valid_reg;
        end
    end

    always @(posedge clk) begin
        test_reason_reg <= diff_reason_reg;
        test_hit_reg <= diff_hit_reg;
        test_session_reg <= diff_session_reg;
        test_state_reg <= diff_state_reg;
        test_ack_gt_una_reg <= ack_ge_una && !ack_una_zero;
        test_ack_eq_una_reg <= ack_una_zero;
        test_window_reg <= ack_ge_una && (wl1_before || (seq_wl1_zero && wl2_not_after));
        test_rst_window_reg   <= !diff_seq_rcv_reg[31] && !seq_rcv_zero &&
            diff_seq_rcv_reg < diff_rcv_window_reg;
        test_wnd_same_reg <= diff_wnd_scaled_reg == diff_wnd_reg;
        test_wnd_scaled_reg <= diff_wnd_scaled_reg;
        test_seq_end_reg <= diff_seq_end_reg;
        test_seq_fin_reg <= diff_seq_fin_reg;
        test_seq_syn_reg <= diff_seq_syn_reg;
        test_una_reg <= diff_una_reg;
        test_wnd_reg <= diff_wnd_reg;
        test_seq_reg <= diff_seq_reg;
        test_ack_reg <= diff_ack_reg;
        test_seg_wnd_reg <= diff_seg_wnd_reg;
        test_dup_reg <= diff_dup_reg;
        test_eff_mss_reg <= diff_eff_mss_reg;
        test_peer_scale_reg <= diff_peer_scale_reg;
        test_ws_seen_reg <= diff_ws_seen_reg;
        test_flags_reg <= diff_flags_reg;
        test_payload_zero_reg <= diff_payload_zero_reg;
        test_in_order_reg <= diff_in_order_reg;
        test_seq_equal_reg <= diff_seq_equal_reg;
        test_delivered_reg <= diff_delivered_reg;
        test_fit_reg <= diff_fit_reg;
    end

    // Apply the state rules
    // Every test against SND.NXT is left to the last stage, so the rules below assume it passes.
    wire flag_fin = (test_flags_reg & TCP_FIN) != 8'd0;
    wire flag_syn = (test_flags_reg & TCP_SYN) != 8'd0;
    wire flag_rst = (test_flags_reg & TCP_RST) != 8'd0;
    wire flag_ack = (test_flags_reg & TCP_ACK) != 8'd0;
    wire has_text = !test_payload_zero_reg || flag_fin;
    wire first_new = test_in_order_reg || test_seq_equal_reg;
    wire deliver_state = test_state_reg == STATE_ESTABLISHED ||
        test_state_reg == STATE_FIN_WAIT_1 || test_state_reg == STATE_FIN_WAIT_2;
    wire duplicate = test_payload_zero_reg && !flag_fin && test_ack_eq_una_reg && test_wnd_same_reg;

    reg decide_una_en;
    reg decide_wnd_en;
    reg decide_rcv_en;
    reg [31:0] decide_rcv;
    reg decide_dup_en;
    reg [1:0] decide_dup;
    reg decide_dup_maybe;
    reg decide_opt_en;
    reg decide_syn_window;
    reg decide_event;
    reg [2:0] decide_event_code;
    reg decide_fin_event;
    reg decide_fin_acked_maybe;
    reg decide_req;
    reg [2:0] decide_req_type;
    reg decide_req_seq;
    reg [3:0] decide_drop;
    reg decide_commit;
    reg decide_ack_delay;
    reg decide_check_syn;
    reg decide_check_ack;

    always @* begin
        decide_una_en          = 1'b0;
        decide_wnd_en          = 1'b0;
        decide_rcv_en          = 1'b0;
        decide_rcv             = test_seq_end_reg;
        decide_dup_en          = 1'b0;
        decide_dup             = test_dup_reg == 2'd3 ? 2'd3 : test_dup_reg + 2'd1;
        decide_dup_maybe       = 1'b0;
        decide_opt_en          = 1'b0;
        decide_syn_window      = 1'b0;
        decide_event           = 1'b0;
        decide_event_code      = EVENT_RST;
        decide_fin_event       = 1'b0;
        decide_fin_acked_maybe = 1'b0;
        decide_req             = 1'b0;
        decide_req_type        = REQUEST_ACK;
        decide_req_seq         = 1'b0;
        decide_drop            = REASON_NONE;
        decide_commit          = 1'b0;
        decide_ack_delay       = 1'b0;
        decide_check_syn       = 1'b0;
        decide_check_ack       = 1'b0;
        if (test_reason_reg != REASON_NONE) begin
            decide_drop = test_reason_reg;
        end else if (test_state_reg == STATE_SYN_SENT) begin
            // SEG.ACK = SND.NXT is checked later, else an RST at SEG.ACK replaces all this
            decide_check_syn = flag_ack;
            if (flag_rst) begin
                if (flag_ack) begin
                    decide_event      = 1'b1;
                    decide_event_code = EVENT_RST;
                end else begin
                    decide_drop = DROP_STATE;
                end
            end else if (flag_syn && flag_ack) begin
                decide_una_en     = 1'b1;
                decide_wnd_en     = 1'b1;
                decide_syn_window = 1'b1;
                decide_rcv_en     = 1'b1;
                decide_rcv        = test_seq_syn_reg;
                decide_opt_en     = 1'b1;
                decide_event      = 1'b1;
                decide_event_code = EVENT_SYN_ACK;
                decide_req        = 1'b1;
            end else begin
                decide_drop = DROP_STATE;
            end
        end else if (flag_rst) begin
            if (test_seq_equal_reg) begin
                decide_event      = 1'b1;
                decide_event_code = EVENT_RST;
            end else if (test_rst_window_reg) begin
                decide_req  = 1'b1;
                decide_drop = DROP_STATE;
            end else begin
                decide_drop = DROP_SEQUENCE;
            end
        end else if (flag_syn) begin
            decide_req  = 1'b1;
            decide_drop = DROP_STATE;
        end else if (!flag_ack) begin
            decide_drop = DROP_STATE;
        end else begin
            // Acknowledgment and window, valid once SEG.ACK <= SND.NXT holds
            decide_check_ack = 1'b1;
            decide_una_en    = test_ack_gt_una_reg;
            decide_wnd_en    = test_window_reg;
            if (test_ack_gt_una_reg) begin
                decide_dup_en          = 1'b1;
                decide_dup             = 2'd0;
                decide_fin_acked_maybe = 1'b1;
            end else begin
                decide_dup_maybe = duplicate;
            end

            // Payload and FIN
            if (has_text) begin
                if (!deliver_state) begin
                    decide_req  = 1'b1;
                    decide_drop = DROP_STATE;
                end else if (!first_new) begin
                    decide_req  = 1'b1;
                    decide_drop = DROP_SEQUENCE;
                end else if (!test_fit_reg) begin
                    decide_drop = DROP_FIFO_FULL;
                end else begin
                    decide_rcv_en    = 1'b1;
                    decide_rcv       = flag_fin ? test_seq_fin_reg : test_seq_end_reg;
                    decide_req       = flag_fin;
                    decide_ack_delay = !flag_fin;
                    decide_fin_event = flag_fin;
                    decide_commit    = test_delivered_reg != 11'd0;
                end
            end
        end
    end

    // Register the decision
    reg          act_valid_reg;
    reg          act_seen_reg;
    reg [SW-1:0] act_session_reg;
    reg          act_hit_reg;
    reg          act_una_en_reg;
    reg [  31:0] act_una_reg;
    reg          act_wnd_en_reg;
    reg [  31:0] act_wnd_reg;
    reg [  31:0] act_wl1_reg;
    reg [  31:0] act_wl2_reg;
    reg          act_rcv_en_reg;
    reg [  31:0] act_rcv_reg;
    reg          act_dup_en_reg;
    reg [   1:0] act_dup_reg;
    reg          act_dup_maybe_reg;
    reg          act_dup_two_reg;
    reg          act_opt_en_reg;
    reg [  10:0] act_eff_mss_reg;
    reg [   3:0] act_peer_scale_reg;
    reg          act_ws_ok_reg;
    reg          act_event_reg;
    reg [   2:0] act_event_code_reg;
    reg          act_fin_event_reg;
    reg          act_fin_acked_maybe_reg;
    reg          act_req_reg;
    reg [   2:0] act_req_type_reg;
    reg          act_req_seq_reg;
    reg [  31:0] act_ack_reg;
    reg [   3:0] act_drop_reg;
    reg          act_commit_reg;
    reg [  10:0] act_delivered_reg;
    reg          act_ack_delay_reg;
    reg          act_ack_full_reg;
    reg          act_check_syn_reg;
    reg          act_check_ack_reg;
    reg          act_rst_reg;
    reg          act_fin_reg;

    always @(posedge clk) begin
        if (rst) begin
            act_valid_reg <= 1'b0;
        end else begin
            act_valid_reg <= test_valid_reg;
        end
    end

    always @(posedge clk) begin
        act_seen_reg <= test_reason_reg == REASON_NONE;
        act_session_reg <= test_session_reg;
        act_hit_reg <= test_hit_reg;
        act_una_en_reg <= decide_una_en;
        act_una_reg <= decide_una_en ? test_ack_reg : test_una_reg;
        act_wnd_en_reg <= decide_wnd_en;
        act_wnd_reg        <= decide_syn_window ? {16'd0, test_seg_wnd_reg} :
            decide_wnd_en ? test_wnd_scaled_reg : test_wnd_reg;
        act_wl1_reg <= test_seq_reg;
        act_wl2_reg <= test_ack_reg;
        act_rcv_en_reg <= decide_rcv_en;
        act_rcv_reg <= decide_rcv;
        act_dup_en_reg <= decide_dup_en;
        act_dup_reg <= decide_dup;
        act_dup_maybe_reg <= decide_dup_maybe;
        act_dup_two_reg <= test_dup_reg == 2'd2;
        act_opt_en_reg <= decide_opt_en;
        act_eff_mss_reg <= test_eff_mss_reg;
        act_peer_scale_reg <= test_peer_scale_reg;
        act_ws_ok_reg <= test_ws_seen_reg;
        act_event_reg <= decide_event;
        act_event_code_reg <= decide_event_code;
        act_fin_event_reg <= decide_fin_event;
        act_fin_acked_maybe_reg <= decide_fin_acked_maybe;
        act_req_reg <= decide_req;
        act_req_type_reg <= decide_req_type;
        act_req_seq_reg <= decide_req_seq;
        act_ack_reg <= test_ack_reg;
        act_drop_reg <= decide_drop;
        act_commit_reg <= decide_commit;
        act_delivered_reg <= test_delivered_reg;
        act_ack_delay_reg <= decide_ack_delay;
        act_ack_full_reg <= test_delivered_reg >= snap_loc_mss_reg;
        act_check_syn_reg <= decide_check_syn;
        act_check_ack_reg <= decide_check_ack;
        act_rst_reg <= flag_rst;
        act_fin_reg <= flag_fin && decide_check_ack;
    end

    // Form both right edge terms
    reg          edge_valid_reg;
    reg          edge_seen_reg;
    reg [SW-1:0] edge_session_reg;
    reg          edge_hit_reg;
    reg [  31:0] edge_window_reg;
    reg [  31:0] edge_ring_reg;
    reg          edge_una_en_reg;
    reg [  31:0] edge_una_reg;
    reg          edge_wnd_en_reg;
    reg [  31:0] edge_wnd_reg;
    reg [  31:0] edge_wl1_reg;
    reg [  31:0] edge_wl2_reg;
    reg          edge_rcv_en_reg;
    reg [  31:0] edge_rcv_reg;
    reg          edge_dup_en_reg;
    reg [   1:0] edge_dup_reg;
    reg          edge_dup_maybe_reg;
    reg          edge_dup_two_reg;
    reg          edge_opt_en_reg;
    reg [  10:0] edge_eff_mss_reg;
    reg [   3:0] edge_peer_scale_reg;
    reg          edge_ws_ok_reg;
    reg          edge_event_reg;
    reg [   2:0] edge_event_code_reg;
    reg          edge_fin_event_reg;
    reg          edge_fin_acked_maybe_reg;
    reg          edge_req_reg;
    reg [   2:0] edge_req_type_reg;
    reg          edge_req_seq_reg;
    reg [  31:0] edge_ack_reg;
    reg [   3:0] edge_drop_reg;
    reg          edge_commit_reg;
    reg [  10:0] edge_delivered_reg;
    reg          edge_ack_delay_reg;
    reg          edge_ack_full_reg;
    reg          edge_check_syn_reg;
    reg          edge_check_ack_reg;
    reg          edge_rst_reg;
    reg          edge_fin_reg;

    always @(posedge clk) begin
        if (rst) begin
            edge_valid_reg <= 1'b0;
        end else begin
            edge_valid_reg <= act_valid_reg;
        end
    end

    always @(posedge clk) begin
        edge_seen_reg            <= act_seen_reg;
        edge_session_reg         <= act_session_reg;
        edge_hit_reg             <= act_hit_reg;
        edge_window_reg          <= act_una_reg + act_wnd_reg;
        edge_ring_reg            <= {act_una_reg[31:2], 2'b00} + RING_BYTES;
        edge_una_en_reg          <= act_una_en_reg;
        edge_una_reg             <= act_una_reg;
        edge_wnd_en_reg          <= act_wnd_en_reg;
        edge_wnd_reg             <= act_wnd_reg;
        edge_wl1_reg             <= act_wl1_reg;
        edge_wl2_reg             <= act_wl2_reg;
        edge_rcv_en_reg          <= act_rcv_en_reg;
        edge_rcv_reg             <= act_rcv_reg;
        edge_dup_en_reg          <= act_dup_en_reg;
        edge_dup_reg             <= act_dup_reg;
        edge_dup_maybe_reg       <= act_dup_maybe_reg;
        edge_dup_two_reg         <= act_dup_two_reg;
        edge_opt_en_reg          <= act_opt_en_reg;
        edge_eff_mss_reg         <= act_eff_mss_reg;
        edge_peer_scale_reg      <= act_peer_scale_reg;
        edge_ws_ok_reg           <= act_ws_ok_reg;
        edge_event_reg           <= act_event_reg;
        edge_event_code_reg      <= act_event_code_reg;
        edge_fin_event_reg       <= act_fin_event_reg;
        edge_fin_acked_maybe_reg <= act_fin_acked_maybe_reg;
        edge_req_reg             <= act_req_reg;
        edge_req_type_reg        <= act_req_type_reg;
        edge_req_seq_reg         <= act_req_seq_reg;
        edge_ack_reg             <= act_ack_reg;
        edge_drop_reg            <= act_drop_reg;
        edge_commit_reg          <= act_commit_reg;
        edge_delivered_reg       <= act_delivered_reg;
        edge_ack_delay_reg       <= act_ack_delay_reg;
        edge_ack_full_reg        <= act_ack_full_reg;
        edge_check_syn_reg       <= act_check_syn_reg;
        edge_check_ack_reg       <= act_check_ack_reg;
        edge_rst_reg             <= act_rst_reg;
        edge_fin_reg             <= act_fin_reg;
    end

    // Check SEG.ACK against SND.NXT with this cycle's write forwarded
    // A write in the cycle before the table write still counts, so this compare runs in the last stage.
    wire [31:0] nxt_now = live_nxt_hit ? nxt_wr_value : snap_nxt_reg;
    wire fin_sent_now = snap_fin_sent_reg || (live_nxt_hit && nxt_wr_fin);
    wire ack_eq_nxt = snap_ack_reg == nxt_now;
    wire ack_le_nxt = $signed(snap_ack_reg - nxt_now) < 0 || ack_eq_nxt;
    wire outstanding = nxt_now != snap_una_reg;
    wire nxt_fail = (edge_check_syn_reg && !ack_eq_nxt) || (edge_check_ack_reg && !ack_le_nxt);
    wire pass = edge_valid_reg && !nxt_fail;
    wire dup_counted = edge_dup_maybe_reg && outstanding;
    wire fin_acked = edge_fin_acked_maybe_reg && fin_sent_now && ack_eq_nxt;
    wire any_event = edge_event_reg || fin_acked;

    // Pick the nearer right edge and write everything
    wire window_nearer = $signed(edge_window_reg - edge_ring_reg) < 0;
    wire [31:0] right_edge = window_nearer ? edge_window_reg : edge_ring_reg;
    wire any_write = edge_una_en_reg || edge_wnd_en_reg || edge_rcv_en_reg ||
        edge_dup_en_reg || dup_counted || edge_opt_en_reg;
    reg fin_event_pending_reg;
    reg [SW-1:0] fin_event_session_reg;

    always @(posedge clk) begin
        if (rst) begin
            rx_wr_valid           <= 1'b0;
            rx_wr_una_en          <= 1'b0;
            rx_wr_wnd_en          <= 1'b0;
            rx_wr_re_en           <= 1'b0;
            rx_wr_rcv_nxt_en      <= 1'b0;
            rx_wr_dup_en          <= 1'b0;
            rx_wr_opt_en          <= 1'b0;
            ev_valid              <= 1'b0;
            req_valid             <= 1'b0;
            drop_valid            <= 1'b0;
            commit_valid          <= 1'b0;
            seg_valid             <= 1'b0;
            seg_una_en            <= 1'b0;
            seg_dup               <= 1'b0;
            seg_dup_third         <= 1'b0;
            seg_ack_delay         <= 1'b0;
            seg_ack_full          <= 1'b0;
            seg_fin               <= 1'b0;
            fin_event_pending_reg <= 1'b0;
        end else begin
            rx_wr_valid <= pass && any_write;
            rx_wr_una_en <= pass && edge_una_en_reg;
            rx_wr_wnd_en <= pass && edge_wnd_en_reg;
            rx_wr_re_en <= pass && (edge_una_en_reg || edge_wnd_en_reg);
            rx_wr_rcv_nxt_en <= pass && edge_rcv_en_reg;
            rx_wr_dup_en <= pass && (edge_dup_en_reg || dup_counted);
            rx_wr_opt_en <= pass && edge_opt_en_reg;
            req_valid <= edge_valid_reg && (nxt_fail ? !(edge_check_syn_reg && edge_rst_reg) : edge_req_reg);
            drop_valid <= edge_valid_reg && (nxt_fail || edge_drop_reg != REASON_NONE);
            commit_valid <= pass && edge_commit_reg;
            seg_valid <= edge_valid_reg && edge_seen_reg;
            seg_una_en <= pass && edge_una_en_reg;
            seg_dup <= pass && dup_counted;
            seg_dup_third <= pass && dup_counted && edge_dup_two_reg;
            seg_ack_delay <= pass && edge_ack_delay_reg;
            seg_ack_full <= pass && edge_ack_delay_reg && edge_ack_full_reg;
            seg_fin <= pass && edge_fin_reg;

            // Send a taken FIN one cycle after the FIN_ACKED event of the same segment
            ev_valid <= (pass && (any_event || edge_fin_event_reg)) || fin_event_pending_reg;
            fin_event_pending_reg <= pass && any_event && edge_fin_event_reg;
        end
    end

    always @(posedge clk) begin
        rx_wr_session <= edge_session_reg;
        rx_wr_una <= edge_una_reg;
        rx_wr_wnd <= edge_wnd_reg;
        rx_wr_wl1 <= edge_wl1_reg;
        rx_wr_wl2 <= edge_wl2_reg;
        rx_wr_re <= right_edge;
        rx_wr_rcv_nxt <= edge_rcv_reg;
        rx_wr_dup <= edge_dup_reg;
        rx_wr_eff_mss <= edge_eff_mss_reg;
        rx_wr_peer_scale <= edge_peer_scale_reg;
        rx_wr_ws_ok <= edge_ws_ok_reg;
        req_session <= edge_session_reg;
        req_type <= nxt_fail && edge_check_syn_reg ? REQUEST_RST : edge_req_type_reg;
        req_seq_valid <= nxt_fail ? edge_check_syn_reg : edge_req_seq_reg;
        req_seq <= edge_ack_reg;
        drop_reason <= !nxt_fail ? edge_drop_reg : edge_check_syn_reg ? DROP_STATE : DROP_SEQUENCE;
        drop_session_valid <= edge_hit_reg && (nxt_fail || edge_drop_reg >= DROP_TCP_CHECKSUM);
        drop_session <= edge_session_reg;
        commit_session <= edge_session_reg;
        commit_bytes <= edge_delivered_reg;
        commit_words <= edge_delivered_reg[10:2] + {8'd0, edge_delivered_reg[1:0] != 2'd0};
        if (fin_event_pending_reg) begin
            ev_session <= fin_event_session_reg;
            ev_code    <= EVENT_FIN;
        end else begin
            ev_session <= edge_session_reg;
            ev_code    <= edge_event_reg ? edge_event_code_reg : fin_acked ? EVENT_FIN_ACKED : EVENT_FIN;
        end
        fin_event_session_reg <= edge_session_reg;
    end

    // Report the segment to the timers, retransmission and counters
    always @(posedge clk) begin
        seg_session   <= edge_session_reg;
        seg_una       <= edge_una_reg;
        seg_rcv_nxt   <= pass && edge_rcv_en_reg ? edge_rcv_reg : snap_rcv_reg;
        seg_delivered <= pass && edge_commit_reg ? edge_delivered_reg : 11'd0;
    end

endmodule

// Receive segment tests and state rules

module coa_rx_segment_decide #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Segment at its end
    input wire                     start,
    input wire [              3:0] frame_reason,
    input wire                     lookup_hit,
    input wire                     lookup_lost,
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

    // Tests and entry fields for the write-back
    output wire test_valid,
    output wire [3:0] test_reason,
    output wire test_hit,
    output wire [SESSION_WIDTH-1:0] test_session,
    output wire [31:0] test_wnd_scaled,
    output wire [31:0] test_una,
    output wire [31:0] test_wnd,
    output wire [31:0] test_seq,
    output wire [31:0] test_ack,
    output wire [15:0] test_seg_wnd,
    output wire [1:0] test_dup,
    output wire [10:0] test_eff_mss,
    output wire [3:0] test_peer_scale,
    output wire test_ws_seen,
    output wire [10:0] test_delivered,
    output wire flag_rst,
    output wire flag_fin,
    output wire live_nxt_hit,
    output wire [31:0] snap_nxt,
    output wire snap_fin_sent,
    output wire [31:0] snap_una,
    output wire [31:0] snap_rcv,
    output wire [31:0] snap_ack,
    output wire [10:0] snap_loc_mss,

    // Decision
    output reg decide_una_en,
    output reg decide_wnd_en,
    output reg decide_rcv_en,
    output reg [31:0] decide_rcv,
    output reg decide_dup_en,
    output reg [1:0] decide_dup,
    output reg decide_dup_maybe,
    output reg decide_opt_en,
    output reg decide_syn_window,
    output reg decide_event,
    output reg [2:0] decide_event_code,
    output reg decide_fin_event,
    output reg decide_fin_acked_maybe,
    output reg decide_req,
    output reg [2:0] decide_req_type,
    output reg decide_req_seq,
    output reg [3:0] decide_drop,
    output reg decide_commit,
    output reg decide_ack_delay,
    output reg decide_check_syn,
    output reg decide_check_ack
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam [10:0] DEFAULT_MSS = 11'd536;
    localparam [7:0] SCALE_MAX = 8'd14;
    localparam [3:0] REASON_NONE = 4'd0;

    // Take the entry and the segment fields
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

    wire          session_closed = !lookup_hit || lookup_lost || st_state == STATE_CLOSED;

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
    assign live_nxt_hit = nxt_wr_valid && nxt_wr_session == snap_session_reg;

    always @(posedge clk) begin
        if (start) begin
            snap_nxt_reg      <= start_nxt_hit ? nxt_wr_value : st_snd_nxt;
            snap_fin_sent_reg <= st_fin_sent || (start_nxt_hit && nxt_wr_fin);
        end else if (live_nxt_hit) begin
            snap_nxt_reg      <= nxt_wr_value;
            snap_fin_sent_reg <= snap_fin_sent_reg || nxt_wr_fin;
        end
    end

    // Form the differences and sums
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

    // Test the sequence numbers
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
    assign flag_fin = (test_flags_reg & TCP_FIN) != 8'd0;
    wire flag_syn = (test_flags_reg & TCP_SYN) != 8'd0;
    assign flag_rst = (test_flags_reg & TCP_RST) != 8'd0;
    wire flag_ack = (test_flags_reg & TCP_ACK) != 8'd0;
    wire has_text = !test_payload_zero_reg || flag_fin;
    wire first_new = test_in_order_reg || test_seq_equal_reg;
    wire deliver_state = test_state_reg == STATE_ESTABLISHED ||
        test_state_reg == STATE_FIN_WAIT_1 || test_state_reg == STATE_FIN_WAIT_2;
    wire duplicate = test_payload_zero_reg && !flag_fin && test_ack_eq_una_reg && test_wnd_same_reg;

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
            // A failed SEG.ACK = SND.NXT check in the last stage turns this into an RST at SEG.ACK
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
            // Take the acknowledgment and window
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

            // Deliver the payload and FIN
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

    // Hand the tests and held fields to the write-back
    assign test_valid = test_valid_reg;
    assign test_reason = test_reason_reg;
    assign test_hit = test_hit_reg;
    assign test_session = test_session_reg;
    assign test_wnd_scaled = test_wnd_scaled_reg;
    assign test_una = test_una_reg;
    assign test_wnd = test_wnd_reg;
    assign test_seq = test_seq_reg;
    assign test_ack = test_ack_reg;
    assign test_seg_wnd = test_seg_wnd_reg;
    assign test_dup = test_dup_reg;
    assign test_eff_mss = test_eff_mss_reg;
    assign test_peer_scale = test_peer_scale_reg;
    assign test_ws_seen = test_ws_seen_reg;
    assign test_delivered = test_delivered_reg;
    assign snap_nxt = snap_nxt_reg;
    assign snap_fin_sent = snap_fin_sent_reg;
    assign snap_una = snap_una_reg;
    assign snap_rcv = snap_rcv_reg;
    assign snap_ack = snap_ack_reg;
    assign snap_loc_mss = snap_loc_mss_reg;

endmodule

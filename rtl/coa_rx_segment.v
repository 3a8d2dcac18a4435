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
    localparam [3:0] REASON_NONE = 4'd0;

    // Tests and state rules
    wire test_valid;
    wire [3:0] test_reason;
    wire test_hit;
    wire [SESSION_WIDTH-1:0] test_session;
    wire [31:0] test_wnd_scaled;
    wire [31:0] test_una;
    wire [31:0] test_wnd;
    wire [31:0] test_seq;
    wire [31:0] test_ack;
    wire [15:0] test_seg_wnd;
    wire [1:0] test_dup;
    wire [10:0] test_eff_mss;
    wire [3:0] test_peer_scale;
    wire test_ws_seen;
    wire [10:0] test_delivered;
    wire flag_rst;
    wire flag_fin;
    wire live_nxt_hit;
    wire [31:0] snap_nxt;
    wire snap_fin_sent;
    wire [31:0] snap_una;
    wire [31:0] snap_rcv;
    wire [31:0] snap_ack;
    wire [10:0] snap_loc_mss;
    wire decide_una_en;
    wire decide_wnd_en;
    wire decide_rcv_en;
    wire [31:0] decide_rcv;
    wire decide_dup_en;
    wire [1:0] decide_dup;
    wire decide_dup_maybe;
    wire decide_opt_en;
    wire decide_syn_window;
    wire decide_event;
    wire [2:0] decide_event_code;
    wire decide_fin_event;
    wire decide_fin_acked_maybe;
    wire decide_req;
    wire [2:0] decide_req_type;
    wire decide_req_seq;
    wire [3:0] decide_drop;
    wire decide_commit;
    wire decide_ack_delay;
    wire decide_check_syn;
    wire decide_check_ack;

    coa_rx_segment_decide #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_decide (
        .clk                   (clk),
        .rst                   (rst),
        .start                 (start),
        .frame_reason          (frame_reason),
        .lookup_hit            (lookup_hit),
        .lookup_lost           (lookup_lost),
        .lookup_session        (lookup_session),
        .st_state              (st_state),
        .st_snd_una            (st_snd_una),
        .st_snd_nxt            (st_snd_nxt),
        .st_snd_wnd            (st_snd_wnd),
        .st_wl1                (st_wl1),
        .st_wl2                (st_wl2),
        .st_rcv_nxt            (st_rcv_nxt),
        .st_dup_count          (st_dup_count),
        .st_loc_mss            (st_loc_mss),
        .st_ws_ok              (st_ws_ok),
        .st_peer_scale         (st_peer_scale),
        .st_rcv_scale          (st_rcv_scale),
        .st_rcv_wnd            (st_rcv_wnd),
        .st_syn_wnd            (st_syn_wnd),
        .st_fin_sent           (st_fin_sent),
        .seg_seq               (seg_seq),
        .seg_ack               (seg_ack),
        .seg_wnd               (seg_wnd),
        .seg_flags             (seg_flags),
        .seg_payload           (seg_payload),
        .opt_mss_seen          (opt_mss_seen),
        .opt_mss               (opt_mss),
        .opt_ws_seen           (opt_ws_seen),
        .opt_ws                (opt_ws),
        .front_in_order        (front_in_order),
        .front_seq_equal       (front_seq_equal),
        .front_delivered       (front_delivered),
        .front_fit             (front_fit),
        .nxt_wr_valid          (nxt_wr_valid),
        .nxt_wr_session        (nxt_wr_session),
        .nxt_wr_value          (nxt_wr_value),
        .nxt_wr_fin            (nxt_wr_fin),
        .test_valid            (test_valid),
        .test_reason           (test_reason),
        .test_hit              (test_hit),
        .test_session          (test_session),
        .test_wnd_scaled       (test_wnd_scaled),
        .test_una              (test_una),
        .test_wnd              (test_wnd),
        .test_seq              (test_seq),
        .test_ack              (test_ack),
        .test_seg_wnd          (test_seg_wnd),
        .test_dup              (test_dup),
        .test_eff_mss          (test_eff_mss),
        .test_peer_scale       (test_peer_scale),
        .test_ws_seen          (test_ws_seen),
        .test_delivered        (test_delivered),
        .flag_rst              (flag_rst),
        .flag_fin              (flag_fin),
        .live_nxt_hit          (live_nxt_hit),
        .snap_nxt              (snap_nxt),
        .snap_fin_sent         (snap_fin_sent),
        .snap_una              (snap_una),
        .snap_rcv              (snap_rcv),
        .snap_ack              (snap_ack),
        .snap_loc_mss          (snap_loc_mss),
        .decide_una_en         (decide_una_en),
        .decide_wnd_en         (decide_wnd_en),
        .decide_rcv_en         (decide_rcv_en),
        .decide_rcv            (decide_rcv),
        .decide_dup_en         (decide_dup_en),
        .decide_dup            (decide_dup),
        .decide_dup_maybe      (decide_dup_maybe),
        .decide_opt_en         (decide_opt_en),
        .decide_syn_window     (decide_syn_window),
        .decide_event          (decide_event),
        .decide_event_code     (decide_event_code),
        .decide_fin_event      (decide_fin_event),
        .decide_fin_acked_maybe(decide_fin_acked_maybe),
        .decide_req            (decide_req),
        .decide_req_type       (decide_req_type),
        .decide_req_seq        (decide_req_seq),
        .decide_drop           (decide_drop),
        .decide_commit         (decide_commit),
        .decide_ack_delay      (decide_ack_delay),
        .decide_check_syn      (decide_check_syn),
        .decide_check_ack      (decide_check_ack)
    );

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
            act_valid_reg <= test_valid;
        end
    end

    always @(posedge clk) begin
        act_seen_reg <= test_reason == REASON_NONE;
        act_session_reg <= test_session;
        act_hit_reg <= test_hit;
        act_una_en_reg <= decide_una_en;
        act_una_reg <= decide_una_en ? test_ack : test_una;
        act_wnd_en_reg <= decide_wnd_en;
        act_wnd_reg        <= decide_syn_window ? {16'd0, test_seg_wnd} :
            decide_wnd_en ? test_wnd_scaled : test_wnd;
        act_wl1_reg <= test_seq;
        act_wl2_reg <= test_ack;
        act_rcv_en_reg <= decide_rcv_en;
        act_rcv_reg <= decide_rcv;
        act_dup_en_reg <= decide_dup_en;
        act_dup_reg <= decide_dup;
        act_dup_maybe_reg <= decide_dup_maybe;
        act_dup_two_reg <= test_dup == 2'd2;
        act_opt_en_reg <= decide_opt_en;
        act_eff_mss_reg <= test_eff_mss;
        act_peer_scale_reg <= test_peer_scale;
        act_ws_ok_reg <= test_ws_seen;
        act_event_reg <= decide_event;
        act_event_code_reg <= decide_event_code;
        act_fin_event_reg <= decide_fin_event;
        act_fin_acked_maybe_reg <= decide_fin_acked_maybe;
        act_req_reg <= decide_req;
        act_req_type_reg <= decide_req_type;
        act_req_seq_reg <= decide_req_seq;
        act_ack_reg <= test_ack;
        act_drop_reg <= decide_drop;
        act_commit_reg <= decide_commit;
        act_delivered_reg <= test_delivered;
        act_ack_delay_reg <= decide_ack_delay;
        act_ack_full_reg <= test_delivered >= snap_loc_mss;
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
    wire [31:0] nxt_now = live_nxt_hit ? nxt_wr_value : snap_nxt;
    wire fin_sent_now = snap_fin_sent || (live_nxt_hit && nxt_wr_fin);
    wire ack_eq_nxt = snap_ack == nxt_now;
    wire ack_le_nxt = $signed(snap_ack - nxt_now) < 0 || ack_eq_nxt;
    wire outstanding = nxt_now != snap_una;
    wire nxt_fail = (edge_check_syn_reg && !ack_eq_nxt) || (edge_check_ack_reg && !ack_le_nxt);
    wire pass = edge_valid_reg && !nxt_fail;
    wire dup_counted = edge_dup_maybe_reg && outstanding;
    wire fin_acked = edge_fin_acked_maybe_reg && fin_sent_now && ack_eq_nxt;
    wire any_event = edge_event_reg || fin_acked;

    // Pick the nearer right edge and write the results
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
        seg_rcv_nxt   <= pass && edge_rcv_en_reg ? edge_rcv_reg : snap_rcv;
        seg_delivered <= pass && edge_commit_reg ? edge_delivered_reg : 11'd0;
    end

endmodule

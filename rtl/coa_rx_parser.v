// Receive parser

module coa_rx_parser #(
    parameter SESSION_WIDTH = 6,
    parameter RING_WIDTH    = 13
) (
    input wire clk,
    input wire rst,

    // MAC receive
    input  wire [31:0] s_axis_rx_tdata,
    input  wire [ 3:0] s_axis_rx_tkeep,
    input  wire        s_axis_rx_tvalid,
    output wire        s_axis_rx_tready,
    input  wire        s_axis_rx_tlast,
    input  wire        s_axis_rx_tuser,

    // Host receive
    output wire [             31:0] m_axis_host_tdata,
    output wire [              3:0] m_axis_host_tkeep,
    output wire                     m_axis_host_tvalid,
    input  wire                     m_axis_host_tready,
    output wire                     m_axis_host_tlast,
    output wire [SESSION_WIDTH-1:0] m_axis_host_tdest,

    // Configuration
    input wire [47:0] cfg_local_mac,
    input wire [31:0] cfg_local_ip,

    // Lookup key writes
    input wire                     cam_wr_valid,
    input wire [SESSION_WIDTH-1:0] cam_wr_session,
    input wire                     cam_wr_enable,
    input wire [             31:0] cam_wr_remote_ip,
    input wire [             15:0] cam_wr_remote_port,
    input wire [             15:0] cam_wr_local_port,

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [              3:0] st_state,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire [             31:0] st_snd_wnd,
    input  wire [             31:0] st_wl1,
    input  wire [             31:0] st_wl2,
    input  wire [             31:0] st_rcv_nxt,
    input  wire [              1:0] st_dup_count,
    input  wire [             10:0] st_loc_mss,
    input  wire                     st_ws_ok,
    input  wire [              3:0] st_peer_scale,
    input  wire [              3:0] st_rcv_scale,
    input  wire [             15:0] st_rcv_wnd,
    input  wire [             15:0] st_syn_wnd,
    input  wire                     st_fin_sent,
    output wire                     rx_wr_valid,
    output wire [SESSION_WIDTH-1:0] rx_wr_session,
    output wire                     rx_wr_una_en,
    output wire [             31:0] rx_wr_una,
    output wire                     rx_wr_wnd_en,
    output wire [             31:0] rx_wr_wnd,
    output wire [             31:0] rx_wr_wl1,
    output wire [             31:0] rx_wr_wl2,
    output wire                     rx_wr_re_en,
    output wire [             31:0] rx_wr_re,
    output wire                     rx_wr_rcv_nxt_en,
    output wire [             31:0] rx_wr_rcv_nxt,
    output wire                     rx_wr_dup_en,
    output wire [              1:0] rx_wr_dup,
    output wire                     rx_wr_opt_en,
    output wire [             10:0] rx_wr_eff_mss,
    output wire [              3:0] rx_wr_peer_scale,
    output wire                     rx_wr_ws_ok,

    // SND.NXT writes from launch
    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,
    input wire                     nxt_wr_fin,

    // Events, requests and drops
    output wire                     ev_valid,
    output wire [SESSION_WIDTH-1:0] ev_session,
    output wire [              2:0] ev_code,
    output wire                     req_valid,
    output wire [SESSION_WIDTH-1:0] req_session,
    output wire [              2:0] req_type,
    output wire                     req_seq_valid,
    output wire [             31:0] req_seq,
    output wire                     drop_valid,
    output wire [              3:0] drop_reason,
    output wire                     drop_session_valid,
    output wire [SESSION_WIDTH-1:0] drop_session,

    // Segment report
    output wire                     seg_valid,
    output wire [SESSION_WIDTH-1:0] seg_session,
    output wire                     seg_una_en,
    output wire [             31:0] seg_una,
    output wire                     seg_dup,
    output wire                     seg_dup_third,
    output wire                     seg_ack_delay,
    output wire                     seg_ack_full,
    output wire [             31:0] seg_rcv_nxt,
    output wire [             10:0] seg_delivered,
    output wire                     seg_fin
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam [10:0] TCP_OFFSET = 11'd34;
    localparam [10:0] IP_HEADER_BYTES = 11'd20;

    // Accept beats from the second cycle after reset
    reg ready_reg;

    always @(posedge clk) begin
        if (rst) begin
            ready_reg <= 1'b0;
        end else begin
            ready_reg <= 1'b1;
        end
    end

    assign s_axis_rx_tready = ready_reg && !rst;

    wire        beat = s_axis_rx_tvalid && s_axis_rx_tready;

    // Header fields and checks
    wire        lookup_valid;
    wire [31:0] remote_ip;
    wire [15:0] remote_port;
    wire [15:0] local_port;
    wire [10:0] total_len;
    wire [ 3:0] data_offset;
    wire [31:0] seg_seq;
    wire [31:0] seg_ack;
    wire [ 7:0] seg_flags;
    wire [15:0] seg_wnd;
    wire        opt_mss_seen;
    wire [15:0] opt_mss;
    wire        opt_ws_seen;
    wire [ 7:0] opt_ws;
    wire        frame_start;
    wire [ 3:0] frame_reason;

    coa_rx_header u_header (
        .clk          (clk),
        .rst          (rst),
        .s_beat_valid (beat),
        .s_beat_data  (s_axis_rx_tdata),
        .s_beat_keep  (s_axis_rx_tkeep),
        .s_beat_last  (s_axis_rx_tlast),
        .s_beat_user  (s_axis_rx_tuser),
        .cfg_local_mac(cfg_local_mac),
        .cfg_local_ip (cfg_local_ip),
        .lookup_valid (lookup_valid),
        .remote_ip    (remote_ip),
        .remote_port  (remote_port),
        .local_port   (local_port),
        .total_len    (total_len),
        .data_offset  (data_offset),
        .seg_seq      (seg_seq),
        .seg_ack      (seg_ack),
        .seg_flags    (seg_flags),
        .seg_wnd      (seg_wnd),
        .opt_mss_seen (opt_mss_seen),
        .opt_mss      (opt_mss),
        .opt_ws_seen  (opt_ws_seen),
        .opt_ws       (opt_ws),
        .frame_start  (frame_start),
        .frame_reason (frame_reason)
    );

    // Look up the session once the ports are in
    wire cam_valid;
    wire cam_hit;
    wire [SW-1:0] cam_session;

    coa_rx_cam #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_cam (
        .clk               (clk),
        .rst               (rst),
        .wr_valid          (cam_wr_valid),
        .wr_session        (cam_wr_session),
        .wr_enable         (cam_wr_enable),
        .wr_remote_ip      (cam_wr_remote_ip),
        .wr_remote_port    (cam_wr_remote_port),
        .wr_local_port     (cam_wr_local_port),
        .lookup_valid      (lookup_valid),
        .lookup_remote_ip  (remote_ip),
        .lookup_remote_port(remote_port),
        .lookup_local_port (local_port),
        .result_valid      (cam_valid),
        .result_hit        (cam_hit),
        .result_session    (cam_session)
    );

    // Find the first new byte and plan its placement
    reg           front_read_reg;
    reg           front_skip_reg;
    reg           front_test_reg;
    reg           front_plan_reg;
    reg           session_hit_reg;
    reg  [SW-1:0] session_reg;
    reg  [  10:0] payload_len_reg;
    reg  [  10:0] payload_start_reg;
    reg  [  31:0] rcv_nxt_reg;
    reg  [  31:0] skip_reg;
    reg           in_order_reg;
    reg           seq_equal_reg;
    reg  [  10:0] delivered_reg;
    reg  [  10:0] start_pos_reg;
    reg           fit_reg;
    reg           plan_valid_reg;
    reg           plan_enable_reg;
    reg  [   8:0] plan_start_beat_reg;
    reg  [   1:0] plan_shift_reg;
    reg  [   8:0] plan_words_reg;

    wire [  10:0] free_words;
    wire          packet_room;
    wire [  10:0] need_words = (delivered_reg + 11'd3) >> 2;
    wire          words_fit = need_words <= free_words && packet_room;

    always @(posedge clk) begin
        if (rst) begin
            front_read_reg <= 1'b0;
            front_skip_reg <= 1'b0;
            front_test_reg <= 1'b0;
            front_plan_reg <= 1'b0;
            plan_valid_reg <= 1'b0;
        end else begin
            front_read_reg <= cam_valid;
            front_skip_reg <= front_read_reg;
            front_test_reg <= front_skip_reg;
            front_plan_reg <= front_test_reg;
            plan_valid_reg <= front_plan_reg;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            session_hit_reg <= 1'b0;
            session_reg     <= {SW{1'b0}};
        end else if (cam_valid) begin
            session_hit_reg <= cam_hit;
            session_reg     <= cam_session;
        end
    end

    // Mark a session whose key is written from the compare on
    // A close or open in or after the lookup's cycle ends the connection that matched, so the
    // segment must find no session. The two writes ahead of the result are held to compare with it.
    reg key_write_valid_reg;
    reg [SW-1:0] key_write_session_reg;
    reg key_write_early_valid_reg;
    reg [SW-1:0] key_write_early_session_reg;
    reg session_lost_reg;

    wire          result_key_written =
        (key_write_early_valid_reg && key_write_early_session_reg == cam_session) ||
        (key_write_valid_reg && key_write_session_reg == cam_session) ||
        (cam_wr_valid && cam_wr_session == cam_session);
    wire held_key_written = cam_wr_valid && cam_wr_session == session_reg;

    always @(posedge clk) begin
        if (rst) begin
            key_write_valid_reg       <= 1'b0;
            key_write_early_valid_reg <= 1'b0;
            session_lost_reg          <= 1'b0;
        end else begin
            key_write_valid_reg       <= cam_wr_valid;
            key_write_early_valid_reg <= key_write_valid_reg;
            if (cam_valid) begin
                session_lost_reg <= result_key_written;
            end else if (held_key_written) begin
                session_lost_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        key_write_session_reg       <= cam_wr_session;
        key_write_early_session_reg <= key_write_session_reg;
    end

    always @(posedge clk) begin
        if (cam_valid) begin
            payload_start_reg <= TCP_OFFSET + {5'd0, data_offset, 2'b00};
            payload_len_reg   <= total_len - IP_HEADER_BYTES - {5'd0, data_offset, 2'b00};
        end
        if (front_read_reg) begin
            rcv_nxt_reg <= st_rcv_nxt;
        end
        if (front_skip_reg) begin
            skip_reg <= rcv_nxt_reg - seg_seq;
        end
        if (front_test_reg) begin
            in_order_reg  <= skip_reg[31:11] == 21'd0 && skip_reg[10:0] < payload_len_reg;
            seq_equal_reg <= skip_reg == 32'd0;
            delivered_reg <= payload_len_reg - skip_reg[10:0];
            start_pos_reg <= payload_start_reg + skip_reg[10:0];
        end
        if (front_plan_reg) begin
            fit_reg             <= words_fit || !in_order_reg;
            plan_enable_reg     <= words_fit && in_order_reg;
            plan_start_beat_reg <= start_pos_reg[10:2];
            plan_shift_reg      <= start_pos_reg[1:0];
            plan_words_reg      <= need_words[8:0];
        end
    end

    assign st_rd_session = session_reg;

    // Segment processing
    wire          commit_valid;
    wire [SW-1:0] commit_session;
    wire [  10:0] commit_bytes;
    wire [   8:0] commit_words;

    coa_rx_segment #(
        .SESSION_WIDTH(SESSION_WIDTH),
        .RING_WIDTH   (RING_WIDTH)
    ) u_segment (
        .clk               (clk),
        .rst               (rst),
        .start             (frame_start),
        .frame_reason      (frame_reason),
        .lookup_hit        (session_hit_reg),
        .lookup_lost       (session_lost_reg),
        .lookup_session    (session_reg),
        .st_state          (st_state),
        .st_snd_una        (st_snd_una),
        .st_snd_nxt        (st_snd_nxt),
        .st_snd_wnd        (st_snd_wnd),
        .st_wl1            (st_wl1),
        .st_wl2            (st_wl2),
        .st_rcv_nxt        (st_rcv_nxt),
        .st_dup_count      (st_dup_count),
        .st_loc_mss        (st_loc_mss),
        .st_ws_ok          (st_ws_ok),
        .st_peer_scale     (st_peer_scale),
        .st_rcv_scale      (st_rcv_scale),
        .st_rcv_wnd        (st_rcv_wnd),
        .st_syn_wnd        (st_syn_wnd),
        .st_fin_sent       (st_fin_sent),
        .seg_seq           (seg_seq),
        .seg_ack           (seg_ack),
        .seg_wnd           (seg_wnd),
        .seg_flags         (seg_flags),
        .seg_payload       (payload_len_reg),
        .opt_mss_seen      (opt_mss_seen),
        .opt_mss           (opt_mss),
        .opt_ws_seen       (opt_ws_seen),
        .opt_ws            (opt_ws),
        .front_in_order    (in_order_reg),
        .front_seq_equal   (seq_equal_reg),
        .front_delivered   (delivered_reg),
        .front_fit         (fit_reg),
        .nxt_wr_valid      (nxt_wr_valid),
        .nxt_wr_session    (nxt_wr_session),
        .nxt_wr_value      (nxt_wr_value),
        .nxt_wr_fin        (nxt_wr_fin),
        .rx_wr_valid       (rx_wr_valid),
        .rx_wr_session     (rx_wr_session),
        .rx_wr_una_en      (rx_wr_una_en),
        .rx_wr_una         (rx_wr_una),
        .rx_wr_wnd_en      (rx_wr_wnd_en),
        .rx_wr_wnd         (rx_wr_wnd),
        .rx_wr_wl1         (rx_wr_wl1),
        .rx_wr_wl2         (rx_wr_wl2),
        .rx_wr_re_en       (rx_wr_re_en),
        .rx_wr_re          (rx_wr_re),
        .rx_wr_rcv_nxt_en  (rx_wr_rcv_nxt_en),
        .rx_wr_rcv_nxt     (rx_wr_rcv_nxt),
        .rx_wr_dup_en      (rx_wr_dup_en),
        .rx_wr_dup         (rx_wr_dup),
        .rx_wr_opt_en      (rx_wr_opt_en),
        .rx_wr_eff_mss     (rx_wr_eff_mss),
        .rx_wr_peer_scale  (rx_wr_peer_scale),
        .rx_wr_ws_ok       (rx_wr_ws_ok),
        .ev_valid          (ev_valid),
        .ev_session        (ev_session),
        .ev_code           (ev_code),
        .req_valid         (req_valid),
        .req_session       (req_session),
        .req_type          (req_type),
        .req_seq_valid     (req_seq_valid),
        .req_seq           (req_seq),
        .drop_valid        (drop_valid),
        .drop_reason       (drop_reason),
        .drop_session_valid(drop_session_valid),
        .drop_session      (drop_session),
        .seg_valid         (seg_valid),
        .seg_session       (seg_session),
        .seg_una_en        (seg_una_en),
        .seg_una           (seg_una),
        .seg_dup           (seg_dup),
        .seg_dup_third     (seg_dup_third),
        .seg_ack_delay     (seg_ack_delay),
        .seg_ack_full      (seg_ack_full),
        .seg_rcv_nxt       (seg_rcv_nxt),
        .seg_delivered     (seg_delivered),
        .seg_fin           (seg_fin),
        .commit_valid      (commit_valid),
        .commit_session    (commit_session),
        .commit_bytes      (commit_bytes),
        .commit_words      (commit_words)
    );

    // Payload FIFO
    // The FIFO writes a frame's last word 6 cycles after its last beat, ahead of the commit at 11.
    coa_rx_fifo #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_fifo (
        .clk               (clk),
        .rst               (rst),
        .s_beat_valid      (beat),
        .s_beat_data       (s_axis_rx_tdata),
        .s_beat_last       (s_axis_rx_tlast),
        .plan_valid        (plan_valid_reg),
        .plan_enable       (plan_enable_reg),
        .plan_start_beat   (plan_start_beat_reg),
        .plan_shift        (plan_shift_reg),
        .plan_words        (plan_words_reg),
        .commit_valid      (commit_valid),
        .commit_session    (commit_session),
        .commit_bytes      (commit_bytes),
        .commit_words      (commit_words),
        .free_words        (free_words),
        .packet_room       (packet_room),
        .m_axis_host_tdata (m_axis_host_tdata),
        .m_axis_host_tkeep (m_axis_host_tkeep),
        .m_axis_host_tvalid(m_axis_host_tvalid),
        .m_axis_host_tready(m_axis_host_tready),
        .m_axis_host_tlast (m_axis_host_tlast),
        .m_axis_host_tdest (m_axis_host_tdest)
    );

endmodule

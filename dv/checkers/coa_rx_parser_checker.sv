// Receive parser checker

module coa_rx_parser_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // MAC receive
    input wire s_axis_rx_tvalid,
    input wire s_axis_rx_tready,
    input wire s_axis_rx_tlast,

    // Host stream
    input wire [             31:0] m_axis_host_tdata,
    input wire [              3:0] m_axis_host_tkeep,
    input wire                     m_axis_host_tvalid,
    input wire                     m_axis_host_tready,
    input wire                     m_axis_host_tlast,
    input wire [SESSION_WIDTH-1:0] m_axis_host_tdest,

    // Session lookup and key writes
    input wire                     lookup_valid,
    input wire                     cam_valid,
    input wire                     cam_hit,
    input wire [SESSION_WIDTH-1:0] cam_session,
    input wire                     cam_wr_valid,
    input wire [SESSION_WIDTH-1:0] cam_wr_session,
    input wire [              3:0] frame_reason,

    // Segment results
    input wire rx_wr_valid,
    input wire rx_wr_una_en,
    input wire rx_wr_wnd_en,
    input wire rx_wr_re_en,
    input wire rx_wr_rcv_nxt_en,
    input wire rx_wr_dup_en,
    input wire rx_wr_opt_en,
    input wire req_valid,
    input wire drop_valid,
    input wire [3:0] drop_reason,
    input wire drop_session_valid,
    input wire [SESSION_WIDTH-1:0] drop_session,
    input wire ev_valid,
    input wire segment_start,
    input wire [SESSION_WIDTH-1:0] rx_wr_session,
    input wire [             31:0] rx_wr_una,
    input wire [             31:0] rx_wr_rcv_nxt,

    // Segment report
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_una_en,
    input wire [             31:0] seg_una,
    input wire                     seg_dup,
    input wire                     seg_dup_third,
    input wire                     seg_ack_delay,
    input wire                     seg_ack_full,
    input wire [             31:0] seg_rcv_nxt,
    input wire [             10:0] seg_delivered,

    // Payload FIFO internals
    input wire        fifo_wr_en,
    input wire [ 9:0] fifo_wr_addr,
    input wire        fifo_rd_en,
    input wire [10:0] fifo_commit_ptr,
    input wire [10:0] fifo_free_ptr,
    input wire [10:0] fifo_rd_ptr,
    input wire [ 8:0] fifo_words_done,
    input wire        fifo_active,
    input wire [ 5:0] fifo_packet_count,
    input wire [ 1:0] fifo_out_count,
    input wire        fifo_inflight,
    input wire        commit_valid,
    input wire [ 8:0] commit_words,
    input wire [10:0] commit_bytes,
    input wire [ 5:0] fifo_held_count
);

    `include "coa_defs.vh"

    // Ready low in reset and in the cycle after it
    reg rst_past_reg;

    always @(posedge clk) begin
        rst_past_reg <= rst;
    end

    assert property (@(posedge clk) (rst || rst_past_reg) |-> !s_axis_rx_tready);
    assert property (@(posedge clk) disable iff (rst) !rst_past_reg |-> s_axis_rx_tready);

    // Count the cycles since reset, so that no look back reaches into a reset
    reg [2:0] since_reset_reg;

    always @(posedge clk) begin
        if (rst) since_reset_reg <= 3'd0;
        else if (since_reset_reg != 3'd7) since_reset_reg <= since_reset_reg + 3'd1;
    end

    // Host stream holds while stalled
    assert property (@(posedge clk) disable iff (rst)
        m_axis_host_tvalid && !m_axis_host_tready |=> m_axis_host_tvalid &&
        $stable(
        m_axis_host_tdata
    ) && $stable(
        m_axis_host_tkeep
    ) && $stable(
        m_axis_host_tlast
    ) && $stable(
        m_axis_host_tdest
    ));

    // No gap inside a host packet
    assert property (@(posedge clk) disable iff (rst)
        m_axis_host_tvalid && m_axis_host_tready && !m_axis_host_tlast |=> m_axis_host_tvalid);

    // Only the last beat is partial, lanes from 0
    assert property (@(posedge clk) disable iff (rst)
        m_axis_host_tvalid && !m_axis_host_tlast |-> m_axis_host_tkeep == 4'b1111);
    assert property (@(posedge clk) disable iff (rst)
        m_axis_host_tvalid |-> m_axis_host_tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

    // Keep the FIFO within its words and entries
    wire [10:0] used_words = fifo_commit_ptr - fifo_free_ptr;
    wire [10:0] write_span = fifo_commit_ptr + {2'd0, fifo_words_done} - fifo_free_ptr;

    assert property (@(posedge clk) disable iff (rst) used_words <= 11'd1024);
    assert property (@(posedge clk) disable iff (rst) fifo_wr_en |-> write_span < 11'd1024);
    assert property (@(posedge clk) disable iff (rst)
        fifo_wr_en |-> fifo_wr_addr == write_span[9:0] + fifo_free_ptr[9:0]);
    assert property (@(posedge clk) disable iff (rst) fifo_rd_en |-> fifo_rd_ptr != fifo_commit_ptr);
    assert property (@(posedge clk) disable iff (rst)
        (fifo_commit_ptr - fifo_rd_ptr) <= used_words);
    assert property (@(posedge clk) disable iff (rst) fifo_packet_count <= 6'd32);
    assert property (@(posedge clk) disable iff (rst) fifo_held_count <= 6'd32);
    assert property (@(posedge clk) disable iff (rst) fifo_packet_count <= fifo_held_count);
    assert property (@(posedge clk) disable iff (rst)
        {1'b0, fifo_out_count} + {2'd0, fifo_inflight} <= 3'd3);

    // Commit a packet only after all of its words are written
    assert property (@(posedge clk) disable iff (rst)
        commit_valid |-> !fifo_active && fifo_words_done == commit_words && !fifo_wr_en);

    // Answer every lookup two cycles later and never without one, none before a reset
    assert property (@(posedge clk) disable iff (rst) lookup_valid |-> ##2 cam_valid);
    assert property (@(posedge clk) disable iff (rst)
        cam_valid |-> since_reset_reg >= 3'd2 && $past(lookup_valid, 2));

    // Enable table fields only with a table write
    assert property (@(posedge clk) disable iff (rst) rx_wr_una_en |-> rx_wr_valid);
    assert property (@(posedge clk) disable iff (rst) rx_wr_wnd_en |-> rx_wr_valid);
    assert property (@(posedge clk) disable iff (rst) rx_wr_re_en |-> rx_wr_valid);
    assert property (@(posedge clk) disable iff (rst) rx_wr_rcv_nxt_en |-> rx_wr_valid);
    assert property (@(posedge clk) disable iff (rst) rx_wr_dup_en |-> rx_wr_valid);
    assert property (@(posedge clk) disable iff (rst) rx_wr_opt_en |-> rx_wr_valid);

    // Allow one write, request and drop per segment, and two events
    integer frames_ended;
    integer segments_started;
    integer writes_seen;
    integer requests_seen;
    integer drops_seen;
    integer events_seen;

    always @(posedge clk) begin
        if (rst) begin
            frames_ended     <= 0;
            segments_started <= 0;
            writes_seen      <= 0;
            requests_seen    <= 0;
            drops_seen       <= 0;
            events_seen      <= 0;
        end else begin
            if (s_axis_rx_tvalid && s_axis_rx_tready && s_axis_rx_tlast) begin
                frames_ended <= frames_ended + 1;
            end
            if (segment_start) begin
                segments_started <= segments_started + 1;
            end
            if (rx_wr_valid) begin
                writes_seen <= writes_seen + 1;
            end
            if (req_valid) begin
                requests_seen <= requests_seen + 1;
            end
            if (drop_valid) begin
                drops_seen <= drops_seen + 1;
            end
            if (ev_valid) begin
                events_seen <= events_seen + 1;
            end
        end
    end

    assert property (@(posedge clk) disable iff (rst) segments_started <= frames_ended);
    assert property (@(posedge clk) disable iff (rst) writes_seen <= segments_started);
    assert property (@(posedge clk) disable iff (rst) requests_seen <= segments_started);
    assert property (@(posedge clk) disable iff (rst) drops_seen <= segments_started);
    assert property (@(posedge clk) disable iff (rst) events_seen <= 2 * segments_started);

    // Keep last beats 15 cycles apart, as the MAC receive rule does
    // The segment rules hold one segment's fields until its write-back, and a closer start would
    // overwrite them.
    wire rx_last = s_axis_rx_tvalid && s_axis_rx_tready && s_axis_rx_tlast;

    assert property (@(posedge clk) disable iff (rst) rx_last |=> !rx_last [* 14])
    else $error("coa_rx_parser: last beats of two frames less than 15 cycles apart");

    // Finish every segment 11 cycles after its last beat, a taken FIN event one cycle later
    // A frame cut by a reset finishes nothing after it, so each look back stays clear of a reset.
    wire after_5 = since_reset_reg >= 3'd5;
    wire after_6 = since_reset_reg >= 3'd6;
    wire after_7 = since_reset_reg == 3'd7;

    assert property (@(posedge clk) disable iff (rst) segment_start |-> after_5 && $past(rx_last, 5));
    assert property (@(posedge clk) disable iff (rst) rx_wr_valid |-> after_6 && $past(segment_start, 6));
    assert property (@(posedge clk) disable iff (rst) req_valid |-> after_6 && $past(segment_start, 6));
    assert property (@(posedge clk) disable iff (rst) drop_valid |-> after_6 && $past(segment_start, 6));
    assert property (@(posedge clk) disable iff (rst)
        ev_valid |-> (after_6 && $past(segment_start, 6)) || (after_7 && $past(segment_start, 7)));

    // Report every segment with its table write
    assert property (@(posedge clk) disable iff (rst) seg_valid |-> after_6 && $past(segment_start, 6));
    assert property (@(posedge clk) disable iff (rst)
        rx_wr_valid |-> seg_valid && seg_session == rx_wr_session);
    assert property (@(posedge clk) disable iff (rst) commit_valid |-> seg_valid);
    assert property (@(posedge clk) disable iff (rst) seg_valid |-> seg_una_en == rx_wr_una_en);
    assert property (@(posedge clk) disable iff (rst) seg_una_en |-> seg_una == rx_wr_una);
    assert property (@(posedge clk) disable iff (rst)
        rx_wr_rcv_nxt_en |-> seg_rcv_nxt == rx_wr_rcv_nxt);
    assert property (@(posedge clk) disable iff (rst) seg_dup |-> seg_valid && rx_wr_dup_en);
    assert property (@(posedge clk) disable iff (rst) seg_dup_third |-> seg_dup);
    assert property (@(posedge clk) disable iff (rst)
        seg_valid |-> (seg_delivered != 11'd0) == commit_valid);
    assert property (@(posedge clk) disable iff (rst) commit_valid |-> commit_bytes == seg_delivered);

    // Delay the ACK only for delivered data, and never also request one
    assert property (@(posedge clk) disable iff (rst)
        seg_ack_delay |-> seg_valid && rx_wr_rcv_nxt_en && seg_delivered != 11'd0);
    assert property (@(posedge clk) disable iff (rst) seg_ack_delay |-> !req_valid);
    assert property (@(posedge clk) disable iff (rst) seg_ack_full |-> seg_ack_delay);

    // A valid segment is at least 14 beats, so its writes are that far apart
    assert property (@(posedge clk) disable iff (rst) rx_wr_valid |=> !rx_wr_valid [* 13]);
    assert property (@(posedge clk) disable iff (rst) req_valid |=> !req_valid [* 13]);

    // Collect the sessions whose keys are written from the lookup to the start
    localparam SESSIONS = 1 << SESSION_WIDTH;

    reg  [     SESSIONS-1:0] keys_written_reg;
    reg                      lookup_open_reg;
    reg                      found_hit_reg;
    reg  [SESSION_WIDTH-1:0] found_session_reg;
    reg  [              6:0] lost_after_start_reg;
    reg  [SESSION_WIDTH-1:0] lost_session_reg;

    wire [     SESSIONS-1:0] key_write = cam_wr_valid ? {{(SESSIONS - 1) {1'b0}}, 1'b1} << cam_wr_session :
        {SESSIONS{1'b0}};
    wire                     session_lost = segment_start && lookup_open_reg && found_hit_reg &&
        keys_written_reg[found_session_reg] && frame_reason == 4'd0;

    always @(posedge clk) begin
        if (lookup_valid) begin
            keys_written_reg <= key_write;
        end else begin
            keys_written_reg <= keys_written_reg | key_write;
        end
        if (cam_valid) begin
            found_hit_reg     <= cam_hit;
            found_session_reg <= cam_session;
        end
        if (segment_start) begin
            lost_session_reg <= found_session_reg;
        end
        if (rst) begin
            lookup_open_reg      <= 1'b0;
            lost_after_start_reg <= 7'd0;
        end else begin
            lookup_open_reg      <= lookup_valid || (lookup_open_reg && !segment_start);
            lost_after_start_reg <= {lost_after_start_reg[5:0], session_lost};
        end
    end

    // Drop a segment whose session was closed or opened after its lookup, with no other result
    wire lost_result = lost_after_start_reg[5];

    assert property (@(posedge clk) disable iff (rst)
        lost_result |-> drop_valid && drop_reason == DROP_NO_SESSION && drop_session_valid &&
            drop_session == lost_session_reg)
    else $error("coa_rx_parser: segment of a session written after its lookup not dropped as DROP_NO_SESSION");

    assert property (@(posedge clk) disable iff (rst)
        lost_result |-> !rx_wr_valid && !req_valid && !seg_valid && !commit_valid && !ev_valid)
    else $error("coa_rx_parser: segment of a session written after its lookup has a result");

    assert property (@(posedge clk) disable iff (rst) lost_after_start_reg[6] |-> !ev_valid)
    else $error("coa_rx_parser: segment of a session written after its lookup has an event");

endmodule

bind coa_rx_parser coa_rx_parser_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk               (clk),
    .rst               (rst),
    .s_axis_rx_tvalid  (s_axis_rx_tvalid),
    .s_axis_rx_tready  (s_axis_rx_tready),
    .s_axis_rx_tlast   (s_axis_rx_tlast),
    .m_axis_host_tdata (m_axis_host_tdata),
    .m_axis_host_tkeep (m_axis_host_tkeep),
    .m_axis_host_tvalid(m_axis_host_tvalid),
    .m_axis_host_tready(m_axis_host_tready),
    .m_axis_host_tlast (m_axis_host_tlast),
    .m_axis_host_tdest (m_axis_host_tdest),
    .lookup_valid      (lookup_valid),
    .cam_valid         (cam_valid),
    .cam_hit           (cam_hit),
    .cam_session       (cam_session),
    .cam_wr_valid      (cam_wr_valid),
    .cam_wr_session    (cam_wr_session),
    .frame_reason      (frame_reason),
    .rx_wr_valid       (rx_wr_valid),
    .rx_wr_una_en      (rx_wr_una_en),
    .rx_wr_wnd_en      (rx_wr_wnd_en),
    .rx_wr_re_en       (rx_wr_re_en),
    .rx_wr_rcv_nxt_en  (rx_wr_rcv_nxt_en),
    .rx_wr_dup_en      (rx_wr_dup_en),
    .rx_wr_opt_en      (rx_wr_opt_en),
    .req_valid         (req_valid),
    .drop_valid        (drop_valid),
    .drop_reason       (drop_reason),
    .drop_session_valid(drop_session_valid),
    .drop_session      (drop_session),
    .ev_valid          (ev_valid),
    .segment_start     (frame_start),
    .rx_wr_session     (rx_wr_session),
    .rx_wr_una         (rx_wr_una),
    .rx_wr_rcv_nxt     (rx_wr_rcv_nxt),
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
    .fifo_wr_en        (u_fifo.wr_en),
    .fifo_wr_addr      (u_fifo.wr_addr),
    .fifo_rd_en        (u_fifo.rd_en),
    .fifo_commit_ptr   (u_fifo.commit_ptr_reg),
    .fifo_free_ptr     (u_fifo.free_ptr_reg),
    .fifo_rd_ptr       (u_fifo.rd_ptr_reg),
    .fifo_words_done   (u_fifo.words_done_reg),
    .fifo_active       (u_fifo.active_reg),
    .fifo_packet_count (u_fifo.packet_count_reg),
    .fifo_out_count    (u_fifo.out_count_reg),
    .fifo_inflight     (u_fifo.inflight_reg),
    .commit_valid      (u_fifo.commit_valid),
    .commit_words      (u_fifo.commit_words),
    .commit_bytes      (u_fifo.commit_bytes),
    .fifo_held_count   (u_fifo.held_count_reg)
);

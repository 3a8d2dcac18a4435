// Transmit arbiter checker

module coa_tx_arbiter_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // MAC stream
    input wire [31:0] m_axis_tx_tdata,
    input wire [ 3:0] m_axis_tx_tkeep,
    input wire        m_axis_tx_tvalid,
    input wire        m_axis_tx_tready,
    input wire        m_axis_tx_tlast,
    input wire        m_axis_tx_tuser,

    // Sources
    input wire        s_order_tvalid,
    input wire        s_order_tready,
    input wire        s_rtx_tvalid,
    input wire        s_rtx_tready,
    input wire        s_rtx_tlast,
    input wire        s_rtx_tuser,
    input wire [31:0] s_rtx_tdata,
    input wire        order_wait,

    // Background requests and reports
    input wire       tmr_req_valid,
    input wire [2:0] tmr_req_type,
    input wire       rtx_req_valid,
    input wire [2:0] rtx_req_type,
    input wire       ack_sent_valid,

    // Header reads
    input wire                     m_hdr_rd_en,
    input wire [SESSION_WIDTH+3:0] m_hdr_rd_addr,
    input wire                     m_hdr_rd_grant,

    // Internal state
    input wire [                   1:0] select_reg,
    input wire                          frame_open_reg,
    input wire                          line_boundary,
    input wire                          send_active_reg,
    input wire [                   3:0] load_index_reg,
    input wire                          out_valid_reg,
    input wire                          out_last_reg,
    input wire                          frame_ready,
    input wire                          build_idle,
    input wire [     SESSION_WIDTH-1:0] build_session,
    input wire [     SESSION_WIDTH-1:0] send_session,
    input wire [(1<<SESSION_WIDTH)-1:0] pending,
    input wire [(1<<SESSION_WIDTH)-1:0] req_ack_reg,
    input wire [(1<<SESSION_WIDTH)-1:0] req_probe_reg,

    // Stream beats for the proof properties
    input wire [31:0] s_order_tdata,
    input wire [ 3:0] s_order_tkeep,
    input wire        s_order_tlast,
    input wire        s_order_tuser,
    input wire [ 3:0] s_rtx_tkeep
);

    `include "coa_defs.vh"

    localparam [1:0] SELECT_ORDER = 2'd0;
    localparam [1:0] SELECT_CTRL = 2'd1;
    localparam [1:0] SELECT_RTX = 2'd2;

    // Take only the request types each background source may send
    tmr_request_type :
    assert property (@(posedge clk) disable iff (rst)
        tmr_req_valid |-> tmr_req_type == REQUEST_ACK || tmr_req_type == REQUEST_PROBE
        || tmr_req_type == REQUEST_KEEPALIVE);
    rtx_request_type :
    assert property (@(posedge clk) disable iff (rst)
        rtx_req_valid |-> rtx_req_type == REQUEST_SYN || rtx_req_type == REQUEST_FIN);

    // Offer whole retransmitted frames and hold each beat
    rtx_valid_held :
    assert property (@(posedge clk) disable iff (rst)
        s_rtx_tvalid && !s_rtx_tready |=> s_rtx_tvalid && $stable(
        {s_rtx_tdata, s_rtx_tlast, s_rtx_tuser}
    ));
    rtx_no_gap :
    assert property (@(posedge clk) disable iff (rst)
        s_rtx_tvalid && s_rtx_tready && !s_rtx_tlast |=> s_rtx_tvalid);

    // Pass a poisoned resend on to the MAC
    rtx_user_last :
    assert property (@(posedge clk) disable iff (rst) s_rtx_tvalid && s_rtx_tuser |-> s_rtx_tlast);
    rtx_user_passed :
    assert property (@(posedge clk) disable iff (rst)
        s_rtx_tvalid && s_rtx_tready |-> m_axis_tx_tuser == s_rtx_tuser);

    // Keep retransmissions below a ready control frame
    rtx_below_control :
    assert property (@(posedge clk) disable iff (rst)
        line_boundary && frame_ready && !order_wait |=> select_reg == SELECT_CTRL);

    // Keep the ACK class bit with every pending probe
    probe_in_ack_class :
    assert property (@(posedge clk) disable iff (rst) (req_probe_reg & ~req_ack_reg) == 0);

    // Keep a session pending while its frame is built or sent
    pending_while_built :
    assert property (@(posedge clk) disable iff (rst) !build_idle |-> pending[build_session]);
    pending_while_sent :
    assert property (@(posedge clk) disable iff (rst) out_valid_reg |-> pending[send_session]);

    // Report an acknowledgment only after a control frame's first beat
    ack_report_after_start :
    assert property (@(posedge clk) disable iff (rst) ack_sent_valid |-> $past(
        m_axis_tx_tvalid && m_axis_tx_tready && select_reg == SELECT_CTRL && load_index_reg == 4'd1
    ));

    // Hold a beat until the MAC takes it
    tx_valid_held :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid);
    tx_beat_stable :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && !m_axis_tx_tready |=> $stable(
        {m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, m_axis_tx_tuser}
    ));

    // Keep tvalid up inside a frame
    tx_no_gap :
    assert property (@(posedge clk) disable iff (rst) frame_open_reg |-> m_axis_tx_tvalid);

    // Allow tuser and a partial beat only at the end
    tx_user_on_last :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && m_axis_tx_tuser |-> m_axis_tx_tlast);
    tx_keep_full :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && !m_axis_tx_tlast |-> m_axis_tx_tkeep == 4'b1111);
    tx_keep_contiguous :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && m_axis_tx_tlast |-> m_axis_tx_tkeep == 4'b0001
        || m_axis_tx_tkeep == 4'b0011 || m_axis_tx_tkeep == 4'b0111 || m_axis_tx_tkeep == 4'b1111);

    // Switch sources only between frames
    select_at_boundary :
    assert property (@(posedge clk) disable iff (rst) !line_boundary |=> $stable(select_reg));

    // Start no background frame while an order waits
    background_after_quiet :
    assert property (@(posedge clk) disable iff (rst)
        order_wait && line_boundary |=> select_reg == SELECT_ORDER);

    // Follow a frame with a waiting order at once
    order_follows :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tlast && order_wait
        |=> select_reg == SELECT_ORDER);

    // Give each beat to the selected source only
    ready_to_one_source :
    assert property (@(posedge clk) disable iff (rst) !(s_order_tready && s_rtx_tready));

    // Send control beats only from a started frame
    ctrl_from_started :
    assert property (@(posedge clk) disable iff (rst)
        out_valid_reg && !out_last_reg |-> send_active_reg);

    // Read ahead only into words already sent
    read_behind_send :
    assert property (@(posedge clk) disable iff (rst)
        m_hdr_rd_en && send_active_reg |-> m_hdr_rd_addr[3:0] < load_index_reg);

    // Hold header reads until granted
    hdr_request_held :
    assert property (@(posedge clk) disable iff (rst)
        m_hdr_rd_en && !m_hdr_rd_grant |=> m_hdr_rd_en && $stable(
        m_hdr_rd_addr
    ));

    // Stay quiet through reset
    quiet_after_reset :
    assert property (@(posedge clk) rst |=> !m_hdr_rd_en && !out_valid_reg && !frame_open_reg);

    // Observe both sources in use
    cover_order_after_frame :
    cover property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tlast && order_wait);
    cover_rtx :
    cover property (@(posedge clk) disable iff (rst) s_rtx_tvalid && s_rtx_tready);
    cover_order :
    cover property (@(posedge clk) disable iff (rst) s_order_tvalid && s_order_tready);
    cover_ack_report :
    cover property (@(posedge clk) disable iff (rst) ack_sent_valid);
    cover_probe_with_ack :
    cover property (@(posedge clk) disable iff (rst) (req_probe_reg & req_ack_reg) != 0);

    // Concurrent forms of the proof properties

    // Note the source of the frame on the line at its first transfer
    localparam [1:0] SOURCE_ORDER = 2'd0;
    localparam [1:0] SOURCE_CTRL = 2'd1;
    localparam [1:0] SOURCE_RTX = 2'd2;
    wire line_transfer = m_axis_tx_tvalid && m_axis_tx_tready;
    wire [38:0] line_beat = {m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, m_axis_tx_tuser,
        m_axis_tx_tvalid};
    wire [38:0] order_beat = {s_order_tdata, s_order_tkeep, s_order_tlast, s_order_tuser,
        s_order_tvalid};
    wire [38:0] rtx_beat = {s_rtx_tdata, s_rtx_tkeep, s_rtx_tlast, s_rtx_tuser, s_rtx_tvalid};
    reg line_open_reg;
    reg [1:0] source_reg;

    always @(posedge clk) begin
        if (rst) line_open_reg <= 1'b0;
        else if (line_transfer) line_open_reg <= !m_axis_tx_tlast;
        if (line_transfer && !line_open_reg) begin
            source_reg <= s_order_tready ? SOURCE_ORDER : s_rtx_tready ? SOURCE_RTX : SOURCE_CTRL;
        end
    end

    wire tracked_boundary = line_transfer ? m_axis_tx_tlast : !line_open_reg && !m_axis_tx_tvalid;

    // Give the line to one source for a whole frame
    order_owns_line :
    assert property (@(posedge clk) disable iff (rst)
        line_open_reg && source_reg == SOURCE_ORDER
        |-> s_order_tready == m_axis_tx_tready && !s_rtx_tready && line_beat == order_beat);
    rtx_owns_line :
    assert property (@(posedge clk) disable iff (rst)
        line_open_reg && source_reg == SOURCE_RTX
        |-> s_rtx_tready == m_axis_tx_tready && !s_order_tready && line_beat == rtx_beat);
    ctrl_owns_line :
    assert property (@(posedge clk) disable iff (rst)
        line_open_reg && source_reg == SOURCE_CTRL |-> !s_order_tready && !s_rtx_tready);

    // Pass a waiting order straight to the line from the cycle after a frame ends
    order_next :
    assert property (@(posedge clk) disable iff (rst)
        order_wait && tracked_boundary
        |=> s_order_tready == m_axis_tx_tready && line_beat == order_beat);

endmodule

bind coa_tx_arbiter coa_tx_arbiter_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk             (clk),
    .rst             (rst),
    .m_axis_tx_tdata (m_axis_tx_tdata),
    .m_axis_tx_tkeep (m_axis_tx_tkeep),
    .m_axis_tx_tvalid(m_axis_tx_tvalid),
    .m_axis_tx_tready(m_axis_tx_tready),
    .m_axis_tx_tlast (m_axis_tx_tlast),
    .m_axis_tx_tuser (m_axis_tx_tuser),
    .s_order_tvalid  (s_order_tvalid),
    .s_order_tready  (s_order_tready),
    .s_rtx_tvalid    (s_rtx_tvalid),
    .s_rtx_tready    (s_rtx_tready),
    .s_rtx_tlast     (s_rtx_tlast),
    .s_rtx_tuser     (s_rtx_tuser),
    .s_rtx_tdata     (s_rtx_tdata),
    .order_wait      (order_wait),
    .tmr_req_valid   (tmr_req_valid),
    .tmr_req_type    (tmr_req_type),
    .rtx_req_valid   (rtx_req_valid),
    .rtx_req_type    (rtx_req_type),
    .ack_sent_valid  (ack_sent_valid),
    .m_hdr_rd_en     (m_hdr_rd_en),
    .m_hdr_rd_addr   (m_hdr_rd_addr),
    .m_hdr_rd_grant  (m_hdr_rd_grant),
    .select_reg      (select_reg),
    .frame_open_reg  (frame_open_reg),
    .line_boundary   (line_boundary),
    .send_active_reg (u_ctrl_frame.send_active_reg),
    .load_index_reg  (u_ctrl_frame.load_index_reg),
    .out_valid_reg   (u_ctrl_frame.out_valid_reg),
    .out_last_reg    (u_ctrl_frame.out_last_reg),
    .frame_ready     (u_ctrl_frame.frame_ready),
    .build_idle      (u_ctrl_frame.idle),
    .build_session   (u_ctrl_frame.build_session_reg),
    .send_session    (u_ctrl_frame.send_session_reg),
    .pending         (pending),
    .req_ack_reg     (req_ack_reg),
    .req_probe_reg   (req_probe_reg),
    .s_order_tdata   (s_order_tdata),
    .s_order_tkeep   (s_order_tkeep),
    .s_order_tlast   (s_order_tlast),
    .s_order_tuser   (s_order_tuser),
    .s_rtx_tkeep     (s_rtx_tkeep)
);

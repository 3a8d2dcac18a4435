// Transmit arbiter proof harness

module coa_tx_arbiter_formal #(
    parameter SESSION_WIDTH = 1
) (
    input wire clk,
    input wire rst,

    input wire [31:0] s_order_tdata,
    input wire [ 3:0] s_order_tkeep,
    input wire        s_order_tvalid,
    input wire        s_order_tlast,
    input wire        s_order_tuser,
    input wire        order_wait,
    input wire        order_checked,

    input wire [31:0] s_rtx_tdata,
    input wire [ 3:0] s_rtx_tkeep,
    input wire        s_rtx_tvalid,
    input wire        s_rtx_tlast,
    input wire        s_rtx_tuser,

    input wire m_axis_tx_tready,

    input wire                     ctl_req_valid,
    input wire [SESSION_WIDTH-1:0] ctl_req_session,
    input wire [              2:0] ctl_req_type,
    input wire                     rx_req_valid,
    input wire [SESSION_WIDTH-1:0] rx_req_session,
    input wire [              2:0] rx_req_type,
    input wire                     rx_req_seq_valid,
    input wire [             31:0] rx_req_seq,
    input wire                     tmr_req_valid,
    input wire [SESSION_WIDTH-1:0] tmr_req_session,
    input wire [              2:0] tmr_req_type,
    input wire                     rtx_req_valid,
    input wire [SESSION_WIDTH-1:0] rtx_req_session,
    input wire [              2:0] rtx_req_type,
    input wire                     reset_valid,
    input wire [SESSION_WIDTH-1:0] reset_session,

    input wire [31:0] st_snd_una,
    input wire [31:0] st_snd_nxt,
    input wire [31:0] st_rcv_nxt,
    input wire [10:0] st_loc_mss,
    input wire [ 3:0] st_rcv_scale,
    input wire        st_ws_ok,
    input wire [15:0] st_rcv_wnd,
    input wire [15:0] st_syn_wnd,
    input wire [15:0] st_ip_sum,
    input wire [15:0] st_tcp_sum,

    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,

    input wire        m_hdr_rd_grant,
    input wire [31:0] m_hdr_rd_data,
    input wire [10:0] cfg_bg_cap
);

    `include "coa_defs.vh"

    wire s_order_tready;
    wire s_rtx_tready;
    wire [31:0] m_axis_tx_tdata;
    wire [3:0] m_axis_tx_tkeep;
    wire m_axis_tx_tvalid;
    wire m_axis_tx_tlast;
    wire m_axis_tx_tuser;

    coa_tx_arbiter #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) dut (
        .clk             (clk),
        .rst             (rst),
        .s_order_tdata   (s_order_tdata),
        .s_order_tkeep   (s_order_tkeep),
        .s_order_tvalid  (s_order_tvalid),
        .s_order_tready  (s_order_tready),
        .s_order_tlast   (s_order_tlast),
        .s_order_tuser   (s_order_tuser),
        .order_wait      (order_wait),
        .order_checked   (order_checked),
        .s_rtx_tdata     (s_rtx_tdata),
        .s_rtx_tkeep     (s_rtx_tkeep),
        .s_rtx_tvalid    (s_rtx_tvalid),
        .s_rtx_tready    (s_rtx_tready),
        .s_rtx_tlast     (s_rtx_tlast),
        .s_rtx_tuser     (s_rtx_tuser),
        .m_axis_tx_tdata (m_axis_tx_tdata),
        .m_axis_tx_tkeep (m_axis_tx_tkeep),
        .m_axis_tx_tvalid(m_axis_tx_tvalid),
        .m_axis_tx_tready(m_axis_tx_tready),
        .m_axis_tx_tlast (m_axis_tx_tlast),
        .m_axis_tx_tuser (m_axis_tx_tuser),
        .ctl_req_valid   (ctl_req_valid),
        .ctl_req_session (ctl_req_session),
        .ctl_req_type    (ctl_req_type),
        .rx_req_valid    (rx_req_valid),
        .rx_req_session  (rx_req_session),
        .rx_req_type     (rx_req_type),
        .rx_req_seq_valid(rx_req_seq_valid),
        .rx_req_seq      (rx_req_seq),
        .tmr_req_valid   (tmr_req_valid),
        .tmr_req_session (tmr_req_session),
        .tmr_req_type    (tmr_req_type),
        .rtx_req_valid   (rtx_req_valid),
        .rtx_req_session (rtx_req_session),
        .rtx_req_type    (rtx_req_type),
        .reset_valid     (reset_valid),
        .reset_session   (reset_session),
        .pending         (),
        .ack_sent_valid  (),
        .ack_sent_session(),
        .ack_sent_value  (),
        .st_rd_session   (),
        .st_snd_una      (st_snd_una),
        .st_snd_nxt      (st_snd_nxt),
        .st_rcv_nxt      (st_rcv_nxt),
        .st_loc_mss      (st_loc_mss),
        .st_rcv_scale    (st_rcv_scale),
        .st_ws_ok        (st_ws_ok),
        .st_rcv_wnd      (st_rcv_wnd),
        .st_syn_wnd      (st_syn_wnd),
        .st_ip_sum       (st_ip_sum),
        .st_tcp_sum      (st_tcp_sum),
        .nxt_wr_valid    (nxt_wr_valid),
        .nxt_wr_session  (nxt_wr_session),
        .nxt_wr_value    (nxt_wr_value),
        .m_hdr_rd_en     (),
        .m_hdr_rd_addr   (),
        .m_hdr_rd_grant  (m_hdr_rd_grant),
        .m_hdr_rd_data   (m_hdr_rd_data),
        .cfg_bg_cap      (cfg_bg_cap)
    );

    // Start in reset
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst);

    // Follow the frames of each stream
    localparam [1:0] SOURCE_ORDER = 2'd0;
    localparam [1:0] SOURCE_CTRL = 2'd1;
    localparam [1:0] SOURCE_RTX = 2'd2;

    wire order_transfer = s_order_tvalid && s_order_tready;
    wire rtx_transfer = s_rtx_tvalid && s_rtx_tready;
    wire line_transfer = m_axis_tx_tvalid && m_axis_tx_tready;
    wire [1:0] source_now = s_order_tready ? SOURCE_ORDER : s_rtx_tready ? SOURCE_RTX :
        SOURCE_CTRL;

    reg order_open_reg;
    reg rtx_open_reg;
    reg line_open_reg;
    reg [1:0] source_reg;
    reg order_held_reg;
    reg rtx_held_reg;
    reg line_held_reg;
    reg [37:0] order_beat_reg;
    reg [37:0] rtx_beat_reg;
    reg [38:0] line_beat_reg;
    reg order_due_reg;

    wire [37:0] order_beat = {s_order_tdata, s_order_tkeep, s_order_tlast, s_order_tuser};
    wire [37:0] rtx_beat = {s_rtx_tdata, s_rtx_tkeep, s_rtx_tlast, s_rtx_tuser};
    wire [38:0] line_beat = {m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, m_axis_tx_tuser,
        m_axis_tx_tvalid};
    wire line_boundary = line_transfer ? m_axis_tx_tlast : !line_open_reg && !m_axis_tx_tvalid;

    always @(posedge clk) begin
        if (rst) begin
            order_open_reg <= 1'b0;
            rtx_open_reg   <= 1'b0;
            line_open_reg  <= 1'b0;
            order_held_reg <= 1'b0;
            rtx_held_reg   <= 1'b0;
            line_held_reg  <= 1'b0;
            order_due_reg  <= 1'b0;
        end else begin
            if (order_transfer) order_open_reg <= !s_order_tlast;
            if (rtx_transfer) rtx_open_reg <= !s_rtx_tlast;
            if (line_transfer) line_open_reg <= !m_axis_tx_tlast;
            order_held_reg <= s_order_tvalid && !s_order_tready;
            rtx_held_reg   <= s_rtx_tvalid && !s_rtx_tready;
            line_held_reg  <= m_axis_tx_tvalid && !m_axis_tx_tready;
            order_due_reg  <= order_wait && line_boundary;
        end
        if (line_transfer && !line_open_reg) source_reg <= source_now;
        order_beat_reg <= order_beat;
        rtx_beat_reg   <= rtx_beat;
        line_beat_reg  <= line_beat;
    end

    // Constrain the order and retransmit streams
    always @(*) begin
        if (!rst) begin
            // Hold a beat until taken and keep tvalid up inside a frame
            assume (!order_held_reg || (s_order_tvalid && order_beat == order_beat_reg));
            assume (!rtx_held_reg || (s_rtx_tvalid && rtx_beat == rtx_beat_reg));
            assume (!order_open_reg || s_order_tvalid);
            assume (!rtx_open_reg || s_rtx_tvalid);

            // Announce every order before its first beat
            assume (order_open_reg || !s_order_tvalid || order_wait);
            assume (!order_checked || order_wait);

            // Send only the request types of each source
            assume (!tmr_req_valid || tmr_req_type == REQUEST_ACK ||
                tmr_req_type == REQUEST_PROBE || tmr_req_type == REQUEST_KEEPALIVE);
            assume (!rtx_req_valid || rtx_req_type == REQUEST_SYN || rtx_req_type == REQUEST_FIN);
        end
    end

    // Hold a stalled beat and keep tvalid up to tlast
    line_beat_held :
    assert property (@(posedge clk) rst || !line_held_reg || line_beat == line_beat_reg);
    line_no_gap :
    assert property (@(posedge clk) rst || !line_open_reg || m_axis_tx_tvalid);

    // Give the line to one source for a whole frame
    order_owns_line :
    assert property (@(posedge clk) rst || !line_open_reg || source_reg != SOURCE_ORDER ||
        (s_order_tready == m_axis_tx_tready && !s_rtx_tready && line_beat == {order_beat, s_order_tvalid}));
    rtx_owns_line :
    assert property (@(posedge clk) rst || !line_open_reg || source_reg != SOURCE_RTX ||
        (s_rtx_tready == m_axis_tx_tready && !s_order_tready && line_beat == {rtx_beat, s_rtx_tvalid}));
    ctrl_owns_line :
    assert property (@(posedge clk) rst || !line_open_reg || source_reg != SOURCE_CTRL ||
        (!s_order_tready && !s_rtx_tready));
    one_ready :
    assert property (@(posedge clk) rst || !(s_order_tready && s_rtx_tready));

    // Pass a waiting order straight to the line from the cycle after a frame ends
    order_next :
    assert property (@(posedge clk) rst || !order_due_reg ||
        (s_order_tready == m_axis_tx_tready && line_beat == {order_beat, s_order_tvalid}));

    // Tie the trackers to the arbiter state to close the induction
    open_matches :
    assert property (@(posedge clk) rst || line_open_reg == dut.frame_open_reg);
    select_known :
    assert property (@(posedge clk) rst || dut.select_reg != 2'd3);
    source_matches :
    assert property (@(posedge clk) rst || !line_open_reg || source_reg == dut.select_reg);
    order_open_on_line :
    assert property (@(posedge clk) rst || !order_open_reg ||
        (line_open_reg && source_reg == SOURCE_ORDER));
    rtx_open_on_line :
    assert property (@(posedge clk) rst || !rtx_open_reg ||
        (line_open_reg && source_reg == SOURCE_RTX));
    ctrl_open_sending :
    assert property (@(posedge clk) rst || !line_open_reg || source_reg != SOURCE_CTRL ||
        dut.u_ctrl_frame.out_valid_reg);
    ctrl_beat_sending :
    assert property (@(posedge clk) rst || !dut.u_ctrl_frame.out_valid_reg ||
        dut.u_ctrl_frame.out_last_reg || dut.u_ctrl_frame.send_active_reg);
    ctrl_sending_beat :
    assert property (@(posedge clk) rst || !dut.u_ctrl_frame.send_active_reg ||
        (dut.u_ctrl_frame.out_valid_reg && !dut.u_ctrl_frame.out_last_reg));
    ctrl_beat_selected :
    assert property (@(posedge clk) rst || !dut.u_ctrl_frame.out_valid_reg ||
        dut.select_reg == SOURCE_CTRL);

endmodule

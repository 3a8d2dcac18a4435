// Transmit arbiter

module coa_tx_arbiter #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Order stream from launch
    input  wire [31:0] s_order_tdata,
    input  wire [ 3:0] s_order_tkeep,
    input  wire        s_order_tvalid,
    output wire        s_order_tready,
    input  wire        s_order_tlast,
    input  wire        s_order_tuser,
    input  wire        order_wait,
    input  wire        order_checked,

    // Retransmit stream
    input  wire [31:0] s_rtx_tdata,
    input  wire [ 3:0] s_rtx_tkeep,
    input  wire        s_rtx_tvalid,
    output wire        s_rtx_tready,
    input  wire        s_rtx_tlast,
    input  wire        s_rtx_tuser,

    // MAC transmit
    output reg  [31:0] m_axis_tx_tdata,
    output reg  [ 3:0] m_axis_tx_tkeep,
    output reg         m_axis_tx_tvalid,
    input  wire        m_axis_tx_tready,
    output reg         m_axis_tx_tlast,
    output reg         m_axis_tx_tuser,

    // Control frame requests
    input  wire                          ctl_req_valid,
    input  wire [     SESSION_WIDTH-1:0] ctl_req_session,
    input  wire [                   2:0] ctl_req_type,
    input  wire                          rx_req_valid,
    input  wire [     SESSION_WIDTH-1:0] rx_req_session,
    input  wire [                   2:0] rx_req_type,
    input  wire                          rx_req_seq_valid,
    input  wire [                  31:0] rx_req_seq,
    input  wire                          tmr_req_valid,
    input  wire [     SESSION_WIDTH-1:0] tmr_req_session,
    input  wire [                   2:0] tmr_req_type,
    input  wire                          rtx_req_valid,
    input  wire [     SESSION_WIDTH-1:0] rtx_req_session,
    input  wire [                   2:0] rtx_req_type,
    input  wire                          reset_valid,
    input  wire [     SESSION_WIDTH-1:0] reset_session,
    output wire [(1<<SESSION_WIDTH)-1:0] pending,

    // Acknowledgment sent
    output wire                     ack_sent_valid,
    output wire [SESSION_WIDTH-1:0] ack_sent_session,
    output wire [             31:0] ack_sent_value,

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire [             31:0] st_rcv_nxt,
    input  wire [             10:0] st_loc_mss,
    input  wire [              3:0] st_rcv_scale,
    input  wire                     st_ws_ok,
    input  wire [             15:0] st_rcv_wnd,
    input  wire [             15:0] st_syn_wnd,
    input  wire [             15:0] st_ip_sum,
    input  wire [             15:0] st_tcp_sum,
    input  wire                     nxt_wr_valid,
    input  wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input  wire [             31:0] nxt_wr_value,

    // Header template
    output wire                     m_hdr_rd_en,
    output wire [SESSION_WIDTH+3:0] m_hdr_rd_addr,
    input  wire                     m_hdr_rd_grant,
    input  wire [             31:0] m_hdr_rd_data,

    // Frames on the retransmit stream are already capped by their builder
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [10:0] cfg_bg_cap
    /* verilator lint_on UNUSEDSIGNAL */
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam SESSIONS = 1 << SESSION_WIDTH;

    // Line sources
    localparam [1:0] SELECT_ORDER = 2'd0;
    localparam [1:0] SELECT_CTRL = 2'd1;
    localparam [1:0] SELECT_RTX = 2'd2;

    // Frame kinds: the request codes and an RST without ACK
    localparam [2:0] KIND_ACK = REQUEST_ACK;
    localparam [2:0] KIND_SYN = REQUEST_SYN;
    localparam [2:0] KIND_FIN = REQUEST_FIN;
    localparam [2:0] KIND_RST = REQUEST_RST;
    localparam [2:0] KIND_PROBE = REQUEST_PROBE;
    localparam [2:0] KIND_RST_SEQ = 3'd6;

    // Pick the lowest request at or above the pointer, else the lowest
    function [SW:0] round_robin;
        input [SESSIONS-1:0] requests;
        input [SW-1:0] pointer;
        reg [SESSIONS-1:0] upper;
        integer i;
        begin
            round_robin = {(SW + 1) {1'b0}};
            for (i = SESSIONS - 1; i >= 0; i = i - 1) begin
                upper[i] = requests[i] && ($unsigned(i) >= pointer);
                if (requests[i]) begin
                    round_robin = {1'b1, i[SW-1:0]};
                end
            end
            for (i = SESSIONS - 1; i >= 0; i = i - 1) begin
                if (upper[i]) begin
                    round_robin = {1'b1, i[SW-1:0]};
                end
            end
        end
    endfunction

    // Merge probe and keepalive requests
    function is_probe;
        input [2:0] request;
        begin
            is_probe = request == REQUEST_PROBE || request == REQUEST_KEEPALIVE;
        end
    endfunction

    // Pending requests per class
    reg [SESSIONS-1:0] req_rst_reg;
    reg [SESSIONS-1:0] req_rst_next;
    reg [SESSIONS-1:0] req_rst_seq_reg;
    reg [SESSIONS-1:0] req_rst_seq_next;
    reg [SESSIONS-1:0] req_syn_reg;
    reg [SESSIONS-1:0] req_syn_next;
    reg [SESSIONS-1:0] req_fin_reg;
    reg [SESSIONS-1:0] req_fin_next;
    reg [SESSIONS-1:0] req_ack_reg;
    reg [SESSIONS-1:0] req_ack_next;
    reg [SESSIONS-1:0] req_probe_reg;
    reg [SESSIONS-1:0] req_probe_next;
    reg [31:0] rst_seq_reg[0:SESSIONS-1];
    reg [SESSIONS-1:0] pending_reg;
    reg [SESSIONS-1:0] pending_next;

    // Round-robin pointers
    reg [SW-1:0] rr_rst_reg;
    reg [SW-1:0] rr_rst_next;
    reg [SW-1:0] rr_open_close_reg;
    reg [SW-1:0] rr_open_close_next;
    reg [SW-1:0] rr_ack_reg;
    reg [SW-1:0] rr_ack_next;

    // Line select
    reg [1:0] select_reg;
    reg [1:0] select_next;
    reg frame_open_reg;
    reg frame_open_next;

    // Control frame builder
    wire frame_idle;
    wire frame_ready;
    wire [SW-1:0] frame_session;
    wire frame_busy_next;
    wire send_busy_next;
    wire [SW-1:0] send_session_next;
    wire requeue_syn;
    wire [SW-1:0] requeue_session;
    wire [31:0] ctrl_tdata;
    wire [3:0] ctrl_tkeep;
    wire ctrl_tvalid;
    wire ctrl_tready;
    wire ctrl_tlast;
    wire ctrl_tuser;

    assign pending = pending_reg;

    // Decode incoming requests
    localparam [SESSIONS-1:0] ONE = {{(SESSIONS - 1) {1'b0}}, 1'b1};
    localparam [SESSIONS-1:0] NONE = {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] ctl_select = ctl_req_valid ? ONE << ctl_req_session : NONE;
    wire [SESSIONS-1:0] rx_select = rx_req_valid ? ONE << rx_req_session : NONE;
    wire [SESSIONS-1:0] tmr_select = tmr_req_valid ? ONE << tmr_req_session : NONE;
    wire [SESSIONS-1:0] rtx_select = rtx_req_valid ? ONE << rtx_req_session : NONE;
    wire [SESSIONS-1:0] reset_select = reset_valid ? ONE << reset_session : NONE;
    wire [SESSIONS-1:0] requeue_select = requeue_syn ? ONE << requeue_session : NONE;
    wire rx_rst_seq = rx_req_valid && rx_req_type == REQUEST_RST && rx_req_seq_valid;
    wire ctl_probe = is_probe(ctl_req_type);
    wire rx_probe = is_probe(rx_req_type);
    wire tmr_probe = is_probe(tmr_req_type);

    // Merge the sources per kind
    wire [SESSIONS-1:0] set_rst = (ctl_req_type == REQUEST_RST ? ctl_select : NONE)
        | (rx_req_type == REQUEST_RST && !rx_req_seq_valid ? rx_select : NONE);
    wire [SESSIONS-1:0] set_rst_seq = rx_rst_seq ? rx_select : NONE;
    wire [SESSIONS-1:0] set_syn = (ctl_req_type == REQUEST_SYN ? ctl_select : NONE)
        | (rx_req_type == REQUEST_SYN ? rx_select : NONE)
        | (rtx_req_type == REQUEST_SYN ? rtx_select : NONE) | requeue_select;
    wire [SESSIONS-1:0] set_fin = (ctl_req_type == REQUEST_FIN ? ctl_select : NONE)
        | (rx_req_type == REQUEST_FIN ? rx_select : NONE)
        | (rtx_req_type == REQUEST_FIN ? rtx_select : NONE);
    wire [SESSIONS-1:0] set_probe = (ctl_probe ? ctl_select : NONE) | (rx_probe ? rx_select : NONE)
        | (tmr_probe ? tmr_select : NONE);

    // Count a probe in the ACK class to give the pick one vector per class
    wire [SESSIONS-1:0] set_ack = (ctl_req_type == REQUEST_ACK ? ctl_select : NONE)
        | (rx_req_type == REQUEST_ACK ? rx_select : NONE)
        | (tmr_req_type == REQUEST_ACK ? tmr_select : NONE) | set_probe;

    // Pick the next control frame
    wire [SESSIONS-1:0] class_rst = req_rst_reg | req_rst_seq_reg;
    wire [SESSIONS-1:0] class_open_close = req_syn_reg | req_fin_reg;
    wire [SW:0] pick_rst = round_robin(class_rst, rr_rst_reg);
    wire [SW:0] pick_open_close = round_robin(class_open_close, rr_open_close_reg);
    wire [SW:0] pick_ack = round_robin(req_ack_reg, rr_ack_reg);
    wire pick_any = pick_rst[SW] || pick_open_close[SW] || pick_ack[SW];
    wire pick = frame_idle && pick_any;

    reg [SW-1:0] pick_session;
    reg [2:0] pick_kind;
    always @(*) begin
        if (pick_rst[SW]) begin
            pick_session = pick_rst[SW-1:0];
            pick_kind = req_rst_seq_reg[pick_rst[SW-1:0]] ? KIND_RST_SEQ : KIND_RST;
        end else if (pick_open_close[SW]) begin
            pick_session = pick_open_close[SW-1:0];
            pick_kind = req_syn_reg[pick_open_close[SW-1:0]] ? KIND_SYN : KIND_FIN;
        end else begin
            pick_session = pick_ack[SW-1:0];
            pick_kind = req_probe_reg[pick_ack[SW-1:0]] ? KIND_PROBE : KIND_ACK;
        end
    end

    // Find the frame boundary on the line
    wire line_transfer = m_axis_tx_tvalid && m_axis_tx_tready;
    wire line_boundary = line_transfer ? m_axis_tx_tlast : !frame_open_reg && !m_axis_tx_tvalid;
    wire ctrl_start = line_boundary && !order_wait && frame_ready;
    wire rtx_start = line_boundary && !order_wait && !frame_ready && s_rtx_tvalid;
    assign ctrl_tready = m_axis_tx_tready && select_reg == SELECT_CTRL;

    // Decode the grant of each class from its pick
    // Grants are decoded per class to keep the kind and session muxes off the next-state path.
    wire take_rst = pick && pick_rst[SW];
    wire take_open_close = pick && !pick_rst[SW] && pick_open_close[SW];
    wire take_ack = pick && !pick_rst[SW] && !pick_open_close[SW];
    wire [SESSIONS-1:0] grant_rst = take_rst ? ONE << pick_rst[SW-1:0] : NONE;
    wire [SESSIONS-1:0] grant_open_close = take_open_close ? ONE << pick_open_close[SW-1:0] : NONE;
    wire [SESSIONS-1:0] grant_ack = take_ack ? ONE << pick_ack[SW-1:0] : NONE;

    // Clear the granted requests
    // A request that arrives in the grant cycle is kept. A probe carries an ACK and clears a
    // pending ACK of its session.
    always @(*) begin
        req_rst_seq_next = (req_rst_seq_reg & ~grant_rst & ~reset_select) | set_rst_seq;
        req_rst_next = (req_rst_reg & ~(grant_rst & ~req_rst_seq_reg) & ~reset_select) | set_rst;
        req_syn_next = (req_syn_reg & ~grant_open_close & ~reset_select) | set_syn;
        req_fin_next = (req_fin_reg & ~(grant_open_close & ~req_syn_reg) & ~reset_select) | set_fin;
        req_ack_next = (req_ack_reg & ~grant_ack & ~reset_select) | set_ack;
        req_probe_next = (req_probe_reg & ~grant_ack & ~reset_select) | set_probe;
    end

    // Move the round-robin pointer of the class served
    always @(*) begin
        rr_rst_next = take_rst ? pick_rst[SW-1:0] + 1'b1 : rr_rst_reg;
        rr_open_close_next = take_open_close ? pick_open_close[SW-1:0] + 1'b1 : rr_open_close_reg;
        rr_ack_next = take_ack ? pick_ack[SW-1:0] + 1'b1 : rr_ack_reg;
    end

    // Track pending sessions
    // A picked session stays pending through its build to keep the session mux of the pick off
    // this path.
    wire [SESSIONS-1:0] grant_any = grant_rst | grant_open_close | grant_ack;
    wire [SESSIONS-1:0] requests = req_rst_reg | req_rst_seq_reg | req_syn_reg | req_fin_reg
        | req_ack_reg;
    wire [SESSIONS-1:0] arrivals = set_rst | set_rst_seq | set_syn | set_fin | set_ack;
    always @(*) begin
        pending_next = (requests & ~(reset_select & ~grant_any)) | arrivals;
        if (frame_busy_next && !pick) begin
            pending_next = pending_next | (ONE << frame_session);
        end
        if (send_busy_next) begin
            pending_next = pending_next | (ONE << send_session_next);
        end
    end

    // Choose the next source between frames, orders first
    always @(*) begin
        select_next = select_reg;
        frame_open_next = frame_open_reg;
        if (line_transfer) begin
            frame_open_next = !m_axis_tx_tlast;
        end
        if (line_boundary) begin
            if (order_wait) begin
                select_next = SELECT_ORDER;
            end else if (ctrl_start) begin
                select_next = SELECT_CTRL;
            end else if (rtx_start) begin
                select_next = SELECT_RTX;
            end else begin
                select_next = SELECT_ORDER;
            end
        end
    end

    // Drive the MAC stream from the selected source
    always @(*) begin
        case (select_reg)
            SELECT_CTRL: begin
                m_axis_tx_tdata  = ctrl_tdata;
                m_axis_tx_tkeep  = ctrl_tkeep;
                m_axis_tx_tvalid = ctrl_tvalid;
                m_axis_tx_tlast  = ctrl_tlast;
                m_axis_tx_tuser  = ctrl_tuser;
            end
            SELECT_RTX: begin
                m_axis_tx_tdata  = s_rtx_tdata;
                m_axis_tx_tkeep  = s_rtx_tkeep;
                m_axis_tx_tvalid = s_rtx_tvalid;
                m_axis_tx_tlast  = s_rtx_tlast;
                m_axis_tx_tuser  = s_rtx_tuser;
            end
            default: begin
                m_axis_tx_tdata  = s_order_tdata;
                m_axis_tx_tkeep  = s_order_tkeep;
                m_axis_tx_tvalid = s_order_tvalid;
                m_axis_tx_tlast  = s_order_tlast;
                m_axis_tx_tuser  = s_order_tuser;
            end
        endcase
    end

    assign s_order_tready = m_axis_tx_tready && select_reg == SELECT_ORDER;
    assign s_rtx_tready   = m_axis_tx_tready && select_reg == SELECT_RTX;

    // Build control frames
    coa_tx_ctrl_frame #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_ctrl_frame (
        .clk              (clk),
        .rst              (rst),
        .pick_valid       (pick),
        .pick_session     (pick_session),
        .pick_kind        (pick_kind),
        .pick_rst_seq     (rst_seq_reg[frame_session]),
        .idle             (frame_idle),
        .frame_ready      (frame_ready),
        .frame_start      (ctrl_start),
        .frame_session    (frame_session),
        .busy_next        (frame_busy_next),
        .line_busy_next   (send_busy_next),
        .line_session_next(send_session_next),
        .requeue_syn      (requeue_syn),
        .requeue_session  (requeue_session),
        .order_checked    (order_checked),
        .reset_valid      (reset_valid),
        .reset_session    (reset_session),
        .m_ctrl_tdata     (ctrl_tdata),
        .m_ctrl_tkeep     (ctrl_tkeep),
        .m_ctrl_tvalid    (ctrl_tvalid),
        .m_ctrl_tready    (ctrl_tready),
        .m_ctrl_tlast     (ctrl_tlast),
        .m_ctrl_tuser     (ctrl_tuser),
        .ack_sent_valid   (ack_sent_valid),
        .ack_sent_session (ack_sent_session),
        .ack_sent_value   (ack_sent_value),
        .st_rd_session    (st_rd_session),
        .st_snd_una       (st_snd_una),
        .st_snd_nxt       (st_snd_nxt),
        .st_rcv_nxt       (st_rcv_nxt),
        .st_loc_mss       (st_loc_mss),
        .st_rcv_scale     (st_rcv_scale),
        .st_ws_ok         (st_ws_ok),
        .st_rcv_wnd       (st_rcv_wnd),
        .st_syn_wnd       (st_syn_wnd),
        .st_ip_sum        (st_ip_sum),
        .st_tcp_sum       (st_tcp_sum),
        .nxt_wr_valid     (nxt_wr_valid),
        .nxt_wr_session   (nxt_wr_session),
        .nxt_wr_value     (nxt_wr_value),
        .m_hdr_rd_en      (m_hdr_rd_en),
        .m_hdr_rd_addr    (m_hdr_rd_addr),
        .m_hdr_rd_grant   (m_hdr_rd_grant),
        .m_hdr_rd_data    (m_hdr_rd_data)
    );

    // Register control state
    always @(posedge clk) begin
        if (rst) begin
            req_rst_reg <= NONE;
            req_rst_seq_reg <= NONE;
            req_syn_reg <= NONE;
            req_fin_reg <= NONE;
            req_ack_reg <= NONE;
            req_probe_reg <= NONE;
            pending_reg <= NONE;
            rr_rst_reg <= {SW{1'b0}};
            rr_open_close_reg <= {SW{1'b0}};
            rr_ack_reg <= {SW{1'b0}};
            select_reg <= SELECT_ORDER;
            frame_open_reg <= 1'b0;
        end else begin
            req_rst_reg <= req_rst_next;
            req_rst_seq_reg <= req_rst_seq_next;
            req_syn_reg <= req_syn_next;
            req_fin_reg <= req_fin_next;
            req_ack_reg <= req_ack_next;
            req_probe_reg <= req_probe_next;
            pending_reg <= pending_next;
            rr_rst_reg <= rr_rst_next;
            rr_open_close_reg <= rr_open_close_next;
            rr_ack_reg <= rr_ack_next;
            select_reg <= select_next;
            frame_open_reg <= frame_open_next;
        end
    end

    // Keep the sequence number of each parser RST
    always @(posedge clk) begin
        if (rx_rst_seq) begin
            rst_seq_reg[rx_req_session] <= rx_req_seq;
        end
    end

endmodule

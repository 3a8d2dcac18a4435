// Coari-TOE control commands and connection state

module coa_ctrl_cmd #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Commands from the registers
    input  wire       command_start,
    input  wire [3:0] command_code,
    input  wire [5:0] command_session,
    output wire       busy,
    output wire [3:0] command_result,

    // Open parameters
    input wire [47:0] local_mac,
    input wire [31:0] local_ip,
    input wire [47:0] open_remote_mac,
    input wire [31:0] open_remote_ip,
    input wire [15:0] open_remote_port,
    input wire [15:0] open_local_port,
    input wire [10:0] open_mss,
    input wire [29:0] open_window,
    input wire [ 3:0] open_scale,
    input wire [31:0] open_isn,

    // Status reads through the table port
    input  wire                     s_status_request,
    input  wire [SESSION_WIDTH-1:0] s_status_session,
    output wire                     s_status_take,
    output wire [              3:0] present_state,
    output wire                     present_closing,

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [              3:0] st_rd_state,
    input  wire                     st_rd_closing,
    output wire                     init_valid,
    output wire [SESSION_WIDTH-1:0] init_session,
    output wire [             31:0] init_isn,
    output wire [             10:0] init_loc_mss,
    output wire [              3:0] init_rcv_scale,
    output wire [             15:0] init_rcv_wnd,
    output wire [             15:0] init_syn_wnd,
    output wire [             15:0] init_ip_sum,
    output wire [             15:0] init_tcp_sum,
    output wire                     state_wr_valid,
    output wire [SESSION_WIDTH-1:0] state_wr_session,
    output wire [              3:0] state_wr_state,
    output wire                     state_wr_closing,

    // Receive lookup key
    output wire                     cam_wr_valid,
    output wire [SESSION_WIDTH-1:0] cam_wr_session,
    output wire                     cam_wr_enable,

    // Parser events and timer expiries
    input wire                     ev_valid,
    input wire [SESSION_WIDTH-1:0] ev_session,
    input wire [              2:0] ev_code,
    input wire                     expire_valid,
    input wire [SESSION_WIDTH-1:0] expire_session,
    input wire [              1:0] expire_code,

    // Launch
    output wire                       m_fin_req_valid,
    input  wire                       m_fin_req_ready,
    output wire [  SESSION_WIDTH-1:0] m_fin_req_session,
    input  wire                       fin_done_valid,
    input  wire [  SESSION_WIDTH-1:0] fin_done_session,
    output wire                       reset_valid,
    output wire [  SESSION_WIDTH-1:0] reset_session,
    input  wire [                1:0] inflight_valid,
    input  wire [2*SESSION_WIDTH-1:0] inflight_session,
    input  wire                       rtx_offer_valid,
    input  wire [  SESSION_WIDTH-1:0] rtx_offer_session,

    // Control frame requests
    output wire                          req_valid,
    output wire [     SESSION_WIDTH-1:0] req_session,
    output wire [                   2:0] req_type,
    input  wire [(1<<SESSION_WIDTH)-1:0] bg_pending,

    // Header template writes
    output wire                     m_hdr_wr_valid,
    input  wire                     m_hdr_wr_ready,
    output wire [SESSION_WIDTH+3:0] m_hdr_wr_addr,
    output wire [             31:0] m_hdr_wr_data,

    // Session events to the counters
    output wire                     note_valid,
    output wire [SESSION_WIDTH-1:0] note_session,
    output wire [              4:0] note_events,
    output wire [              3:0] note_last_error
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam SESSIONS = 1 << SW;

    localparam [10:0] MSS_MIN = 11'd64;
    localparam [10:0] MSS_MAX = 11'd1460;
    localparam [3:0] SCALE_MAX = 4'd14;

    // Commands and their results
    localparam [3:0] COMMAND_OPEN = 4'd1;
    localparam [3:0] COMMAND_CLOSE = 4'd2;
    localparam [3:0] COMMAND_ABORT = 4'd3;
    localparam [3:0] COMMAND_DONE = 4'd0;
    localparam [3:0] COMMAND_NOT_CLOSED = 4'd1;
    localparam [3:0] COMMAND_NOT_OPEN = 4'd2;
    localparam [3:0] COMMAND_BAD_PARAMETER = 4'd3;
    localparam [3:0] COMMAND_UNSUPPORTED = 4'd4;
    localparam [3:0] COMMAND_WRONG_STATE = 4'd5;

    // Command sequence states
    localparam [3:0] CMD_IDLE = 4'd0;
    localparam [3:0] CMD_DECODE = 4'd1;
    localparam [3:0] CMD_CHECK_REQUEST = 4'd2;
    localparam [3:0] CMD_CHECK = 4'd3;
    localparam [3:0] CMD_QUIET = 4'd4;
    localparam [3:0] CMD_SUM = 4'd5;
    localparam [3:0] CMD_INIT = 4'd6;
    localparam [3:0] CMD_CAM = 4'd7;
    localparam [3:0] CMD_HEADER = 4'd8;
    localparam [3:0] CMD_STATE_REQUEST = 4'd9;
    localparam [3:0] CMD_STATE_WAIT = 4'd10;
    localparam [3:0] CMD_FINISH = 4'd11;

    localparam [3:0] SUM_LAST_FOLD = 4'd8;
    localparam [2:0] QUIET_LAST_WAIT = 3'd7;
    localparam [3:0] HEADER_LAST_WORD = HEADER_WORDS - 1;

    // Command sequence
    reg [3:0] cmd_state_reg;
    reg [3:0] cmd_state_next;
    reg busy_reg;
    reg busy_next;
    reg [3:0] command_result_reg;
    reg [3:0] command_result_next;
    reg [3:0] command_reg;
    reg [5:0] command_session_reg;
    reg open_quiet_reg;
    reg [2:0] quiet_wait_reg;
    reg [2:0] quiet_wait_next;
    reg [3:0] step_reg;
    reg [3:0] step_next;
    reg init_valid_reg;
    reg init_valid_next;
    reg hdr_wr_valid_reg;
    reg hdr_wr_valid_next;
    reg [31:0] hdr_wr_data_reg;
    reg [31:0] hdr_wr_data_next;
    reg open_cam_load;

    // Connection state
    wire command_port_request = cmd_state_reg == CMD_CHECK_REQUEST ||
        cmd_state_reg == CMD_STATE_REQUEST;
    wire take_command;
    wire [3:0] state_now;
    wire closing_now;
    wire state_is_open;
    wire session_closes;
    wire request_idle;

    coa_ctrl_state #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_state (
        .clk                 (clk),
        .rst                 (rst),
        .command_port_request(command_port_request),
        .sequence_check      (cmd_state_reg == CMD_CHECK),
        .sequence_state_write(cmd_state_reg == CMD_STATE_WAIT),
        .command             (command_reg),
        .command_session     (command_session_reg[SW-1:0]),
        .open_cam_load       (open_cam_load),
        .take_command        (take_command),
        .state_now           (state_now),
        .closing_now         (closing_now),
        .state_is_open       (state_is_open),
        .session_closes      (session_closes),
        .request_idle        (request_idle),
        .s_status_request    (s_status_request),
        .s_status_session    (s_status_session),
        .s_status_take       (s_status_take),
        .st_rd_session       (st_rd_session),
        .st_rd_state         (st_rd_state),
        .st_rd_closing       (st_rd_closing),
        .state_wr_valid      (state_wr_valid),
        .state_wr_session    (state_wr_session),
        .state_wr_state      (state_wr_state),
        .state_wr_closing    (state_wr_closing),
        .cam_wr_valid        (cam_wr_valid),
        .cam_wr_session      (cam_wr_session),
        .cam_wr_enable       (cam_wr_enable),
        .ev_valid            (ev_valid),
        .ev_session          (ev_session),
        .ev_code             (ev_code),
        .expire_valid        (expire_valid),
        .expire_session      (expire_session),
        .expire_code         (expire_code),
        .m_fin_req_valid     (m_fin_req_valid),
        .m_fin_req_ready     (m_fin_req_ready),
        .m_fin_req_session   (m_fin_req_session),
        .fin_done_valid      (fin_done_valid),
        .fin_done_session    (fin_done_session),
        .reset_valid         (reset_valid),
        .reset_session       (reset_session),
        .req_valid           (req_valid),
        .req_session         (req_session),
        .req_type            (req_type),
        .note_valid          (note_valid),
        .note_session        (note_session),
        .note_events         (note_events),
        .note_last_error     (note_last_error)
    );

    // Check the open parameters
    wire open_mss_bad = open_mss < MSS_MIN || open_mss > MSS_MAX;
    wire open_scale_bad = open_scale > SCALE_MAX;
    wire open_session_exists = {26'd0, command_session_reg} < SESSIONS;

    // Check that the session being opened is quiet. A resend cut by the old connection's reset
    // still reports its first beat, which must not reach the timers or the delayed ACK of the new
    // connection.
    wire [SW-1:0] open_session = command_session_reg[SW-1:0];
    wire inflight_hit = (inflight_valid[0] && inflight_session[SW-1:0] == open_session) ||
        (inflight_valid[1] && inflight_session[2*SW-1:SW] == open_session);
    wire offer_hit = rtx_offer_valid && rtx_offer_session == open_session;
    wire open_quiet = !inflight_hit && !offer_hit && !bg_pending[open_session];

    // Header words and constant sums of the open
    wire [3:0] header_index = cmd_state_reg == CMD_HEADER ? step_reg + 4'd1 : 4'd0;
    wire [31:0] header_word;
    wire [15:0] ip_sum;
    wire [15:0] tcp_sum;

    coa_ctrl_open u_open (
        .clk             (clk),
        .local_mac       (local_mac),
        .local_ip        (local_ip),
        .open_remote_mac (open_remote_mac),
        .open_remote_ip  (open_remote_ip),
        .open_remote_port(open_remote_port),
        .open_local_port (open_local_port),
        .open_window     (open_window),
        .open_scale      (open_scale),
        .sum_active      (cmd_state_reg == CMD_SUM),
        .step            (step_reg),
        .header_index    (header_index),
        .header_word     (header_word),
        .ip_sum          (ip_sum),
        .tcp_sum         (tcp_sum),
        .rcv_wnd         (init_rcv_wnd),
        .syn_wnd         (init_syn_wnd)
    );

    // Command sequence
    always @* begin
        cmd_state_next = cmd_state_reg;
        busy_next = busy_reg;
        command_result_next = command_result_reg;
        step_next = step_reg;
        quiet_wait_next = quiet_wait_reg;
        init_valid_next = 1'b0;
        hdr_wr_valid_next = hdr_wr_valid_reg;
        hdr_wr_data_next = hdr_wr_data_reg;
        open_cam_load = 1'b0;

        case (cmd_state_reg)
            CMD_IDLE: begin
                if (command_start) begin
                    busy_next = 1'b1;
                    cmd_state_next = CMD_DECODE;
                end
            end
            CMD_DECODE: begin
                if (command_reg != COMMAND_OPEN && command_reg != COMMAND_CLOSE &&
                    command_reg != COMMAND_ABORT) begin
                    command_result_next = COMMAND_UNSUPPORTED;
                    busy_next = 1'b0;
                    cmd_state_next = CMD_IDLE;
                end else if (!open_session_exists ||
                             (command_reg == COMMAND_OPEN && (open_mss_bad || open_scale_bad))) begin
                    command_result_next = COMMAND_BAD_PARAMETER;
                    busy_next = 1'b0;
                    cmd_state_next = CMD_IDLE;
                end else begin
                    cmd_state_next = CMD_CHECK_REQUEST;
                end
            end
            CMD_CHECK_REQUEST: begin
                if (take_command) begin
                    cmd_state_next = CMD_CHECK;
                end
            end
            CMD_CHECK: begin
                busy_next = 1'b0;
                cmd_state_next = CMD_IDLE;
                command_result_next = COMMAND_DONE;
                if (command_reg == COMMAND_OPEN) begin
                    if (state_now != STATE_CLOSED) begin
                        command_result_next = COMMAND_NOT_CLOSED;
                    end else begin
                        busy_next = 1'b1;
                        command_result_next = command_result_reg;
                        quiet_wait_next = 3'd0;
                        cmd_state_next = CMD_QUIET;
                    end
                end else if (state_now == STATE_CLOSED) begin
                    command_result_next = COMMAND_NOT_OPEN;
                end else if (command_reg == COMMAND_ABORT) begin
                    busy_next = 1'b1;
                    command_result_next = command_result_reg;
                    cmd_state_next = CMD_FINISH;
                end else if (!state_is_open) begin
                    command_result_next = COMMAND_WRONG_STATE;
                end
            end
            CMD_QUIET: begin
                // Test for quiet from 7 cycles after the check on
                // A segment taken by the old connection makes its request pending up to 7 cycles after
                // the CLOSED write, and a give-up's RST or a timer's request sooner.
                step_next = 4'd0;
                if (quiet_wait_reg != QUIET_LAST_WAIT) begin
                    quiet_wait_next = quiet_wait_reg + 3'd1;
                end else if (open_quiet_reg && request_idle) begin
                    cmd_state_next = CMD_SUM;
                end
            end
            CMD_SUM: begin
                step_next = step_reg + 4'd1;
                if (step_reg == SUM_LAST_FOLD) begin
                    init_valid_next = 1'b1;
                    cmd_state_next  = CMD_INIT;
                end
            end
            CMD_INIT: begin
                cmd_state_next = CMD_CAM;
            end
            CMD_CAM: begin
                if (!session_closes) begin
                    open_cam_load = 1'b1;
                    step_next = 4'd0;
                    hdr_wr_valid_next = 1'b1;
                    hdr_wr_data_next = header_word;
                    cmd_state_next = CMD_HEADER;
                end
            end
            CMD_HEADER: begin
                if (m_hdr_wr_ready) begin
                    step_next = step_reg + 4'd1;
                    hdr_wr_data_next = header_word;
                    if (step_reg == HEADER_LAST_WORD) begin
                        hdr_wr_valid_next = 1'b0;
                        cmd_state_next = CMD_STATE_REQUEST;
                    end
                end
            end
            CMD_STATE_REQUEST: begin
                if (take_command) begin
                    cmd_state_next = CMD_STATE_WAIT;
                end
            end
            CMD_STATE_WAIT: begin
                cmd_state_next = CMD_FINISH;
            end
            CMD_FINISH: begin
                // Stay busy until the SYN or RST request has left
                if (request_idle) begin
                    command_result_next = COMMAND_DONE;
                    busy_next = 1'b0;
                    cmd_state_next = CMD_IDLE;
                end
            end
            default: begin
                cmd_state_next = CMD_IDLE;
            end
        endcase
    end

    // Control registers with reset
    always @(posedge clk) begin
        cmd_state_reg <= cmd_state_next;
        busy_reg <= busy_next;
        quiet_wait_reg <= quiet_wait_next;
        command_result_reg <= command_result_next;
        init_valid_reg <= init_valid_next;
        hdr_wr_valid_reg <= hdr_wr_valid_next;

        if (rst) begin
            cmd_state_reg <= CMD_IDLE;
            busy_reg <= 1'b0;
            quiet_wait_reg <= 3'd0;
            command_result_reg <= COMMAND_DONE;
            init_valid_reg <= 1'b0;
            hdr_wr_valid_reg <= 1'b0;
        end
    end

    // Datapath registers
    always @(posedge clk) begin
        step_reg <= step_next;
        hdr_wr_data_reg <= hdr_wr_data_next;
        open_quiet_reg <= open_quiet;

        // Capture the command
        if (command_start) begin
            command_reg <= command_code;
            command_session_reg <= command_session;
        end

        // Reset the registers that drive outputs, to avoid X after reset
        if (rst) begin
            step_reg <= 4'd0;
            command_reg <= 4'd0;
            command_session_reg <= 6'd0;
        end
    end

    assign busy = busy_reg;
    assign command_result = command_result_reg;

    assign present_state = state_now;
    assign present_closing = closing_now;

    // Session table outputs
    assign init_valid = init_valid_reg;
    assign init_session = command_session_reg[SW-1:0];
    assign init_isn = open_isn;
    assign init_loc_mss = open_mss;
    assign init_rcv_scale = open_scale;
    assign init_ip_sum = ip_sum;
    assign init_tcp_sum = tcp_sum;

    assign m_hdr_wr_valid = hdr_wr_valid_reg;
    assign m_hdr_wr_addr = {command_session_reg[SW-1:0], step_reg};
    assign m_hdr_wr_data = hdr_wr_data_reg;

endmodule

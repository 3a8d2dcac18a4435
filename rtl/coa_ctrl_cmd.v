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
    input  wire                     status_request,
    input  wire [SESSION_WIDTH-1:0] status_session,
    output wire                     status_take,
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
    output wire                       fin_req_valid,
    input  wire                       fin_req_ready,
    output wire [  SESSION_WIDTH-1:0] fin_req_session,
    input  wire                       fin_done_valid,
    input  wire [  SESSION_WIDTH-1:0] fin_done_session,
    output wire                       reset_valid,
    output wire [  SESSION_WIDTH-1:0] reset_session,
    input  wire [                1:0] inflight_valid,
    input  wire [2*SESSION_WIDTH-1:0] inflight_session,

    // Control frame requests
    output wire                          req_valid,
    output wire [     SESSION_WIDTH-1:0] req_session,
    output wire [                   2:0] req_type,
    input  wire [(1<<SESSION_WIDTH)-1:0] bg_pending,

    // Header template writes
    output wire                     hdr_wr_valid,
    input  wire                     hdr_wr_ready,
    output wire [SESSION_WIDTH+3:0] hdr_wr_addr,
    output wire [             31:0] hdr_wr_data,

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

    // Table port owners
    localparam [2:0] OWNER_NONE = 3'd0;
    localparam [2:0] OWNER_EVENT = 3'd1;
    localparam [2:0] OWNER_EXPIRE = 3'd2;
    localparam [2:0] OWNER_FIN = 3'd3;
    localparam [2:0] OWNER_COMMAND = 3'd4;
    localparam [2:0] OWNER_STATUS = 3'd5;

    localparam [3:0] SUM_LAST_FOLD = 4'd8;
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
    reg [3:0] step_reg;
    reg [3:0] step_next;
    reg init_valid_reg;
    reg init_valid_next;
    reg hdr_wr_valid_reg;
    reg hdr_wr_valid_next;
    reg [31:0] hdr_wr_data_reg;
    reg [31:0] hdr_wr_data_next;
    reg open_cam_load;

    // State change pipeline
    reg [SW-1:0] st_rd_session_reg;
    reg [SW-1:0] st_rd_session_next;
    reg [2:0] owner_reg;
    reg [2:0] owner_next;
    reg [2:0] stage_code_reg;
    reg [2:0] stage_code_next;
    reg state_wr_valid_reg;
    reg [SW-1:0] state_wr_session_reg;
    reg [3:0] state_wr_state_reg;
    reg state_wr_closing_reg;
    reg reset_valid_reg;
    reg cam_wr_valid_reg;
    reg cam_wr_valid_next;
    reg [SW-1:0] cam_wr_session_reg;
    reg [SW-1:0] cam_wr_session_next;
    reg cam_wr_enable_reg;
    reg cam_wr_enable_next;
    reg request_stage_valid_reg;
    reg [2:0] request_stage_type_reg;
    reg [SW-1:0] request_stage_session_reg;
    reg req_valid_reg;
    reg [2:0] req_type_reg;
    reg [SW-1:0] req_session_reg;
    reg note_valid_reg;
    reg [4:0] note_events_reg;
    reg [3:0] note_last_error_reg;

    // Pending FINs
    reg [SESSIONS-1:0] fin_pending_reg;
    reg fin_req_valid_reg;
    reg [SW-1:0] fin_req_session_reg;

    // Keep timer expiries as one pending bit per session, because the wheel can fire every session
    // in consecutive cycles
    reg [SESSIONS-1:0] expire_pending_reg;
    reg [2*SESSIONS-1:0] expire_code_reg;
    reg [SW-1:0] expire_pick;
    integer k;

    always @* begin
        expire_pick = {SW{1'b0}};
        for (k = SESSIONS - 1; k >= 0; k = k - 1) begin
            if (expire_pending_reg[k]) begin
                expire_pick = k[SW-1:0];
            end
        end
    end

    wire expire_head_valid = |expire_pending_reg;
    wire [SW+1:0] expire_head = {expire_code_reg[2*expire_pick+:2], expire_pick};

    // Queue finished FINs
    wire fin_head_valid;
    wire [SW-1:0] fin_head;
    wire fin_queue_ready;

    wire command_port_request = cmd_state_reg == CMD_CHECK_REQUEST ||
        cmd_state_reg == CMD_STATE_REQUEST;
    wire take_expire = !ev_valid && expire_head_valid;
    wire take_fin = !ev_valid && !expire_head_valid && fin_head_valid;
    wire take_command = !ev_valid && !expire_head_valid && !fin_head_valid && command_port_request;
    wire take_status = !ev_valid && !expire_head_valid && !fin_head_valid &&
        !command_port_request && status_request;

    always @(posedge clk) begin
        if (take_expire) begin
            expire_pending_reg[expire_pick] <= 1'b0;
        end
        if (expire_valid) begin
            expire_pending_reg[expire_session]   <= 1'b1;
            expire_code_reg[2*expire_session+:2] <= expire_code;
        end
        if (rst) begin
            expire_pending_reg <= {SESSIONS{1'b0}};
        end
    end

    coa_fifo #(
        .WIDTH(SW),
        .DEPTH(2)
    ) u_fin_queue (
        .clk    (clk),
        .rst    (rst),
        .s_valid(fin_done_valid),
        .s_ready(fin_queue_ready),
        .s_data (fin_done_session),
        .m_valid(fin_head_valid),
        .m_ready(take_fin),
        .m_data (fin_head)
    );

    // Pick one table port owner, parser events first
    always @* begin
        owner_next = OWNER_NONE;
        st_rd_session_next = st_rd_session_reg;
        stage_code_next = ev_code;
        if (ev_valid) begin
            owner_next = OWNER_EVENT;
            st_rd_session_next = ev_session;
        end else if (take_expire) begin
            owner_next = OWNER_EXPIRE;
            st_rd_session_next = expire_head[SW-1:0];
            stage_code_next = {1'b0, expire_head[SW+1:SW]};
        end else if (take_fin) begin
            owner_next = OWNER_FIN;
            st_rd_session_next = fin_head;
        end else if (take_command) begin
            owner_next = OWNER_COMMAND;
            st_rd_session_next = command_session_reg[SW-1:0];
        end else if (take_status) begin
            owner_next = OWNER_STATUS;
            st_rd_session_next = status_session;
        end
    end

    // Forward the state write still on its way to the table
    wire state_forward = state_wr_valid_reg && state_wr_session_reg == st_rd_session_reg;
    wire [3:0] state_now = state_forward ? state_wr_state_reg : st_rd_state;
    wire closing_now = state_forward ? state_wr_closing_reg : st_rd_closing;

    // Apply one state change to the present state
    reg [3:0] state_after;
    reg closing_after;
    reg session_reset;
    reg [2:0] request_type;
    reg request_fire;
    reg fin_queue_set;
    reg [4:0] events_after;
    reg [3:0] last_error_after;

    wire command_check = owner_reg == OWNER_COMMAND && cmd_state_reg == CMD_CHECK;
    wire open_state_write = owner_reg == OWNER_COMMAND && cmd_state_reg == CMD_STATE_WAIT;
    wire state_is_open = state_now == STATE_ESTABLISHED || state_now == STATE_CLOSE_WAIT;

    always @* begin
        state_after = state_now;
        closing_after = closing_now;
        session_reset = 1'b0;
        request_type = REQUEST_RST;
        request_fire = 1'b0;
        fin_queue_set = 1'b0;
        events_after = 5'd0;
        last_error_after = LAST_ERROR_NONE;

        case (owner_reg)
            OWNER_EVENT: begin
                case (stage_code_reg)
                    EVENT_SYN_ACK: begin
                        if (state_now == STATE_SYN_SENT) begin
                            state_after = STATE_ESTABLISHED;
                            events_after[SESSION_EVENT_ESTABLISHED] = 1'b1;
                        end
                    end
                    EVENT_FIN: begin
                        events_after[SESSION_EVENT_PEER_FIN] = 1'b1;
                        case (state_now)
                            STATE_ESTABLISHED: state_after = STATE_CLOSE_WAIT;
                            STATE_FIN_WAIT_1: state_after = STATE_CLOSING;
                            STATE_FIN_WAIT_2: state_after = STATE_TIME_WAIT;
                            default: events_after[SESSION_EVENT_PEER_FIN] = 1'b0;
                        endcase
                    end
                    EVENT_FIN_ACKED: begin
                        case (state_now)
                            STATE_FIN_WAIT_1: state_after = STATE_FIN_WAIT_2;
                            STATE_CLOSING: state_after = STATE_TIME_WAIT;
                            STATE_LAST_ACK: state_after = STATE_CLOSED;
                            default: state_after = state_now;
                        endcase
                    end
                    EVENT_RST: begin
                        if (state_now != STATE_CLOSED) begin
                            state_after = STATE_CLOSED;
                            session_reset = 1'b1;
                            events_after[SESSION_EVENT_RST] = 1'b1;
                            last_error_after = LAST_ERROR_RST;
                        end
                    end
                    default: state_after = state_now;
                endcase
            end
            OWNER_EXPIRE: begin
                if (stage_code_reg[1:0] == EXPIRE_TIME_WAIT) begin
                    if (state_now == STATE_TIME_WAIT) begin
                        state_after = STATE_CLOSED;
                    end
                end else if (stage_code_reg[1:0] == EXPIRE_RTX_GIVE_UP ||
                             stage_code_reg[1:0] == EXPIRE_KEEPALIVE_GIVE_UP) begin
                    if (state_now != STATE_CLOSED) begin
                        state_after = STATE_CLOSED;
                        session_reset = 1'b1;
                        request_fire = 1'b1;
                        events_after[SESSION_EVENT_GIVE_UP] = 1'b1;
                        last_error_after = stage_code_reg[1:0] == EXPIRE_RTX_GIVE_UP ?
                            LAST_ERROR_RTX_GIVE_UP : LAST_ERROR_KEEPALIVE;
                    end
                end
            end
            OWNER_FIN: begin
                // A FIN that launch sent after the session closed is not followed up
                if (state_now == STATE_ESTABLISHED || state_now == STATE_CLOSE_WAIT) begin
                    state_after = state_now == STATE_ESTABLISHED ? STATE_FIN_WAIT_1 :
                        STATE_LAST_ACK;
                    request_type = REQUEST_FIN;
                    request_fire = 1'b1;
                end
            end
            OWNER_COMMAND: begin
                if (open_state_write) begin
                    state_after   = STATE_SYN_SENT;
                    closing_after = 1'b0;
                    request_type  = REQUEST_SYN;
                    request_fire  = 1'b1;
                end else if (command_check && command_reg == COMMAND_ABORT &&
                             state_now != STATE_CLOSED) begin
                    state_after = STATE_CLOSED;
                    session_reset = 1'b1;
                    request_fire = 1'b1;
                    last_error_after = LAST_ERROR_HOST_ABORT;
                end else if (command_check && command_reg == COMMAND_CLOSE && state_is_open &&
                             !closing_now) begin
                    closing_after = 1'b1;
                    fin_queue_set = 1'b1;
                end
            end
            default: state_after = state_now;
        endcase

        // Mark a change to CLOSED
        if (state_after == STATE_CLOSED && state_now != STATE_CLOSED) begin
            closing_after = 1'b0;
            events_after[SESSION_EVENT_CLOSED] = 1'b1;
        end
    end

    wire state_change = state_after != state_now || closing_after != closing_now;
    wire session_closes = state_after == STATE_CLOSED && state_now != STATE_CLOSED;
    wire [SW-1:0] stage_session = st_rd_session_reg;

    // Register the lookup key write, where a close wins over the open
    always @* begin
        cam_wr_valid_next   = 1'b0;
        cam_wr_session_next = cam_wr_session_reg;
        cam_wr_enable_next  = cam_wr_enable_reg;
        if (session_closes) begin
            cam_wr_valid_next   = 1'b1;
            cam_wr_session_next = stage_session;
            cam_wr_enable_next  = 1'b0;
        end else if (open_cam_load) begin
            cam_wr_valid_next   = 1'b1;
            cam_wr_session_next = command_session_reg[SW-1:0];
            cam_wr_enable_next  = 1'b1;
        end
    end

    // Check the open parameters
    wire open_mss_bad = open_mss < MSS_MIN || open_mss > MSS_MAX;
    wire open_scale_bad = open_scale > SCALE_MAX;
    wire open_session_exists = {26'd0, command_session_reg} < SESSIONS;

    // Look for orders and control frames of the session being opened
    wire [SW-1:0] open_session = command_session_reg[SW-1:0];
    wire inflight_hit = (inflight_valid[0] && inflight_session[SW-1:0] == open_session) ||
        (inflight_valid[1] && inflight_session[2*SW-1:SW] == open_session);
    wire open_quiet = !inflight_hit && !bg_pending[open_session];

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
    wire request_idle = !request_stage_valid_reg && !req_valid_reg;

    always @* begin
        cmd_state_next = cmd_state_reg;
        busy_next = busy_reg;
        command_result_next = command_result_reg;
        step_next = step_reg;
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
                step_next = 4'd0;
                if (open_quiet_reg) begin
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
                if (hdr_wr_ready) begin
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

    // Feed pending FINs to launch one at a time
    reg [SW-1:0] fin_pick;
    reg fin_pick_valid;
    reg [SESSIONS-1:0] fin_cancel;
    integer i;

    always @* begin
        fin_cancel = {SESSIONS{1'b0}};
        if (session_closes) begin
            fin_cancel[stage_session] = 1'b1;
        end
        fin_pick = {SW{1'b0}};
        fin_pick_valid = 1'b0;
        for (i = SESSIONS - 1; i >= 0; i = i - 1) begin
            if (fin_pending_reg[i] && !fin_cancel[i]) begin
                fin_pick = i[SW-1:0];
                fin_pick_valid = 1'b1;
            end
        end
    end

    wire fin_handshake = fin_req_valid_reg && fin_req_ready;
    wire fin_withdraw = fin_req_valid_reg && !fin_req_ready && session_closes &&
        fin_req_session_reg == stage_session;
    wire fin_load = (!fin_req_valid_reg || fin_handshake || fin_withdraw) && fin_pick_valid;

    always @(posedge clk) begin
        if (fin_load) begin
            fin_pending_reg[fin_pick] <= 1'b0;
        end
        if (session_closes) begin
            fin_pending_reg[stage_session] <= 1'b0;
        end
        if (fin_queue_set) begin
            fin_pending_reg[stage_session] <= 1'b1;
        end

        if (fin_load) begin
            fin_req_valid_reg   <= 1'b1;
            fin_req_session_reg <= fin_pick;
        end else if (fin_handshake || fin_withdraw) begin
            fin_req_valid_reg <= 1'b0;
        end

        if (rst) begin
            fin_pending_reg <= {SESSIONS{1'b0}};
            fin_req_valid_reg <= 1'b0;
            fin_req_session_reg <= {SW{1'b0}};
        end
    end

    // Control registers with reset
    always @(posedge clk) begin
        cmd_state_reg <= cmd_state_next;
        busy_reg <= busy_next;
        command_result_reg <= command_result_next;
        init_valid_reg <= init_valid_next;
        hdr_wr_valid_reg <= hdr_wr_valid_next;
        owner_reg <= owner_next;
        state_wr_valid_reg <= state_change;
        reset_valid_reg <= session_reset;
        cam_wr_valid_reg <= cam_wr_valid_next;
        request_stage_valid_reg <= request_fire;
        req_valid_reg <= request_stage_valid_reg;
        note_valid_reg <= |events_after || last_error_after != LAST_ERROR_NONE;

        if (rst) begin
            cmd_state_reg <= CMD_IDLE;
            busy_reg <= 1'b0;
            command_result_reg <= COMMAND_DONE;
            init_valid_reg <= 1'b0;
            hdr_wr_valid_reg <= 1'b0;
            owner_reg <= OWNER_NONE;
            state_wr_valid_reg <= 1'b0;
            reset_valid_reg <= 1'b0;
            cam_wr_valid_reg <= 1'b0;
            request_stage_valid_reg <= 1'b0;
            req_valid_reg <= 1'b0;
            note_valid_reg <= 1'b0;
        end
    end

    // Datapath registers
    always @(posedge clk) begin
        step_reg <= step_next;
        hdr_wr_data_reg <= hdr_wr_data_next;
        st_rd_session_reg <= st_rd_session_next;
        stage_code_reg <= stage_code_next;
        state_wr_session_reg <= stage_session;
        state_wr_state_reg <= state_after;
        state_wr_closing_reg <= closing_after;
        cam_wr_session_reg <= cam_wr_session_next;
        cam_wr_enable_reg <= cam_wr_enable_next;
        request_stage_type_reg <= request_type;
        request_stage_session_reg <= stage_session;
        req_type_reg <= request_stage_type_reg;
        req_session_reg <= request_stage_session_reg;
        note_events_reg <= events_after;
        note_last_error_reg <= last_error_after;
        open_quiet_reg <= open_quiet;

        // Capture the command
        if (command_start) begin
            command_reg <= command_code;
            command_session_reg <= command_session;
        end

        // Reset the registers behind control outputs, so they leave reset known
        if (rst) begin
            step_reg <= 4'd0;
            command_reg <= 4'd0;
            command_session_reg <= 6'd0;
            st_rd_session_reg <= {SW{1'b0}};
            stage_code_reg <= 3'd0;
            state_wr_session_reg <= {SW{1'b0}};
            state_wr_state_reg <= STATE_CLOSED;
            state_wr_closing_reg <= 1'b0;
            cam_wr_session_reg <= {SW{1'b0}};
            cam_wr_enable_reg <= 1'b0;
            request_stage_type_reg <= REQUEST_SYN;
            request_stage_session_reg <= {SW{1'b0}};
            req_type_reg <= REQUEST_SYN;
            req_session_reg <= {SW{1'b0}};
            note_events_reg <= 5'd0;
            note_last_error_reg <= LAST_ERROR_NONE;
        end
    end

    assign busy = busy_reg;
    assign command_result = command_result_reg;

    assign status_take = take_status;
    assign present_state = state_now;
    assign present_closing = closing_now;

    // Session table outputs
    assign st_rd_session = st_rd_session_reg;
    assign init_valid = init_valid_reg;
    assign init_session = command_session_reg[SW-1:0];
    assign init_isn = open_isn;
    assign init_loc_mss = open_mss;
    assign init_rcv_scale = open_scale;
    assign init_ip_sum = ip_sum;
    assign init_tcp_sum = tcp_sum;
    assign state_wr_valid = state_wr_valid_reg;
    assign state_wr_session = state_wr_session_reg;
    assign state_wr_state = state_wr_state_reg;
    assign state_wr_closing = state_wr_closing_reg;

    assign cam_wr_valid = cam_wr_valid_reg;
    assign cam_wr_session = cam_wr_session_reg;
    assign cam_wr_enable = cam_wr_enable_reg;

    assign fin_req_valid = fin_req_valid_reg;
    assign fin_req_session = fin_req_session_reg;
    assign reset_valid = reset_valid_reg;
    assign reset_session = state_wr_session_reg;

    assign req_valid = req_valid_reg;
    assign req_session = req_session_reg;
    assign req_type = req_type_reg;

    assign hdr_wr_valid = hdr_wr_valid_reg;
    assign hdr_wr_addr = {command_session_reg[SW-1:0], step_reg};
    assign hdr_wr_data = hdr_wr_data_reg;

    assign note_valid = note_valid_reg;
    assign note_session = state_wr_session_reg;
    assign note_events = note_events_reg;
    assign note_last_error = note_last_error_reg;

    // The queue ready is checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_ready = &{1'b0, fin_queue_ready};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule

// Coari-TOE connection state

module coa_ctrl_state #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Command sequence
    input  wire                     command_port_request,
    input  wire                     sequence_check,
    input  wire                     sequence_state_write,
    input  wire [              3:0] command,
    input  wire [SESSION_WIDTH-1:0] command_session,
    input  wire                     open_cam_load,
    output wire                     take_command,
    output wire [              3:0] state_now,
    output wire                     closing_now,
    output wire                     state_is_open,
    output wire                     session_closes,
    output wire                     request_idle,

    // Status reads through the table port
    input  wire                     s_status_request,
    input  wire [SESSION_WIDTH-1:0] s_status_session,
    output wire                     s_status_take,

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [              3:0] st_rd_state,
    input  wire                     st_rd_closing,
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
    output wire                     m_fin_req_valid,
    input  wire                     m_fin_req_ready,
    output wire [SESSION_WIDTH-1:0] m_fin_req_session,
    input  wire                     fin_done_valid,
    input  wire [SESSION_WIDTH-1:0] fin_done_session,
    output wire                     reset_valid,
    output wire [SESSION_WIDTH-1:0] reset_session,

    // Control frame requests
    output wire                     req_valid,
    output wire [SESSION_WIDTH-1:0] req_session,
    output wire [              2:0] req_type,

    // Session events to the counters
    output wire                     note_valid,
    output wire [SESSION_WIDTH-1:0] note_session,
    output wire [              4:0] note_events,
    output wire [              3:0] note_last_error
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam SESSIONS = 1 << SW;

    // Commands
    localparam [3:0] COMMAND_CLOSE = 4'd2;
    localparam [3:0] COMMAND_ABORT = 4'd3;

    // Table port owners
    localparam [2:0] OWNER_NONE = 3'd0;
    localparam [2:0] OWNER_EVENT = 3'd1;
    localparam [2:0] OWNER_EXPIRE = 3'd2;
    localparam [2:0] OWNER_FIN = 3'd3;
    localparam [2:0] OWNER_COMMAND = 3'd4;
    localparam [2:0] OWNER_STATUS = 3'd5;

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

    // Grant the table port, parser events first
    wire fin_head_valid;
    wire [SW-1:0] fin_head;
    wire fin_queue_ready;

    wire take_expire = !ev_valid && expire_head_valid;
    wire take_fin = !ev_valid && !expire_head_valid && fin_head_valid;
    assign take_command = !ev_valid && !expire_head_valid && !fin_head_valid && command_port_request;
    wire take_status = !ev_valid && !expire_head_valid && !fin_head_valid &&
        !command_port_request && s_status_request;

    // Hold the pending expiries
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

    // Queue finished FINs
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

    // Pick the table port owner and its session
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
            st_rd_session_next = command_session;
        end else if (take_status) begin
            owner_next = OWNER_STATUS;
            st_rd_session_next = s_status_session;
        end
    end

    // Forward the state write still on its way to the table
    wire state_forward = state_wr_valid_reg && state_wr_session_reg == st_rd_session_reg;
    assign state_now   = state_forward ? state_wr_state_reg : st_rd_state;
    assign closing_now = state_forward ? state_wr_closing_reg : st_rd_closing;

    // Apply one state change to the present state
    reg [3:0] state_after;
    reg closing_after;
    reg session_reset;
    reg [2:0] request_type;
    reg request_fire;
    reg fin_queue_set;
    reg [4:0] events_after;
    reg [3:0] last_error_after;

    wire command_check = owner_reg == OWNER_COMMAND && sequence_check;
    wire open_state_write = owner_reg == OWNER_COMMAND && sequence_state_write;
    assign state_is_open = state_now == STATE_ESTABLISHED || state_now == STATE_CLOSE_WAIT;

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
                end else if (command_check && command == COMMAND_ABORT &&
                             state_now != STATE_CLOSED) begin
                    state_after = STATE_CLOSED;
                    session_reset = 1'b1;
                    request_fire = 1'b1;
                    last_error_after = LAST_ERROR_HOST_ABORT;
                end else if (command_check && command == COMMAND_CLOSE && state_is_open &&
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
    assign session_closes = state_after == STATE_CLOSED && state_now != STATE_CLOSED;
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
            cam_wr_session_next = command_session;
            cam_wr_enable_next  = 1'b1;
        end
    end

    // Report the SYN, FIN or RST request still on its way
    assign request_idle = !request_stage_valid_reg && !req_valid_reg;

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

    wire fin_handshake = fin_req_valid_reg && m_fin_req_ready;
    wire fin_withdraw = fin_req_valid_reg && !m_fin_req_ready && session_closes &&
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
        owner_reg <= owner_next;
        state_wr_valid_reg <= state_change;
        reset_valid_reg <= session_reset;
        cam_wr_valid_reg <= cam_wr_valid_next;
        request_stage_valid_reg <= request_fire;
        req_valid_reg <= request_stage_valid_reg;
        note_valid_reg <= |events_after || last_error_after != LAST_ERROR_NONE;

        if (rst) begin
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

        // Reset the registers that drive outputs, to avoid X after reset
        if (rst) begin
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

    assign s_status_take = take_status;

    // Session table outputs
    assign st_rd_session = st_rd_session_reg;
    assign state_wr_valid = state_wr_valid_reg;
    assign state_wr_session = state_wr_session_reg;
    assign state_wr_state = state_wr_state_reg;
    assign state_wr_closing = state_wr_closing_reg;

    assign cam_wr_valid = cam_wr_valid_reg;
    assign cam_wr_session = cam_wr_session_reg;
    assign cam_wr_enable = cam_wr_enable_reg;

    assign m_fin_req_valid = fin_req_valid_reg;
    assign m_fin_req_session = fin_req_session_reg;
    assign reset_valid = reset_valid_reg;
    assign reset_session = state_wr_session_reg;

    assign req_valid = req_valid_reg;
    assign req_session = req_session_reg;
    assign req_type = req_type_reg;

    assign note_valid = note_valid_reg;
    assign note_session = state_wr_session_reg;
    assign note_events = note_events_reg;
    assign note_last_error = note_last_error_reg;

    // Leave the queue ready to the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_ready = &{1'b0, fin_queue_ready};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule

// Per-session timer state

module coa_timer_state #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    input wire [31:0] time_now,

    // Configuration and deadlines from the tick
    input wire [19:0] rto_initial,
    input wire        delack_now,
    input wire [31:0] initial_deadline,
    input wire [31:0] time_wait_deadline,
    input wire [31:0] delack_deadline,
    input wire [31:0] check_deadline,

    // Snooped writes
    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,

    // Segments from the parser
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_fin,
    input wire                     seg_ack_delay,
    input wire                     seg_ack_full,
    input wire [             31:0] seg_rcv_nxt,

    // ACK reports of frames sent
    input wire                     launch_ack_valid,
    input wire [SESSION_WIDTH-1:0] launch_ack_session,
    input wire [             31:0] launch_ack_value,
    input wire                     arb_ack_valid,
    input wire [SESSION_WIDTH-1:0] arb_ack_session,
    input wire [             31:0] arb_ack_value,
    input wire                     rtx_ack_valid,
    input wire [SESSION_WIDTH-1:0] rtx_ack_session,
    input wire [             31:0] rtx_ack_value,

    // Order results
    input wire                     result_valid,
    input wire [              3:0] result_code,
    input wire [SESSION_WIDTH-1:0] result_session,

    // Writes of the expiry pipeline
    input wire                     write_tx,
    input wire                     write_recheck,
    input wire [SESSION_WIDTH-1:0] write_session,
    input wire [              2:0] write_mode,
    input wire [             31:0] write_deadline,
    input wire                     write_rto_en,
    input wire [             19:0] write_rto,
    input wire                     write_retry_en,
    input wire [              7:0] write_retry,
    input wire                     write_probe_en,
    input wire [             19:0] write_probe,
    input wire                     write_keepalive_en,
    input wire [              7:0] write_keepalive,
    input wire                     write_refused_clear,
    input wire                     write_ack_clear,

    // Read port of the expiry pipeline
    input  wire [SESSION_WIDTH-1:0] read_session,
    output wire                     read_open,
    output wire [              2:0] read_mode,
    output wire [             31:0] read_deadline,
    output wire [             19:0] read_rto,
    output wire [             19:0] read_probe,
    output wire [              7:0] read_retry,
    output wire [              7:0] read_keepalive,
    output wire                     read_refused,
    output wire                     read_ack_armed,
    output wire [             31:0] read_ack_deadline,

    // Writes that drop a pipeline item, by session
    output wire [(1<<SESSION_WIDTH)-1:0] closed_hit,
    output wire [(1<<SESSION_WIDTH)-1:0] tx_hit,
    output wire [(1<<SESSION_WIDTH)-1:0] ack_hit,

    // Events for the pipeline and the RTT estimator
    output wire close_valid,
    output wire refusal_valid,
    output wire seg_ack_now_valid,

    // Wheel arms
    output wire [  (1<<SESSION_WIDTH)-1:0] tx_arm,
    output wire [5*(1<<SESSION_WIDTH)-1:0] tx_arm_slot,
    output wire                            ack_arm,
    output wire [                     4:0] ack_arm_slot
);

    `include "coa_defs.vh"
    `include "coa_timer_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam SOURCES = 3;
    localparam [SESSIONS-1:0] SESSION_ONE = {{(SESSIONS - 1) {1'b0}}, 1'b1};

    integer source;
    integer cancel;
    integer hit;

    // Per-session state
    wire [SESSIONS-1:0] session_open;
    wire [2:0] tx_mode[0:SESSIONS-1];
    wire [31:0] tx_deadline[0:SESSIONS-1];
    wire [19:0] rto_value[0:SESSIONS-1];
    wire [19:0] probe_value[0:SESSIONS-1];
    wire [7:0] retry_count[0:SESSIONS-1];
    wire [7:0] keepalive_count[0:SESSIONS-1];
    wire [SESSIONS-1:0] refused;
    wire [SESSIONS-1:0] ack_armed;
    wire [SESSIONS-1:0] ack_full;
    wire [31:0] ack_deadline[0:SESSIONS-1];
    wire [31:0] ack_target[0:SESSIONS-1];

    // SND.NXT arm stage
    reg nxt_valid_reg;
    reg [SESSION_WIDTH-1:0] nxt_session_reg;
    reg [19:0] nxt_rto_reg;

    // ACK report stage
    reg [SOURCES-1:0] cancel_valid_reg;
    reg [SESSION_WIDTH-1:0] cancel_session_reg[0:SOURCES-1];
    reg [31:0] cancel_value_reg[0:SOURCES-1];
    reg [31:0] cancel_target_reg[0:SOURCES-1];

    // Snooped state writes
    // Only a stopped timer is armed here. A pipeline item of the session takes a write to a running
    // timer after its own action, so the write never moves that timer's deadline.
    wire state_closed = state_wr_valid && state_wr_state == STATE_CLOSED;
    wire state_time_wait = state_wr_valid && state_wr_state == STATE_TIME_WAIT;
    wire state_other = state_wr_valid && !state_closed && !state_time_wait;
    wire state_check = state_other && session_open[state_wr_session] &&
        tx_mode[state_wr_session] == MODE_NONE;

    // Arm the RTO when SND.NXT advances with nothing outstanding
    wire [2:0] nxt_mode = tx_mode[nxt_session_reg];
    wire nxt_arm = nxt_valid_reg && session_open[nxt_session_reg] && nxt_mode != MODE_RTO &&
        nxt_mode != MODE_TIME_WAIT;
    wire [31:0] nxt_deadline = time_now + {12'd0, nxt_rto_reg};

    always @(posedge clk) begin
        if (rst) begin
            nxt_valid_reg <= 1'b0;
        end else begin
            nxt_valid_reg <= nxt_wr_valid;
        end
    end

    // Take an RTO written by the pipeline in the same cycle
    wire nxt_rto_now = write_rto_en && write_session == nxt_wr_session;

    always @(posedge clk) begin
        nxt_session_reg <= nxt_wr_session;
        nxt_rto_reg     <= nxt_rto_now ? write_rto : rto_value[nxt_wr_session];
    end

    // Restart TIME_WAIT on a FIN sent again by the peer
    // The restart is taken at seg_valid rather than with the segment's action, so it drops a
    // TIME_WAIT expiry that is in flight and has not acted.
    wire seg_restart = seg_valid && seg_fin && session_open[seg_session] &&
        tx_mode[seg_session] == MODE_TIME_WAIT;

    // Refusals for credit start the probe
    wire [2:0] result_mode = tx_mode[result_session];
    wire result_credit = result_valid && result_code == RESULT_REFUSED_CREDIT &&
        session_open[result_session];
    wire result_check = result_credit && (result_mode == MODE_NONE || result_mode == MODE_KEEPALIVE);

    // Delayed ACK decision at the segment
    // A cancel in the same cycle comes first, so the segment then arms the timer afresh.
    wire seg_ack = seg_valid && seg_ack_delay && session_open[seg_session];
    wire seg_cancelled;
    wire seg_ack_now = delack_now || (seg_ack_full && ack_full[seg_session] && !seg_cancelled);
    wire seg_ack_arm = seg_ack && !seg_ack_now && (!ack_armed[seg_session] || seg_cancelled);

    // Cancel a pending ACK when a frame acknowledges its target
    wire [SOURCES-1:0] report_valid = {rtx_ack_valid, arb_ack_valid, launch_ack_valid};
    wire [SESSION_WIDTH-1:0] report_session[0:SOURCES-1];
    wire [31:0] report_value[0:SOURCES-1];
    reg [SOURCES-1:0] cancel_now;
    reg [SOURCES-1:0] cancel_seg;
    /* verilator lint_off UNUSEDSIGNAL */
    // Sequence compares use the sign of the difference only
    reg [31:0] cancel_ahead;
    /* verilator lint_on UNUSEDSIGNAL */

    assign report_session[0] = launch_ack_session;
    assign report_session[1] = arb_ack_session;
    assign report_session[2] = rtx_ack_session;
    assign report_value[0]   = launch_ack_value;
    assign report_value[1]   = arb_ack_value;
    assign report_value[2]   = rtx_ack_value;

    // Compare a report with the target of a segment in the same cycle
    always @(posedge clk) begin
        for (source = 0; source < SOURCES; source = source + 1) begin
            cancel_session_reg[source] <= report_session[source];
            cancel_value_reg[source] <= report_value[source];
            cancel_target_reg[source]  <= seg_ack && seg_session == report_session[source] ?
                seg_rcv_nxt : ack_target[report_session[source]];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            cancel_valid_reg <= {SOURCES{1'b0}};
        end else begin
            cancel_valid_reg <= report_valid;
        end
    end

    // Cancel at or above the target
    always @* begin
        for (cancel = 0; cancel < SOURCES; cancel = cancel + 1) begin
            cancel_ahead = cancel_value_reg[cancel] - cancel_target_reg[cancel];
            cancel_now[cancel] = cancel_valid_reg[cancel] && !cancel_ahead[31];
            cancel_seg[cancel] = cancel_now[cancel] && cancel_session_reg[cancel] == seg_session;
        end
    end

    assign seg_cancelled = |cancel_seg;

    // Cancels of a pending ACK, by session
    reg [SESSIONS-1:0] cancel_hit;

    always @* begin
        cancel_hit = {SESSIONS{1'b0}};
        for (hit = 0; hit < SOURCES; hit = hit + 1) begin
            if (cancel_now[hit]) begin
                cancel_hit[cancel_session_reg[hit]] = 1'b1;
            end
        end
    end

    // Writes that set a timer, by session
    // A delayed-ACK segment that only raises the target rides along with an ACK expiry in flight,
    // because the ACK is built after the segment's RCV.NXT write.
    wire [SESSIONS-1:0] init_hot = init_valid ? SESSION_ONE << init_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] state_hot = SESSION_ONE << state_wr_session;
    wire [SESSIONS-1:0] nxt_hot = nxt_arm ? SESSION_ONE << nxt_session_reg : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] result_hot = result_check ? SESSION_ONE << result_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] restart_hot = seg_restart ? SESSION_ONE << seg_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] seg_hot = seg_ack && seg_ack_now ? SESSION_ONE << seg_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] closed_state_hot = state_closed ? state_hot : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] tx_state_hot = state_time_wait || state_check ? state_hot : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] reset_hot = init_hot | closed_state_hot;

    assign closed_hit = reset_hot;
    assign tx_hit     = reset_hot | tx_state_hot | restart_hot | nxt_hot | result_hot;
    assign ack_hit    = reset_hot | seg_hot | cancel_hit;

    // Per-session timers
    genvar g;
    generate
        for (g = 0; g < SESSIONS; g = g + 1) begin : g_session
            localparam [SESSION_WIDTH-1:0] INDEX = g;

            reg open_reg;
            reg [2:0] mode_reg;
            reg [31:0] deadline_reg;
            reg [19:0] rto_reg;
            reg [19:0] probe_reg;
            reg [7:0] retry_reg;
            reg [7:0] keepalive_reg;
            reg refused_reg;
            reg ack_armed_reg;
            reg ack_full_reg;
            reg [31:0] ack_deadline_reg;
            reg [31:0] ack_target_reg;
            reg tx_write;
            reg [2:0] tx_write_mode;
            reg [31:0] tx_write_deadline;

            // Decode writes to this session
            wire init_hit = init_valid && init_session == INDEX;
            wire state_hit = state_wr_valid && state_wr_session == INDEX;
            wire close_hit = state_hit && state_closed;
            wire check_hit = (state_hit && state_check) || (result_check && result_session == INDEX);
            wire write_hit = write_session == INDEX;
            wire seg_hit = seg_ack && seg_session == INDEX;
            wire restart_hit = seg_restart && seg_session == INDEX;

            // Pick the transmit timer write by priority
            always @* begin
                tx_write          = 1'b1;
                tx_write_mode     = MODE_NONE;
                tx_write_deadline = write_deadline;
                if (init_hit) begin
                    tx_write_mode     = MODE_RTO;
                    tx_write_deadline = initial_deadline;
                end else if (close_hit) begin
                    tx_write_mode = MODE_NONE;
                end else if ((state_hit && state_time_wait) || restart_hit) begin
                    tx_write_mode     = MODE_TIME_WAIT;
                    tx_write_deadline = time_wait_deadline;
                end else if (nxt_arm && nxt_session_reg == INDEX) begin
                    tx_write_mode     = MODE_RTO;
                    tx_write_deadline = nxt_deadline;
                end else if (check_hit || (write_recheck && write_hit)) begin
                    tx_write_mode     = MODE_CHECK;
                    tx_write_deadline = check_deadline;
                end else if (write_tx && write_hit) begin
                    tx_write_mode = write_mode;
                end else begin
                    tx_write = 1'b0;
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    mode_reg <= MODE_NONE;
                end else if (tx_write) begin
                    mode_reg <= tx_write_mode;
                end
            end

            always @(posedge clk) begin
                if (tx_write) begin
                    deadline_reg <= tx_write_deadline;
                end
            end

            // RTO, retries, probe interval and keepalive count
            always @(posedge clk) begin
                if (init_hit) begin
                    rto_reg       <= rto_initial;
                    retry_reg     <= 8'd0;
                    keepalive_reg <= 8'd0;
                end else if (write_hit) begin
                    if (write_rto_en) begin
                        rto_reg <= write_rto;
                    end
                    if (write_retry_en) begin
                        retry_reg <= write_retry;
                    end
                    if (write_keepalive_en) begin
                        keepalive_reg <= write_keepalive;
                    end
                    if (write_probe_en) begin
                        probe_reg <= write_probe;
                    end
                end
            end

            // Open and refusal flags
            always @(posedge clk) begin
                if (rst || close_hit) begin
                    open_reg    <= 1'b0;
                    refused_reg <= 1'b0;
                end else if (init_hit) begin
                    open_reg    <= 1'b1;
                    refused_reg <= 1'b0;
                end else if (result_credit && result_session == INDEX) begin
                    refused_reg <= 1'b1;
                end else if (write_refused_clear && write_hit) begin
                    refused_reg <= 1'b0;
                end
            end

            // Delayed ACK state
            // An expiry in flight takes a segment of the same cycle with it, because the ACK it
            // requests is built after the segment's RCV.NXT write.
            always @(posedge clk) begin
                if (rst || init_hit || close_hit) begin
                    ack_armed_reg <= 1'b0;
                    ack_full_reg  <= 1'b0;
                end else if ((seg_hit && seg_ack_now) || (write_ack_clear && write_hit)) begin
                    ack_armed_reg <= 1'b0;
                    ack_full_reg  <= 1'b0;
                end else if (seg_hit) begin
                    ack_armed_reg <= 1'b1;
                    ack_full_reg  <= seg_ack_full || (ack_full_reg && !cancel_hit[g]);
                end else if (cancel_hit[g]) begin
                    ack_armed_reg <= 1'b0;
                    ack_full_reg  <= 1'b0;
                end
            end

            always @(posedge clk) begin
                if (seg_hit && !seg_ack_now && (!ack_armed_reg || cancel_hit[g])) begin
                    ack_deadline_reg <= delack_deadline;
                end
                if (seg_hit) begin
                    ack_target_reg <= seg_rcv_nxt;
                end
            end

            assign tx_arm[g]           = tx_write && tx_write_mode != MODE_NONE;
            assign tx_arm_slot[5*g+:5] = tx_write_deadline[4:0];
            assign session_open[g]     = open_reg;
            assign tx_mode[g]          = mode_reg;
            assign tx_deadline[g]      = deadline_reg;
            assign rto_value[g]        = rto_reg;
            assign probe_value[g]      = probe_reg;
            assign retry_count[g]      = retry_reg;
            assign keepalive_count[g]  = keepalive_reg;
            assign refused[g]          = refused_reg;
            assign ack_armed[g]        = ack_armed_reg;
            assign ack_full[g]         = ack_full_reg;
            assign ack_deadline[g]     = ack_deadline_reg;
            assign ack_target[g]       = ack_target_reg;
        end
    endgenerate

    assign read_open         = session_open[read_session];
    assign read_mode         = tx_mode[read_session];
    assign read_deadline     = tx_deadline[read_session];
    assign read_rto          = rto_value[read_session];
    assign read_probe        = probe_value[read_session];
    assign read_retry        = retry_count[read_session];
    assign read_keepalive    = keepalive_count[read_session];
    assign read_refused      = refused[read_session];
    assign read_ack_armed    = ack_armed[read_session];
    assign read_ack_deadline = ack_deadline[read_session];

    assign close_valid       = state_closed;
    assign refusal_valid     = result_credit;
    assign seg_ack_now_valid = seg_ack && seg_ack_now;
    assign ack_arm           = seg_ack_arm;
    assign ack_arm_slot      = delack_deadline[4:0];

endmodule

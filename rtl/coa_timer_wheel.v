// Timer wheel

module coa_timer_wheel #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Configuration
    input  wire [15:0] cfg_tick_increment,
    input  wire [15:0] cfg_tick_modulus,
    input  wire [19:0] cfg_rto_min,
    input  wire [19:0] cfg_rto_max,
    input  wire [19:0] cfg_rto_initial,
    input  wire [ 7:0] cfg_retry_limit,
    input  wire [15:0] cfg_delack_time,
    input  wire [31:0] cfg_keepalive_idle,
    input  wire [31:0] cfg_keepalive_interval,
    input  wire [ 7:0] cfg_keepalive_count,
    input  wire [31:0] cfg_time_wait,
    output wire [31:0] time_now,

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [              3:0] st_state,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire [             13:0] st_credit,
    input  wire [             10:0] st_eff_mss,
    input  wire                     st_wnd_zero,
    /* verilator lint_off UNUSEDSIGNAL */
    // A FIN in flight already shows as SND.UNA below SND.NXT
    input  wire                     st_fin_sent,
    /* verilator lint_on UNUSEDSIGNAL */

    // Snooped writes
    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,

    // Segments from the parser
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_una_en,
    input wire [             31:0] seg_una,
    input wire                     seg_ack_delay,
    input wire                     seg_ack_full,
    input wire [             31:0] seg_rcv_nxt,
    input wire                     seg_fin,

    // Frames sent
    input wire                     rtx_sent_valid,
    input wire [SESSION_WIDTH-1:0] rtx_sent_session,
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

    // Expiries
    output wire                     rto_valid,
    output wire [SESSION_WIDTH-1:0] rto_session,
    output wire                     req_valid,
    output wire [SESSION_WIDTH-1:0] req_session,
    output wire [              2:0] req_type,
    output wire                     expire_valid,
    output wire [SESSION_WIDTH-1:0] expire_session,
    output wire [              1:0] expire_code
);

    `include "coa_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam TIMERS = 2 * SESSIONS;
    localparam TIMER_WIDTH = SESSION_WIDTH + 1;
    localparam SLOTS = 32;
    localparam SOURCES = 3;
    localparam [30:0] DELAY_LIMIT = {31{1'b1}};

    // Transmit timer uses
    localparam [2:0] MODE_NONE = 3'd0;
    localparam [2:0] MODE_CHECK = 3'd1;
    localparam [2:0] MODE_RTO = 3'd2;
    localparam [2:0] MODE_PROBE = 3'd3;
    localparam [2:0] MODE_KEEPALIVE = 3'd4;
    localparam [2:0] MODE_TIME_WAIT = 3'd5;

    // Work items of the expiry pipeline
    localparam [1:0] KIND_TX = 2'd0;
    localparam [1:0] KIND_ACK = 2'd1;
    localparam [1:0] KIND_SEGMENT = 2'd2;

    integer source;
    integer cancel;
    integer hit;
    integer timer;

    // Tick
    reg [16:0] phase_reg;
    reg [16:0] phase_gap_reg;
    reg tick_reg;
    reg [31:0] time_now_reg;

    // Configuration as used
    reg [19:0] rto_low_reg;
    reg [19:0] rto_high_reg;
    reg [19:0] rto_initial_reg;
    reg [31:0] time_wait_delay_reg;
    reg [31:0] keepalive_idle_delay_reg;
    reg [31:0] keepalive_interval_delay_reg;
    reg [7:0] keepalive_limit_reg;
    reg keepalive_enabled_reg;
    reg delack_now_reg;

    // Deadlines of arms that take a configured delay
    reg [31:0] initial_deadline_reg;
    reg [31:0] time_wait_deadline_reg;
    reg [31:0] delack_deadline_reg;
    reg [31:0] check_deadline_reg;

    // Per-session timer state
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

    // Wheel slots, ACK timers in the upper half
    wire [TIMERS-1:0] wheel_mem[0:SLOTS-1];
    reg [TIMERS-1:0] visit_reg;
    reg [4:0] visit_slot_reg;
    reg [31:0] visited_reg;

    // SND.NXT arm stage
    reg nxt_valid_reg;
    reg [SESSION_WIDTH-1:0] nxt_session_reg;
    reg [19:0] nxt_rto_reg;

    // Segment held for its turn in the pipeline
    reg seg_una_en_reg;
    reg [SESSION_WIDTH-1:0] seg_session_reg;
    reg seg_refused_reg;
    reg seg_ack_now_reg;
    reg seg_fin_reg;

    // ACK report stage
    reg [SOURCES-1:0] cancel_valid_reg;
    reg [SESSION_WIDTH-1:0] cancel_session_reg[0:SOURCES-1];
    reg [31:0] cancel_value_reg[0:SOURCES-1];
    reg [31:0] cancel_target_reg[0:SOURCES-1];

    // Pipeline stage one: session table and timer state read
    reg one_valid_reg;
    reg [1:0] one_kind_reg;
    reg [SESSION_WIDTH-1:0] one_session_reg;
    reg [19:0] one_base_reg;

    // Pipeline stage two: due and use
    reg two_valid_reg;
    reg [1:0] two_kind_reg;
    reg [SESSION_WIDTH-1:0] two_session_reg;
    reg two_kill_reg;
    reg two_kill_all_reg;
    reg two_nxt_seen_reg;
    reg two_state_later_reg;
    reg two_refusal_later_reg;
    reg [2:0] two_mode_reg;
    reg [31:0] two_deadline_reg;
    reg two_ack_armed_reg;
    reg [19:0] two_rto_reg;
    reg [19:0] two_probe_reg;
    reg [19:0] two_base_reg;
    reg [7:0] two_retry_reg;
    reg [7:0] two_keepalive_reg;
    reg two_refused_reg;
    reg [3:0] two_state_reg;
    reg [31:0] two_una_reg;
    reg [31:0] two_nxt_reg;
    reg two_credit_low_reg;
    reg two_wnd_zero_reg;

    // Pipeline stage three: act
    reg three_valid_reg;
    reg [1:0] three_kind_reg;
    reg [SESSION_WIDTH-1:0] three_session_reg;
    reg three_kill_reg;
    reg three_kill_all_reg;
    reg three_nxt_seen_reg;
    reg three_state_later_reg;
    reg three_refusal_later_reg;
    reg three_rto_held_reg;
    reg [19:0] three_arm_reg;
    reg three_keep_reg;
    reg [4:0] three_keep_slot_reg;
    reg three_tx_write_reg;
    reg [2:0] three_mode_reg;
    reg [31:0] three_delay_reg;
    reg three_rto_write_reg;
    reg [19:0] three_rto_reg;
    reg three_retry_write_reg;
    reg [7:0] three_retry_reg;
    reg three_probe_write_reg;
    reg [19:0] three_probe_reg;
    reg three_keepalive_write_reg;
    reg [7:0] three_keepalive_reg;
    reg three_refused_clear_reg;
    reg three_ack_clear_reg;
    reg three_rto_out_reg;
    reg three_drop_reg;
    reg three_req_out_reg;
    reg [2:0] three_req_type_reg;
    reg three_expire_out_reg;
    reg [1:0] three_expire_code_reg;

    // Outputs
    reg [SESSION_WIDTH-1:0] st_rd_session_reg;
    reg rto_valid_reg;
    reg [SESSION_WIDTH-1:0] rto_session_reg;
    reg req_valid_reg;
    reg [SESSION_WIDTH-1:0] req_session_reg;
    reg [2:0] req_type_reg;
    reg expire_valid_reg;
    reg [SESSION_WIDTH-1:0] expire_session_reg;
    reg [1:0] expire_code_reg;

    // Add the increment or wrap by the modulus
    wire [16:0] phase_added = phase_reg + {1'b0, cfg_tick_increment};
    wire [17:0] phase_wrapped = {1'b0, phase_reg} - {1'b0, phase_gap_reg};
    wire phase_wrap = !phase_wrapped[17];

    always @(posedge clk) begin
        phase_gap_reg <= {1'b0, cfg_tick_modulus} - {1'b0, cfg_tick_increment};
    end

    always @(posedge clk) begin
        if (rst) begin
            phase_reg    <= 17'd0;
            tick_reg     <= 1'b0;
            time_now_reg <= 32'd0;
        end else begin
            phase_reg    <= phase_wrap ? phase_wrapped[16:0] : phase_added;
            tick_reg     <= phase_wrap;
            time_now_reg <= time_now_reg + {31'd0, tick_reg};
        end
    end

    // Limit the configured delays
    // Take a zero delay as 1 us and cut long ones to 2^31 - 1, because deadlines are compared
    // modulo 2^32.
    wire [31:0] time_wait_delay = cfg_time_wait[31] ? {1'b0, DELAY_LIMIT} :
        cfg_time_wait == 32'd0 ? 32'd1 : cfg_time_wait;
    wire [31:0] keepalive_idle_delay = cfg_keepalive_idle[31] ? {1'b0, DELAY_LIMIT} :
        cfg_keepalive_idle;
    wire [31:0] keepalive_interval_delay = cfg_keepalive_interval[31] ? {1'b0, DELAY_LIMIT} :
        cfg_keepalive_interval == 32'd0 ? 32'd1 : cfg_keepalive_interval;

    wire [19:0] rto_max_floor = cfg_rto_max == 20'd0 ? 20'd1 : cfg_rto_max;
    wire [19:0] rto_min_floor = cfg_rto_min == 20'd0 ? 20'd1 : cfg_rto_min;

    wire [19:0] rto_low = rto_min_floor < rto_max_floor ? rto_min_floor : rto_max_floor;
    wire [7:0] keepalive_limit = cfg_keepalive_count == 8'd0 ? 8'd1 : cfg_keepalive_count;
    wire [19:0] rto_initial_clamped = cfg_rto_initial < rto_low_reg ? rto_low_reg :
        cfg_rto_initial > rto_high_reg ? rto_high_reg : cfg_rto_initial;

    always @(posedge clk) begin
        rto_high_reg                 <= rto_max_floor;
        rto_low_reg                  <= rto_low;
        rto_initial_reg              <= rto_initial_clamped;
        time_wait_delay_reg          <= time_wait_delay;
        keepalive_idle_delay_reg     <= keepalive_idle_delay;
        keepalive_interval_delay_reg <= keepalive_interval_delay;
        keepalive_limit_reg          <= keepalive_limit;
        keepalive_enabled_reg        <= cfg_keepalive_idle != 32'd0;
        delack_now_reg               <= cfg_delack_time == 16'd0;
    end

    // Prepare deadlines for the next cycle
    // Add a tick due at this edge as a carry in, so a deadline counts from the time the arm sees.
    wire [31:0] time_base = rst ? 32'd0 : time_now_reg;
    wire [31:0] time_carry = {31'd0, tick_reg && !rst};

    always @(posedge clk) begin
        initial_deadline_reg   <= time_base + {12'd0, rto_initial_reg} + time_carry;
        time_wait_deadline_reg <= time_base + time_wait_delay_reg + time_carry;
        delack_deadline_reg    <= time_base + {16'd0, cfg_delack_time} + time_carry;
        check_deadline_reg     <= time_base + 32'd1 + time_carry;
    end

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
    wire [31:0] nxt_deadline = time_now_reg + {12'd0, nxt_rto_reg};

    always @(posedge clk) begin
        if (rst) begin
            nxt_valid_reg <= 1'b0;
        end else begin
            nxt_valid_reg <= nxt_wr_valid;
        end
    end

    // Take an RTO written by the pipeline in the same cycle
    wire nxt_rto_now;

    always @(posedge clk) begin
        nxt_session_reg <= nxt_wr_session;
        nxt_rto_reg     <= nxt_rto_now ? three_rto_reg : rto_value[nxt_wr_session];
    end

    // Refusals for credit start the probe
    wire [2:0] result_mode = tx_mode[result_session];
    wire result_credit = result_valid && result_code == RESULT_REFUSED_CREDIT &&
        session_open[result_session];
    wire result_check = result_credit && (result_mode == MODE_NONE || result_mode == MODE_KEEPALIVE);

    // Delayed ACK decision at the segment
    // A cancel in the same cycle comes first, so the segment then arms the timer afresh.
    wire seg_ack = seg_valid && seg_ack_delay && session_open[seg_session];
    wire seg_cancelled;
    wire seg_ack_now = delack_now_reg || (seg_ack_full && ack_full[seg_session] && !seg_cancelled);
    wire seg_ack_arm = seg_ack && !seg_ack_now && (!ack_armed[seg_session] || seg_cancelled);

    // Cancel a pending ACK when a frame acknowledges its target
    wire [SOURCES-1:0] report_valid = {rtx_ack_valid, arb_ack_valid, launch_ack_valid};
    wire [SESSION_WIDTH-1:0] report_session[0:SOURCES-1];
    wire [31:0] report_value[0:SOURCES-1];
    reg [SOURCES-1:0] cancel_now;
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
            cancel_value_reg[source]   <= report_value[source];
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
    reg [SOURCES-1:0] cancel_seg;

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

    // Writes that overtake a pipeline item, by session
    localparam [SESSIONS-1:0] SESSION_ONE = {{(SESSIONS - 1) {1'b0}}, 1'b1};

    wire [SESSIONS-1:0] init_hot = init_valid ? SESSION_ONE << init_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] state_hot = SESSION_ONE << state_wr_session;
    wire [SESSIONS-1:0] nxt_hot = nxt_arm ? SESSION_ONE << nxt_session_reg : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] result_hot = result_check ? SESSION_ONE << result_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] seg_hot = seg_ack && seg_ack_now ? SESSION_ONE << seg_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] closed_state_hot = state_closed ? state_hot : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] tx_state_hot = state_time_wait || state_check ? state_hot : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] closed_hit = init_hot | closed_state_hot;

    // Drop an item only when its timer is armed, restarted or stopped meanwhile
    // A delayed-ACK segment that only raises the target rides along with an ACK expiry in flight,
    // because the ACK is built after the segment's RCV.NXT write.
    wire [SESSIONS-1:0] tx_hit = closed_hit | tx_state_hot | nxt_hot | result_hot;
    wire [SESSIONS-1:0] ack_hit = closed_hit | seg_hot | cancel_hit;

    // A segment item at stage three that writes the transmit timer drops the item behind it
    wire three_segment = three_valid_reg && three_kind_reg == KIND_SEGMENT;
    wire three_segment_write;

    wire one_tx_overtaken = tx_hit[one_session_reg] ||
        (one_kind_reg == KIND_TX && three_segment_write && three_session_reg == one_session_reg);
    wire two_tx_overtaken = tx_hit[two_session_reg] ||
        (two_kind_reg == KIND_TX && three_segment_write && three_session_reg == two_session_reg);

    // Note state writes and refusals that an item's decision did not see
    wire one_state_later = state_other && state_wr_session == one_session_reg;
    wire two_state_later = state_other && state_wr_session == two_session_reg;
    wire three_state_later = three_state_later_reg ||
        (state_other && state_wr_session == three_session_reg);
    wire one_refusal_later = result_credit && result_session == one_session_reg;
    wire two_refusal_later = result_credit && result_session == two_session_reg;
    wire three_refusal_later = three_refusal_later_reg ||
        (result_credit && result_session == three_session_reg);
    wire one_overtaken = one_kind_reg == KIND_ACK ? ack_hit[one_session_reg] : one_tx_overtaken;
    wire two_overtaken = two_kind_reg == KIND_ACK ? ack_hit[two_session_reg] : two_tx_overtaken;
    wire three_overtaken = three_kind_reg == KIND_ACK ? ack_hit[three_session_reg] :
        tx_hit[three_session_reg];

    // Start the next slot once the previous visit is done
    reg visit_found;
    reg [TIMER_WIDTH-1:0] visit_index;
    wire visit_empty = visit_reg == {TIMERS{1'b0}};
    wire [4:0] next_slot = visited_reg[4:0] + 5'd1;
    wire visit_start = visit_empty && visited_reg != time_now_reg;
    wire rtt_done_valid;
    wire [SESSION_WIDTH-1:0] rtt_done_session;
    wire [19:0] rtt_done_rto;
    wire visit_take = visit_found && !rtt_done_valid;

    // Find the lowest set timer of the slot
    always @* begin
        visit_found = 1'b0;
        visit_index = {TIMER_WIDTH{1'b0}};
        for (timer = TIMERS - 1; timer >= 0; timer = timer - 1) begin
            if (visit_reg[timer]) begin
                visit_found = 1'b1;
                visit_index = timer[TIMER_WIDTH-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            visit_reg      <= {TIMERS{1'b0}};
            visit_slot_reg <= 5'd0;
            visited_reg    <= 32'd0;
        end else if (visit_start) begin
            visit_reg      <= wheel_mem[next_slot];
            visit_slot_reg <= next_slot;
            visited_reg    <= visited_reg + 32'd1;
        end else if (visit_take) begin
            visit_reg[visit_index] <= 1'b0;
        end
    end

    // Issue a visited timer or a finished segment
    // A finished segment takes the cycle and the visit waits.
    always @(posedge clk) begin
        if (rst) begin
            one_valid_reg <= 1'b0;
        end else begin
            one_valid_reg <= visit_take || rtt_done_valid;
        end
    end

    always @(posedge clk) begin
        if (rtt_done_valid) begin
            one_kind_reg    <= KIND_SEGMENT;
            one_session_reg <= rtt_done_session;
            one_base_reg    <= rtt_done_rto;
        end else begin
            one_kind_reg    <= visit_index[SESSION_WIDTH] ? KIND_ACK : KIND_TX;
            one_session_reg <= visit_index[SESSION_WIDTH-1:0];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            st_rd_session_reg <= {SESSION_WIDTH{1'b0}};
        end else if (rtt_done_valid) begin
            st_rd_session_reg <= rtt_done_session;
        end else if (visit_take) begin
            st_rd_session_reg <= visit_index[SESSION_WIDTH-1:0];
        end
    end

    // Read the timer state and the session table
    always @(posedge clk) begin
        if (rst) begin
            two_valid_reg <= 1'b0;
        end else begin
            two_valid_reg <= one_valid_reg;
        end
    end

    wire [31:0] one_deadline = one_kind_reg == KIND_ACK ? ack_deadline[one_session_reg] :
        tx_deadline[one_session_reg];
    wire one_credit_low = st_credit < {3'b000, st_eff_mss};

    // A segment of a session closed since its RTT step does nothing
    wire one_reset = closed_hit[one_session_reg];
    wire one_segment_closed = one_kind_reg == KIND_SEGMENT && !session_open[one_session_reg];
    wire one_closed = one_reset || one_segment_closed;

    always @(posedge clk) begin
        two_kind_reg       <= one_kind_reg;
        two_session_reg    <= one_session_reg;
        two_kill_reg       <= one_overtaken;
        two_kill_all_reg   <= one_closed;
        two_nxt_seen_reg   <= nxt_wr_valid && nxt_wr_session == one_session_reg;
        two_state_later_reg   <= one_state_later;
        two_refusal_later_reg <= one_refusal_later;
        two_mode_reg       <= tx_mode[one_session_reg];
        two_deadline_reg   <= one_deadline;
        two_ack_armed_reg  <= ack_armed[one_session_reg];
        two_rto_reg        <= rto_value[one_session_reg];
        two_probe_reg      <= probe_value[one_session_reg];
        two_base_reg       <= one_base_reg;
        two_retry_reg      <= retry_count[one_session_reg];
        two_keepalive_reg  <= keepalive_count[one_session_reg];
        two_refused_reg    <= refused[one_session_reg];
        two_state_reg      <= st_state;
        two_una_reg        <= st_snd_una;
        two_nxt_reg        <= st_snd_nxt;
        two_credit_low_reg <= one_credit_low;
        two_wnd_zero_reg   <= st_wnd_zero;
    end

    // Decide the use and the action
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] two_late = time_now_reg - two_deadline_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    wire two_due = !two_late[31];
    wire two_outstanding = two_una_reg != two_nxt_reg;
    wire two_idle_state = two_state_reg == STATE_ESTABLISHED || two_state_reg == STATE_CLOSE_WAIT;
    wire [20:0] rto_doubled = {two_rto_reg, 1'b0};
    wire [20:0] probe_doubled = {two_probe_reg, 1'b0};
    wire [19:0] rto_backoff = rto_doubled > {1'b0, rto_high_reg} ? rto_high_reg : rto_doubled[19:0];
    wire [19:0] probe_backoff = probe_doubled > {1'b0, rto_high_reg} ? rto_high_reg :
        probe_doubled[19:0];
    reg [2:0] two_use;

    always @* begin
        if (two_state_reg == STATE_TIME_WAIT) begin
            two_use = MODE_TIME_WAIT;
        end else if (two_outstanding && two_state_reg != STATE_CLOSED) begin
            two_use = MODE_RTO;
        end else if (two_idle_state && (two_credit_low_reg || two_refused_reg)) begin
            two_use = MODE_PROBE;
        end else if (two_idle_state && keepalive_enabled_reg) begin
            two_use = MODE_KEEPALIVE;
        end else begin
            two_use = MODE_NONE;
        end
    end

    reg act_keep;
    reg act_tx_write;
    reg [2:0] act_mode;
    reg [31:0] act_delay;
    reg act_rto_write;
    reg [19:0] act_rto;
    reg act_retry_write;
    reg [7:0] act_retry;
    reg act_probe_write;
    reg [19:0] act_probe;
    reg act_keepalive_write;
    reg [7:0] act_keepalive;
    reg act_refused_clear;
    reg act_ack_clear;
    reg act_rto_out;
    reg act_drop;
    reg act_req_out;
    reg [2:0] act_req_type;
    reg act_expire_out;
    reg [1:0] act_expire_code;

    always @* begin
        act_keep            = 1'b0;
        act_tx_write        = 1'b0;
        act_mode            = MODE_NONE;
        act_delay           = {12'd0, two_rto_reg};
        act_rto_write       = 1'b0;
        act_rto             = two_base_reg;
        act_retry_write     = 1'b0;
        act_retry           = 8'd0;
        act_probe_write     = 1'b0;
        act_probe           = two_rto_reg;
        act_keepalive_write = 1'b0;
        act_keepalive       = 8'd0;
        act_refused_clear   = 1'b0;
        act_ack_clear       = 1'b0;
        act_rto_out         = 1'b0;
        act_drop            = 1'b0;
        act_req_out         = 1'b0;
        act_req_type        = REQUEST_ACK;
        act_expire_out      = 1'b0;
        act_expire_code     = EXPIRE_TIME_WAIT;

        case (two_kind_reg)
            KIND_ACK: begin
                // Send the delayed ACK
                if (two_ack_armed_reg && !two_due) begin
                    act_keep = 1'b1;
                end else if (two_ack_armed_reg) begin
                    act_ack_clear = 1'b1;
                    act_req_out   = 1'b1;
                end
            end

            KIND_TX: begin
                if (two_mode_reg != MODE_NONE && !two_due) begin
                    act_keep = 1'b1;
                end else if (two_mode_reg != MODE_NONE && two_mode_reg == two_use) begin
                    // Expire in the use the timer was armed for
                    act_tx_write = 1'b1;
                    case (two_use)
                        MODE_RTO: begin
                            act_drop = 1'b1;
                            if (two_wnd_zero_reg) begin
                                // Probe a closed window, without a retry
                                act_mode      = MODE_RTO;
                                act_delay     = {12'd0, rto_backoff};
                                act_rto_write = 1'b1;
                                act_rto       = rto_backoff;
                                act_req_out   = 1'b1;
                                act_req_type  = REQUEST_PROBE;
                            end else if (two_retry_reg >= cfg_retry_limit) begin
                                act_expire_out  = 1'b1;
                                act_expire_code = EXPIRE_RTX_GIVE_UP;
                            end else begin
                                act_mode        = MODE_RTO;
                                act_delay       = {12'd0, rto_backoff};
                                act_rto_write   = 1'b1;
                                act_rto         = rto_backoff;
                                act_retry_write = 1'b1;
                                act_retry       = two_retry_reg + 8'd1;
                                act_rto_out     = 1'b1;
                            end
                        end
                        MODE_PROBE: begin
                            act_mode        = MODE_PROBE;
                            act_delay       = {12'd0, probe_backoff};
                            act_probe_write = 1'b1;
                            act_probe       = probe_backoff;
                            act_req_out     = 1'b1;
                            act_req_type    = REQUEST_PROBE;
                        end
                        MODE_KEEPALIVE: begin
                            if (two_keepalive_reg >= keepalive_limit_reg) begin
                                act_expire_out  = 1'b1;
                                act_expire_code = EXPIRE_KEEPALIVE_GIVE_UP;
                            end else begin
                                act_mode            = MODE_KEEPALIVE;
                                act_delay           = keepalive_interval_delay_reg;
                                act_keepalive_write = 1'b1;
                                act_keepalive       = two_keepalive_reg + 8'd1;
                                act_req_out         = 1'b1;
                                act_req_type        = REQUEST_KEEPALIVE;
                            end
                        end
                        default: begin
                            act_expire_out  = 1'b1;
                            act_expire_code = EXPIRE_TIME_WAIT;
                        end
                    endcase
                end else if (two_mode_reg != MODE_NONE) begin
                    // Start the timer in its new use
                    act_tx_write = 1'b1;
                    act_mode     = two_use;
                    case (two_use)
                        MODE_TIME_WAIT: act_delay = time_wait_delay_reg;
                        MODE_KEEPALIVE: begin
                            act_delay           = keepalive_idle_delay_reg;
                            act_keepalive_write = 1'b1;
                        end
                        MODE_PROBE:     act_probe_write = 1'b1;
                        default:        ;
                    endcase
                end
            end

            default: begin
                // Clear the keepalive count and take the credit
                act_keepalive_write = 1'b1;
                act_refused_clear   = !two_credit_low_reg && !seg_refused_reg;
                act_req_out         = seg_ack_now_reg;
                if (seg_una_en_reg || (two_mode_reg == MODE_RTO && !two_outstanding)) begin
                    act_rto_write   = 1'b1;
                    act_retry_write = 1'b1;
                end

                if (two_state_reg == STATE_TIME_WAIT && seg_fin_reg) begin
                    // Restart TIME_WAIT on a FIN sent again by the peer
                    act_tx_write = 1'b1;
                    act_mode     = MODE_TIME_WAIT;
                    act_delay    = time_wait_delay_reg;
                end else if (two_mode_reg == MODE_TIME_WAIT || two_state_reg == STATE_TIME_WAIT) begin
                    act_tx_write = 1'b0;
                end else if (two_outstanding && two_state_reg != STATE_CLOSED) begin
                    // Restart the RTO on new ACKed data, or arm it if it is not running
                    act_tx_write = seg_una_en_reg || two_mode_reg != MODE_RTO;
                    act_mode     = MODE_RTO;
                    act_delay    = {12'd0, seg_una_en_reg ? two_base_reg : two_rto_reg};
                end else if (two_idle_state && (two_credit_low_reg || seg_refused_reg)) begin
                    // Keep a running probe, otherwise start one
                    act_tx_write    = two_mode_reg != MODE_PROBE;
                    act_mode        = MODE_PROBE;
                    act_delay       = {12'd0, two_base_reg};
                    act_probe_write = two_mode_reg != MODE_PROBE;
                    act_probe       = two_base_reg;
                end else if (two_idle_state && keepalive_enabled_reg) begin
                    act_tx_write = 1'b1;
                    act_mode     = MODE_KEEPALIVE;
                    act_delay    = keepalive_idle_delay_reg;
                end else begin
                    act_tx_write = two_mode_reg != MODE_NONE;
                    act_mode     = MODE_NONE;
                end
            end
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            three_valid_reg <= 1'b0;
        end else begin
            three_valid_reg <= two_valid_reg;
        end
    end

    wire two_nxt_now = nxt_wr_valid && nxt_wr_session == two_session_reg;

    always @(posedge clk) begin
        three_kind_reg            <= two_kind_reg;
        three_session_reg         <= two_session_reg;
        three_kill_reg            <= two_kill_reg || two_overtaken;
        three_kill_all_reg        <= two_kill_all_reg || closed_hit[two_session_reg];
        three_nxt_seen_reg        <= two_nxt_seen_reg || two_nxt_now;
        three_state_later_reg     <= two_state_later_reg || two_state_later;
        three_refusal_later_reg   <= two_refusal_later_reg || two_refusal_later;
        three_rto_held_reg        <= two_mode_reg == MODE_RTO && !seg_una_en_reg;
        three_arm_reg             <= seg_una_en_reg || act_rto_write ? two_base_reg : two_rto_reg;
        three_keep_reg            <= act_keep;
        three_keep_slot_reg       <= two_deadline_reg[4:0];
        three_tx_write_reg        <= act_tx_write;
        three_mode_reg            <= act_mode;
        three_delay_reg           <= act_delay;
        three_rto_write_reg       <= act_rto_write;
        three_rto_reg             <= act_rto;
        three_retry_write_reg     <= act_retry_write;
        three_retry_reg           <= act_retry;
        three_probe_write_reg     <= act_probe_write;
        three_probe_reg           <= act_probe;
        three_keepalive_write_reg <= act_keepalive_write;
        three_keepalive_reg       <= act_keepalive;
        three_refused_clear_reg   <= act_refused_clear;
        three_ack_clear_reg       <= act_ack_clear;
        three_rto_out_reg         <= act_rto_out;
        three_drop_reg            <= act_drop;
        three_req_out_reg         <= act_req_out;
        three_req_type_reg        <= act_req_type;
        three_expire_out_reg      <= act_expire_out;
        three_expire_code_reg     <= act_expire_code;
    end

    // Apply unless a write of the session got in first
    wire three_killed = three_kill_reg || three_overtaken;
    wire three_reset = three_kill_all_reg || closed_hit[three_session_reg];
    wire three_dead = three_segment ? three_reset : three_killed;
    wire three_live = three_valid_reg && !three_dead;

    // Take an SND.NXT write behind a segment's table read as data outstanding
    // The write advanced SND.NXT past the SND.UNA that was read, so the RTO runs for the new data.
    // A running RTO is restarted only by an SND.UNA advance.
    wire three_nxt_late = three_segment && three_nxt_seen_reg;
    wire three_restart = three_nxt_late && !three_rto_held_reg;
    wire three_tx = three_live && !three_killed && (three_nxt_late ? three_restart : three_tx_write_reg);
    wire [2:0] three_mode = three_nxt_late ? MODE_RTO : three_mode_reg;
    wire [31:0] three_delay = three_nxt_late ? {12'd0, three_arm_reg} : three_delay_reg;
    wire [31:0] three_deadline = time_now_reg + three_delay;
    wire three_rto_write = three_live && three_rto_write_reg;
    wire three_retry_write = three_live && three_retry_write_reg;

    // Apply a state write or refusal after the action
    // The write arms a re-evaluation where it would have found the timer stopped, or for a refusal
    // stopped or in keepalive, had it come after the action.
    wire [2:0] three_mode_left = three_tx ? three_mode : tx_mode[three_session_reg];
    wire three_left_stopped = three_mode_left == MODE_NONE;
    wire three_left_idle = three_left_stopped || three_mode_left == MODE_KEEPALIVE;
    wire three_recheck = three_live && !three_killed && three_kind_reg != KIND_ACK &&
        session_open[three_session_reg] &&
        ((three_state_later && three_left_stopped) || (three_refusal_later && three_left_idle));

    assign three_segment_write = three_segment && (three_tx || three_recheck);

    assign nxt_rto_now = three_rto_write && three_session_reg == nxt_wr_session;

    // Put back a timer that is not due, or retry a dropped item at the next microsecond
    wire extra_set = three_valid_reg && !three_segment && (three_killed || three_keep_reg);
    wire [4:0] extra_slot = three_killed ? time_now_reg[4:0] + 5'd1 : three_keep_slot_reg;
    wire [TIMER_WIDTH-1:0] extra_index = {three_kind_reg == KIND_ACK, three_session_reg};

    always @(posedge clk) begin
        if (rst) begin
            rto_valid_reg    <= 1'b0;
            req_valid_reg    <= 1'b0;
            expire_valid_reg <= 1'b0;
        end else begin
            rto_valid_reg    <= three_live && three_rto_out_reg;
            req_valid_reg    <= three_live && three_req_out_reg;
            expire_valid_reg <= three_live && three_expire_out_reg;
        end
    end

    always @(posedge clk) begin
        rto_session_reg    <= three_session_reg;
        req_session_reg    <= three_session_reg;
        req_type_reg       <= three_req_type_reg;
        expire_session_reg <= three_session_reg;
        expire_code_reg    <= three_expire_code_reg;
    end

    // Per-session timer state
    wire [31:0] tx_slot_set[0:SESSIONS-1];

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
            wire three_hit = three_session_reg == INDEX;
            wire seg_hit = seg_ack && seg_session == INDEX;

            // Pick the transmit timer write by priority
            always @* begin
                tx_write          = 1'b1;
                tx_write_mode     = MODE_NONE;
                tx_write_deadline = three_deadline;
                if (init_hit) begin
                    tx_write_mode     = MODE_RTO;
                    tx_write_deadline = initial_deadline_reg;
                end else if (close_hit) begin
                    tx_write_mode = MODE_NONE;
                end else if (state_hit && state_time_wait) begin
                    tx_write_mode     = MODE_TIME_WAIT;
                    tx_write_deadline = time_wait_deadline_reg;
                end else if (nxt_arm && nxt_session_reg == INDEX) begin
                    tx_write_mode     = MODE_RTO;
                    tx_write_deadline = nxt_deadline;
                end else if (check_hit || (three_recheck && three_hit)) begin
                    tx_write_mode     = MODE_CHECK;
                    tx_write_deadline = check_deadline_reg;
                end else if (three_tx && three_hit) begin
                    tx_write_mode = three_mode;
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
                    rto_reg       <= rto_initial_reg;
                    retry_reg     <= 8'd0;
                    keepalive_reg <= 8'd0;
                end else if (three_hit) begin
                    if (three_rto_write) begin
                        rto_reg <= three_rto_reg;
                    end
                    if (three_retry_write) begin
                        retry_reg <= three_retry_reg;
                    end
                    if (three_live && three_keepalive_write_reg) begin
                        keepalive_reg <= three_keepalive_reg;
                    end
                    if (three_live && three_probe_write_reg) begin
                        probe_reg <= three_probe_reg;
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
                end else if (three_live && three_refused_clear_reg && three_hit && !seg_refused_reg) begin
                    refused_reg <= 1'b0;
                end
            end

            // Delayed ACK state
            always @(posedge clk) begin
                if (rst || init_hit || close_hit) begin
                    ack_armed_reg <= 1'b0;
                    ack_full_reg  <= 1'b0;
                end else if ((seg_hit && seg_ack_now) || (three_live && three_ack_clear_reg && three_hit)) begin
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
                    ack_deadline_reg <= delack_deadline_reg;
                end
                if (seg_hit) begin
                    ack_target_reg <= seg_rcv_nxt;
                end
            end

            wire tx_arm = tx_write && tx_write_mode != MODE_NONE;

            assign tx_slot_set[g]     = tx_arm ? 32'd1 << tx_write_deadline[4:0] : 32'd0;
            assign session_open[g]    = open_reg;
            assign tx_mode[g]         = mode_reg;
            assign tx_deadline[g]     = deadline_reg;
            assign rto_value[g]       = rto_reg;
            assign probe_value[g]     = probe_reg;
            assign retry_count[g]     = retry_reg;
            assign keepalive_count[g] = keepalive_reg;
            assign refused[g]         = refused_reg;
            assign ack_armed[g]       = ack_armed_reg;
            assign ack_full[g]        = ack_full_reg;
            assign ack_deadline[g]    = ack_deadline_reg;
            assign ack_target[g]      = ack_target_reg;
        end
    endgenerate

    // Hold the segment's own flags for its turn in the pipeline
    always @(posedge clk) begin
        if (seg_valid) begin
            seg_una_en_reg  <= seg_una_en;
            seg_ack_now_reg <= seg_ack && seg_ack_now;
            seg_session_reg <= seg_session;
            seg_fin_reg     <= seg_fin;
        end
    end

    // Note a refusal for credit that comes after the segment, so its action keeps the flag
    always @(posedge clk) begin
        if (rst) begin
            seg_refused_reg <= 1'b0;
        end else if (seg_valid) begin
            seg_refused_reg <= result_credit && result_session == seg_session;
        end else if (result_credit && result_session == seg_session_reg) begin
            seg_refused_reg <= 1'b1;
        end
    end

    // Set and clear wheel bits
    // A set wins over the visit's clear of the same bit.
    wire [  TIMERS-1:0] visit_clear = {{(TIMERS - 1) {1'b0}}, 1'b1} << visit_index;
    wire [SESSIONS-1:0] seg_session_hot = {{(SESSIONS - 1) {1'b0}}, 1'b1} << seg_session;
    wire [  TIMERS-1:0] extra_hot = {{(TIMERS - 1) {1'b0}}, 1'b1} << extra_index;

    genvar slot;
    genvar column;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
            localparam [4:0] SLOT = slot;

            reg [TIMERS-1:0] bits_reg;
            wire [SESSIONS-1:0] tx_set;
            wire ack_here = seg_ack_arm && delack_deadline_reg[4:0] == SLOT;
            wire extra_here = extra_set && extra_slot == SLOT;
            wire [SESSIONS-1:0] ack_set = ack_here ? seg_session_hot : {SESSIONS{1'b0}};
            wire [TIMERS-1:0] extra_bits = extra_here ? extra_hot : {TIMERS{1'b0}};
            wire [TIMERS-1:0] set_bits = {ack_set, tx_set} | extra_bits;

            for (column = 0; column < SESSIONS; column = column + 1) begin : g_column
                assign tx_set[column] = tx_slot_set[column][slot];
            end

            always @(posedge clk) begin
                if (rst) begin
                    bits_reg <= {TIMERS{1'b0}};
                end else if (visit_take && visit_slot_reg == SLOT) begin
                    bits_reg <= (bits_reg & ~visit_clear) | set_bits;
                end else begin
                    bits_reg <= bits_reg | set_bits;
                end
            end

            assign wheel_mem[slot] = bits_reg;
        end
    endgenerate

    // RTT estimation
    coa_timer_rtt #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_rtt (
        .clk            (clk),
        .rst            (rst),
        .time_now       (time_now_reg),
        .rto_low        (rto_low_reg),
        .rto_high       (rto_high_reg),
        .rto_initial    (rto_initial_reg),
        .open_valid     (init_valid),
        .open_session   (init_session),
        .close_valid    (state_closed),
        .close_session  (state_wr_session),
        .start_valid    (nxt_wr_valid),
        .start_session  (nxt_wr_session),
        .start_seq      (nxt_wr_value),
        .drop_valid     (rtx_sent_valid),
        .drop_session   (rtx_sent_session),
        .timeout_valid  (three_live && three_drop_reg),
        .timeout_session(three_session_reg),
        .seg_valid      (seg_valid),
        .seg_session    (seg_session),
        .seg_una_en     (seg_una_en),
        .seg_una        (seg_una),
        .done_valid     (rtt_done_valid),
        .done_session   (rtt_done_session),
        .done_rto       (rtt_done_rto)
    );

    assign time_now       = time_now_reg;
    assign st_rd_session  = st_rd_session_reg;
    assign rto_valid      = rto_valid_reg;
    assign rto_session    = rto_session_reg;
    assign req_valid      = req_valid_reg;
    assign req_session    = req_session_reg;
    assign req_type       = req_type_reg;
    assign expire_valid   = expire_valid_reg;
    assign expire_session = expire_session_reg;
    assign expire_code    = expire_code_reg;

endmodule

// Timer expiry pipeline

module coa_timer_expiry #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    input wire [31:0] time_now,

    // Configuration as used
    input wire [19:0] rto_high,
    input wire [ 7:0] cfg_retry_limit,
    input wire [31:0] time_wait_delay,
    input wire [31:0] keepalive_idle_delay,
    input wire [31:0] keepalive_interval_delay,
    input wire [ 7:0] keepalive_limit,
    input wire        keepalive_enabled,

    // Visited timers and finished segments
    input wire                     visit_take,
    input wire [SESSION_WIDTH : 0] visit_index,
    input wire                     rtt_done_valid,
    input wire [SESSION_WIDTH-1:0] rtt_done_session,
    input wire [             19:0] rtt_done_rto,

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [              3:0] st_state,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire [             13:0] st_credit,
    input  wire [             10:0] st_eff_mss,
    input  wire                     st_wnd_zero,

    // Timer state
    output wire [SESSION_WIDTH-1:0] read_session,
    input  wire                     read_open,
    input  wire [              2:0] read_mode,
    input  wire [             31:0] read_deadline,
    input  wire [             19:0] read_rto,
    input  wire [             19:0] read_probe,
    input  wire [              7:0] read_retry,
    input  wire [              7:0] read_keepalive,
    input  wire                     read_refused,
    input  wire                     read_ack_armed,
    input  wire [             31:0] read_ack_deadline,

    // Writes that drop an item, and writes it takes after its action
    input wire [(1<<SESSION_WIDTH)-1:0] closed_hit,
    input wire [(1<<SESSION_WIDTH)-1:0] tx_hit,
    input wire [(1<<SESSION_WIDTH)-1:0] ack_hit,
    input wire                          state_wr_valid,
    input wire [     SESSION_WIDTH-1:0] state_wr_session,
    input wire [                   3:0] state_wr_state,
    input wire                          refusal_valid,
    input wire [     SESSION_WIDTH-1:0] result_session,
    input wire                          nxt_wr_valid,
    input wire [     SESSION_WIDTH-1:0] nxt_wr_session,

    // Segments from the parser
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_una_en,
    input wire                     seg_ack_now_valid,

    // Writes to the timer state
    output wire                     write_tx,
    output wire                     write_recheck,
    output wire [SESSION_WIDTH-1:0] write_session,
    output wire [              2:0] write_mode,
    output wire [             31:0] write_deadline,
    output wire                     write_rto_en,
    output wire [             19:0] write_rto,
    output wire                     write_retry_en,
    output wire [              7:0] write_retry,
    output wire                     write_probe_en,
    output wire [             19:0] write_probe,
    output wire                     write_keepalive_en,
    output wire [              7:0] write_keepalive,
    output wire                     write_refused_clear,
    output wire                     write_ack_clear,

    // Timer put back in the wheel
    output wire                     extra_set,
    output wire [              4:0] extra_slot,
    output wire [SESSION_WIDTH : 0] extra_index,

    // Karn drop at an RTO expiry
    output wire                     timeout_valid,
    output wire [SESSION_WIDTH-1:0] timeout_session,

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
    `include "coa_timer_defs.vh"

    // Segment held for its turn in the pipeline
    reg seg_una_en_reg;
    reg [SESSION_WIDTH-1:0] seg_session_reg;
    reg seg_refused_reg;
    reg seg_ack_now_reg;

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
    reg two_open_reg;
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
    reg three_open_reg;
    reg [2:0] three_mode_before_reg;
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

    // A segment item at stage three that writes the transmit timer drops the item behind it
    wire three_segment = three_valid_reg && three_kind_reg == KIND_SEGMENT;
    wire three_segment_write;

    wire one_tx_overtaken = tx_hit[one_session_reg] ||
        (one_kind_reg == KIND_TX && three_segment_write && three_session_reg == one_session_reg);
    wire two_tx_overtaken = tx_hit[two_session_reg] ||
        (two_kind_reg == KIND_TX && three_segment_write && three_session_reg == two_session_reg);

    // Note state writes and refusals that an item's decision did not see
    wire state_other = state_wr_valid && state_wr_state != STATE_CLOSED && state_wr_state != STATE_TIME_WAIT;
    wire one_state_later = state_other && state_wr_session == one_session_reg;
    wire two_state_later = state_other && state_wr_session == two_session_reg;
    wire three_state_later = three_state_later_reg ||
        (state_other && state_wr_session == three_session_reg);
    wire one_refusal_later = refusal_valid && result_session == one_session_reg;
    wire two_refusal_later = refusal_valid && result_session == two_session_reg;
    wire three_refusal_later = three_refusal_later_reg ||
        (refusal_valid && result_session == three_session_reg);
    wire one_overtaken = one_kind_reg == KIND_ACK ? ack_hit[one_session_reg] : one_tx_overtaken;
    wire two_overtaken = two_kind_reg == KIND_ACK ? ack_hit[two_session_reg] : two_tx_overtaken;
    wire three_overtaken = three_kind_reg == KIND_ACK ? ack_hit[three_session_reg] :
        tx_hit[three_session_reg];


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

    wire [31:0] one_deadline = one_kind_reg == KIND_ACK ? read_ack_deadline : read_deadline;
    wire one_credit_low = st_credit < {3'b000, st_eff_mss};

    // A segment of a session closed since its RTT step does nothing
    wire one_reset = closed_hit[one_session_reg];
    wire one_segment_closed = one_kind_reg == KIND_SEGMENT && !read_open;
    wire one_closed = one_reset || one_segment_closed;

    always @(posedge clk) begin
        two_kind_reg          <= one_kind_reg;
        two_session_reg       <= one_session_reg;
        two_kill_reg          <= one_overtaken;
        two_kill_all_reg      <= one_closed;
        two_nxt_seen_reg      <= nxt_wr_valid && nxt_wr_session == one_session_reg;
        two_state_later_reg   <= one_state_later;
        two_refusal_later_reg <= one_refusal_later;
        two_open_reg          <= read_open;
        two_mode_reg          <= read_mode;
        two_deadline_reg      <= one_deadline;
        two_ack_armed_reg     <= read_ack_armed;
        two_rto_reg           <= read_rto;
        two_probe_reg         <= read_probe;
        two_base_reg          <= one_base_reg;
        two_retry_reg         <= read_retry;
        two_keepalive_reg     <= read_keepalive;
        two_refused_reg       <= read_refused;
        two_state_reg         <= st_state;
        two_una_reg           <= st_snd_una;
        two_nxt_reg           <= st_snd_nxt;
        two_credit_low_reg    <= one_credit_low;
        two_wnd_zero_reg      <= st_wnd_zero;
    end

    // Decide the use and the action
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] two_late = time_now - two_deadline_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    wire two_due = !two_late[31];
    wire two_outstanding = two_una_reg != two_nxt_reg;
    wire two_idle_state = two_state_reg == STATE_ESTABLISHED || two_state_reg == STATE_CLOSE_WAIT;
    wire two_time_wait = two_mode_reg == MODE_TIME_WAIT || two_state_reg == STATE_TIME_WAIT;

    // Probe a zero window only once synchronized
    // SND.WND is 0 from the open until the SYN-ACK, so an expiry in SYN_SENT resends the SYN instead.
    wire two_window_closed = two_wnd_zero_reg && two_state_reg != STATE_SYN_SENT;

    wire [20:0] rto_doubled = {two_rto_reg, 1'b0};
    wire [20:0] probe_doubled = {two_probe_reg, 1'b0};
    wire [19:0] rto_backoff = rto_doubled > {1'b0, rto_high} ? rto_high : rto_doubled[19:0];
    wire [19:0] probe_backoff = probe_doubled > {1'b0, rto_high} ? rto_high : probe_doubled[19:0];
    reg [2:0] two_use;

    always @* begin
        if (two_state_reg == STATE_TIME_WAIT) begin
            two_use = MODE_TIME_WAIT;
        end else if (two_outstanding && two_state_reg != STATE_CLOSED) begin
            two_use = MODE_RTO;
        end else if (two_idle_state && (two_credit_low_reg || two_refused_reg)) begin
            two_use = MODE_PROBE;
        end else if (two_idle_state && keepalive_enabled) begin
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
                            if (two_window_closed) begin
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
                            if (two_keepalive_reg >= keepalive_limit) begin
                                act_expire_out  = 1'b1;
                                act_expire_code = EXPIRE_KEEPALIVE_GIVE_UP;
                            end else begin
                                act_mode            = MODE_KEEPALIVE;
                                act_delay           = keepalive_interval_delay;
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
                        MODE_TIME_WAIT: act_delay = time_wait_delay;
                        MODE_KEEPALIVE: begin
                            act_delay           = keepalive_idle_delay;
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

                // Leave TIME_WAIT alone, since a FIN restarted it at seg_valid
                if (two_time_wait) begin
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
                end else if (two_idle_state && keepalive_enabled) begin
                    act_tx_write = 1'b1;
                    act_mode     = MODE_KEEPALIVE;
                    act_delay    = keepalive_idle_delay;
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

    // Drop an SND.NXT write behind a segment that found TIME_WAIT, because TIME_WAIT keeps its timer
    wire two_nxt_now = nxt_wr_valid && nxt_wr_session == two_session_reg;
    wire two_nxt_late = (two_nxt_seen_reg || two_nxt_now) && !two_time_wait;

    always @(posedge clk) begin
        three_kind_reg            <= two_kind_reg;
        three_session_reg         <= two_session_reg;
        three_kill_reg            <= two_kill_reg || two_overtaken;
        three_kill_all_reg        <= two_kill_all_reg || closed_hit[two_session_reg];
        three_nxt_seen_reg        <= two_nxt_late;
        three_state_later_reg     <= two_state_later_reg || two_state_later;
        three_refusal_later_reg   <= two_refusal_later_reg || two_refusal_later;
        three_open_reg            <= two_open_reg;
        three_mode_before_reg     <= two_mode_reg;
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

    // Apply unless the timer was set by another source meanwhile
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
    wire [31:0] three_deadline = time_now + three_delay;
    wire three_rto_write = three_live && three_rto_write_reg;
    wire three_retry_write = three_live && three_retry_write_reg;

    // Apply a state write or refusal after the action
    // The write arms a re-evaluation where it would have found the timer stopped, or for a refusal
    // stopped or in keepalive, had it come after the action.
    wire [2:0] three_mode_left = three_tx ? three_mode : three_mode_before_reg;
    wire three_left_stopped = three_mode_left == MODE_NONE;
    wire three_left_idle = three_left_stopped || three_mode_left == MODE_KEEPALIVE;
    wire three_recheck = three_live && !three_killed && three_kind_reg != KIND_ACK && three_open_reg &&
        ((three_state_later && three_left_stopped) || (three_refusal_later && three_left_idle));

    assign three_segment_write = three_segment && (three_tx || three_recheck);

    // Put back a timer that is not due, or retry a dropped item at the next microsecond
    assign extra_set = three_valid_reg && !three_segment && (three_killed || three_keep_reg);
    assign extra_slot = three_killed ? time_now[4:0] + 5'd1 : three_keep_slot_reg;
    assign extra_index = {three_kind_reg == KIND_ACK, three_session_reg};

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

    // Hold the segment's own flags for its turn in the pipeline
    always @(posedge clk) begin
        if (seg_valid) begin
            seg_una_en_reg  <= seg_una_en;
            seg_ack_now_reg <= seg_ack_now_valid;
            seg_session_reg <= seg_session;
        end
    end

    // Note a refusal for credit that comes after the segment, so its action keeps the flag
    always @(posedge clk) begin
        if (rst) begin
            seg_refused_reg <= 1'b0;
        end else if (seg_valid) begin
            seg_refused_reg <= refusal_valid && result_session == seg_session;
        end else if (refusal_valid && result_session == seg_session_reg) begin
            seg_refused_reg <= 1'b1;
        end
    end

    assign read_session        = one_session_reg;
    assign st_rd_session       = st_rd_session_reg;
    assign write_tx            = three_tx;
    assign write_recheck       = three_recheck;
    assign write_session       = three_session_reg;
    assign write_mode          = three_mode;
    assign write_deadline      = three_deadline;
    assign write_rto_en        = three_rto_write;
    assign write_rto           = three_rto_reg;
    assign write_retry_en      = three_retry_write;
    assign write_retry         = three_retry_reg;
    assign write_probe_en      = three_live && three_probe_write_reg;
    assign write_probe         = three_probe_reg;
    assign write_keepalive_en  = three_live && three_keepalive_write_reg;
    assign write_keepalive     = three_keepalive_reg;
    assign write_refused_clear = three_live && three_refused_clear_reg && !seg_refused_reg;
    assign write_ack_clear     = three_live && three_ack_clear_reg;
    assign timeout_valid       = three_live && three_drop_reg;
    assign timeout_session     = three_session_reg;
    assign rto_valid           = rto_valid_reg;
    assign rto_session         = rto_session_reg;
    assign req_valid           = req_valid_reg;
    assign req_session         = req_session_reg;
    assign req_type            = req_type_reg;
    assign expire_valid        = expire_valid_reg;
    assign expire_session      = expire_session_reg;
    assign expire_code         = expire_code_reg;

endmodule

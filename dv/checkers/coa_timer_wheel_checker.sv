// Timer wheel checker

module coa_timer_wheel_checker #(
    parameter SESSION_WIDTH = 6
) (
    clk,
    rst,
    cfg_tick_increment,
    cfg_tick_modulus,
    time_now,
    tick_reg,
    time_wait_delay,
    init_valid,
    init_session,
    state_wr_valid,
    state_wr_session,
    state_wr_state,
    seg_valid,
    seg_session,
    seg_fin,
    rto_valid,
    rto_session,
    req_valid,
    req_session,
    expire_valid,
    expire_session,
    expire_code,
    visited_reg,
    visit_reg,
    wheel_mem,
    session_open,
    tx_mode,
    tx_deadline,
    ack_armed,
    ack_deadline,
    one_valid_reg,
    one_kind_reg,
    one_session_reg,
    two_valid_reg,
    two_kind_reg,
    two_session_reg,
    three_valid_reg,
    three_kind_reg,
    three_session_reg
);

    `include "coa_defs.vh"
    `include "coa_timer_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam TIMERS = 2 * SESSIONS;
    localparam SLOTS = 32;
    localparam SEG_SPACING = 15;
    localparam [31:0] LATE_LIMIT = 32'd2;

    // A visit takes a cycle per timer plus one lost to every segment
    localparam VISIT_CYCLES = TIMERS + TIMERS / (SEG_SPACING - 1) + 4;
    localparam SETTLE_TICKS = 40;

    input wire clk;
    input wire rst;
    input wire [15:0] cfg_tick_increment;
    input wire [15:0] cfg_tick_modulus;
    input wire [31:0] time_now;
    input wire tick_reg;
    input wire [31:0] time_wait_delay;
    input wire init_valid;
    input wire [SESSION_WIDTH-1:0] init_session;
    input wire state_wr_valid;
    input wire [SESSION_WIDTH-1:0] state_wr_session;
    input wire [3:0] state_wr_state;
    input wire seg_valid;
    input wire [SESSION_WIDTH-1:0] seg_session;
    input wire seg_fin;
    input wire rto_valid;
    input wire [SESSION_WIDTH-1:0] rto_session;
    input wire req_valid;
    input wire [SESSION_WIDTH-1:0] req_session;
    input wire expire_valid;
    input wire [SESSION_WIDTH-1:0] expire_session;
    input wire [1:0] expire_code;
    input wire [31:0] visited_reg;
    input wire [TIMERS-1:0] visit_reg;
    input wire [TIMERS-1:0] wheel_mem[0:SLOTS-1];
    input wire [SESSIONS-1:0] session_open;
    input wire [2:0] tx_mode[0:SESSIONS-1];
    input wire [31:0] tx_deadline[0:SESSIONS-1];
    input wire [SESSIONS-1:0] ack_armed;
    input wire [31:0] ack_deadline[0:SESSIONS-1];
    input wire one_valid_reg;
    input wire [1:0] one_kind_reg;
    input wire [SESSION_WIDTH-1:0] one_session_reg;
    input wire two_valid_reg;
    input wire [1:0] two_kind_reg;
    input wire [SESSION_WIDTH-1:0] two_session_reg;
    input wire three_valid_reg;
    input wire [1:0] three_kind_reg;
    input wire [SESSION_WIDTH-1:0] three_session_reg;

    reg [SESSIONS-1:0] closed_reg;
    reg [5:0] slow_ticks_reg;

    // Track closed sessions from the state writes
    always @(posedge clk) begin
        if (rst) begin
            closed_reg <= {SESSIONS{1'b1}};
        end else begin
            if (init_valid) begin
                closed_reg[init_session] <= 1'b0;
            end
            if (state_wr_valid && state_wr_state == STATE_CLOSED) begin
                closed_reg[state_wr_session] <= 1'b1;
            end
        end
    end

    // No expiry for a closed session
    rto_open :
    assert property (@(posedge clk) disable iff (rst) rto_valid |-> !closed_reg[rto_session]);
    req_open :
    assert property (@(posedge clk) disable iff (rst) req_valid |-> !closed_reg[req_session]);
    expire_open :
    assert property (@(posedge clk) disable iff (rst) expire_valid |-> !closed_reg[expire_session]);

    // A visit ends before the next tick once the tick is slow enough for it
    // Settle again after every change of the setting, because a smaller modulus can cut one
    // microsecond short.
    reg [15:0] increment_before_reg;
    reg [15:0] modulus_before_reg;
    wire slow = {16'd0, cfg_tick_modulus} >= VISIT_CYCLES * {16'd0, cfg_tick_increment};
    wire setting_changed = cfg_tick_increment != increment_before_reg ||
        cfg_tick_modulus != modulus_before_reg;

    always @(posedge clk) begin
        increment_before_reg <= cfg_tick_increment;
        modulus_before_reg   <= cfg_tick_modulus;
        if (rst || !slow || setting_changed) begin
            slow_ticks_reg <= 6'd0;
        end else if (tick_reg && slow_ticks_reg != SETTLE_TICKS) begin
            slow_ticks_reg <= slow_ticks_reg + 6'd1;
        end
    end

    wire settled = slow && slow_ticks_reg == SETTLE_TICKS;

    visit_in_tick :
    assert property (@(posedge clk) disable iff (rst)
        settled && tick_reg |->
            visited_reg == time_now && visit_reg == {TIMERS{1'b0}});

    // Every armed timer has a bit in the wheel or is being visited
    reg [TIMERS-1:0] in_wheel;
    reg [TIMERS-1:0] armed;
    integer slot;
    integer s;

    always @* begin
        in_wheel = {TIMERS{1'b0}};
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            in_wheel = in_wheel | wheel_mem[slot];
        end
        for (s = 0; s < SESSIONS; s = s + 1) begin
            armed[s]          = tx_mode[s] != MODE_NONE;
            armed[SESSIONS+s] = ack_armed[s];
        end
    end

    function [TIMERS-1:0] item_bit;
        input valid;
        input [1:0] kind;
        input [SESSION_WIDTH-1:0] session;
        begin
            item_bit = {TIMERS{1'b0}};
            if (valid && kind != KIND_SEGMENT) begin
                item_bit[{kind==KIND_ACK, session}] = 1'b1;
            end
        end
    endfunction

    wire [TIMERS-1:0] in_pipeline = item_bit(
        one_valid_reg, one_kind_reg, one_session_reg
    ) | item_bit(
        two_valid_reg, two_kind_reg, two_session_reg
    ) | item_bit(
        three_valid_reg, three_kind_reg, three_session_reg
    );

    timer_kept :
    assert property (@(posedge clk) disable iff (rst)
        (armed & ~(in_wheel | visit_reg | in_pipeline)) == {TIMERS{1'b0}});

    // A write of ESTABLISHED or CLOSE_WAIT leaves a transmit timer running
    // No pipeline item can re-decide the use in the three cycles after the write, so a stopped
    // timer there means a decision taken from the table as it was before the write.
    localparam WATCH_CYCLES = 3;

    reg [WATCH_CYCLES-1:0] watch_valid_reg;
    reg [SESSION_WIDTH-1:0] watch_session_reg[0:WATCH_CYCLES-1];
    integer w;

    wire idle_write = state_wr_valid && session_open[state_wr_session] &&
        (state_wr_state == STATE_ESTABLISHED || state_wr_state == STATE_CLOSE_WAIT);

    always @(posedge clk) begin
        if (rst) begin
            watch_valid_reg <= {WATCH_CYCLES{1'b0}};
        end else begin
            watch_valid_reg[0] <= idle_write;
            for (w = 1; w < WATCH_CYCLES; w = w + 1) begin
                watch_valid_reg[w] <= watch_valid_reg[w-1];
            end
            for (w = 0; w < WATCH_CYCLES; w = w + 1) begin
                if ((init_valid && init_session == watch_session_reg[w]) ||
                    (state_wr_valid && state_wr_session == watch_session_reg[w] &&
                     state_wr_state != STATE_ESTABLISHED && state_wr_state != STATE_CLOSE_WAIT)) begin
                    if (w + 1 < WATCH_CYCLES) begin
                        watch_valid_reg[w+1] <= 1'b0;
                    end
                end
            end
        end
    end

    always @(posedge clk) begin
        watch_session_reg[0] <= state_wr_session;
        for (w = 1; w < WATCH_CYCLES; w = w + 1) begin
            watch_session_reg[w] <= watch_session_reg[w-1];
        end
    end

    reg [WATCH_CYCLES-1:0] watch_stopped;

    always @* begin
        for (w = 0; w < WATCH_CYCLES; w = w + 1) begin
            watch_stopped[w] = watch_valid_reg[w] && tx_mode[watch_session_reg[w]] == MODE_NONE;
        end
    end

    idle_state_timer :
    assert property (@(posedge clk) disable iff (rst) watch_stopped == {WATCH_CYCLES{1'b0}});

    // An armed timer expires at most 2 us after its deadline once visits keep up
    // Only an arm, restart or stop moves the deadline, so a write that leaves the timer running
    // can never hold it here.
    reg [SESSIONS-1:0] tx_overdue;
    reg [SESSIONS-1:0] ack_overdue;
    reg [31:0] tx_late;
    reg [31:0] ack_late;
    integer o;

    always @* begin
        for (o = 0; o < SESSIONS; o = o + 1) begin
            tx_late = time_now - tx_deadline[o];
            ack_late = time_now - ack_deadline[o];
            tx_overdue[o] = tx_mode[o] != MODE_NONE && !tx_late[31] && tx_late > LATE_LIMIT;
            ack_overdue[o] = ack_armed[o] && !ack_late[31] && ack_late > LATE_LIMIT;
        end
    end

    timer_live :
    assert property (@(posedge clk) disable iff (rst) settled |-> tx_overdue == '0 && ack_overdue == '0);

    // A FIN received in TIME_WAIT restarts the TIME_WAIT time
    reg [SESSIONS-1:0] time_wait_reg;
    reg [SESSIONS-1:0] fin_seen_reg;
    reg [31:0] fin_time_reg[0:SESSIONS-1];

    always @(posedge clk) begin
        if (rst) begin
            time_wait_reg <= '0;
            fin_seen_reg  <= '0;
        end else begin
            if (seg_valid && seg_fin && time_wait_reg[seg_session]) begin
                fin_seen_reg[seg_session] <= 1'b1;
            end
            if (state_wr_valid) begin
                time_wait_reg[state_wr_session] <= state_wr_state == STATE_TIME_WAIT;
                fin_seen_reg[state_wr_session]  <= 1'b0;
            end
            if (init_valid) begin
                time_wait_reg[init_session] <= 1'b0;
                fin_seen_reg[init_session]  <= 1'b0;
            end
        end
        if (seg_valid && seg_fin && time_wait_reg[seg_session]) begin
            fin_time_reg[seg_session] <= time_now;
        end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] since_fin = time_now - fin_time_reg[expire_session];
    /* verilator lint_on UNUSEDSIGNAL */

    time_wait_after_fin :
    assert property (@(posedge clk) disable iff (rst)
        expire_valid && expire_code == EXPIRE_TIME_WAIT && fin_seen_reg[expire_session] |->
            !since_fin[31] && since_fin >= time_wait_delay);

endmodule

// The checker spans the units of the wheel, so it reads their registers by hierarchical name
bind coa_timer_wheel coa_timer_wheel_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk               (clk),
    .rst               (rst),
    .cfg_tick_increment(cfg_tick_increment),
    .cfg_tick_modulus  (cfg_tick_modulus),
    .time_now          (time_now),
    .tick_reg          (u_tick.tick_reg),
    .time_wait_delay   (u_tick.time_wait_delay_reg),
    .init_valid        (init_valid),
    .init_session      (init_session),
    .state_wr_valid    (state_wr_valid),
    .state_wr_session  (state_wr_session),
    .state_wr_state    (state_wr_state),
    .seg_valid         (seg_valid),
    .seg_session       (seg_session),
    .seg_fin           (seg_fin),
    .rto_valid         (rto_valid),
    .rto_session       (rto_session),
    .req_valid         (req_valid),
    .req_session       (req_session),
    .expire_valid      (expire_valid),
    .expire_session    (expire_session),
    .expire_code       (expire_code),
    .visited_reg       (u_slots.visited_reg),
    .visit_reg         (u_slots.visit_reg),
    .wheel_mem         (u_slots.wheel_mem),
    .session_open      (u_state.session_open),
    .tx_mode           (u_state.tx_mode),
    .tx_deadline       (u_state.tx_deadline),
    .ack_armed         (u_state.ack_armed),
    .ack_deadline      (u_state.ack_deadline),
    .one_valid_reg     (u_expiry.one_valid_reg),
    .one_kind_reg      (u_expiry.one_kind_reg),
    .one_session_reg   (u_expiry.one_session_reg),
    .two_valid_reg     (u_expiry.two_valid_reg),
    .two_kind_reg      (u_expiry.two_kind_reg),
    .two_session_reg   (u_expiry.two_session_reg),
    .three_valid_reg   (u_expiry.three_valid_reg),
    .three_kind_reg    (u_expiry.three_kind_reg),
    .three_session_reg (u_expiry.three_session_reg)
);

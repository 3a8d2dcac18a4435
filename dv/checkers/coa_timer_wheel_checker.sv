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
    init_valid,
    init_session,
    state_wr_valid,
    state_wr_session,
    state_wr_state,
    seg_valid,
    rto_valid,
    rto_session,
    req_valid,
    req_session,
    req_type,
    expire_valid,
    expire_session,
    expire_code,
    visited_reg,
    visit_reg,
    wheel_mem,
    tx_mode,
    ack_armed,
    one_valid_reg,
    one_kind_reg,
    one_session_reg,
    two_valid_reg,
    two_kind_reg,
    two_session_reg,
    two_deadline_reg,
    three_valid_reg,
    three_kind_reg,
    three_session_reg,
    session_open,
    two_wnd_zero_reg,
    act_retry_write,
    act_rto_out
);

    `include "coa_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam TIMERS = 2 * SESSIONS;
    localparam SLOTS = 32;
    localparam [1:0] KIND_TX = 2'd0;
    localparam [1:0] KIND_ACK = 2'd1;
    localparam [1:0] KIND_SEGMENT = 2'd2;
    localparam [2:0] MODE_NONE = 3'd0;
    localparam SEG_SPACING = 16;

    // A visit takes a cycle per timer plus one lost to every segment
    localparam VISIT_CYCLES = TIMERS + TIMERS / (SEG_SPACING - 1) + 4;
    localparam SETTLE_TICKS = 40;

    input wire clk;
    input wire rst;
    input wire [15:0] cfg_tick_increment;
    input wire [15:0] cfg_tick_modulus;
    input wire [31:0] time_now;
    input wire tick_reg;
    input wire init_valid;
    input wire [SESSION_WIDTH-1:0] init_session;
    input wire state_wr_valid;
    input wire [SESSION_WIDTH-1:0] state_wr_session;
    input wire [3:0] state_wr_state;
    input wire seg_valid;
    input wire rto_valid;
    input wire [SESSION_WIDTH-1:0] rto_session;
    input wire req_valid;
    input wire [SESSION_WIDTH-1:0] req_session;
    input wire [2:0] req_type;
    input wire expire_valid;
    input wire [SESSION_WIDTH-1:0] expire_session;
    input wire [1:0] expire_code;
    input wire [31:0] visited_reg;
    input wire [TIMERS-1:0] visit_reg;
    input wire [TIMERS-1:0] wheel_mem[0:SLOTS-1];
    input wire [2:0] tx_mode[0:SESSIONS-1];
    input wire [SESSIONS-1:0] ack_armed;
    input wire one_valid_reg;
    input wire [1:0] one_kind_reg;
    input wire [SESSION_WIDTH-1:0] one_session_reg;
    input wire two_valid_reg;
    input wire [1:0] two_kind_reg;
    input wire [SESSION_WIDTH-1:0] two_session_reg;
    input wire [31:0] two_deadline_reg;
    input wire three_valid_reg;
    input wire [1:0] three_kind_reg;
    input wire [SESSION_WIDTH-1:0] three_session_reg;
    input wire [SESSIONS-1:0] session_open;
    input wire two_wnd_zero_reg;
    input wire act_retry_write;
    input wire act_rto_out;

    reg [SESSIONS-1:0] closed_reg;
    reg [31:0] time_before_reg;
    reg started_reg;
    reg [7:0] seg_gap_reg;
    reg [5:0] slow_ticks_reg;
    reg [31:0] deadline_three_reg;
    reg [1:0] kind_out_reg;
    reg [31:0] deadline_out_reg;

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

    // One expiry per cycle, with a known type
    outputs_one_hot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        {rto_valid, req_valid, expire_valid}
    ));
    req_known :
    assert property (@(posedge clk) disable iff (rst)
        req_valid |-> req_type == REQUEST_ACK || req_type == REQUEST_PROBE ||
            req_type == REQUEST_KEEPALIVE);
    expire_known :
    assert property (@(posedge clk) disable iff (rst) expire_valid |-> expire_code != 2'd0);

    // At most one microsecond per cycle
    always @(posedge clk) begin
        time_before_reg <= time_now;
        started_reg     <= !rst;
    end

    time_steps :
    assert property (@(posedge clk) disable iff (rst)
        started_reg |-> time_now == time_before_reg || time_now == time_before_reg + 32'd1);

    // Parser segments are at least 16 cycles apart
    always @(posedge clk) begin
        if (rst) begin
            seg_gap_reg <= 8'hFF;
        end else if (seg_valid) begin
            seg_gap_reg <= 8'd1;
        end else if (seg_gap_reg != 8'hFF) begin
            seg_gap_reg <= seg_gap_reg + 8'd1;
        end
    end

    seg_spacing :
    assert property (@(posedge clk) disable iff (rst) seg_valid |-> seg_gap_reg >= SEG_SPACING);

    // A timer that expires was due when stage two read it
    always @(posedge clk) begin
        deadline_three_reg <= two_deadline_reg;
        deadline_out_reg   <= deadline_three_reg;
        kind_out_reg       <= three_valid_reg ? three_kind_reg : KIND_SEGMENT;
    end

    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] late = time_now - deadline_out_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    expiry_due :
    assert property (@(posedge clk) disable iff (rst)
        (rto_valid || req_valid || expire_valid) && kind_out_reg != KIND_SEGMENT |-> !late[31]);

    // A visit ends before the next tick once the tick is slow enough for it
    wire slow = {16'd0, cfg_tick_modulus} >= VISIT_CYCLES * {16'd0, cfg_tick_increment};

    always @(posedge clk) begin
        if (rst || !slow) begin
            slow_ticks_reg <= 6'd0;
        end else if (tick_reg && slow_ticks_reg != SETTLE_TICKS) begin
            slow_ticks_reg <= slow_ticks_reg + 6'd1;
        end
    end

    visit_in_tick :
    assert property (@(posedge clk) disable iff (rst)
        slow && slow_ticks_reg == SETTLE_TICKS && tick_reg |->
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

    // An expiry into a zero window neither goes back nor counts a retry
    zero_window_no_retry :
    assert property (@(posedge clk) disable iff (rst)
        two_valid_reg && two_kind_reg == KIND_TX && two_wnd_zero_reg |->
            !act_retry_write && !act_rto_out);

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

endmodule

bind coa_timer_wheel coa_timer_wheel_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk               (clk),
    .rst               (rst),
    .cfg_tick_increment(cfg_tick_increment),
    .cfg_tick_modulus  (cfg_tick_modulus),
    .time_now          (time_now),
    .tick_reg          (tick_reg),
    .init_valid        (init_valid),
    .init_session      (init_session),
    .state_wr_valid    (state_wr_valid),
    .state_wr_session  (state_wr_session),
    .state_wr_state    (state_wr_state),
    .seg_valid         (seg_valid),
    .rto_valid         (rto_valid),
    .rto_session       (rto_session),
    .req_valid         (req_valid),
    .req_session       (req_session),
    .req_type          (req_type),
    .expire_valid      (expire_valid),
    .expire_session    (expire_session),
    .expire_code       (expire_code),
    .visited_reg       (visited_reg),
    .visit_reg         (visit_reg),
    .wheel_mem         (wheel_mem),
    .tx_mode           (tx_mode),
    .ack_armed         (ack_armed),
    .one_valid_reg     (one_valid_reg),
    .one_kind_reg      (one_kind_reg),
    .one_session_reg   (one_session_reg),
    .two_valid_reg     (two_valid_reg),
    .two_kind_reg      (two_kind_reg),
    .two_session_reg   (two_session_reg),
    .two_deadline_reg  (two_deadline_reg),
    .three_valid_reg   (three_valid_reg),
    .three_kind_reg    (three_kind_reg),
    .three_session_reg (three_session_reg),
    .session_open      (session_open),
    .two_wnd_zero_reg  (two_wnd_zero_reg),
    .act_retry_write   (act_retry_write),
    .act_rto_out       (act_rto_out)
);

// Timer wheel proof harness

module coa_timer_wheel_formal #(
    parameter SESSION_WIDTH = 1,
    // Check the upper bound too; it has a known counterexample, so the lower bound runs alone
    parameter CHECK_LATE    = 1
) (
    input wire clk,
    input wire rst,

    input wire [19:0] cfg_rto_min,
    input wire [19:0] cfg_rto_max,
    input wire [19:0] cfg_rto_initial,
    input wire [ 7:0] cfg_retry_limit,
    input wire [15:0] cfg_delack_time,
    input wire [31:0] cfg_keepalive_idle,
    input wire [31:0] cfg_keepalive_interval,
    input wire [ 7:0] cfg_keepalive_count,

    input wire [31:0] st_snd_una,
    input wire [31:0] st_snd_nxt,
    input wire [13:0] st_credit,
    input wire [10:0] st_eff_mss,
    input wire        st_wnd_zero,
    input wire        st_fin_sent,

    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,

    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_una_en,
    input wire [             31:0] seg_una,
    input wire                     seg_ack_delay,
    input wire                     seg_ack_full,
    input wire [             31:0] seg_rcv_nxt,
    input wire                     seg_fin,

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

    input wire                     result_valid,
    input wire [              3:0] result_code,
    input wire [SESSION_WIDTH-1:0] result_session
);

    `include "coa_defs.vh"

    // Hold the tick and TIME_WAIT settings for the whole run
    reg [15:0] increment_reg;
    reg [15:0] modulus_reg;
    reg [31:0] time_wait_reg;
    always @(posedge clk) begin
        increment_reg <= increment_reg;
        modulus_reg   <= modulus_reg;
        time_wait_reg <= time_wait_reg;
    end
    wire [15:0] cfg_tick_increment = increment_reg;
    wire [15:0] cfg_tick_modulus = modulus_reg;
    wire [31:0] cfg_time_wait = time_wait_reg;

    wire [31:0] time_now;
    wire [SESSION_WIDTH-1:0] st_rd_session;
    wire rto_valid;
    wire [SESSION_WIDTH-1:0] rto_session;
    wire req_valid;
    wire [SESSION_WIDTH-1:0] req_session;
    wire [2:0] req_type;
    wire expire_valid;
    wire [SESSION_WIDTH-1:0] expire_session;
    wire [1:0] expire_code;

    // Keep each session's state as control writes it, for the table read port
    reg [3:0] state_reg[0:(1<<SESSION_WIDTH)-1];
    integer k;
    always @(posedge clk) begin
        if (rst) begin
            for (k = 0; k < (1 << SESSION_WIDTH); k = k + 1) state_reg[k] <= STATE_CLOSED;
        end else if (state_wr_valid) begin
            state_reg[state_wr_session] <= state_wr_state;
        end
    end
    wire [3:0] st_state = state_reg[st_rd_session];

    // Connect by name, so the harness fits every port list of the wheel that keeps these names
    coa_timer_wheel #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) dut (.*);

    // Start in reset
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst);

    // Watch the TIME_WAIT timer of one session from the state write that arms it
    reg [SESSION_WIDTH-1:0] watch_reg;
    always @(posedge clk) watch_reg <= watch_reg;

    wire arm = state_wr_valid && state_wr_session == watch_reg && state_wr_state == STATE_TIME_WAIT;
    wire fire = expire_valid && expire_session == watch_reg && expire_code == EXPIRE_TIME_WAIT;
    reg armed_reg;
    reg fired_reg;
    reg [31:0] deadline_reg;
    wire [31:0] delay = time_wait_reg == 32'd0 ? 32'd1 : time_wait_reg;

    always @(posedge clk) begin
        if (rst) begin
            armed_reg <= 1'b0;
            fired_reg <= 1'b0;
        end else begin
            if (arm && !armed_reg) begin
                armed_reg    <= 1'b1;
                deadline_reg <= time_now + delay;
            end
            if (armed_reg && fire) fired_reg <= 1'b1;
        end
    end

    // Count the cycles since reset, because configuration takes 3 cycles to reach the deadlines
    reg [1:0] settle_reg;
    always @(posedge clk) begin
        if (rst) settle_reg <= 2'd0;
        else if (settle_reg != 2'd3) settle_reg <= settle_reg + 2'd1;
    end

    // Space segments as the parser does
    reg [3:0] seg_gap_reg;
    always @(posedge clk) begin
        if (rst) seg_gap_reg <= 4'd15;
        else if (seg_valid) seg_gap_reg <= 4'd0;
        else if (seg_gap_reg != 4'd15) seg_gap_reg <= seg_gap_reg + 4'd1;
    end

    // Contract: legal state codes, segments 16 cycles apart, a tick of 6 to 7 cycles (longer than a visit of both
    // sessions' timers and one segment), a TIME_WAIT of 1 us taken 3 cycles after reset at
    // the earliest, and a watched session left alone from the cycle it enters TIME_WAIT, as
    // control does until the expiry is applied
    wire touch_other = (init_valid && init_session == watch_reg) ||
        (nxt_wr_valid && nxt_wr_session == watch_reg) ||
        (seg_valid && seg_session == watch_reg) ||
        (rtx_sent_valid && rtx_sent_session == watch_reg) ||
        (result_valid && result_session == watch_reg) ||
        (launch_ack_valid && launch_ack_session == watch_reg) ||
        (arb_ack_valid && arb_ack_session == watch_reg) ||
        (rtx_ack_valid && rtx_ack_session == watch_reg);
    wire touch = touch_other || (state_wr_valid && state_wr_session == watch_reg);
    always @(*) begin
        assume (increment_reg != 16'd0);
        assume ({3'd0, modulus_reg} >= {increment_reg, 2'd0} + {2'd0, increment_reg, 1'b0});
        assume ({3'd0, modulus_reg} <= {increment_reg, 2'd0} + {2'd0, increment_reg, 1'b0} +
            {3'd0, increment_reg});
        assume (time_wait_reg <= 32'd1);
        assume (!seg_valid || seg_gap_reg == 4'd15);
        assume (!state_wr_valid || state_wr_state <= STATE_LAST_ACK);
        if (!rst && armed_reg && !fired_reg) assume (!touch);
        if (!rst && arm && !armed_reg) assume (!touch_other);
        if (settle_reg != 2'd3) assume (!arm);
    end

    // Fire no earlier than the deadline, and by the microsecond after it
    not_early :
    assert property (@(posedge clk) rst || !armed_reg || fired_reg || !fire ||
        time_now >= deadline_reg);
    generate
        if (CHECK_LATE != 0) begin : g_late
            not_late :
            assert property (@(posedge clk) rst || !armed_reg || fired_reg || fire ||
                time_now <= deadline_reg + 32'd1);
        end
    endgenerate

    // Reach an expiry of the watched timer
    cover_fire :
    cover property (@(posedge clk) !rst && armed_reg && !fired_reg && fire);

endmodule

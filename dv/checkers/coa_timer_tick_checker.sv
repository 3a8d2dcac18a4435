// Timer tick checker

module coa_timer_tick_checker (
    input wire        clk,
    input wire        rst,
    input wire [15:0] increment_reg,
    input wire [16:0] modulus_reg,
    input wire        tick_reg,
    input wire [16:0] phase_reg,
    input wire [31:0] time_now_reg,
    input wire [19:0] rto_low_reg,
    input wire [19:0] rto_high_reg,
    input wire [31:0] time_wait_delay_reg,
    input wire [31:0] keepalive_interval_delay_reg,
    input wire [31:0] keepalive_idle_delay_reg,
    input wire [ 7:0] keepalive_limit_reg
);

    reg [31:0] time_before_reg;
    reg started_reg;

    // At most one microsecond per cycle
    always @(posedge clk) begin
        time_before_reg <= time_now_reg;
        started_reg     <= !rst;
    end

    time_steps :
    assert property (@(posedge clk) disable iff (rst)
        started_reg |-> time_now_reg == time_before_reg || time_now_reg == time_before_reg + 32'd1);

    // Restart a phase at or above the modulus from zero, with one tick
    phase_restarts :
    assert property (@(posedge clk) disable iff (rst)
        phase_reg >= modulus_reg |=> phase_reg == 17'd0 && tick_reg);

    // Space two ticks under one setting by floor(modulus / increment) cycles or more
    // A pair is checked only when the setting that made the first tick held until the second, because
    // the first tick after a change can be the single wrap of a phase above a smaller modulus. The
    // rule is checked as (gap + 1) x increment > modulus, with gap = tick_gap_reg + 1 cycles.
    reg [15:0] increment_before_reg;
    reg [16:0] modulus_before_reg;
    reg [16:0] tick_gap_reg;
    reg gap_known_reg;
    wire setting_changed = increment_reg != increment_before_reg || modulus_reg != modulus_before_reg;
    wire [35:0] gap_span = ({19'd0, tick_gap_reg} + 36'd2) * {20'd0, increment_before_reg};

    always @(posedge clk) begin
        increment_before_reg <= increment_reg;
        modulus_before_reg   <= modulus_reg;
        if (rst || tick_reg) begin
            tick_gap_reg <= 17'd0;
        end else if (tick_gap_reg != {17{1'b1}}) begin
            tick_gap_reg <= tick_gap_reg + 17'd1;
        end
        if (rst) begin
            gap_known_reg <= 1'b1;
        end else if (setting_changed) begin
            gap_known_reg <= 1'b0;
        end else if (tick_reg) begin
            gap_known_reg <= 1'b1;
        end
    end

    tick_spacing :
    assert property (@(posedge clk) disable iff (rst || !started_reg)
        tick_reg && gap_known_reg |-> gap_span > {19'd0, modulus_before_reg});

    // Delays as used stay between 1 us and 2^31 - 1 us
    delays_limited :
    assert property (@(posedge clk) disable iff (rst || !started_reg)
        time_wait_delay_reg != 32'd0 && !time_wait_delay_reg[31] &&
        keepalive_interval_delay_reg != 32'd0 && !keepalive_interval_delay_reg[31] &&
        !keepalive_idle_delay_reg[31] && keepalive_limit_reg != 8'd0);

    rto_range :
    assert property (@(posedge clk) disable iff (rst || !started_reg)
        rto_low_reg != 20'd0 && rto_low_reg <= rto_high_reg);

endmodule

bind coa_timer_tick coa_timer_tick_checker u_checker (
    .clk                         (clk),
    .rst                         (rst),
    .increment_reg               (increment_reg),
    .modulus_reg                 (modulus_reg),
    .tick_reg                    (tick_reg),
    .phase_reg                   (phase_reg),
    .time_now_reg                (time_now_reg),
    .rto_low_reg                 (rto_low_reg),
    .rto_high_reg                (rto_high_reg),
    .time_wait_delay_reg         (time_wait_delay_reg),
    .keepalive_interval_delay_reg(keepalive_interval_delay_reg),
    .keepalive_idle_delay_reg    (keepalive_idle_delay_reg),
    .keepalive_limit_reg         (keepalive_limit_reg)
);

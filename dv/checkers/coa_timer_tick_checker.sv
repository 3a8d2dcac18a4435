// Timer tick checker

module coa_timer_tick_checker (
    input wire        clk,
    input wire        rst,
    input wire [15:0] cfg_tick_increment,
    input wire [15:0] cfg_tick_modulus,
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

    // Tick at most once in 160 cycles while a microsecond has at least 160 cycles, as the timer proof
    // assumes with a constant setting. A smaller modulus can leave the phase above it, and the
    // accumulator then ticks in a burst until the phase is below the increment again, so a gap is
    // checked only when it starts from such a phase and the setting has not changed since.
    reg [15:0] increment_before_reg;
    reg [15:0] modulus_before_reg;
    reg [7:0] tick_gap_reg;
    reg gap_known_reg;
    wire setting_changed = cfg_tick_increment != increment_before_reg ||
        cfg_tick_modulus != modulus_before_reg;
    wire slow_tick = {16'd0, cfg_tick_modulus} >= 32'd160 * {16'd0, cfg_tick_increment};

    always @(posedge clk) begin
        increment_before_reg <= cfg_tick_increment;
        modulus_before_reg   <= cfg_tick_modulus;
        if (rst || tick_reg) begin
            tick_gap_reg <= 8'd0;
        end else if (tick_gap_reg != 8'hFF) begin
            tick_gap_reg <= tick_gap_reg + 8'd1;
        end
        if (rst) begin
            gap_known_reg <= 1'b1;
        end else if (setting_changed) begin
            gap_known_reg <= 1'b0;
        end else if (tick_reg) begin
            gap_known_reg <= phase_reg < {1'b0, cfg_tick_increment};
        end
    end

    tick_spacing :
    assert property (@(posedge clk) disable iff (rst || !started_reg)
        tick_reg && slow_tick && gap_known_reg && !setting_changed |-> tick_gap_reg >= 8'd159);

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
    .cfg_tick_increment          (cfg_tick_increment),
    .cfg_tick_modulus            (cfg_tick_modulus),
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

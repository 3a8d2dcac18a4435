// Timer tick and delays

module coa_timer_tick (
    input wire clk,
    input wire rst,

    // Configuration
    input wire [15:0] cfg_tick_increment,
    input wire [15:0] cfg_tick_modulus,
    input wire [19:0] cfg_rto_min,
    input wire [19:0] cfg_rto_max,
    input wire [19:0] cfg_rto_initial,
    input wire [15:0] cfg_delack_time,
    input wire [31:0] cfg_keepalive_idle,
    input wire [31:0] cfg_keepalive_interval,
    input wire [ 7:0] cfg_keepalive_count,
    input wire [31:0] cfg_time_wait,

    // Time
    output wire [31:0] time_now,

    // Configuration as used
    output wire [19:0] rto_low,
    output wire [19:0] rto_high,
    output wire [19:0] rto_initial,
    output wire [31:0] time_wait_delay,
    output wire [31:0] keepalive_idle_delay,
    output wire [31:0] keepalive_interval_delay,
    output wire [ 7:0] keepalive_limit,
    output wire        keepalive_enabled,
    output wire        delack_now,

    // Deadlines of arms in the next cycle
    output wire [31:0] initial_deadline,
    output wire [31:0] time_wait_deadline,
    output wire [31:0] delack_deadline,
    output wire [31:0] check_deadline
);

    localparam [30:0] DELAY_LIMIT = {31{1'b1}};

    reg [16:0] phase_reg;
    reg [15:0] increment_reg;
    reg [16:0] modulus_reg;
    reg [16:0] phase_gap_reg;
    reg tick_reg;
    reg [31:0] time_now_reg;

    reg [19:0] rto_low_reg;
    reg [19:0] rto_high_reg;
    reg [19:0] rto_initial_reg;
    reg [31:0] time_wait_delay_reg;
    reg [31:0] keepalive_idle_delay_reg;
    reg [31:0] keepalive_interval_delay_reg;
    reg [7:0] keepalive_limit_reg;
    reg keepalive_enabled_reg;
    reg delack_now_reg;

    reg [31:0] initial_deadline_reg;
    reg [31:0] time_wait_deadline_reg;
    reg [31:0] delack_deadline_reg;
    reg [31:0] check_deadline_reg;

    // Register the tick setting together
    always @(posedge clk) begin
        increment_reg <= cfg_tick_increment;
        modulus_reg   <= {1'b0, cfg_tick_modulus};
        phase_gap_reg <= {1'b0, cfg_tick_modulus} - {1'b0, cfg_tick_increment};
    end

    // Add the increment or wrap by the modulus
    // A phase at or above a smaller modulus just written wraps once and restarts from zero. Subtracting
    // the modulus from it would tick in every cycle until the phase fell below the new modulus.
    wire [16:0] phase_added = phase_reg + {1'b0, increment_reg};
    wire [17:0] phase_wrapped = {1'b0, phase_reg} - {1'b0, phase_gap_reg};
    wire phase_wrap = !phase_wrapped[17];
    wire phase_over = phase_reg >= modulus_reg;

    always @(posedge clk) begin
        if (rst) begin
            phase_reg    <= 17'd0;
            tick_reg     <= 1'b0;
            time_now_reg <= 32'd0;
        end else begin
            phase_reg    <= phase_over ? 17'd0 : phase_wrap ? phase_wrapped[16:0] : phase_added;
            tick_reg     <= phase_over || phase_wrap;
            time_now_reg <= time_now_reg + {31'd0, tick_reg};
        end
    end

    // Limit the configured delays
    // Take a zero delay as 1 us and cut long ones to 2^31 - 1, because deadlines are compared
    // modulo 2^32.
    wire [31:0] time_wait_limited = cfg_time_wait[31] ? {1'b0, DELAY_LIMIT} :
        cfg_time_wait == 32'd0 ? 32'd1 : cfg_time_wait;
    wire [31:0] keepalive_idle_limited = cfg_keepalive_idle[31] ? {1'b0, DELAY_LIMIT} :
        cfg_keepalive_idle;
    wire [31:0] keepalive_interval_limited = cfg_keepalive_interval[31] ? {1'b0, DELAY_LIMIT} :
        cfg_keepalive_interval == 32'd0 ? 32'd1 : cfg_keepalive_interval;

    wire [19:0] rto_max_floor = cfg_rto_max == 20'd0 ? 20'd1 : cfg_rto_max;
    wire [19:0] rto_min_floor = cfg_rto_min == 20'd0 ? 20'd1 : cfg_rto_min;

    wire [19:0] rto_low_limited = rto_min_floor < rto_max_floor ? rto_min_floor : rto_max_floor;
    wire [7:0] keepalive_limit_floor = cfg_keepalive_count == 8'd0 ? 8'd1 : cfg_keepalive_count;
    wire [19:0] rto_initial_clamped = cfg_rto_initial < rto_low_reg ? rto_low_reg :
        cfg_rto_initial > rto_high_reg ? rto_high_reg : cfg_rto_initial;

    always @(posedge clk) begin
        rto_high_reg                 <= rto_max_floor;
        rto_low_reg                  <= rto_low_limited;
        rto_initial_reg              <= rto_initial_clamped;
        time_wait_delay_reg          <= time_wait_limited;
        keepalive_idle_delay_reg     <= keepalive_idle_limited;
        keepalive_interval_delay_reg <= keepalive_interval_limited;
        keepalive_limit_reg          <= keepalive_limit_floor;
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

    assign time_now                 = time_now_reg;
    assign rto_low                  = rto_low_reg;
    assign rto_high                 = rto_high_reg;
    assign rto_initial              = rto_initial_reg;
    assign time_wait_delay          = time_wait_delay_reg;
    assign keepalive_idle_delay     = keepalive_idle_delay_reg;
    assign keepalive_interval_delay = keepalive_interval_delay_reg;
    assign keepalive_limit          = keepalive_limit_reg;
    assign keepalive_enabled        = keepalive_enabled_reg;
    assign delack_now               = delack_now_reg;
    assign initial_deadline         = initial_deadline_reg;
    assign time_wait_deadline       = time_wait_deadline_reg;
    assign delack_deadline          = delack_deadline_reg;
    assign check_deadline           = check_deadline_reg;

endmodule

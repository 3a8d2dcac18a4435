// Timer tick checker

module coa_timer_tick_checker (
    input wire        clk,
    input wire        rst,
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
    .time_now_reg                (time_now_reg),
    .rto_low_reg                 (rto_low_reg),
    .rto_high_reg                (rto_high_reg),
    .time_wait_delay_reg         (time_wait_delay_reg),
    .keepalive_interval_delay_reg(keepalive_interval_delay_reg),
    .keepalive_idle_delay_reg    (keepalive_idle_delay_reg),
    .keepalive_limit_reg         (keepalive_limit_reg)
);

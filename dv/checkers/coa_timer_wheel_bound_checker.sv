// Timer wheel TIME_WAIT bound checker

module coa_timer_wheel_bound_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                     clk,
    input wire                     rst,
    input wire [             15:0] cfg_tick_increment,
    input wire [             15:0] cfg_tick_modulus,
    input wire [             31:0] cfg_time_wait,
    input wire [             31:0] time_now,
    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_fin,
    input wire                     expire_valid,
    input wire [SESSION_WIDTH-1:0] expire_session,
    input wire [              1:0] expire_code
);

    `include "coa_defs.vh"

    // Formal proof properties

    localparam SESSIONS = 1 << SESSION_WIDTH;

    // Follow each session's TIME_WAIT from the state write that arms it to its expiry, and stop
    // following it when the timer is set again (open, another state write or a FIN), as the
    // proof's contract does
    reg [SESSIONS-1:0] armed_reg;
    reg [31:0] deadline_reg[0:SESSIONS-1];
    wire [31:0] delay = cfg_time_wait == 32'd0 ? 32'd1 : cfg_time_wait;
    integer s;

    always @(posedge clk) begin
        if (rst) begin
            armed_reg <= {SESSIONS{1'b0}};
        end else begin
            for (s = 0; s < SESSIONS; s = s + 1) begin
                if ((init_valid && init_session == s[SESSION_WIDTH-1:0]) ||
                    (seg_valid && seg_fin && seg_session == s[SESSION_WIDTH-1:0]) ||
                    (expire_valid && expire_session == s[SESSION_WIDTH-1:0])) begin
                    armed_reg[s] <= 1'b0;
                end
                if (state_wr_valid && state_wr_session == s[SESSION_WIDTH-1:0]) begin
                    armed_reg[s] <= state_wr_state == STATE_TIME_WAIT && !cfg_time_wait[31];
                    deadline_reg[s] <= time_now + delay;
                end
            end
        end
    end

    wire watched = armed_reg[expire_session];
    wire [31:0] expire_deadline = deadline_reg[expire_session];
    /* verilator lint_off UNUSEDSIGNAL */
    // The lower bound uses the sign of the difference only
    wire [31:0] expire_late = time_now - expire_deadline;
    /* verilator lint_on UNUSEDSIGNAL */

    // Fire a TIME_WAIT no earlier than its deadline
    time_wait_not_early :
    assert property (@(posedge clk) disable iff (rst)
        expire_valid && expire_code == EXPIRE_TIME_WAIT && watched |-> !expire_late[31]);

    // Fire it at most 2 us after its deadline when a microsecond has at least 160 cycles
    wire slow_tick = {16'd0, cfg_tick_modulus} >= 32'd160 * {16'd0, cfg_tick_increment};
    genvar g;
    generate
        for (g = 0; g < SESSIONS; g = g + 1) begin : g_session
            wire [31:0] late = time_now - deadline_reg[g];
            time_wait_not_late :
            assert property (@(posedge clk) disable iff (rst)
                armed_reg[g] && slow_tick |-> late[31] || late <= 32'd2);
        end
    endgenerate

endmodule

bind coa_timer_wheel coa_timer_wheel_bound_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_bound_checker (
    .clk               (clk),
    .rst               (rst),
    .cfg_tick_increment(cfg_tick_increment),
    .cfg_tick_modulus  (cfg_tick_modulus),
    .cfg_time_wait     (cfg_time_wait),
    .time_now          (time_now),
    .init_valid        (init_valid),
    .init_session      (init_session),
    .state_wr_valid    (state_wr_valid),
    .state_wr_session  (state_wr_session),
    .state_wr_state    (state_wr_state),
    .seg_valid         (seg_valid),
    .seg_session       (seg_session),
    .seg_fin           (seg_fin),
    .expire_valid      (expire_valid),
    .expire_session    (expire_session),
    .expire_code       (expire_code)
);

// Timer wheel TIME_WAIT bound checker

module coa_timer_wheel_bound_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                     clk,
    input wire                     rst,
    input wire [             31:0] cfg_time_wait,
    input wire [             31:0] time_now,
    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     expire_valid,
    input wire [SESSION_WIDTH-1:0] expire_session,
    input wire [              1:0] expire_code
);

    `include "coa_defs.vh"

    // ---- Formal proof properties (dv/formal/coa_timer_wheel_formal.sv) ----

    localparam SESSIONS = 1 << SESSION_WIDTH;

    // Follow each session's TIME_WAIT from the state write that arms it to its expiry, and stop
    // following it when anything else reaches the session, as the proof's contract does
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
                    (seg_valid && seg_session == s[SESSION_WIDTH-1:0]) ||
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

    // Fire a TIME_WAIT no earlier than its deadline
    time_wait_not_early :
    assert property (@(posedge clk) disable iff (rst)
        expire_valid && expire_code == EXPIRE_TIME_WAIT && watched |-> time_now >= expire_deadline);

    // ---- End of formal proof properties ----

endmodule

bind coa_timer_wheel coa_timer_wheel_bound_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_bound_checker (
    .clk               (clk),
    .rst               (rst),
    .cfg_time_wait     (cfg_time_wait),
    .time_now          (time_now),
    .init_valid        (init_valid),
    .init_session      (init_session),
    .state_wr_valid    (state_wr_valid),
    .state_wr_session  (state_wr_session),
    .state_wr_state    (state_wr_state),
    .seg_valid         (seg_valid),
    .seg_session       (seg_session),
    .expire_valid      (expire_valid),
    .expire_session    (expire_session),
    .expire_code       (expire_code)
);

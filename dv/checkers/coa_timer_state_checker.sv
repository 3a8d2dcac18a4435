// Per-session timer state checker

module coa_timer_state_checker #(
    parameter SESSION_WIDTH = 6
) (
    clk,
    rst,
    session_open,
    tx_mode,
    ack_armed,
    refused,
    seg_valid,
    seg_session,
    seg_ack_delay,
    seg_rcv_nxt,
    launch_ack_valid,
    launch_ack_session,
    launch_ack_value,
    arb_ack_valid,
    arb_ack_session,
    arb_ack_value,
    rtx_ack_valid,
    rtx_ack_session,
    rtx_ack_value
);

    `include "coa_timer_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;

    input wire clk;
    input wire rst;
    input wire [SESSIONS-1:0] session_open;
    input wire [2:0] tx_mode[0:SESSIONS-1];
    input wire [SESSIONS-1:0] ack_armed;
    input wire [SESSIONS-1:0] refused;
    input wire seg_valid;
    input wire [SESSION_WIDTH-1:0] seg_session;
    input wire seg_ack_delay;
    input wire [31:0] seg_rcv_nxt;
    input wire launch_ack_valid;
    input wire [SESSION_WIDTH-1:0] launch_ack_session;
    input wire [31:0] launch_ack_value;
    input wire arb_ack_valid;
    input wire [SESSION_WIDTH-1:0] arb_ack_session;
    input wire [31:0] arb_ack_value;
    input wire rtx_ack_valid;
    input wire [SESSION_WIDTH-1:0] rtx_ack_session;
    input wire [31:0] rtx_ack_value;

    // A closed session keeps no timer and no refusal
    reg [SESSIONS-1:0] closed_busy;
    integer s;

    always @* begin
        for (s = 0; s < SESSIONS; s = s + 1) begin
            closed_busy[s] = !session_open[s] && (tx_mode[s] != MODE_NONE || ack_armed[s] || refused[s]);
        end
    end

    closed_idle :
    assert property (@(posedge clk) disable iff (rst) closed_busy == '0);

    // A report at or above the RCV.NXT of a same-cycle delayed-ACK segment leaves no ACK pending
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] launch_ahead = launch_ack_value - seg_rcv_nxt;
    wire [31:0] arb_ahead = arb_ack_value - seg_rcv_nxt;
    wire [31:0] rtx_ahead = rtx_ack_value - seg_rcv_nxt;
    /* verilator lint_on UNUSEDSIGNAL */
    wire covered = seg_valid && seg_ack_delay && session_open[seg_session] &&
        ((launch_ack_valid && launch_ack_session == seg_session && !launch_ahead[31]) ||
         (arb_ack_valid && arb_ack_session == seg_session && !arb_ahead[31]) ||
         (rtx_ack_valid && rtx_ack_session == seg_session && !rtx_ahead[31]));

    reg [1:0] covered_reg;
    reg [SESSION_WIDTH-1:0] covered_session_reg[0:1];

    always @(posedge clk) begin
        if (rst) begin
            covered_reg <= 2'b00;
        end else begin
            covered_reg <= {covered_reg[0], covered};
        end
        covered_session_reg[0] <= seg_session;
        covered_session_reg[1] <= covered_session_reg[0];
    end

    covered_arm_cancelled :
    assert property (@(posedge clk) disable iff (rst)
        covered_reg[1] |-> !ack_armed[covered_session_reg[1]]);

endmodule

bind coa_timer_state coa_timer_state_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk               (clk),
    .rst               (rst),
    .session_open      (session_open),
    .tx_mode           (tx_mode),
    .ack_armed         (ack_armed),
    .refused           (refused),
    .seg_valid         (seg_valid),
    .seg_session       (seg_session),
    .seg_ack_delay     (seg_ack_delay),
    .seg_rcv_nxt       (seg_rcv_nxt),
    .launch_ack_valid  (launch_ack_valid),
    .launch_ack_session(launch_ack_session),
    .launch_ack_value  (launch_ack_value),
    .arb_ack_valid     (arb_ack_valid),
    .arb_ack_session   (arb_ack_session),
    .arb_ack_value     (arb_ack_value),
    .rtx_ack_valid     (rtx_ack_valid),
    .rtx_ack_session   (rtx_ack_session),
    .rtx_ack_value     (rtx_ack_value)
);

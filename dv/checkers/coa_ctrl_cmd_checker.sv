// Control command checker

module coa_ctrl_cmd_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                          clk,
    input wire                          rst,
    input wire                          command_start,
    input wire                          busy,
    input wire                          init_valid,
    input wire                          m_hdr_wr_valid,
    input wire [                   3:0] cmd_state,
    input wire [                   3:0] command,
    input wire [                   3:0] state_now,
    input wire [     SESSION_WIDTH-1:0] open_session,
    input wire [                   1:0] inflight_valid,
    input wire [   2*SESSION_WIDTH-1:0] inflight_session,
    input wire                          rtx_offer_valid,
    input wire [     SESSION_WIDTH-1:0] rtx_offer_session,
    input wire [(1<<SESSION_WIDTH)-1:0] bg_pending
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam [3:0] CMD_CHECK = 4'd3;
    localparam [3:0] COMMAND_OPEN = 4'd1;
    localparam [2:0] QUIET_START = 3'd7;

    // Commands start only when idle
    assert property (@(posedge clk) disable iff (rst) command_start |-> !busy)
    else $error("coa_ctrl_cmd: command started while busy");

    // Table and header writes of an open only inside its command
    assert property (@(posedge clk) disable iff (rst) init_valid |-> busy)
    else $error("coa_ctrl_cmd: session initialized outside a command");
    assert property (@(posedge clk) disable iff (rst) m_hdr_wr_valid |-> busy)
    else $error("coa_ctrl_cmd: header template written outside a command");

    // Count cycles from the check that finds the opened session CLOSED
    wire open_check = cmd_state == CMD_CHECK && command == COMMAND_OPEN && state_now == STATE_CLOSED;
    wire inflight_hit = (inflight_valid[0] && inflight_session[SW-1:0] == open_session) ||
        (inflight_valid[1] && inflight_session[2*SW-1:SW] == open_session);
    wire offer_hit = rtx_offer_valid && rtx_offer_session == open_session;
    wire session_quiet = !inflight_hit && !offer_hit && !bg_pending[open_session];
    reg [2:0] since_check_reg;
    reg quiet_seen_reg;

    // Note a quiet cycle from 7 cycles after the check on
    always @(posedge clk) begin
        if (open_check) begin
            since_check_reg <= 3'd1;
            quiet_seen_reg  <= 1'b0;
        end else begin
            if (since_check_reg != QUIET_START) begin
                since_check_reg <= since_check_reg + 3'd1;
            end
            if (since_check_reg == QUIET_START && session_quiet) begin
                quiet_seen_reg <= 1'b1;
            end
        end
        if (rst) begin
            since_check_reg <= QUIET_START;
            quiet_seen_reg  <= 1'b0;
        end
    end

    // An open goes on only after a tested cycle with nothing of the old connection left
    assert property (@(posedge clk) disable iff (rst) init_valid |-> quiet_seen_reg)
    else $error("coa_ctrl_cmd: session initialized before a quiet cycle from 7 cycles after the check");
    assert property (@(posedge clk) disable iff (rst) m_hdr_wr_valid |-> quiet_seen_reg)
    else $error("coa_ctrl_cmd: header template written before a quiet cycle from 7 cycles after the check");

endmodule

bind coa_ctrl_cmd coa_ctrl_cmd_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_coa_ctrl_cmd_checker (
    .clk              (clk),
    .rst              (rst),
    .command_start    (command_start),
    .busy             (busy),
    .init_valid       (init_valid),
    .m_hdr_wr_valid   (m_hdr_wr_valid),
    .cmd_state        (cmd_state_reg),
    .command          (command_reg),
    .state_now        (state_now),
    .open_session     (open_session),
    .inflight_valid   (inflight_valid),
    .inflight_session (inflight_session),
    .rtx_offer_valid  (rtx_offer_valid),
    .rtx_offer_session(rtx_offer_session),
    .bg_pending       (bg_pending)
);

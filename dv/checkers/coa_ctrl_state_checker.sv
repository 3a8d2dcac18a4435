// Connection state checker

module coa_ctrl_state_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                          clk,
    input wire                          rst,
    input wire                          expire_valid,
    input wire [     SESSION_WIDTH-1:0] expire_session,
    input wire                          take_expire,
    input wire [     SESSION_WIDTH-1:0] expire_pick,
    input wire [(1<<SESSION_WIDTH)-1:0] expire_pending,
    input wire                          fin_done_valid,
    input wire                          fin_queue_ready,
    input wire [                   2:0] owner_reg,
    input wire                          state_wr_valid,
    input wire [                   3:0] state_wr_state,
    input wire                          state_wr_closing,
    input wire                          m_fin_req_valid,
    input wire [     SESSION_WIDTH-1:0] m_fin_req_session,
    input wire [(1<<SESSION_WIDTH)-1:0] fin_pending
);

    `include "coa_defs.vh"

    localparam [2:0] OWNER_NONE = 3'd0;
    localparam [2:0] OWNER_STATUS = 3'd5;

    // Expiries and finished FINs are never lost
    assert property (@(posedge clk) disable iff (rst)
        expire_valid |-> !expire_pending[expire_session] ||
            (take_expire && expire_pick == expire_session))
    else $error("coa_ctrl_state: second timer expiry of a session before the first was applied");
    assert property (@(posedge clk) disable iff (rst) fin_done_valid |-> fin_queue_ready)
    else $error("coa_ctrl_state: FIN done queue full");

    // One table port owner and state change per cycle
    assert property (@(posedge clk) disable iff (rst) owner_reg <= OWNER_STATUS)
    else $error("coa_ctrl_state: unknown table port owner");
    assert property (@(posedge clk) disable iff (rst)
        state_wr_valid |-> $past(owner_reg) != OWNER_NONE && $past(owner_reg) != OWNER_STATUS)
    else $error("coa_ctrl_state: state write without an owner that changes state");

    // A closed session never carries the closing flag
    assert property (@(posedge clk) disable iff (rst)
        state_wr_valid && state_wr_state == STATE_CLOSED |-> !state_wr_closing)
    else $error("coa_ctrl_state: CLOSED written with the closing flag");

    // A session waits for launch or in the pending set, never both
    assert property (@(posedge clk) disable iff (rst)
        m_fin_req_valid |-> !fin_pending[m_fin_req_session])
    else $error("coa_ctrl_state: FIN requested and still pending");

endmodule

bind coa_ctrl_state coa_ctrl_state_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_coa_ctrl_state_checker (
    .clk              (clk),
    .rst              (rst),
    .expire_valid     (expire_valid),
    .expire_session   (expire_session),
    .take_expire      (take_expire),
    .expire_pick      (expire_pick),
    .expire_pending   (expire_pending_reg),
    .fin_done_valid   (fin_done_valid),
    .fin_queue_ready  (fin_queue_ready),
    .owner_reg        (owner_reg),
    .state_wr_valid   (state_wr_valid),
    .state_wr_state   (state_wr_state),
    .state_wr_closing (state_wr_closing),
    .m_fin_req_valid  (m_fin_req_valid),
    .m_fin_req_session(m_fin_req_session),
    .fin_pending      (fin_pending_reg)
);

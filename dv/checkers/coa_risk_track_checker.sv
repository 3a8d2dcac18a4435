// Risk gate order tracker checker

module coa_risk_track_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,
    input wire engine_rst,

    input wire       s_trig_valid,
    input wire       s_trig_ready,
    input wire       s_decision_commit,
    input wire       s_decision_abort,
    input wire       m_decision_commit,
    input wire       m_decision_abort,
    input wire       s_result_valid,
    input wire [3:0] s_result_code,
    input wire       m_verdict_valid,
    input wire [3:0] m_verdict_code,
    input wire       order_start,
    input wire       order_open,
    input wire       field_touch,
    input wire       early_valid,
    input wire       early_fail,
    input wire       m_commit_add_valid,
    input wire       m_undo_valid,
    input wire       draining,
    input wire       event_decision_drop,

    // Order session and the live enable and kill bits
    input wire [     SESSION_WIDTH-1:0] s_trig_session,
    input wire                          cfg_enabled,
    input wire                          cfg_kill,
    input wire [(1<<SESSION_WIDTH)-1:0] cfg_session_kill,

    // Decision flops
    input wire commit_flop,
    input wire abort_flop,

    // Record store
    input wire [2:0] record_count,
    input wire       insert_lost
);

    `include "coa_risk_defs.vh"

    // Follow the newest tracked order from the ports alone
    reg       order_reg;
    reg [3:0] age_reg;
    reg       accepted_reg;
    reg       refused_reg;
    reg       forwarded_reg;

    reg [SESSION_WIDTH-1:0] session_reg;

    wire      drain_abort = m_decision_abort && draining;
    wire      tracked_forward = m_decision_commit || (m_decision_abort && !draining);
    wire      shown_refused = order_reg && age_reg == 4'd3 && s_trig_ready && !forwarded_reg;
    wire      shown_accepted = order_reg && age_reg == 4'd3 && !s_trig_ready;
    wire      stopped = !cfg_enabled || cfg_kill || cfg_session_kill[session_reg];

    always @(posedge clk) begin
        if (rst || engine_rst) begin
            order_reg     <= 1'b0;
            age_reg       <= 4'd0;
            accepted_reg  <= 1'b0;
            refused_reg   <= 1'b0;
            forwarded_reg <= 1'b0;
        end else if (order_start) begin
            order_reg     <= 1'b1;
            age_reg       <= 4'd1;
            accepted_reg  <= 1'b0;
            refused_reg   <= 1'b0;
            forwarded_reg <= 1'b0;
            session_reg   <= s_trig_session;
        end else begin
            if (age_reg != 4'hF) age_reg <= age_reg + 4'd1;
            if (shown_refused) refused_reg <= 1'b1;
            if (shown_accepted) accepted_reg <= 1'b1;
            if (tracked_forward) forwarded_reg <= 1'b1;
        end
    end

    // Records
    record_bound :
    assert property (@(posedge clk) disable iff (rst) record_count <= 3'(TRACK_DEPTH));
    store_never_full :
    assert property (@(posedge clk) disable iff (rst) !insert_lost);

    // Decision ports
    quiet_in_reset :
    assert property (@(posedge clk) rst || engine_rst |-> !m_decision_commit && !m_decision_abort);
    one_decision_kind :
    assert property (@(posedge clk) !(m_decision_commit && m_decision_abort));
    commit_not_touched :
    assert property (@(posedge clk) m_decision_commit |-> !field_touch);
    none_in_handshake :
    assert property (@(posedge clk) s_trig_valid && s_trig_ready |-> !m_decision_commit && !m_decision_abort);
    drain_ready_low :
    assert property (@(posedge clk) drain_abort |-> !s_trig_ready);
    drain_alone :
    assert property (@(posedge clk) disable iff (rst)
        draining && !s_trig_ready |-> !m_decision_commit && !order_open);

    // At most one decision per accepted order, from cycle 4, and none for a refused one
    forward_once :
    assert property (@(posedge clk) disable iff (rst)
        tracked_forward |-> order_reg && accepted_reg && !refused_reg && !forwarded_reg && age_reg >= 4'd4);
    commit_after_verdict :
    assert property (@(posedge clk) disable iff (rst) m_decision_commit |-> age_reg >= 4'd9);

    // Neither flop is set in a forward cycle, so nothing reaches the engine twice or in the next handshake
    flops_clear_after_forward :
    assert property (@(posedge clk) disable iff (rst) tracked_forward |=> !commit_flop && !abort_flop);
    quiet_after_forward :
    assert property (@(posedge clk) disable iff (rst)
        tracked_forward |=> !m_decision_commit && !m_decision_abort);

    // No commit follows a cycle in which the gate is disabled or killed for the order's session
    commit_not_stopped :
    assert property (@(posedge clk) disable iff (rst)
        order_reg && stopped |=> !commit_flop);

    // Exactly one: an accepted order is decided before the engine takes the next trigger
    forward_before_next :
    assert property (@(posedge clk) disable iff (rst)
        order_start && order_reg && accepted_reg |-> forwarded_reg);

    // Trigger-time failure aborts in cycle 4
    early_abort_cycle_4 :
    assert property (@(posedge clk) disable iff (rst)
        shown_accepted && early_valid && early_fail && !engine_rst |=> m_decision_abort || engine_rst);

    // Reports one cycle after the forwarded decision
    verdict_follows :
    assert property (@(posedge clk) disable iff (rst) 1'b1 |=> m_verdict_valid == $past(tracked_forward));
    verdict_pass_on_commit :
    assert property (@(posedge clk) disable iff (rst)
        1'b1 |=> !m_verdict_valid || ((m_verdict_code == VERDICT_PASS) == $past(m_decision_commit)));
    commit_add_follows :
    assert property (@(posedge clk) disable iff (rst) 1'b1 |=> m_commit_add_valid == $past(m_decision_commit));
    undo_after_result :
    assert property (@(posedge clk) disable iff (rst)
        1'b1 |=> !m_undo_valid || $past(s_result_valid && s_result_code != ENGINE_COMMITTED));

    // Open order
    open_when_active :
    assert property (@(posedge clk) order_open |-> !rst && !engine_rst);
    start_opens :
    assert property (@(posedge clk) order_start |-> order_open && s_trig_valid && s_trig_ready);
    refused_closed :
    assert property (@(posedge clk) disable iff (rst) shown_refused && !order_start |-> !order_open);
    decision_counted :
    assert property (@(posedge clk) disable iff (rst)
        (s_decision_commit || s_decision_abort) && !order_open |=> event_decision_drop);

    // Cover the bound, the masked commit and the drain
    cover_three_records :
    cover property (@(posedge clk) disable iff (rst) record_count == 3'd3);
    cover_four_records :
    cover property (@(posedge clk) disable iff (rst) record_count == 3'd4);
    cover_refusal_after_next :
    cover property (@(posedge clk) disable iff (rst)
        shown_refused && order_start);
    cover_drain_abort :
    cover property (@(posedge clk) drain_abort);
    cover_kill_meets_commit :
    cover property (@(posedge clk) disable iff (rst) stopped && m_decision_commit);
    cover_stop_abort :
    cover property (@(posedge clk) disable iff (rst)
        order_reg && accepted_reg && !forwarded_reg && stopped ##1 m_decision_abort);

endmodule

bind coa_risk_track coa_risk_track_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_risk_track_checker (
    .clk                (clk),
    .rst                (rst),
    .engine_rst         (engine_rst),
    .s_trig_valid       (s_trig_valid),
    .s_trig_ready       (s_trig_ready),
    .s_decision_commit  (s_decision_commit),
    .s_decision_abort   (s_decision_abort),
    .m_decision_commit  (m_decision_commit),
    .m_decision_abort   (m_decision_abort),
    .s_result_valid     (s_result_valid),
    .s_result_code      (s_result_code),
    .m_verdict_valid    (m_verdict_valid),
    .m_verdict_code     (m_verdict_code),
    .order_start        (order_start),
    .order_open         (order_open),
    .field_touch        (field_touch),
    .early_valid        (early_valid),
    .early_fail         (early_fail),
    .m_commit_add_valid (m_commit_add_valid),
    .m_undo_valid       (m_undo_valid),
    .draining           (draining),
    .event_decision_drop(event_decision_drop),
    .s_trig_session     (s_trig_session),
    .cfg_enabled        (cfg_enabled),
    .cfg_kill           (cfg_kill),
    .cfg_session_kill   (cfg_session_kill),
    .commit_flop        (commit_reg),
    .abort_flop         (abort_reg),
    .record_count       (u_records.count_reg),
    .insert_lost        (u_records.insert_lost)
);

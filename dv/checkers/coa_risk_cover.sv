// Risk gate test plan cover points

module coa_risk_cover #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,
    input wire engine_rst,

    input wire                     s_trig_ready,
    input wire [SESSION_WIDTH-1:0] s_trig_session,
    input wire                     s_decision_commit,
    input wire                     s_decision_abort,
    input wire                     m_decision_commit,
    input wire                     m_decision_abort,
    input wire                     s_result_valid,
    input wire [              3:0] s_result_code,
    input wire                     m_verdict_valid,
    input wire [              3:0] m_verdict_code,

    input wire                          order_start,
    input wire                          order_open,
    input wire                          draining,
    input wire                          field_touch,
    input wire                          early_valid,
    input wire                          early_fail,
    input wire                          cfg_enabled,
    input wire                          cfg_kill,
    input wire [(1<<SESSION_WIDTH)-1:0] cfg_session_kill,
    input wire                          commit_add_valid,
    input wire                          undo_valid,
    input wire                          event_result_drop,
    input wire                          event_mismatch,
    input wire                          commit_flop,

    input wire        adjust_taken,
    input wire        give_pending,
    input wire [23:0] give_bucket,
    input wire [15:0] give_burst
);

    `include "coa_risk_defs.vh"

    localparam [3:0] AGE_LAST = 4'd15;
    localparam [3:0] AGE_READY_SHOWN = 4'd3;
    localparam [3:0] AGE_FIRST_EVALUATION = 4'd2;

    // Classify decisions and results at the ports
    wire forward = m_decision_commit || (m_decision_abort && !draining);
    wire decision = s_decision_commit || s_decision_abort;
    wire refusal = s_result_valid &&
        s_result_code >= ENGINE_REFUSED_FIRST && s_result_code <= ENGINE_REFUSED_LAST;
    wire final_result = refusal || (s_result_valid &&
        (s_result_code == ENGINE_COMMITTED || s_result_code == ENGINE_ABORTED));

    // Follow the newest order: its age, session, early checks and strategy decision
    reg                     order_reg;
    reg [              3:0] age_reg;
    reg [SESSION_WIDTH-1:0] session_reg;
    reg                     early_pass_reg;
    reg                     strategy_decided_reg;
    reg                     strategy_commit_reg;

    wire decision_taken = decision && (order_start || (order_open && !strategy_decided_reg));
    wire shown_refused = order_reg && age_reg == AGE_READY_SHOWN && s_trig_ready;

    always @(posedge clk) begin
        if (rst || engine_rst) begin
            order_reg            <= 1'b0;
            age_reg              <= 4'd0;
            early_pass_reg       <= 1'b0;
            strategy_decided_reg <= 1'b0;
            strategy_commit_reg  <= 1'b0;
        end else if (order_start) begin
            order_reg            <= 1'b1;
            age_reg              <= 4'd1;
            session_reg          <= s_trig_session;
            early_pass_reg       <= 1'b0;
            strategy_decided_reg <= decision;
            strategy_commit_reg  <= s_decision_commit && !s_decision_abort;
        end else begin
            if (age_reg != AGE_LAST) age_reg <= age_reg + 4'd1;
            if (early_valid) early_pass_reg <= !early_fail;
            if (decision_taken) begin
                strategy_decided_reg <= 1'b1;
                strategy_commit_reg  <= !s_decision_abort;
            end
        end
    end

    // Count orders awaiting their final result
    reg  [2:0] awaiting_reg;
    wire [2:0] awaiting_kept = awaiting_reg - {2'd0, final_result && awaiting_reg != 3'd0};

    // Count refused orders awaiting their refusal, and note a handshake after the newest of them
    reg  [2:0] refusals_reg;
    reg        refusal_passed_reg;
    wire       refusal_matched = refusal && (refusals_reg != 3'd0 || shown_refused);

    always @(posedge clk) begin
        if (rst || engine_rst) begin
            awaiting_reg       <= 3'd0;
            refusals_reg       <= 3'd0;
            refusal_passed_reg <= 1'b0;
        end else begin
            awaiting_reg <= awaiting_kept + {2'd0, order_start};
            refusals_reg <= refusals_reg + {2'd0, shown_refused} - {2'd0, refusal_matched};
            if (shown_refused) refusal_passed_reg <= order_start;
            else if (order_start) refusal_passed_reg <= 1'b1;
        end
    end

    // Mark a commit that the strategy gave in an earlier cycle and the gate has not yet forwarded
    wire commit_held = order_open && !order_start && strategy_commit_reg && !forward;
    wire stopped = !cfg_enabled || cfg_kill || cfg_session_kill[session_reg];

    // Verdict codes
    cover_verdict_pass: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_PASS);
    cover_verdict_disabled: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_DISABLED);
    cover_verdict_session_killed: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_SESSION_KILLED);
    cover_verdict_no_descriptor: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_NO_DESCRIPTOR);
    cover_verdict_instrument_blocked: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_INSTRUMENT_BLOCKED);
    cover_verdict_rate: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_RATE);
    cover_verdict_field: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_FIELD);
    cover_verdict_quantity: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_QUANTITY);
    cover_verdict_price: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_PRICE);
    cover_verdict_notional: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_NOTIONAL);
    cover_verdict_position: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_POSITION);
    cover_verdict_credit: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_CREDIT);
    cover_verdict_strategy_abort: cover property (@(posedge clk) disable iff (rst)
        m_verdict_valid && m_verdict_code == VERDICT_STRATEGY_ABORT);

    // Fields against a commit
    cover_rewrite_while_commit_held: cover property (@(posedge clk) disable iff (rst)
        commit_held && field_touch);
    cover_masked_commit: cover property (@(posedge clk) disable iff (rst)
        commit_flop && field_touch);

    // Records
    cover_refusal_after_next_trigger: cover property (@(posedge clk) disable iff (rst)
        refusal && (refusals_reg > 3'd1 || (refusals_reg == 3'd1 && refusal_passed_reg)));
    cover_three_orders_awaiting_results: cover property (@(posedge clk) disable iff (rst)
        awaiting_reg == 3'd3);
    cover_four_records: cover property (@(posedge clk) disable iff (rst)
        awaiting_reg == 3'(TRACK_DEPTH));
    cover_result_drop_at_undecided: cover property (@(posedge clk) disable iff (rst)
        event_result_drop && event_mismatch);

    // Store updates that meet
    cover_undo_meets_commit_add: cover property (@(posedge clk) disable iff (rst)
        commit_add_valid && undo_valid);
    cover_adjustment_meets_check: cover property (@(posedge clk) disable iff (rst)
        adjust_taken && order_open && !order_start && age_reg >= AGE_FIRST_EVALUATION && !forward);
    cover_give_at_burst: cover property (@(posedge clk) disable iff (rst)
        give_pending && give_bucket == {give_burst, 8'd0});

    // Kills and resets
    cover_kill_stops_held_commit: cover property (@(posedge clk) disable iff (rst)
        commit_held && early_pass_reg && stopped ##1 m_decision_abort);
    cover_drain_after_reset: cover property (@(posedge clk) disable iff (rst)
        draining && m_decision_abort);
    cover_engine_reset_with_records: cover property (@(posedge clk) disable iff (rst)
        engine_rst && awaiting_reg != 3'd0);

endmodule

// The rate limiter holds a give for one cycle until its burst is read, so the give is
// compared with the bucket it lands on in that cycle
bind coa_risk_gate coa_risk_cover #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_risk_cover (
    .clk              (clk),
    .rst              (rst),
    .engine_rst       (engine_rst),
    .s_trig_ready     (s_trig_ready),
    .s_trig_session   (s_trig_session),
    .s_decision_commit(s_decision_commit),
    .s_decision_abort (s_decision_abort),
    .m_decision_commit(m_decision_commit),
    .m_decision_abort (m_decision_abort),
    .s_result_valid   (s_result_valid),
    .s_result_code    (s_result_code),
    .m_verdict_valid  (m_verdict_valid),
    .m_verdict_code   (m_verdict_code),
    .order_start      (u_track.order_start),
    .order_open       (u_track.order_open),
    .draining         (u_track.draining),
    .field_touch      (u_track.field_touch),
    .early_valid      (u_track.early_valid),
    .early_fail       (u_track.early_fail),
    .cfg_enabled      (u_track.cfg_enabled),
    .cfg_kill         (u_track.cfg_kill),
    .cfg_session_kill (u_track.cfg_session_kill),
    .commit_add_valid (u_track.m_commit_add_valid),
    .undo_valid       (u_track.m_undo_valid),
    .event_result_drop(u_track.event_result_drop),
    .event_mismatch   (u_track.event_mismatch),
    .commit_flop      (u_track.commit_reg),
    .adjust_taken     (u_exposure.take_adjust),
    .give_pending     (u_rate.give_pending_reg),
    .give_bucket      (u_rate.tokens_table[u_rate.give_session_reg]),
    .give_burst       (u_rate.give_burst)
);

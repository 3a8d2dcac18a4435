// Risk gate order tracker checker

module coa_risk_track_checker #(
    parameter SESSION_WIDTH    = 6,
    parameter INSTRUMENT_WIDTH = 8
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
    input wire       insert_lost,

    // Verdicts, context and the updates they cause
    input wire                        verdict_valid,
    input wire [                 3:0] verdict_code,
    input wire [                 3:0] verdict_version,
    input wire [                31:0] verdict_quantity,
    input wire [                63:0] verdict_notional,
    input wire [                 3:0] version,
    input wire                        ctx_valid,
    input wire [INSTRUMENT_WIDTH-1:0] ctx_instrument,
    input wire                        ctx_side,
    input wire [INSTRUMENT_WIDTH-1:0] m_commit_add_instrument,
    input wire                        m_commit_add_side,
    input wire [   SESSION_WIDTH-1:0] m_commit_add_session,
    input wire [                31:0] m_commit_add_quantity,
    input wire [                63:0] m_commit_add_notional,
    input wire [INSTRUMENT_WIDTH-1:0] m_undo_instrument,
    input wire                        m_undo_side,
    input wire [   SESSION_WIDTH-1:0] m_undo_session,
    input wire [                31:0] m_undo_quantity,
    input wire [                63:0] m_undo_notional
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
        (s_decision_commit || s_decision_abort) && !order_open |-> event_decision_drop);

    // Formal proof properties

    localparam DATA_WIDTH = SESSION_WIDTH + INSTRUMENT_WIDTH + 1 + 32 + 64;
    localparam SHADOW_DEPTH = 8;

    // Follow the strategy's decision, the trigger-time result and the context of the newest order
    reg strategy_commit_reg;
    reg strategy_abort_reg;
    reg early_pass_reg;
    reg early_fail_reg;
    reg [INSTRUMENT_WIDTH-1:0] instrument_reg;
    reg side_reg;
    reg [31:0] verdict_quantity_reg;
    reg [63:0] verdict_notional_reg;

    wire active = !rst && !engine_rst;
    wire handshake = s_trig_valid && s_trig_ready;
    wire open_now = active && order_reg && !forwarded_reg && !refused_reg && !shown_refused;
    wire open_accepted = active && order_reg && accepted_reg && !forwarded_reg;
    wire strategy = s_decision_commit || s_decision_abort;
    wire strategy_taken = strategy &&
        (order_start || (open_now && !strategy_commit_reg && !strategy_abort_reg));
    wire strategy_commit = strategy_commit_reg || (strategy_taken && !s_decision_abort);
    wire strategy_abort = strategy_abort_reg || (strategy_taken && s_decision_abort);
    wire deciding = open_now && !order_start && !tracked_forward && (accepted_reg || shown_accepted);
    wire current = verdict_valid && verdict_version == version && !field_touch && age_reg >= 4'd8;
    wire pass_now = deciding && strategy_commit && !strategy_abort && !stopped && current &&
        verdict_code == VERDICT_PASS && early_pass_reg;
    wire fail_now = deciding && strategy_commit && current && verdict_code != VERDICT_PASS;
    wire stop_now = deciding && strategy_commit && stopped;

    always @(posedge clk) begin
        if (order_start) begin
            strategy_commit_reg <= strategy && !s_decision_abort;
            strategy_abort_reg  <= s_decision_abort;
            early_pass_reg      <= 1'b0;
            early_fail_reg      <= 1'b0;
        end else begin
            strategy_commit_reg <= strategy_commit;
            strategy_abort_reg  <= strategy_abort;
            if (shown_accepted) begin
                early_pass_reg <= early_valid && !early_fail;
                early_fail_reg <= early_valid && early_fail;
            end
        end
        if (ctx_valid) begin
            instrument_reg <= ctx_instrument;
            side_reg       <= ctx_side;
        end
        verdict_quantity_reg <= verdict_quantity;
        verdict_notional_reg <= verdict_notional;
    end

    // Keep the order open exactly from its handshake to its forwarded decision or its refusal
    open_matches :
    assert property (@(posedge clk) order_open == (active && (handshake || open_now)));

    // Forward decisions only to the open accepted order, the drain abort aside
    commit_to_accepted :
    assert property (@(posedge clk) m_decision_commit |-> open_accepted);
    abort_to_accepted :
    assert property (@(posedge clk) m_decision_abort |-> open_accepted || (draining && !s_trig_ready && !open_now));

    // Forward the decision that the strategy, the trigger-time checks and the verdicts call for
    abort_on_strategy :
    assert property (@(posedge clk) open_accepted && strategy_abort_reg |-> m_decision_abort);
    abort_on_early :
    assert property (@(posedge clk) open_accepted && early_fail_reg |-> m_decision_abort);
    abort_on_stop :
    assert property (@(posedge clk) disable iff (rst) open_accepted && $past(stop_now) |-> m_decision_abort);
    abort_on_fail :
    assert property (@(posedge clk) disable iff (rst) open_accepted && $past(fail_now) |-> m_decision_abort);
    commit_on_pass :
    assert property (@(posedge clk) disable iff (rst)
        open_accepted && $past(pass_now) && !field_touch |-> m_decision_commit);
    commit_needs_pass :
    assert property (@(posedge clk) disable iff (rst) m_decision_commit |-> $past(pass_now) && !field_touch);

    // Add the verdict's quantity and notional to the order's instrument, side and session
    commit_add_data :
    assert property (@(posedge clk) disable iff (rst) m_commit_add_valid |->
        {m_commit_add_session, m_commit_add_instrument, m_commit_add_side, m_commit_add_quantity,
         m_commit_add_notional} == $past({session_reg, instrument_reg, side_reg, verdict_quantity_reg,
         verdict_notional_reg}));

    // Keep the records as the specification matches them, and expect an undo exactly for a final
    // result other than COMMITTED that meets a record with a forwarded commit
    reg [SHADOW_DEPTH-1:0] shadow_valid_reg;
    reg [SHADOW_DEPTH-1:0] shadow_newest_reg;
    reg [SHADOW_DEPTH-1:0] shadow_accepted_reg;
    reg [SHADOW_DEPTH-1:0] shadow_refused_reg;
    reg [SHADOW_DEPTH-1:0] shadow_decided_reg;
    reg [SHADOW_DEPTH-1:0] shadow_committed_reg;
    reg [DATA_WIDTH-1:0] shadow_data_reg[0:SHADOW_DEPTH-1];
    reg undo_expected_reg;
    reg [DATA_WIDTH-1:0] undo_data_reg;

    wire result_accepted = s_result_valid &&
        (s_result_code == ENGINE_COMMITTED || s_result_code == ENGINE_ABORTED);
    wire result_refusal = s_result_valid && s_result_code >= ENGINE_REFUSED_FIRST &&
        s_result_code <= ENGINE_REFUSED_LAST;
    wire [DATA_WIDTH-1:0] commit_data = {
        session_reg, instrument_reg, side_reg, verdict_quantity_reg, verdict_notional_reg
    };

    integer n;
    integer match;
    integer last;
    reg [SHADOW_DEPTH-1:0] refused_now;
    reg undo_now;
    reg [DATA_WIDTH-1:0] undo_now_data;

    always @(*) begin
        match = -1;
        undo_now = 1'b0;
        undo_now_data = '0;
        for (n = 0; n < SHADOW_DEPTH; n = n + 1) begin
            refused_now[n] = shadow_refused_reg[n] || (shadow_newest_reg[n] && shown_refused);
        end
        for (n = SHADOW_DEPTH - 1; n >= 0; n = n - 1) begin
            if (shadow_valid_reg[n] && (result_accepted ? shadow_accepted_reg[n] : refused_now[n])) match = n;
        end
        if (!active || !(result_accepted || result_refusal)) match = -1;
        if (match >= 0 && result_accepted && !shadow_decided_reg[match]) match = -1;
        if (match >= 0) begin
            undo_now = shadow_committed_reg[match] && s_result_code != ENGINE_COMMITTED;
            undo_now_data = shadow_data_reg[match];
        end
    end

    always @(posedge clk) begin
        if (rst || engine_rst) begin
            shadow_valid_reg <= '0;
            shadow_newest_reg <= '0;
            shadow_accepted_reg <= '0;
            shadow_refused_reg <= '0;
            shadow_decided_reg <= '0;
            shadow_committed_reg <= '0;
        end else begin
            // Mark the newest record, then remove the matched one and append the new order
            for (n = 0; n < SHADOW_DEPTH; n = n + 1) begin
                if (shadow_newest_reg[n]) begin
                    if (shown_accepted) shadow_accepted_reg[n] <= 1'b1;
                    if (shown_refused) shadow_refused_reg[n] <= 1'b1;
                    if (tracked_forward) shadow_decided_reg[n] <= 1'b1;
                    if (m_decision_commit) begin
                        shadow_committed_reg[n] <= 1'b1;
                        shadow_data_reg[n] <= commit_data;
                    end
                end
            end
            last = 0;
            for (n = 0; n < SHADOW_DEPTH; n = n + 1) if (shadow_valid_reg[n]) last = n + 1;
            if (match >= 0) begin
                for (n = 0; n < SHADOW_DEPTH - 1; n = n + 1) begin
                    if (n >= match) begin
                        shadow_valid_reg[n] <= shadow_valid_reg[n+1];
                        shadow_newest_reg[n] <= shadow_newest_reg[n+1] && !order_start;
                        shadow_accepted_reg[n] <= shadow_accepted_reg[n+1] ||
                            (shadow_newest_reg[n+1] && shown_accepted);
                        shadow_refused_reg[n] <= refused_now[n+1];
                        shadow_decided_reg[n] <= shadow_decided_reg[n+1] ||
                            (shadow_newest_reg[n+1] && tracked_forward);
                        shadow_committed_reg[n] <= shadow_committed_reg[n+1] ||
                            (shadow_newest_reg[n+1] && m_decision_commit);
                        shadow_data_reg[n] <= shadow_newest_reg[n+1] && m_decision_commit ? commit_data :
                            shadow_data_reg[n+1];
                    end
                end
                shadow_valid_reg[SHADOW_DEPTH-1] <= 1'b0;
                last = last - 1;
            end
            if (order_start) begin
                for (n = 0; n < SHADOW_DEPTH; n = n + 1) begin
                    if (match < 0 || n < match) shadow_newest_reg[n] <= 1'b0;
                end
                shadow_valid_reg[last] <= 1'b1;
                shadow_newest_reg[last] <= 1'b1;
                shadow_accepted_reg[last] <= 1'b0;
                shadow_refused_reg[last] <= 1'b0;
                shadow_decided_reg[last] <= 1'b0;
                shadow_committed_reg[last] <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) undo_expected_reg <= 1'b0;
        else undo_expected_reg <= undo_now;
        undo_data_reg <= undo_now_data;
    end

    undo_matches :
    assert property (@(posedge clk) disable iff (rst) m_undo_valid == undo_expected_reg);
    undo_data_matches :
    assert property (@(posedge clk) disable iff (rst) m_undo_valid |->
        {m_undo_session, m_undo_instrument, m_undo_side, m_undo_quantity, m_undo_notional} == undo_data_reg);

    // End of formal proof properties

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
    .SESSION_WIDTH   (SESSION_WIDTH),
    .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
) u_risk_track_checker (
    .clk                     (clk),
    .rst                     (rst),
    .engine_rst              (engine_rst),
    .s_trig_valid            (s_trig_valid),
    .s_trig_ready            (s_trig_ready),
    .s_decision_commit       (s_decision_commit),
    .s_decision_abort        (s_decision_abort),
    .m_decision_commit       (m_decision_commit),
    .m_decision_abort        (m_decision_abort),
    .s_result_valid          (s_result_valid),
    .s_result_code           (s_result_code),
    .m_verdict_valid         (m_verdict_valid),
    .m_verdict_code          (m_verdict_code),
    .order_start             (order_start),
    .order_open              (order_open),
    .field_touch             (field_touch),
    .early_valid             (early_valid),
    .early_fail              (early_fail),
    .m_commit_add_valid      (m_commit_add_valid),
    .m_undo_valid            (m_undo_valid),
    .draining                (draining),
    .event_decision_drop     (event_decision_drop),
    .s_trig_session          (s_trig_session),
    .cfg_enabled             (cfg_enabled),
    .cfg_kill                (cfg_kill),
    .cfg_session_kill        (cfg_session_kill),
    .commit_flop             (commit_reg),
    .abort_flop              (abort_reg),
    .record_count            (u_records.count_reg),
    .insert_lost             (u_records.insert_lost),
    .verdict_valid           (verdict_valid),
    .verdict_code            (verdict_code),
    .verdict_version         (verdict_version),
    .verdict_quantity        (verdict_quantity),
    .verdict_notional        (verdict_notional),
    .version                 (version),
    .ctx_valid               (ctx_valid),
    .ctx_instrument          (ctx_instrument),
    .ctx_side                (ctx_side),
    .m_commit_add_instrument (m_commit_add_instrument),
    .m_commit_add_side       (m_commit_add_side),
    .m_commit_add_session    (m_commit_add_session),
    .m_commit_add_quantity   (m_commit_add_quantity),
    .m_commit_add_notional   (m_commit_add_notional),
    .m_undo_instrument       (m_undo_instrument),
    .m_undo_side             (m_undo_side),
    .m_undo_session          (m_undo_session),
    .m_undo_quantity         (m_undo_quantity),
    .m_undo_notional         (m_undo_notional)
);

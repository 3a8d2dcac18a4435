// Risk order tracker proof harness

module coa_risk_track_formal #(
    parameter SESSION_WIDTH    = 1,
    parameter TEMPLATE_WIDTH   = 1,
    parameter INSTRUMENT_WIDTH = 1
) (
    input wire clk,
    input wire rst,
    input wire engine_rst,

    input wire                      s_trig_valid,
    input wire                      s_trig_ready,
    input wire [ SESSION_WIDTH-1:0] s_trig_session,
    input wire [TEMPLATE_WIDTH-1:0] s_trig_template,
    input wire                      s_decision_commit,
    input wire                      s_decision_abort,
    input wire                      s_result_valid,
    input wire [               3:0] s_result_code,
    input wire [ SESSION_WIDTH-1:0] s_result_session,

    input wire                          cfg_enabled,
    input wire                          cfg_kill,
    input wire [(1<<SESSION_WIDTH)-1:0] cfg_session_kill,
    input wire                          field_touch,

    input wire                        ctx_valid,
    input wire [INSTRUMENT_WIDTH-1:0] ctx_instrument,
    input wire                        ctx_side,
    input wire                        early_valid,
    input wire                        early_fail,
    input wire [               3:0]   early_code,
    input wire                        verdict_valid,
    input wire [               3:0]   verdict_code,
    input wire [               3:0]   verdict_version,
    input wire [              31:0]   verdict_quantity,
    input wire [              63:0]   verdict_notional,
    input wire [               3:0]   version,

    // Engine choice: the frame on the line sends its last beat
    input wire frame_end
);

    `include "coa_risk_defs.vh"

    // Engine orders awaiting their final result, one more than the records
    localparam QUEUE = TRACK_DEPTH + 1;
    localparam COUNT_WIDTH = 3;
    localparam DATA_WIDTH = SESSION_WIDTH + INSTRUMENT_WIDTH + 1 + 32 + 64;

    wire m_decision_commit;
    wire m_decision_abort;
    wire order_start;
    wire order_open;
    wire m_commit_add_valid;
    wire [INSTRUMENT_WIDTH-1:0] m_commit_add_instrument;
    wire m_commit_add_side;
    wire [SESSION_WIDTH-1:0] m_commit_add_session;
    wire [31:0] m_commit_add_quantity;
    wire [63:0] m_commit_add_notional;
    wire m_undo_valid;
    wire [INSTRUMENT_WIDTH-1:0] m_undo_instrument;
    wire m_undo_side;
    wire [SESSION_WIDTH-1:0] m_undo_session;
    wire [31:0] m_undo_quantity;
    wire [63:0] m_undo_notional;
    wire draining;

    coa_risk_track #(
        .SESSION_WIDTH   (SESSION_WIDTH),
        .TEMPLATE_WIDTH  (TEMPLATE_WIDTH),
        .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
    ) dut (
        .clk                    (clk),
        .rst                    (rst),
        .engine_rst             (engine_rst),
        .s_trig_valid           (s_trig_valid),
        .s_trig_ready           (s_trig_ready),
        .s_trig_session         (s_trig_session),
        .s_trig_template        (s_trig_template),
        .s_decision_commit      (s_decision_commit),
        .s_decision_abort       (s_decision_abort),
        .m_decision_commit      (m_decision_commit),
        .m_decision_abort       (m_decision_abort),
        .s_result_valid         (s_result_valid),
        .s_result_code          (s_result_code),
        .s_result_session       (s_result_session),
        .cfg_enabled            (cfg_enabled),
        .cfg_kill               (cfg_kill),
        .cfg_session_kill       (cfg_session_kill),
        .m_verdict_valid        (),
        .m_verdict_code         (),
        .m_verdict_session      (),
        .m_verdict_template     (),
        .order_start            (order_start),
        .order_open             (order_open),
        .field_touch            (field_touch),
        .ctx_valid              (ctx_valid),
        .ctx_instrument         (ctx_instrument),
        .ctx_side               (ctx_side),
        .early_valid            (early_valid),
        .early_fail             (early_fail),
        .early_code             (early_code),
        .verdict_valid          (verdict_valid),
        .verdict_code           (verdict_code),
        .verdict_version        (verdict_version),
        .verdict_quantity       (verdict_quantity),
        .verdict_notional       (verdict_notional),
        .version                (version),
        .m_commit_add_valid     (m_commit_add_valid),
        .m_commit_add_instrument(m_commit_add_instrument),
        .m_commit_add_side      (m_commit_add_side),
        .m_commit_add_session   (m_commit_add_session),
        .m_commit_add_quantity  (m_commit_add_quantity),
        .m_commit_add_notional  (m_commit_add_notional),
        .m_undo_valid           (m_undo_valid),
        .m_undo_instrument      (m_undo_instrument),
        .m_undo_side            (m_undo_side),
        .m_undo_session         (m_undo_session),
        .m_undo_quantity        (m_undo_quantity),
        .m_undo_notional        (m_undo_notional),
        .draining               (draining),
        .event_decision_drop    (),
        .event_result_drop      (),
        .event_mismatch         (),
        .event_engine_reset     ()
    );

    // Start with both resets
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst && engine_rst);

    wire active = !rst && !engine_rst;
    wire handshake = s_trig_valid && s_trig_ready;
    wire decision_out = m_decision_commit || m_decision_abort;
    wire result_accepted = s_result_valid &&
        (s_result_code == ENGINE_COMMITTED || s_result_code == ENGINE_ABORTED);
    wire result_refusal = s_result_valid && s_result_code >= ENGINE_REFUSED_FIRST &&
        s_result_code <= ENGINE_REFUSED_LAST;

    // Engine orders, oldest first. An order is old when the gate was reset after its trigger.
    reg [QUEUE-1:0] valid_reg;
    reg [QUEUE-1:0] old_reg;
    reg [QUEUE-1:0] newest_reg;
    reg [QUEUE-1:0] accepted_reg;
    reg [QUEUE-1:0] refused_reg;
    reg [QUEUE-1:0] decided_reg;
    reg [QUEUE-1:0] commit_reg;
    reg [QUEUE-1:0] done_reg;
    reg [2:0] age_reg[0:QUEUE-1];
    reg [2:0] wait_reg[0:QUEUE-1];
    reg [DATA_WIDTH-1:0] data_reg[0:QUEUE-1];
    reg [COUNT_WIDTH-1:0] count_reg;

    // Newest tracked order as the specification describes it
    reg [3:0] order_age_reg;
    reg [SESSION_WIDTH-1:0] order_session_reg;
    reg [INSTRUMENT_WIDTH-1:0] order_instrument_reg;
    reg order_side_reg;
    reg strategy_commit_reg;
    reg strategy_abort_reg;
    reg early_fail_reg;
    reg early_pass_reg;

    // Orders the engine has in each state
    reg [QUEUE-1:0] pending;
    reg [QUEUE-1:0] refusing;
    reg [QUEUE-1:0] accepting;
    reg [QUEUE-1:0] open;
    reg [QUEUE-1:0] in_flight;
    reg [QUEUE-1:0] refused_due;
    reg [QUEUE-1:0] result_due;
    reg [COUNT_WIDTH-1:0] flying;
    reg blocking;
    reg any_old;
    integer i;

    always @(*) begin
        flying = {COUNT_WIDTH{1'b0}};
        blocking = 1'b0;
        any_old = 1'b0;
        for (i = 0; i < QUEUE; i = i + 1) begin
            pending[i] = valid_reg[i] && !accepted_reg[i] && !refused_reg[i];
            refusing[i] = pending[i] && age_reg[i] == 3'd3 && s_trig_ready;
            accepting[i] = pending[i] && age_reg[i] == 3'd3 && !s_trig_ready;
            open[i] = newest_reg[i] && ((pending[i] && !refusing[i]) ||
                (valid_reg[i] && accepted_reg[i] && !decided_reg[i]));
            in_flight[i] = valid_reg[i] && accepted_reg[i] && !done_reg[i];
            refused_due[i] = valid_reg[i] && refused_reg[i] && age_reg[i] == 3'd6;
            result_due[i] = valid_reg[i] && accepted_reg[i] && decided_reg[i] && done_reg[i] &&
                wait_reg[i] == 3'd4;
            flying = flying + {{(COUNT_WIDTH - 1) {1'b0}}, in_flight[i]};
            blocking = blocking || (pending[i] && age_reg[i] < 3'd3) ||
                (valid_reg[i] && accepted_reg[i] && !decided_reg[i]);
            any_old = any_old || (valid_reg[i] && old_reg[i]);
        end
    end

    // Find the order of each result and the frame on the line
    reg [QUEUE-1:0] first_accepted;
    reg [QUEUE-1:0] first_refused;
    reg [QUEUE-1:0] first_flying;
    reg seen_accepted;
    reg seen_refused;
    reg seen_flying;

    always @(*) begin
        seen_accepted = 1'b0;
        seen_refused = 1'b0;
        seen_flying = 1'b0;
        for (i = 0; i < QUEUE; i = i + 1) begin
            first_accepted[i] = valid_reg[i] && accepted_reg[i] && !seen_accepted;
            first_refused[i] = (refused_reg[i] && valid_reg[i] || refusing[i]) && !seen_refused;
            first_flying[i] = in_flight[i] && !seen_flying;
            seen_accepted = seen_accepted || (valid_reg[i] && accepted_reg[i]);
            seen_refused = seen_refused || (refused_reg[i] && valid_reg[i]) || refusing[i];
            seen_flying = seen_flying || in_flight[i];
        end
    end

    wire [QUEUE-1:0] removed = engine_rst ? {QUEUE{1'b0}} :
        result_accepted ? first_accepted : result_refusal ? first_refused : {QUEUE{1'b0}};
    wire [QUEUE-1:0] oldest_decided = first_accepted & decided_reg;
    wire [QUEUE-1:0] oldest_commit = first_accepted & decided_reg & commit_reg;
    wire [QUEUE-1:0] open_tracked = open & ~old_reg;
    wire [QUEUE-1:0] open_accepted = open_tracked & accepted_reg;
    wire [QUEUE-1:0] decide = handshake ? {QUEUE{1'b0}} : decision_out ? open : {QUEUE{1'b0}};

    // Cycle 2 of the newest trigger
    reg handshake_1_reg;
    reg handshake_2_reg;
    always @(posedge clk) begin
        handshake_1_reg <= handshake;
        handshake_2_reg <= handshake_1_reg;
    end

    // Engine contract
    always @(*) begin
        if (started_reg) begin
            // Lower the ready in reset, while an order is open and while the staging slot is full
            assume (!s_trig_ready || (!engine_rst && !blocking && flying <= 3'd1));

            // Hold triggers after a gate reset until every older order has its result
            assume (!handshake || rst || !any_old);

            // Issue a result only for an order that awaits it, after its decision
            assume (!engine_rst || !s_result_valid);
            assume (!result_accepted || |oldest_decided);
            assume (!(result_accepted && s_result_code == ENGINE_COMMITTED) || |oldest_commit);
            assume (!result_refusal || |first_refused);

            // Give a refusal by cycle 6 and a final result within 5 cycles of decision and frame
            assume (engine_rst || !(|refused_due) || (result_refusal && |(refused_due & first_refused)));
            assume (engine_rst || !(|result_due) || (result_accepted && |(result_due & first_accepted)));

            // Send the tables' context in cycle 2
            assume (ctx_valid == handshake_2_reg);
        end
    end

    // Data a commit of the newest order adds: the verdict of the cycle before the forward
    reg [31:0] verdict_quantity_reg;
    reg [63:0] verdict_notional_reg;
    always @(posedge clk) begin
        verdict_quantity_reg <= verdict_quantity;
        verdict_notional_reg <= verdict_notional;
    end
    wire [DATA_WIDTH-1:0] commit_data = {
        order_session_reg, order_instrument_reg, order_side_reg, verdict_quantity_reg,
        verdict_notional_reg
    };

    // Advance the engine orders
    reg [QUEUE-1:0] valid_now;
    reg [QUEUE-1:0] decided_now;
    reg [QUEUE-1:0] commit_now;
    reg [QUEUE-1:0] accepted_now;
    reg [QUEUE-1:0] refused_now;
    reg [QUEUE-1:0] done_now;
    reg [DATA_WIDTH-1:0] data_now[0:QUEUE-1];
    reg [2:0] age_now[0:QUEUE-1];
    reg [2:0] wait_now[0:QUEUE-1];
    reg [QUEUE-1:0] valid_next;
    reg [QUEUE-1:0] old_next;
    reg [QUEUE-1:0] newest_next;
    reg [QUEUE-1:0] accepted_next;
    reg [QUEUE-1:0] refused_next;
    reg [QUEUE-1:0] decided_next;
    reg [QUEUE-1:0] commit_next;
    reg [QUEUE-1:0] done_next;
    reg [DATA_WIDTH-1:0] data_next[0:QUEUE-1];
    reg [2:0] age_next[0:QUEUE-1];
    reg [2:0] wait_next[0:QUEUE-1];
    reg [COUNT_WIDTH-1:0] count_kept;
    reg shift;

    always @(*) begin
        for (i = 0; i < QUEUE; i = i + 1) begin
            decided_now[i] = decided_reg[i] || decide[i];
            commit_now[i] = commit_reg[i] || (decide[i] && m_decision_commit);
            accepted_now[i] = accepted_reg[i] || accepting[i];
            refused_now[i] = refused_reg[i] || refusing[i];
            done_now[i] = done_reg[i] || (frame_end && first_flying[i]);
            data_now[i] = (decide[i] && m_decision_commit) ? commit_data : data_reg[i];
            age_now[i] = age_reg[i] + {2'd0, age_reg[i] != 3'd7};
            wait_now[i] = (decided_reg[i] && done_reg[i]) ?
                wait_reg[i] + {2'd0, wait_reg[i] != 3'd7} : 3'd0;
        end

        // Close the gap of the order whose result came
        shift = 1'b0;
        for (i = 0; i < QUEUE; i = i + 1) begin
            shift = shift || removed[i];
            if (shift && i < QUEUE - 1) begin
                valid_next[i]    = valid_reg[i+1];
                old_next[i]      = old_reg[i+1];
                newest_next[i]   = newest_reg[i+1];
                accepted_next[i] = accepted_now[i+1];
                refused_next[i]  = refused_now[i+1];
                decided_next[i]  = decided_now[i+1];
                commit_next[i]   = commit_now[i+1];
                done_next[i]     = done_now[i+1];
                data_next[i]     = data_now[i+1];
                age_next[i]      = age_now[i+1];
                wait_next[i]     = wait_now[i+1];
            end else if (shift) begin
                valid_next[i]    = 1'b0;
                old_next[i]      = 1'b0;
                newest_next[i]   = 1'b0;
                accepted_next[i] = 1'b0;
                refused_next[i]  = 1'b0;
                decided_next[i]  = 1'b0;
                commit_next[i]   = 1'b0;
                done_next[i]     = 1'b0;
                data_next[i]     = {DATA_WIDTH{1'b0}};
                age_next[i]      = 3'd0;
                wait_next[i]     = 3'd0;
            end else begin
                valid_next[i]    = valid_reg[i];
                old_next[i]      = old_reg[i];
                newest_next[i]   = newest_reg[i];
                accepted_next[i] = accepted_now[i];
                refused_next[i]  = refused_now[i];
                decided_next[i]  = decided_now[i];
                commit_next[i]   = commit_now[i];
                done_next[i]     = done_now[i];
                data_next[i]     = data_now[i];
                age_next[i]      = age_now[i];
                wait_next[i]     = wait_now[i];
            end
        end
        count_kept = count_reg - {{(COUNT_WIDTH - 1) {1'b0}}, |removed};

        // Append the new order, which takes a decision of its handshake cycle
        for (i = 0; i < QUEUE; i = i + 1) begin
            if (handshake) newest_next[i] = 1'b0;
            if (handshake && count_kept == i) begin
                valid_next[i]    = 1'b1;
                old_next[i]      = rst;
                newest_next[i]   = 1'b1;
                accepted_next[i] = 1'b0;
                refused_next[i]  = 1'b0;
                decided_next[i]  = decision_out;
                commit_next[i]   = m_decision_commit;
                done_next[i]     = 1'b0;
                data_next[i]     = {s_trig_session, {(DATA_WIDTH - SESSION_WIDTH) {1'b0}}};
                age_next[i]      = 3'd1;
                wait_next[i]     = 3'd0;
            end
            if (rst) old_next[i] = valid_next[i];
        end
    end

    always @(posedge clk) begin
        if (engine_rst) begin
            valid_reg <= {QUEUE{1'b0}};
            old_reg <= {QUEUE{1'b0}};
            newest_reg <= {QUEUE{1'b0}};
            accepted_reg <= {QUEUE{1'b0}};
            refused_reg <= {QUEUE{1'b0}};
            decided_reg <= {QUEUE{1'b0}};
            commit_reg <= {QUEUE{1'b0}};
            done_reg <= {QUEUE{1'b0}};
            count_reg <= {COUNT_WIDTH{1'b0}};
        end else begin
            valid_reg <= valid_next;
            old_reg <= old_next;
            newest_reg <= newest_next;
            accepted_reg <= accepted_next;
            refused_reg <= refused_next;
            decided_reg <= decided_next;
            commit_reg <= commit_next;
            done_reg <= done_next;
            count_reg <= count_kept + {{(COUNT_WIDTH - 1) {1'b0}}, handshake};
        end
        for (i = 0; i < QUEUE; i = i + 1) begin
            data_reg[i] <= data_next[i];
            age_reg[i]  <= engine_rst ? 3'd0 : age_next[i];
            wait_reg[i] <= engine_rst ? 3'd0 : wait_next[i];
        end
    end

    // Follow the newest tracked order: its age, context and the strategy's decision
    wire newest_open = |open_tracked;
    wire strategy = s_decision_commit || s_decision_abort;
    wire strategy_taken = strategy &&
        (order_start || (active && newest_open && !strategy_commit_reg && !strategy_abort_reg));
    wire strategy_commit = strategy_commit_reg || (strategy_taken && !s_decision_abort);
    wire strategy_abort = strategy_abort_reg || (strategy_taken && s_decision_abort);
    wire stopped = !cfg_enabled || cfg_kill || cfg_session_kill[order_session_reg];
    wire current = verdict_valid && verdict_version == version && !field_touch &&
        order_age_reg >= 4'd8;
    wire deciding = active && !handshake && |(open_accepted | (open_tracked & accepting)) &&
        !decision_out;

    always @(posedge clk) begin
        if (handshake) begin
            order_age_reg <= 4'd1;
            order_session_reg <= s_trig_session;
            strategy_commit_reg <= strategy && !s_decision_abort;
            strategy_abort_reg <= s_decision_abort;
            early_fail_reg <= 1'b0;
            early_pass_reg <= 1'b0;
        end else begin
            order_age_reg <= order_age_reg + {3'd0, order_age_reg != 4'd15};
            strategy_commit_reg <= strategy_commit;
            strategy_abort_reg <= strategy_abort;
            if (|(open_tracked & accepting)) begin
                early_fail_reg <= early_valid && early_fail;
                early_pass_reg <= early_valid && !early_fail;
            end
        end
        if (ctx_valid) begin
            order_instrument_reg <= ctx_instrument;
            order_side_reg <= ctx_side;
        end
    end

    // Decisions the specification requires in the next cycle
    reg pass_reg;
    reg fail_reg;
    reg stop_reg;
    reg abort_reg;
    wire early_abort = |(open_tracked & accepting) && (!early_valid || early_fail);
    always @(posedge clk) begin
        abort_reg <= deciding && (early_abort || strategy_abort || (strategy_commit && stopped) ||
            (strategy_commit && current && verdict_code != VERDICT_PASS));
        pass_reg <= deciding && strategy_commit && !strategy_abort && !stopped && current &&
            verdict_code == VERDICT_PASS && early_pass_reg;
        fail_reg <= deciding && strategy_commit && current && verdict_code != VERDICT_PASS;
        stop_reg <= deciding && strategy_commit && stopped;
    end

    // Commit adds and undos expected from the engine orders
    reg commit_add_due_reg;
    reg [DATA_WIDTH-1:0] commit_add_data_reg;
    reg undo_due_reg;
    reg [DATA_WIDTH-1:0] undo_data_reg;
    reg [DATA_WIDTH-1:0] oldest_data;
    always @(*) begin
        oldest_data = {DATA_WIDTH{1'b0}};
        for (i = 0; i < QUEUE; i = i + 1) begin
            if (first_accepted[i]) oldest_data = data_reg[i];
        end
    end

    always @(posedge clk) begin
        commit_add_due_reg <= !rst && m_decision_commit;
        commit_add_data_reg <= commit_data;
        undo_due_reg <= active && result_accepted && s_result_code != ENGINE_COMMITTED &&
            |(oldest_commit & ~old_reg);
        undo_data_reg <= oldest_data;
    end

    // Gate reset drain, until the ready is first seen high
    reg drain_reg;
    always @(posedge clk) begin
        if (rst) drain_reg <= 1'b1;
        else if (s_trig_ready) drain_reg <= 1'b0;
    end

    wire [DATA_WIDTH-1:0] commit_add_data = {
        m_commit_add_session, m_commit_add_instrument, m_commit_add_side, m_commit_add_quantity,
        m_commit_add_notional
    };
    wire [DATA_WIDTH-1:0] undo_data = {
        m_undo_session, m_undo_instrument, m_undo_side, m_undo_quantity, m_undo_notional
    };

    // Forward one decision to an open accepted order from cycle 4, none in a handshake cycle,
    // and a drain abort only with the ready low and no tracked order
    none_in_handshake :
    assert property (@(posedge clk) !(handshake && decision_out));
    commit_to_accepted :
    assert property (@(posedge clk) !m_decision_commit || |open_accepted);
    abort_to_accepted :
    assert property (@(posedge clk) !m_decision_abort || |open_accepted ||
        (drain_reg && !s_trig_ready && !newest_open));
    decision_from_cycle_4 :
    assert property (@(posedge clk) !(decision_out && |open_accepted) || order_age_reg >= 4'd4);

    // Keep the order open at the gate exactly while it is open at the engine
    open_matches :
    assert property (@(posedge clk) !started_reg || order_open == (active && (handshake || newest_open)));

    // Forward the decision that the strategy, the trigger-time checks and the verdicts call for
    abort_on_strategy :
    assert property (@(posedge clk) !(active && |open_accepted && strategy_abort_reg) || m_decision_abort);
    abort_on_early :
    assert property (@(posedge clk) !(active && |open_accepted && early_fail_reg) || m_decision_abort);
    abort_on_stop :
    assert property (@(posedge clk) !(active && |open_accepted && stop_reg) || m_decision_abort);
    abort_on_fail :
    assert property (@(posedge clk) !(active && |open_accepted && fail_reg) || m_decision_abort);
    commit_on_pass :
    assert property (@(posedge clk) !(active && |open_accepted && pass_reg && !field_touch) ||
        m_decision_commit);

    // Forward a commit only after a current passing verdict, never with a touching field
    commit_needs_pass :
    assert property (@(posedge clk) !m_decision_commit || (pass_reg && !field_touch));
    commit_from_cycle_9 :
    assert property (@(posedge clk) !m_decision_commit || order_age_reg >= 4'd9);

    // Add exactly what the forwarded commit carried, and undo exactly that for a forwarded
    // commit whose final result is not COMMITTED
    commit_add_matches :
    assert property (@(posedge clk) !started_reg || m_commit_add_valid == commit_add_due_reg);
    commit_add_data_matches :
    assert property (@(posedge clk) !started_reg || !commit_add_due_reg || commit_add_data == commit_add_data_reg);
    undo_matches :
    assert property (@(posedge clk) !started_reg || m_undo_valid == undo_due_reg);
    undo_data_matches :
    assert property (@(posedge clk) !started_reg || !undo_due_reg || undo_data == undo_data_reg);

    // Never more than TRACK_DEPTH orders await results, and the store always has room
    orders_bounded :
    assert property (@(posedge clk) !started_reg || count_reg <= TRACK_DEPTH);
    records_bounded :
    assert property (@(posedge clk) rst || dut.u_records.count_reg <= TRACK_DEPTH);
    insert_never_lost :
    assert property (@(posedge clk) rst || !dut.u_records.insert_lost);


    // Lemmas of the engine orders, so the induction closes
    reg [COUNT_WIDTH-1:0] tracked_count;
    reg [COUNT_WIDTH-1:0] valid_count;
    reg [QUEUE-1:0] shape_ok;
    always @(*) begin
        valid_count = {COUNT_WIDTH{1'b0}};
        for (i = 0; i < QUEUE; i = i + 1) begin
            valid_count = valid_count + {{(COUNT_WIDTH - 1) {1'b0}}, valid_reg[i]};
            shape_ok[i] = 1'b1;
            if (!valid_reg[i]) begin
                shape_ok[i] = !old_reg[i] && !newest_reg[i] && !accepted_reg[i] && !refused_reg[i] &&
                    !decided_reg[i] && !commit_reg[i] && !done_reg[i] && wait_reg[i] == 3'd0 &&
                    (i == QUEUE - 1 || !valid_reg[i+1]);
            end else begin
                if (pending[i]) shape_ok[i] = newest_reg[i] && age_reg[i] >= 3'd1 && age_reg[i] <= 3'd3 &&
                    !done_reg[i] && !commit_reg[i] && (old_reg[i] || !decided_reg[i]);
                if (refused_reg[i]) shape_ok[i] = shape_ok[i] && !accepted_reg[i] && age_reg[i] >= 3'd3 &&
                    age_reg[i] <= 3'd6 && !done_reg[i] && !commit_reg[i] && (old_reg[i] || !decided_reg[i]);
                if (accepted_reg[i] && !decided_reg[i]) shape_ok[i] = shape_ok[i] && newest_reg[i];
                if (newest_reg[i] && i < QUEUE - 1) shape_ok[i] = shape_ok[i] && !valid_reg[i+1];
                if (commit_reg[i]) shape_ok[i] = shape_ok[i] && decided_reg[i];
                if (wait_reg[i] != 3'd0) shape_ok[i] = shape_ok[i] && decided_reg[i] && done_reg[i];
                if (wait_reg[i] > 3'd4) shape_ok[i] = 1'b0;
                if (any_old) shape_ok[i] = shape_ok[i] && old_reg[i];
                if (i > 0 && done_reg[i]) shape_ok[i] = shape_ok[i] && (!accepted_reg[i-1] || done_reg[i-1]);
                if (i > 1 && done_reg[i]) shape_ok[i] = shape_ok[i] && (!accepted_reg[i-2] || done_reg[i-2]);
                if (i > 2 && done_reg[i]) shape_ok[i] = shape_ok[i] && (!accepted_reg[i-3] || done_reg[i-3]);
            end
        end
        tracked_count = any_old ? {COUNT_WIDTH{1'b0}} : count_reg;
    end

    lemma_count :
    assert property (@(posedge clk) !started_reg || count_reg == valid_count);
    lemma_shape :
    assert property (@(posedge clk) !started_reg || &shape_ok);
    lemma_flying :
    assert property (@(posedge clk) !started_reg || flying <= 3'd2);

    // Lemmas tying the tracker to the engine orders
    wire [QUEUE-1:0] live = valid_reg & ~old_reg;
    wire gate_open = |(newest_reg & live & (pending | (accepted_reg & ~decided_reg)));
    wire newest_accepted = |(newest_reg & live & accepted_reg);
    wire newest_pending = |(newest_reg & live & pending);
    reg [2:0] pending_age;
    reg newest_session_ok;
    always @(*) begin
        pending_age = 3'd0;
        newest_session_ok = 1'b1;
        for (i = 0; i < QUEUE; i = i + 1) begin
            if (newest_reg[i] && live[i] && pending[i]) pending_age = age_reg[i];
            if (newest_reg[i] && live[i] && data_reg[i][DATA_WIDTH-1-:SESSION_WIDTH] != order_session_reg) begin
                newest_session_ok = 1'b0;
            end
        end
    end

    lemma_drain :
    assert property (@(posedge clk) !started_reg || dut.draining_reg == drain_reg);
    lemma_open :
    assert property (@(posedge clk) !started_reg || dut.open_reg == gate_open);
    lemma_open_accepted :
    assert property (@(posedge clk) !started_reg || !gate_open || dut.accepted_reg == newest_accepted);
    lemma_open_strategy :
    assert property (@(posedge clk) !started_reg || !gate_open ||
        (dut.strategy_commit_reg == strategy_commit_reg && dut.strategy_abort_reg == strategy_abort_reg &&
        !(strategy_commit_reg && strategy_abort_reg)));
    lemma_newest_session :
    assert property (@(posedge clk) !started_reg || newest_session_ok);
    lemma_open_session :
    assert property (@(posedge clk) !started_reg || !gate_open || dut.session_reg == order_session_reg);
    lemma_open_age :
    assert property (@(posedge clk) !started_reg || !gate_open ||
        dut.age_reg == (order_age_reg >= 4'd8 ? 4'd8 : order_age_reg));
    lemma_pending_age :
    assert property (@(posedge clk) !started_reg || !newest_pending || order_age_reg == {1'b0, pending_age});
    lemma_accepted_age :
    assert property (@(posedge clk) !started_reg || !(gate_open && newest_accepted) || order_age_reg >= 4'd4);
    lemma_early :
    assert property (@(posedge clk) !started_reg || !(gate_open && newest_accepted) ||
        order_age_reg == 4'd4 || early_pass_reg);
    lemma_context :
    assert property (@(posedge clk) !started_reg || !gate_open || order_age_reg < 4'd3 ||
        (dut.instrument_reg == order_instrument_reg && dut.side_reg == order_side_reg));
    lemma_commit_flop :
    assert property (@(posedge clk) !started_reg || dut.commit_reg == pass_reg);
    lemma_abort_flop :
    assert property (@(posedge clk) !started_reg || dut.abort_reg == abort_reg);
    lemma_flops_open :
    assert property (@(posedge clk) !started_reg || !(pass_reg || abort_reg) || (gate_open && newest_accepted));
    lemma_commit_data :
    assert property (@(posedge clk) !started_reg || !pass_reg ||
        (dut.quantity_reg == verdict_quantity_reg && dut.notional_reg == verdict_notional_reg));
    lemma_record_count :
    assert property (@(posedge clk) !started_reg || rst || dut.u_records.count_reg == tracked_count);

    genvar k;
    generate
        for (k = 0; k < TRACK_DEPTH; k = k + 1) begin : g_record
            wire [DATA_WIDTH-1:0] record_data = dut.u_records.u_formal_records.data[k];
            wire [DATA_WIDTH-1:0] order_data = data_reg[k];

            lemma_record_flags :
            assert property (@(posedge clk) !started_reg || rst ||
                (dut.u_records.valid_reg[k] == live[k] &&
                dut.u_records.newest_reg[k] == (live[k] && newest_reg[k]) &&
                dut.u_records.accepted_reg[k] == (live[k] && accepted_reg[k]) &&
                dut.u_records.refused_reg[k] == (live[k] && refused_reg[k]) &&
                dut.u_records.decided_reg[k] == (live[k] && decided_reg[k]) &&
                dut.u_records.committed_reg[k] == (live[k] && commit_reg[k])));
            lemma_record_data :
            assert property (@(posedge clk) !started_reg || rst || !live[k] ||
                record_data == order_data);
        end
    endgenerate

    // Reach full records, a refusal met by the next trigger, a masked commit, an undo and a
    // drain abort that ends an order from before the reset
    cover_four_records :
    cover property (@(posedge clk) !rst && dut.u_records.count_reg == 3'd4);
    cover_freed_taken :
    cover property (@(posedge clk) !rst && dut.u_records.count_reg == 3'd3 && order_start && |removed);
    cover_refusal_meets_trigger :
    cover property (@(posedge clk) active && order_start && result_refusal && |(refusing & first_refused));
    cover_commit_masked :
    cover property (@(posedge clk) active && dut.commit_reg && field_touch);
    cover_undo :
    cover property (@(posedge clk) !rst && m_undo_valid);
    cover_drain :
    cover property (@(posedge clk) !rst && m_decision_abort && drain_reg && |(open & old_reg));

endmodule

// Expose the record data, which a hierarchical name cannot read
module coa_risk_track_formal_records #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [WIDTH-1:0] data[0:DEPTH-1]
    /* verilator lint_on UNUSEDSIGNAL */
);
endmodule

bind coa_risk_track_records coa_risk_track_formal_records #(
    .WIDTH(DATA_WIDTH),
    .DEPTH(DEPTH)
) u_formal_records (
    .data(data_reg)
);

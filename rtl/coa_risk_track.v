// Risk gate order tracker

module coa_risk_track #(
    parameter SESSION_WIDTH    = 6,
    parameter TEMPLATE_WIDTH   = 5,
    parameter INSTRUMENT_WIDTH = 8
) (
    input wire clk,
    input wire rst,
    input wire engine_rst,

    // Trigger, observed
    input wire                      s_trig_valid,
    input wire                      s_trig_ready,
    input wire [ SESSION_WIDTH-1:0] s_trig_session,
    input wire [TEMPLATE_WIDTH-1:0] s_trig_template,

    // Strategy decision
    input wire s_decision_commit,
    input wire s_decision_abort,

    // Engine decision
    output wire m_decision_commit,
    output wire m_decision_abort,

    // Engine results, observed
    input wire                     s_result_valid,
    input wire [              3:0] s_result_code,
    input wire [SESSION_WIDTH-1:0] s_result_session,

    // Enable and kill bits, live
    input wire                          cfg_enabled,
    input wire                          cfg_kill,
    input wire [(1<<SESSION_WIDTH)-1:0] cfg_session_kill,

    // Verdicts
    output wire                      m_verdict_valid,
    output wire [               3:0] m_verdict_code,
    output wire [ SESSION_WIDTH-1:0] m_verdict_session,
    output wire [TEMPLATE_WIDTH-1:0] m_verdict_template,

    // Open order
    output wire order_start,
    output wire order_open,
    input  wire field_touch,

    // Tables, cycle 2
    input wire                        ctx_valid,
    input wire [INSTRUMENT_WIDTH-1:0] ctx_instrument,
    input wire                        ctx_side,

    // Check pipeline
    input wire        early_valid,
    input wire        early_fail,
    input wire [ 3:0] early_code,
    input wire        verdict_valid,
    input wire [ 3:0] verdict_code,
    input wire [ 3:0] verdict_version,
    input wire [31:0] verdict_quantity,
    input wire [63:0] verdict_notional,
    input wire [ 3:0] version,

    // Exposure updates
    output wire                        m_commit_add_valid,
    output wire [INSTRUMENT_WIDTH-1:0] m_commit_add_instrument,
    output wire                        m_commit_add_side,
    output wire [   SESSION_WIDTH-1:0] m_commit_add_session,
    output wire [                31:0] m_commit_add_quantity,
    output wire [                63:0] m_commit_add_notional,
    output wire                        m_undo_valid,
    output wire [INSTRUMENT_WIDTH-1:0] m_undo_instrument,
    output wire                        m_undo_side,
    output wire [   SESSION_WIDTH-1:0] m_undo_session,
    output wire [                31:0] m_undo_quantity,
    output wire [                63:0] m_undo_notional,

    // Status and events
    output wire draining,
    output wire event_decision_drop,
    output wire event_result_drop,
    output wire event_mismatch,
    output wire event_engine_reset
);

    `include "coa_risk_defs.vh"

    // Order cycles, the age holding at the first verdict cycle
    localparam AGE_WIDTH = 4;
    localparam [AGE_WIDTH-1:0] AGE_READY_SHOWN = 4'd3;
    localparam [AGE_WIDTH-1:0] AGE_VERDICT_FIRST = 4'd8;

    // Newest order
    reg                         open_reg;
    reg                         accepted_reg;
    reg  [       AGE_WIDTH-1:0] age_reg;
    reg                         strategy_commit_reg;
    reg                         strategy_abort_reg;
    reg  [   SESSION_WIDTH-1:0] session_reg;
    reg  [  TEMPLATE_WIDTH-1:0] template_reg;
    reg  [INSTRUMENT_WIDTH-1:0] instrument_reg;
    reg                         side_reg;

    // Decision flops and what they carry
    reg                         commit_reg;
    reg                         abort_reg;
    reg  [                 3:0] decision_code_reg;
    reg  [                31:0] quantity_reg;
    reg  [                63:0] notional_reg;

    reg                         draining_reg;

    reg                         verdict_valid_reg;
    reg  [                 3:0] verdict_code_reg;
    reg  [   SESSION_WIDTH-1:0] verdict_session_reg;
    reg  [  TEMPLATE_WIDTH-1:0] verdict_template_reg;

    reg                         commit_add_valid_reg;
    reg  [INSTRUMENT_WIDTH-1:0] commit_add_instrument_reg;
    reg                         commit_add_side_reg;
    reg  [   SESSION_WIDTH-1:0] commit_add_session_reg;
    reg  [                31:0] commit_add_quantity_reg;
    reg  [                63:0] commit_add_notional_reg;

    reg  [                 3:0] decision_code;

    wire                        active = !rst && !engine_rst;

    // Handshake and the cycle 3 outcome
    wire                        handshake = s_trig_valid && s_trig_ready;
    wire                        pending = open_reg && !accepted_reg;
    wire                        refused = pending && s_trig_ready;
    wire                        accepted = pending && !s_trig_ready && age_reg == AGE_READY_SHOWN;
    wire                        open_now = open_reg && !refused && active;

    assign order_start = handshake && active;
    assign order_open  = order_start || open_now;

    // Strategy decision to the newest order, or dropped
    wire decision = s_decision_commit || s_decision_abort;
    wire decision_taken = decision &&
        (order_start || (open_now && !strategy_commit_reg && !strategy_abort_reg));
    wire decision_drop = decision && !rst && !decision_taken;
    wire strategy_commit = strategy_commit_reg || (decision_taken && !s_decision_abort);
    wire strategy_abort = strategy_abort_reg || (decision_taken && s_decision_abort);

    // Forward from the flops, the commit masked by a field the engine applies first
    wire commit_forward = commit_reg && !field_touch && active;
    wire abort_forward = abort_reg && active;
    wire forward = commit_forward || abort_forward;
    wire drain_abort = draining_reg && !s_trig_ready && active;

    assign m_decision_commit = commit_forward;
    assign m_decision_abort  = abort_forward || drain_abort;

    // Decide at the end of this cycle for a forward in the next
    wire deciding = open_now && !order_start && !forward && (accepted_reg || accepted);
    wire early_abort = accepted && (early_fail || !early_valid);
    wire verdict_current = verdict_valid && verdict_version == version && !field_touch &&
        age_reg == AGE_VERDICT_FIRST;
    wire verdict_pass = verdict_code == VERDICT_PASS;

    // Turn a held commit into an abort while the gate is disabled or killed
    wire gate_off = !cfg_enabled || cfg_kill;
    wire stopped = gate_off || cfg_session_kill[session_reg];
    wire stop_abort = strategy_commit && stopped;

    wire commit_set = deciding && strategy_commit && !stopped && verdict_current && verdict_pass;
    wire abort_set = deciding && (early_abort || strategy_abort || stop_abort ||
        (strategy_commit && verdict_current && !verdict_pass));

    // Give a missing early result the disabled code, so the order fails closed
    always @* begin
        if (early_abort) decision_code = early_valid ? early_code : VERDICT_DISABLED;
        else if (strategy_abort) decision_code = VERDICT_STRATEGY_ABORT;
        else if (gate_off) decision_code = VERDICT_DISABLED;
        else if (stopped) decision_code = VERDICT_SESSION_KILLED;
        else decision_code = verdict_code;
    end

    // Follow the newest order
    always @(posedge clk) begin
        if (rst) begin
            open_reg            <= 1'b0;
            accepted_reg        <= 1'b0;
            age_reg             <= AGE_VERDICT_FIRST;
            strategy_commit_reg <= 1'b0;
            strategy_abort_reg  <= 1'b0;
            commit_reg          <= 1'b0;
            abort_reg           <= 1'b0;
        end else if (order_start) begin
            open_reg            <= 1'b1;
            accepted_reg        <= 1'b0;
            age_reg             <= {{(AGE_WIDTH - 1) {1'b0}}, 1'b1};
            strategy_commit_reg <= decision && !s_decision_abort;
            strategy_abort_reg  <= s_decision_abort;
            commit_reg          <= 1'b0;
            abort_reg           <= 1'b0;
        end else begin
            open_reg <= open_now && !forward;
            accepted_reg <= accepted_reg || accepted;
            age_reg <= age_reg + {{(AGE_WIDTH - 1) {1'b0}}, age_reg != AGE_VERDICT_FIRST};
            strategy_commit_reg <= strategy_commit;
            strategy_abort_reg <= strategy_abort;
            commit_reg <= commit_set;
            abort_reg <= abort_set;
        end
    end

    always @(posedge clk) begin
        if (order_start) begin
            session_reg  <= s_trig_session;
            template_reg <= s_trig_template;
        end
        if (ctx_valid) begin
            instrument_reg <= ctx_instrument;
            side_reg       <= ctx_side;
        end
        if (commit_set) begin
            decision_code_reg <= VERDICT_PASS;
            quantity_reg      <= verdict_quantity;
            notional_reg      <= verdict_notional;
        end else if (abort_set) begin
            decision_code_reg <= decision_code;
        end
    end

    // Drain until the trigger ready is first seen high
    always @(posedge clk) begin
        if (rst) draining_reg <= 1'b1;
        else if (s_trig_ready) draining_reg <= 1'b0;
    end

    // Report the forwarded decision
    always @(posedge clk) begin
        if (rst) begin
            verdict_valid_reg    <= 1'b0;
            commit_add_valid_reg <= 1'b0;
        end else begin
            verdict_valid_reg    <= forward;
            commit_add_valid_reg <= commit_forward;
        end
    end

    always @(posedge clk) begin
        if (forward) begin
            verdict_code_reg     <= decision_code_reg;
            verdict_session_reg  <= session_reg;
            verdict_template_reg <= template_reg;
        end
        if (commit_forward) begin
            commit_add_instrument_reg <= instrument_reg;
            commit_add_side_reg       <= side_reg;
            commit_add_session_reg    <= session_reg;
            commit_add_quantity_reg   <= quantity_reg;
            commit_add_notional_reg   <= notional_reg;
        end
    end

    // Records of orders awaiting their final result
    coa_risk_track_records #(
        .SESSION_WIDTH   (SESSION_WIDTH),
        .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
    ) u_records (
        .clk              (clk),
        .rst              (rst),
        .clear            (engine_rst),
        .insert_valid     (order_start),
        .insert_session   (s_trig_session),
        .mark_accepted    (accepted),
        .mark_refused     (refused),
        .decide_valid     (forward),
        .decide_commit    (commit_forward),
        .decide_instrument(instrument_reg),
        .decide_side      (side_reg),
        .decide_quantity  (quantity_reg),
        .decide_notional  (notional_reg),
        .result_valid     (s_result_valid),
        .result_code      (s_result_code),
        .result_session   (s_result_session),
        .m_undo_valid     (m_undo_valid),
        .m_undo_instrument(m_undo_instrument),
        .m_undo_side      (m_undo_side),
        .m_undo_session   (m_undo_session),
        .m_undo_quantity  (m_undo_quantity),
        .m_undo_notional  (m_undo_notional),
        .event_result_drop(event_result_drop),
        .event_mismatch   (event_mismatch)
    );

    assign m_verdict_valid         = verdict_valid_reg;
    assign m_verdict_code          = verdict_code_reg;
    assign m_verdict_session       = verdict_session_reg;
    assign m_verdict_template      = verdict_template_reg;
    assign m_commit_add_valid      = commit_add_valid_reg;
    assign m_commit_add_instrument = commit_add_instrument_reg;
    assign m_commit_add_side       = commit_add_side_reg;
    assign m_commit_add_session    = commit_add_session_reg;
    assign m_commit_add_quantity   = commit_add_quantity_reg;
    assign m_commit_add_notional   = commit_add_notional_reg;
    assign draining                = draining_reg;
    assign event_decision_drop     = decision_drop;
    assign event_engine_reset      = engine_rst && !rst;

endmodule

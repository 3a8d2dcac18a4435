// Risk gate check pipeline

module coa_risk_check #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Order
    input wire                     order_start,
    input wire [SESSION_WIDTH-1:0] s_trig_session,

    // Configuration
    input wire                          cfg_enabled,
    input wire                          cfg_kill,
    input wire [(1<<SESSION_WIDTH)-1:0] cfg_session_kill,

    // Context in cycle 2
    input wire        ctx_valid,
    input wire        ctx_instrument_enable,
    input wire [31:0] ctx_max_quantity,
    input wire [31:0] ctx_price_low,
    input wire [31:0] ctx_price_high,
    input wire [63:0] ctx_max_notional,
    input wire [31:0] ctx_position_limit,
    input wire [62:0] ctx_credit,

    // Rate in cycle 2
    input wire rate_ok_valid,
    input wire rate_ok,

    // Values
    input wire [31:0] price,
    input wire [31:0] quantity,
    input wire        price_set,
    input wire        quantity_set,
    input wire        field_fault,
    input wire [ 3:0] version,

    // Exposure view
    input wire [63:0] view_exposure,
    input wire [63:0] view_used,

    // Trigger-time result in cycle 3
    output wire       early_valid,
    output wire       early_fail,
    output wire [3:0] early_code,

    // Verdict of the evaluation started six cycles earlier
    output wire        verdict_valid,
    output wire [ 3:0] verdict_code,
    output wire [ 3:0] verdict_version,
    output wire [31:0] verdict_quantity,
    output wire [63:0] verdict_notional
);

    `include "coa_risk_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam VW = VERSION_WIDTH;

    // Width of the position and credit sums
    localparam SUM_WIDTH = 66;

    // Order phase
    reg cycle1_reg;
    reg cycle2_reg;
    reg evaluate_reg;
    reg [SW-1:0] session_reg;

    // Trigger-time state
    reg trigger_off_reg;
    reg trigger_session_kill_reg;
    reg early_valid_reg;
    reg early_fail_reg;
    reg [3:0] early_code_reg;

    // Context copy
    reg [31:0] max_quantity_reg;
    reg [31:0] price_low_reg;
    reg [31:0] price_high_reg;
    reg [63:0] max_notional_reg;
    reg [31:0] position_limit_reg;
    reg [62:0] credit_reg;

    // Evaluation stages, named by the cycle after the start in which they are held
    reg stage1_valid_reg;
    reg [31:0] stage1_price_reg;
    reg [31:0] stage1_quantity_reg;
    reg stage1_field_ok_reg;
    reg stage1_off_reg;
    reg stage1_session_kill_reg;
    reg [VW-1:0] stage1_version_reg;

    reg stage2_valid_reg;
    reg [3:0] stage2_code_reg;
    reg [33:0] stage2_position_reg;
    reg [31:0] stage2_quantity_reg;
    reg [VW-1:0] stage2_version_reg;

    reg stage3_valid_reg;
    reg [3:0] stage3_code_reg;
    reg [33:0] stage3_position_reg;
    reg [31:0] stage3_quantity_reg;
    reg [VW-1:0] stage3_version_reg;

    reg stage4_valid_reg;
    reg [3:0] stage4_code_reg;
    reg [33:0] stage4_position_reg;
    reg [31:0] stage4_quantity_reg;
    reg [VW-1:0] stage4_version_reg;
    reg [63:0] stage4_exposure_reg;
    reg [63:0] stage4_used_reg;

    reg stage5_valid_reg;
    reg [3:0] stage5_code_reg;
    reg stage5_notional_fail_reg;
    reg stage5_position_fail_reg;
    reg stage5_credit_fail_reg;
    reg [31:0] stage5_quantity_reg;
    reg [63:0] stage5_notional_reg;
    reg [VW-1:0] stage5_version_reg;

    reg verdict_valid_reg;
    reg [3:0] verdict_code_reg;
    reg [VW-1:0] verdict_version_reg;
    reg [31:0] verdict_quantity_reg;
    reg [63:0] verdict_notional_reg;

    // Follow the order phase
    // A handshake drops the evaluations in flight, so every valid verdict belongs to the newest
    // order and uses its context copy.
    always @(posedge clk) begin
        if (rst) begin
            cycle1_reg   <= 1'b0;
            cycle2_reg   <= 1'b0;
            evaluate_reg <= 1'b0;
        end else begin
            cycle1_reg <= order_start;
            cycle2_reg <= cycle1_reg && !order_start;
            if (order_start) begin
                evaluate_reg <= 1'b0;
            end else if (cycle1_reg) begin
                evaluate_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (order_start) session_reg <= s_trig_session;
    end

    // Sample the enable and kill bits of cycle 1
    always @(posedge clk) begin
        if (cycle1_reg) begin
            trigger_off_reg          <= !cfg_enabled || cfg_kill;
            trigger_session_kill_reg <= cfg_session_kill[session_reg];
        end
    end

    // Rank the trigger-time checks in cycle 2
    reg [3:0] early_code_next;

    always @* begin
        if (trigger_off_reg) early_code_next = VERDICT_DISABLED;
        else if (trigger_session_kill_reg) early_code_next = VERDICT_SESSION_KILLED;
        else if (!ctx_valid) early_code_next = VERDICT_NO_DESCRIPTOR;
        else if (!ctx_instrument_enable) early_code_next = VERDICT_INSTRUMENT_BLOCKED;
        else if (!(rate_ok_valid && rate_ok)) early_code_next = VERDICT_RATE;
        else early_code_next = VERDICT_PASS;
    end

    wire early_take = cycle2_reg && !order_start;

    always @(posedge clk) begin
        if (rst) begin
            early_valid_reg <= 1'b0;
            early_fail_reg  <= 1'b0;
            early_code_reg  <= VERDICT_PASS;
        end else begin
            early_valid_reg <= early_take;
            if (early_take) begin
                early_fail_reg <= early_code_next != VERDICT_PASS;
                early_code_reg <= early_code_next;
            end
        end
    end

    // Copy the context of cycle 2
    always @(posedge clk) begin
        if (early_take) begin
            max_quantity_reg   <= ctx_max_quantity;
            price_low_reg      <= ctx_price_low;
            price_high_reg     <= ctx_price_high;
            max_notional_reg   <= ctx_max_notional;
            position_limit_reg <= ctx_position_limit;
            credit_reg         <= ctx_credit;
        end
    end

    // Start an evaluation from the values held in this cycle
    always @(posedge clk) begin
        stage1_price_reg        <= price;
        stage1_quantity_reg     <= quantity;
        stage1_field_ok_reg     <= price_set && quantity_set && !field_fault;
        stage1_off_reg          <= !cfg_enabled || cfg_kill;
        stage1_session_kill_reg <= cfg_session_kill[session_reg];
        stage1_version_reg      <= version;
    end

    // Rank the checks that need no product or exposure
    wire early_disabled = early_fail_reg && early_code_reg == VERDICT_DISABLED;
    wire early_session_killed = early_fail_reg && early_code_reg == VERDICT_SESSION_KILLED;
    wire quantity_fail = stage1_quantity_reg == 32'd0 || stage1_quantity_reg > max_quantity_reg;
    wire price_fail = stage1_price_reg < price_low_reg || stage1_price_reg > price_high_reg;
    reg [3:0] stage1_code;

    always @* begin
        if (stage1_off_reg || early_disabled) stage1_code = VERDICT_DISABLED;
        else if (stage1_session_kill_reg || early_session_killed)
            stage1_code = VERDICT_SESSION_KILLED;
        else if (early_fail_reg) stage1_code = early_code_reg;
        else if (!stage1_field_ok_reg) stage1_code = VERDICT_FIELD;
        else if (quantity_fail) stage1_code = VERDICT_QUANTITY;
        else if (price_fail) stage1_code = VERDICT_PRICE;
        else stage1_code = VERDICT_PASS;
    end

    // Form quantity - limit - 1, so that the position check is the sign of one sum
    wire [33:0] position_offset = {2'b00, stage1_quantity_reg} + ~{2'b00, position_limit_reg};

    always @(posedge clk) begin
        stage2_code_reg     <= stage1_code;
        stage2_position_reg <= position_offset;
        stage2_quantity_reg <= stage1_quantity_reg;
        stage2_version_reg  <= stage1_version_reg;
    end

    // Multiply price by quantity, product held in stage 4
    wire [63:0] product;

    coa_risk_check_multiply u_multiply (
        .clk         (clk),
        .multiplicand(stage1_price_reg),
        .multiplier  (stage1_quantity_reg),
        .product     (product)
    );

    // Wait for the product
    always @(posedge clk) begin
        stage3_code_reg     <= stage2_code_reg;
        stage3_position_reg <= stage2_position_reg;
        stage3_quantity_reg <= stage2_quantity_reg;
        stage3_version_reg  <= stage2_version_reg;
    end

    // Read the exposure view
    always @(posedge clk) begin
        stage4_code_reg     <= stage3_code_reg;
        stage4_position_reg <= stage3_position_reg;
        stage4_quantity_reg <= stage3_quantity_reg;
        stage4_version_reg  <= stage3_version_reg;
        stage4_exposure_reg <= view_exposure;
        stage4_used_reg     <= view_used;
    end

    // Check notional, position and credit
    // A sum that is not negative means exposure + quantity - limit - 1 >= 0, that is a
    // failure. The credit sum adds the complement of the credit and compresses its three
    // rows first, so both checks take one carry chain.
    wire [SUM_WIDTH-1:0] position_sum = {{2{stage4_exposure_reg[63]}}, stage4_exposure_reg} +
        {{(SUM_WIDTH - 34) {stage4_position_reg[33]}}, stage4_position_reg};
    wire [SUM_WIDTH-1:0] credit_used = {{2{stage4_used_reg[63]}}, stage4_used_reg};
    wire [SUM_WIDTH-1:0] credit_notional = {2'b00, product};
    wire [SUM_WIDTH-1:0] credit_limit = ~{3'b000, credit_reg};
    wire [SUM_WIDTH-1:0] credit_row_sum = credit_used ^ credit_notional ^ credit_limit;
    wire [SUM_WIDTH-2:0] credit_row_majority =
        (credit_used[SUM_WIDTH-2:0] & credit_notional[SUM_WIDTH-2:0]) |
        (credit_used[SUM_WIDTH-2:0] & credit_limit[SUM_WIDTH-2:0]) |
        (credit_notional[SUM_WIDTH-2:0] & credit_limit[SUM_WIDTH-2:0]);
    wire [SUM_WIDTH-1:0] credit_sum = credit_row_sum + {credit_row_majority, 1'b0};

    always @(posedge clk) begin
        stage5_code_reg          <= stage4_code_reg;
        stage5_notional_fail_reg <= product > max_notional_reg;
        stage5_position_fail_reg <= !position_sum[SUM_WIDTH-1];
        stage5_credit_fail_reg   <= !credit_sum[SUM_WIDTH-1];
        stage5_quantity_reg      <= stage4_quantity_reg;
        stage5_notional_reg      <= product;
        stage5_version_reg       <= stage4_version_reg;
    end

    // Give the first failing check
    reg [3:0] stage5_code;

    always @* begin
        if (stage5_code_reg != VERDICT_PASS) stage5_code = stage5_code_reg;
        else if (stage5_notional_fail_reg) stage5_code = VERDICT_NOTIONAL;
        else if (stage5_position_fail_reg) stage5_code = VERDICT_POSITION;
        else if (stage5_credit_fail_reg) stage5_code = VERDICT_CREDIT;
        else stage5_code = VERDICT_PASS;
    end

    // Present the verdict
    always @(posedge clk) begin
        verdict_version_reg  <= stage5_version_reg;
        verdict_quantity_reg <= stage5_quantity_reg;
        verdict_notional_reg <= stage5_notional_reg;
    end

    // Carry the evaluation valid bits
    always @(posedge clk) begin
        if (rst) begin
            stage1_valid_reg  <= 1'b0;
            stage2_valid_reg  <= 1'b0;
            stage3_valid_reg  <= 1'b0;
            stage4_valid_reg  <= 1'b0;
            stage5_valid_reg  <= 1'b0;
            verdict_valid_reg <= 1'b0;
            verdict_code_reg  <= VERDICT_PASS;
        end else begin
            stage1_valid_reg  <= evaluate_reg && !order_start;
            stage2_valid_reg  <= stage1_valid_reg && !order_start;
            stage3_valid_reg  <= stage2_valid_reg && !order_start;
            stage4_valid_reg  <= stage3_valid_reg && !order_start;
            stage5_valid_reg  <= stage4_valid_reg && !order_start;
            verdict_valid_reg <= stage5_valid_reg && !order_start;
            verdict_code_reg  <= stage5_code;
        end
    end

    assign early_valid      = early_valid_reg;
    assign early_fail       = early_fail_reg;
    assign early_code       = early_code_reg;
    assign verdict_valid    = verdict_valid_reg;
    assign verdict_code     = verdict_code_reg;
    assign verdict_version  = verdict_version_reg;
    assign verdict_quantity = verdict_quantity_reg;
    assign verdict_notional = verdict_notional_reg;

endmodule

// Field capture and check pipeline testbench top

module coa_risk_check_tb #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Tracker and trigger
    input wire                     order_start,
    input wire                     order_open,
    input wire [SESSION_WIDTH-1:0] s_trig_session,

    // Late field
    input wire        s_field_valid,
    input wire [ 8:0] s_field_offset,
    input wire [31:0] s_field_data,

    // Descriptor
    input wire        desc_valid,
    input wire [ 8:0] desc_price_offset,
    input wire [ 8:0] desc_quantity_offset,
    input wire        desc_price_constant,
    input wire        desc_quantity_constant,
    input wire [31:0] desc_price_word,
    input wire [31:0] desc_quantity_word,
    input wire        desc_big_endian,

    // Configuration
    input wire                          cfg_enabled,
    input wire                          cfg_kill,
    input wire [(1<<SESSION_WIDTH)-1:0] cfg_session_kill,

    // Context and rate
    input wire        ctx_valid,
    input wire        ctx_instrument_enable,
    input wire [31:0] ctx_max_quantity,
    input wire [31:0] ctx_price_low,
    input wire [31:0] ctx_price_high,
    input wire [63:0] ctx_max_notional,
    input wire [31:0] ctx_position_limit,
    input wire [62:0] ctx_credit,
    input wire        rate_ok_valid,
    input wire        rate_ok,

    // Exposure view
    input wire [63:0] view_exposure,
    input wire [63:0] view_used,

    // Field capture
    output wire        field_touch,
    output wire [31:0] price,
    output wire [31:0] quantity,
    output wire        price_set,
    output wire        quantity_set,
    output wire        field_fault,
    output wire [ 3:0] version,

    // Check results
    output wire        early_valid,
    output wire        early_fail,
    output wire [ 3:0] early_code,
    output wire        verdict_valid,
    output wire [ 3:0] verdict_code,
    output wire [ 3:0] verdict_version,
    output wire [31:0] verdict_quantity,
    output wire [63:0] verdict_notional
);

    coa_risk_fields u_fields (
        .clk                   (clk),
        .rst                   (rst),
        .s_field_valid         (s_field_valid),
        .s_field_offset        (s_field_offset),
        .s_field_data          (s_field_data),
        .order_start           (order_start),
        .order_open            (order_open),
        .desc_valid            (desc_valid),
        .desc_price_offset     (desc_price_offset),
        .desc_quantity_offset  (desc_quantity_offset),
        .desc_price_constant   (desc_price_constant),
        .desc_quantity_constant(desc_quantity_constant),
        .desc_price_word       (desc_price_word),
        .desc_quantity_word    (desc_quantity_word),
        .desc_big_endian       (desc_big_endian),
        .field_touch           (field_touch),
        .price                 (price),
        .quantity              (quantity),
        .price_set             (price_set),
        .quantity_set          (quantity_set),
        .field_fault           (field_fault),
        .version               (version)
    );

    coa_risk_check #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_check (
        .clk                  (clk),
        .rst                  (rst),
        .order_start          (order_start),
        .s_trig_session       (s_trig_session),
        .cfg_enabled          (cfg_enabled),
        .cfg_kill             (cfg_kill),
        .cfg_session_kill     (cfg_session_kill),
        .ctx_valid            (ctx_valid),
        .ctx_instrument_enable(ctx_instrument_enable),
        .ctx_max_quantity     (ctx_max_quantity),
        .ctx_price_low        (ctx_price_low),
        .ctx_price_high       (ctx_price_high),
        .ctx_max_notional     (ctx_max_notional),
        .ctx_position_limit   (ctx_position_limit),
        .ctx_credit           (ctx_credit),
        .rate_ok_valid        (rate_ok_valid),
        .rate_ok              (rate_ok),
        .price                (price),
        .quantity             (quantity),
        .price_set            (price_set),
        .quantity_set         (quantity_set),
        .field_fault          (field_fault),
        .version              (version),
        .view_exposure        (view_exposure),
        .view_used            (view_used),
        .early_valid          (early_valid),
        .early_fail           (early_fail),
        .early_code           (early_code),
        .verdict_valid        (verdict_valid),
        .verdict_code         (verdict_code),
        .verdict_version      (verdict_version),
        .verdict_quantity     (verdict_quantity),
        .verdict_notional     (verdict_notional)
    );

endmodule

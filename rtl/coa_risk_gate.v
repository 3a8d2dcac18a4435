// Risk gate top

module coa_risk_gate #(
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

    // Late field, observed
    input wire        s_field_valid,
    input wire [ 8:0] s_field_offset,
    input wire [31:0] s_field_data,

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
    input wire [             31:0] s_result_seq,
    input wire [              8:0] s_result_length,

    // Verdicts
    output wire                      m_verdict_valid,
    output wire [               3:0] m_verdict_code,
    output wire [ SESSION_WIDTH-1:0] m_verdict_session,
    output wire [TEMPLATE_WIDTH-1:0] m_verdict_template,

    // AXI4-Lite configuration
    input  wire [19:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [19:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire irq
);


    `include "coa_risk_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam IW = INSTRUMENT_WIDTH;
    localparam SESSIONS = 1 << SW;

    // Sequence number and length of a result are not used
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_result = &{1'b0, s_result_seq, s_result_length};
    /* verilator lint_on UNUSEDSIGNAL */

    // Order tracking
    wire order_start;
    wire order_open;
    wire draining;
    wire event_decision_drop;
    wire event_result_drop;
    wire event_mismatch;
    wire event_engine_reset;

    // Descriptor in cycle 1
    wire desc_valid;
    wire [IW-1:0] desc_instrument;
    wire desc_side;
    wire desc_big_endian;
    wire [OFFSET_WIDTH-1:0] desc_price_offset;
    wire [OFFSET_WIDTH-1:0] desc_quantity_offset;
    wire desc_price_constant;
    wire desc_quantity_constant;
    wire [31:0] desc_price_word;
    wire [31:0] desc_quantity_word;

    // Order context in cycle 2
    wire ctx_valid;
    wire [IW-1:0] ctx_instrument;
    wire ctx_side;
    wire ctx_instrument_enable;
    wire [31:0] ctx_max_quantity;
    wire [31:0] ctx_price_low;
    wire [31:0] ctx_price_high;
    wire [63:0] ctx_max_notional;
    wire [31:0] ctx_position_limit;
    wire [62:0] ctx_credit;

    // Field values
    wire field_touch;
    wire [31:0] price;
    wire [31:0] quantity;
    wire price_set;
    wire quantity_set;
    wire field_fault;
    wire [VERSION_WIDTH-1:0] version;

    // Checks
    wire early_valid;
    wire early_fail;
    wire [3:0] early_code;
    wire verdict_valid;
    wire [3:0] verdict_code;
    wire [VERSION_WIDTH-1:0] verdict_version;
    wire [31:0] verdict_quantity;
    wire [63:0] verdict_notional;
    wire rate_ok_valid;
    wire rate_ok;

    // Exposure updates and view
    wire commit_add_valid;
    wire [IW-1:0] commit_add_instrument;
    wire commit_add_side;
    wire [SW-1:0] commit_add_session;
    wire [31:0] commit_add_quantity;
    wire [63:0] commit_add_notional;
    wire undo_valid;
    wire [IW-1:0] undo_instrument;
    wire undo_side;
    wire [SW-1:0] undo_session;
    wire [31:0] undo_quantity;
    wire [63:0] undo_notional;
    wire [63:0] view_exposure;
    wire [63:0] view_used;
    wire take_valid;
    wire [SW-1:0] take_session;
    wire give_valid;
    wire [SW-1:0] give_session;
    wire event_undo;
    wire clearing;

    // Configuration
    wire cfg_enabled;
    wire cfg_kill;
    wire [SESSIONS-1:0] cfg_session_kill;
    wire [15:0] cfg_tick_increment;
    wire [15:0] cfg_tick_modulus;

    // Host access
    wire tables_valid;
    wire tables_ready;
    wire tables_write;
    wire [1:0] tables_select;
    wire [HOST_INDEX_WIDTH-1:0] tables_index;
    wire [2:0] tables_word;
    wire [63:0] tables_wdata;
    wire tables_done;
    wire [63:0] tables_rdata;
    wire exposure_valid;
    wire exposure_ready;
    wire exposure_write;
    wire [1:0] exposure_select;
    wire [HOST_INDEX_WIDTH-1:0] exposure_index;
    wire [2:0] exposure_word;
    wire [63:0] exposure_wdata;
    wire exposure_done;
    wire [63:0] exposure_rdata;
    wire rate_valid;
    wire rate_ready;
    wire rate_write;
    wire [1:0] rate_select;
    wire [HOST_INDEX_WIDTH-1:0] rate_index;
    wire [2:0] rate_word;
    wire [63:0] rate_wdata;
    wire rate_done;
    wire [63:0] rate_rdata;

    // Mark cycle 1 of an order for the base read of the store
    reg base_valid_reg;
    reg [SW-1:0] base_session_reg;

    always @(posedge clk) begin
        base_valid_reg <= order_start;
        if (order_start) begin
            base_session_reg <= s_trig_session;
        end
        if (rst) begin
            base_valid_reg <= 1'b0;
        end
    end

    coa_risk_track #(
        .SESSION_WIDTH   (SESSION_WIDTH),
        .TEMPLATE_WIDTH  (TEMPLATE_WIDTH),
        .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
    ) u_track (
        .clk                    (clk),
        .rst                    (rst),
        .engine_rst             (engine_rst),
        .s_trig_valid           (s_trig_valid),
        .s_trig_ready           (s_trig_ready),
        .s_trig_session         (s_trig_session),
        .s_trig_template        (s_trig_template),
        .s_decision_commit      (s_decision_commit),
        .s_decision_abort       (s_decision_abort),
        .s_result_valid         (s_result_valid),
        .s_result_code          (s_result_code),
        .s_result_session       (s_result_session),
        .cfg_enabled            (cfg_enabled),
        .cfg_kill               (cfg_kill),
        .cfg_session_kill       (cfg_session_kill),
        .m_decision_commit      (m_decision_commit),
        .m_decision_abort       (m_decision_abort),
        .m_verdict_valid        (m_verdict_valid),
        .m_verdict_code         (m_verdict_code),
        .m_verdict_session      (m_verdict_session),
        .m_verdict_template     (m_verdict_template),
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
        .m_commit_add_valid     (commit_add_valid),
        .m_commit_add_instrument(commit_add_instrument),
        .m_commit_add_side      (commit_add_side),
        .m_commit_add_session   (commit_add_session),
        .m_commit_add_quantity  (commit_add_quantity),
        .m_commit_add_notional  (commit_add_notional),
        .m_undo_valid           (undo_valid),
        .m_undo_instrument      (undo_instrument),
        .m_undo_side            (undo_side),
        .m_undo_session         (undo_session),
        .m_undo_quantity        (undo_quantity),
        .m_undo_notional        (undo_notional),
        .draining               (draining),
        .event_decision_drop    (event_decision_drop),
        .event_result_drop      (event_result_drop),
        .event_mismatch         (event_mismatch),
        .event_engine_reset     (event_engine_reset)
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
        .desc_big_endian       (desc_big_endian),
        .desc_price_offset     (desc_price_offset),
        .desc_quantity_offset  (desc_quantity_offset),
        .desc_price_constant   (desc_price_constant),
        .desc_quantity_constant(desc_quantity_constant),
        .desc_price_word       (desc_price_word),
        .desc_quantity_word    (desc_quantity_word),
        .field_touch           (field_touch),
        .price                 (price),
        .quantity              (quantity),
        .price_set             (price_set),
        .quantity_set          (quantity_set),
        .field_fault           (field_fault),
        .version               (version)
    );

    coa_risk_tables #(
        .SESSION_WIDTH   (SESSION_WIDTH),
        .TEMPLATE_WIDTH  (TEMPLATE_WIDTH),
        .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
    ) u_tables (
        .clk                   (clk),
        .rst                   (rst),
        .s_trig_valid          (s_trig_valid),
        .s_trig_ready          (s_trig_ready),
        .s_trig_session        (s_trig_session),
        .s_trig_template       (s_trig_template),
        .desc_valid            (desc_valid),
        .desc_instrument       (desc_instrument),
        .desc_side             (desc_side),
        .desc_big_endian       (desc_big_endian),
        .desc_price_offset     (desc_price_offset),
        .desc_quantity_offset  (desc_quantity_offset),
        .desc_price_constant   (desc_price_constant),
        .desc_quantity_constant(desc_quantity_constant),
        .desc_price_word       (desc_price_word),
        .desc_quantity_word    (desc_quantity_word),
        .ctx_valid             (ctx_valid),
        .ctx_instrument        (ctx_instrument),
        .ctx_side              (ctx_side),
        .ctx_instrument_enable (ctx_instrument_enable),
        .ctx_max_quantity      (ctx_max_quantity),
        .ctx_price_low         (ctx_price_low),
        .ctx_price_high        (ctx_price_high),
        .ctx_max_notional      (ctx_max_notional),
        .ctx_position_limit    (ctx_position_limit),
        .ctx_credit            (ctx_credit),
        .s_host_valid          (tables_valid),
        .s_host_ready          (tables_ready),
        .s_host_write          (tables_write),
        .s_host_select         (tables_select),
        .s_host_index          (tables_index),
        .s_host_word           (tables_word),
        .s_host_wdata          (tables_wdata),
        .m_host_done           (tables_done),
        .m_host_rdata          (tables_rdata)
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

    coa_risk_exposure #(
        .SESSION_WIDTH   (SESSION_WIDTH),
        .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
    ) u_exposure (
        .clk                    (clk),
        .rst                    (rst),
        .base_valid             (base_valid_reg),
        .base_instrument        (desc_instrument),
        .base_side              (desc_side),
        .base_session           (base_session_reg),
        .s_commit_add_valid     (commit_add_valid),
        .s_commit_add_instrument(commit_add_instrument),
        .s_commit_add_side      (commit_add_side),
        .s_commit_add_session   (commit_add_session),
        .s_commit_add_quantity  (commit_add_quantity),
        .s_commit_add_notional  (commit_add_notional),
        .s_undo_valid           (undo_valid),
        .s_undo_instrument      (undo_instrument),
        .s_undo_side            (undo_side),
        .s_undo_session         (undo_session),
        .s_undo_quantity        (undo_quantity),
        .s_undo_notional        (undo_notional),
        .view_exposure          (view_exposure),
        .view_used              (view_used),
        .m_take_valid           (take_valid),
        .m_take_session         (take_session),
        .m_give_valid           (give_valid),
        .m_give_session         (give_session),
        .event_undo             (event_undo),
        .clearing               (clearing),
        .s_host_valid           (exposure_valid),
        .s_host_ready           (exposure_ready),
        .s_host_write           (exposure_write),
        .s_host_select          (exposure_select),
        .s_host_index           (exposure_index),
        .s_host_word            (exposure_word),
        .s_host_wdata           (exposure_wdata),
        .m_host_done            (exposure_done),
        .m_host_rdata           (exposure_rdata)
    );

    coa_risk_rate #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_rate (
        .clk               (clk),
        .rst               (rst),
        .order_start       (order_start),
        .s_trig_session    (s_trig_session),
        .s_take_valid      (take_valid),
        .s_take_session    (take_session),
        .s_give_valid      (give_valid),
        .s_give_session    (give_session),
        .cfg_tick_increment(cfg_tick_increment),
        .cfg_tick_modulus  (cfg_tick_modulus),
        .rate_ok_valid     (rate_ok_valid),
        .rate_ok           (rate_ok),
        .s_host_valid      (rate_valid),
        .s_host_ready      (rate_ready),
        .s_host_write      (rate_write),
        .s_host_select     (rate_select),
        .s_host_index      (rate_index),
        .s_host_word       (rate_word),
        .s_host_wdata      (rate_wdata),
        .m_host_done       (rate_done),
        .m_host_rdata      (rate_rdata)
    );

    coa_risk_regs #(
        .SESSION_WIDTH   (SESSION_WIDTH),
        .TEMPLATE_WIDTH  (TEMPLATE_WIDTH),
        .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
    ) u_regs (
        .clk                (clk),
        .rst                (rst),
        .s_axil_awaddr      (s_axil_awaddr),
        .s_axil_awvalid     (s_axil_awvalid),
        .s_axil_awready     (s_axil_awready),
        .s_axil_wdata       (s_axil_wdata),
        .s_axil_wstrb       (s_axil_wstrb),
        .s_axil_wvalid      (s_axil_wvalid),
        .s_axil_wready      (s_axil_wready),
        .s_axil_bresp       (s_axil_bresp),
        .s_axil_bvalid      (s_axil_bvalid),
        .s_axil_bready      (s_axil_bready),
        .s_axil_araddr      (s_axil_araddr),
        .s_axil_arvalid     (s_axil_arvalid),
        .s_axil_arready     (s_axil_arready),
        .s_axil_rdata       (s_axil_rdata),
        .s_axil_rresp       (s_axil_rresp),
        .s_axil_rvalid      (s_axil_rvalid),
        .s_axil_rready      (s_axil_rready),
        .cfg_enabled        (cfg_enabled),
        .cfg_kill           (cfg_kill),
        .cfg_session_kill   (cfg_session_kill),
        .cfg_tick_increment (cfg_tick_increment),
        .cfg_tick_modulus   (cfg_tick_modulus),
        .draining           (draining),
        .clearing           (clearing),
        .s_trig_valid       (s_trig_valid),
        .s_trig_ready       (s_trig_ready),
        .s_verdict_valid    (m_verdict_valid),
        .s_verdict_code     (m_verdict_code),
        .s_result_valid     (s_result_valid),
        .s_result_code      (s_result_code),
        .order_start        (order_start),
        .event_decision_drop(event_decision_drop),
        .event_result_drop  (event_result_drop),
        .event_mismatch     (event_mismatch),
        .event_engine_reset (event_engine_reset),
        .event_undo         (event_undo),
        .m_tables_valid     (tables_valid),
        .m_tables_ready     (tables_ready),
        .m_tables_write     (tables_write),
        .m_tables_select    (tables_select),
        .m_tables_index     (tables_index),
        .m_tables_word      (tables_word),
        .m_tables_wdata     (tables_wdata),
        .s_tables_done      (tables_done),
        .s_tables_rdata     (tables_rdata),
        .m_exposure_valid   (exposure_valid),
        .m_exposure_ready   (exposure_ready),
        .m_exposure_write   (exposure_write),
        .m_exposure_select  (exposure_select),
        .m_exposure_index   (exposure_index),
        .m_exposure_word    (exposure_word),
        .m_exposure_wdata   (exposure_wdata),
        .s_exposure_done    (exposure_done),
        .s_exposure_rdata   (exposure_rdata),
        .m_rate_valid       (rate_valid),
        .m_rate_ready       (rate_ready),
        .m_rate_write       (rate_write),
        .m_rate_select      (rate_select),
        .m_rate_index       (rate_index),
        .m_rate_word        (rate_word),
        .m_rate_wdata       (rate_wdata),
        .s_rate_done        (rate_done),
        .s_rate_rdata       (rate_rdata),
        .irq                (irq)
    );

endmodule

// Risk gate check pipeline checker

module coa_risk_check_checker (
    input wire        clk,
    input wire        rst,
    input wire        order_start,
    input wire [31:0] price,
    input wire [31:0] quantity,
    input wire [ 3:0] version,
    input wire        early_valid,
    input wire        early_fail,
    input wire [ 3:0] early_code,
    input wire        verdict_valid,
    input wire [ 3:0] verdict_code,
    input wire [ 3:0] verdict_version,
    input wire [31:0] verdict_quantity,
    input wire [63:0] verdict_notional
);

    localparam START_DEPTH = 7;
    localparam RESET_DEPTH = 6;

    // Keep the handshakes and resets of the last cycles, bit 0 the previous cycle
    reg [START_DEPTH-1:0] start_history_reg;
    reg [RESET_DEPTH-1:0] reset_history_reg;

    always @(posedge clk) begin
        start_history_reg <= {start_history_reg[START_DEPTH-2:0], order_start};
        reset_history_reg <= {reset_history_reg[RESET_DEPTH-2:0], rst};
    end

    // Give the trigger-time result in cycle 3 of an order that no reset or handshake cut
    wire early_due = start_history_reg[2] && start_history_reg[1:0] == 2'b00 &&
        reset_history_reg[2:0] == 3'b000;

    early_in_cycle_3 :
    assert property (@(posedge clk) disable iff (rst) early_valid == early_due);
    early_fail_code :
    assert property (@(posedge clk) disable iff (rst)
        early_valid |-> early_fail == (early_code != 4'd0) && early_code <= 4'd5);

    // Tag each verdict with the values and version of six cycles before, none of them in reset
    wire tag_known = verdict_valid && reset_history_reg == '0;

    verdict_not_after_start :
    assert property (@(posedge clk) disable iff (rst)
        verdict_valid |-> start_history_reg == '0 && reset_history_reg == '0);
    verdict_version_tag :
    assert property (@(posedge clk) disable iff (rst)
        tag_known |-> verdict_version == $past(version, 6));
    verdict_quantity_tag :
    assert property (@(posedge clk) disable iff (rst)
        tag_known |-> verdict_quantity == $past(quantity, 6));
    verdict_product :
    assert property (@(posedge clk) disable iff (rst)
        tag_known |-> verdict_notional == 64'($past(price, 6)) * 64'($past(quantity, 6)));

    // Never pass an order whose trigger-time checks failed
    verdict_keeps_early_fail :
    assert property (@(posedge clk) disable iff (rst)
        verdict_valid && early_fail |-> verdict_code != 4'd0 && verdict_code <= early_code);
    verdict_code_range :
    assert property (@(posedge clk) disable iff (rst) verdict_valid |-> verdict_code <= 4'd11);

endmodule

bind coa_risk_check coa_risk_check_checker u_coa_risk_check_checker (
    .clk             (clk),
    .rst             (rst),
    .order_start     (order_start),
    .price           (price),
    .quantity        (quantity),
    .version         (version),
    .early_valid     (early_valid),
    .early_fail      (early_fail),
    .early_code      (early_code),
    .verdict_valid   (verdict_valid),
    .verdict_code    (verdict_code),
    .verdict_version (verdict_version),
    .verdict_quantity(verdict_quantity),
    .verdict_notional(verdict_notional)
);

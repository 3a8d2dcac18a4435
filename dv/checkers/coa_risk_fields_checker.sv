// Risk gate field capture checker

module coa_risk_fields_checker (
    input wire        clk,
    input wire        rst,
    input wire        s_field_valid,
    input wire        order_start,
    input wire        order_open,
    input wire        field_touch,
    input wire [31:0] price,
    input wire [31:0] quantity,
    input wire        price_set,
    input wire        quantity_set,
    input wire        field_fault,
    input wire [ 3:0] version
);

    // Mark cycle 1 of an order and the cycles after a reset
    reg cycle1_reg;
    reg checked_reg;

    always @(posedge clk) begin
        cycle1_reg  <= order_start && !rst;
        checked_reg <= !rst;
    end

    no_touch_in_cycle_0 :
    assert property (@(posedge clk) disable iff (rst) order_start |-> !field_touch);
    no_touch_in_cycle_1 :
    assert property (@(posedge clk) disable iff (rst) cycle1_reg |-> !field_touch);
    touch_needs_open_field :
    assert property (@(posedge clk) disable iff (rst) field_touch |-> s_field_valid && order_open);

    // Change the version and values only by a touching field or the load in cycle 1
    version_held :
    assert property (@(posedge clk) disable iff (rst)
        checked_reg && !$past(field_touch) && !$past(cycle1_reg) |-> version == $past(version));
    version_step :
    assert property (@(posedge clk) disable iff (rst)
        checked_reg && $past(field_touch) |-> version == $past(version) + 4'd1);
    values_held :
    assert property (@(posedge clk) disable iff (rst)
        checked_reg && !$past(field_touch) && !$past(cycle1_reg) |-> $stable(price) && $stable(quantity));

    // Keep a fault and a supplied value for the rest of the order
    fault_kept :
    assert property (@(posedge clk) disable iff (rst)
        checked_reg && $past(field_fault) && !$past(cycle1_reg) |-> field_fault);
    set_kept :
    assert property (@(posedge clk) disable iff (rst)
        checked_reg && !$past(cycle1_reg) |-> (price_set || !$past(price_set)) &&
            (quantity_set || !$past(quantity_set)));

endmodule

bind coa_risk_fields coa_risk_fields_checker u_coa_risk_fields_checker (
    .clk          (clk),
    .rst          (rst),
    .s_field_valid(s_field_valid),
    .order_start  (order_start),
    .order_open   (order_open),
    .field_touch  (field_touch),
    .price        (price),
    .quantity     (quantity),
    .price_set    (price_set),
    .quantity_set (quantity_set),
    .field_fault  (field_fault),
    .version      (version)
);

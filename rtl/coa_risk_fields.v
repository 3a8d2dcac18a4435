// Risk gate field capture

module coa_risk_fields (
    input wire clk,
    input wire rst,

    // Late field, observed
    input wire        s_field_valid,
    input wire [ 8:0] s_field_offset,
    input wire [31:0] s_field_data,

    // Tracker
    input wire order_start,
    input wire order_open,

    // Descriptor in cycle 1
    input wire        desc_valid,
    input wire [ 8:0] desc_price_offset,
    input wire [ 8:0] desc_quantity_offset,
    input wire        desc_price_constant,
    input wire        desc_quantity_constant,
    input wire [31:0] desc_price_word,
    input wire [31:0] desc_quantity_word,
    input wire        desc_big_endian,

    // Values held for the check
    output wire        field_touch,
    output wire [31:0] price,
    output wire [31:0] quantity,
    output wire        price_set,
    output wire        quantity_set,
    output wire        field_fault,
    output wire [ 3:0] version
);

    `include "coa_risk_defs.vh"

    localparam OW = OFFSET_WIDTH;
    localparam VW = VERSION_WIDTH;

    // A field touches a value when it starts at most this many bytes before or after it
    localparam [OW:0] REACH = 3;

    // Order phase and the field of cycle 0
    reg load_reg;
    reg active_reg;
    reg first_valid_reg;
    reg [OW-1:0] first_offset_reg;
    reg [31:0] first_data_reg;

    // Descriptor copy, with the range of field offsets that touch each value
    reg [OW-1:0] price_offset_reg;
    reg [OW-1:0] quantity_offset_reg;
    reg [OW-1:0] price_low_reg;
    reg [OW-1:0] quantity_low_reg;
    reg [OW:0] price_high_reg;
    reg [OW:0] quantity_high_reg;
    reg price_constant_reg;
    reg quantity_constant_reg;
    reg big_endian_reg;

    // Values
    reg [31:0] price_reg;
    reg [31:0] quantity_reg;
    reg price_set_reg;
    reg quantity_set_reg;
    reg field_fault_reg;
    reg [VW-1:0] version_reg;

    function [31:0] to_value;
        input [31:0] lanes;
        input big_endian;
        begin
            to_value = big_endian ? {lanes[7:0], lanes[15:8], lanes[23:16], lanes[31:24]} : lanes;
        end
    endfunction

    function touches;
        input [OW-1:0] field_offset;
        input [OW-1:0] value_offset;
        begin
            touches = ({1'b0, field_offset} + REACH >= {1'b0, value_offset}) &&
                ({1'b0, value_offset} + REACH >= {1'b0, field_offset});
        end
    endfunction

    function [OW-1:0] low_limit;
        input [OW-1:0] value_offset;
        begin
            low_limit = value_offset > REACH[OW-1:0] ? value_offset - REACH[OW-1:0] : {OW{1'b0}};
        end
    endfunction

    // Check the fields of cycles 0 and 1 against the new descriptor
    // An invalid descriptor fails the order at trigger time, so its fields are dropped.
    wire first_valid = first_valid_reg && desc_valid;
    wire second_valid = s_field_valid && order_open && !order_start && desc_valid;
    wire price_constant = desc_valid && desc_price_constant;
    wire quantity_constant = desc_valid && desc_quantity_constant;

    wire first_price_touch = first_valid && touches(first_offset_reg, desc_price_offset);
    wire first_quantity_touch = first_valid && touches(first_offset_reg, desc_quantity_offset);
    wire second_price_touch = second_valid && touches(s_field_offset, desc_price_offset);
    wire second_quantity_touch = second_valid && touches(s_field_offset, desc_quantity_offset);
    wire first_price_exact = first_valid && !desc_price_constant &&
        first_offset_reg == desc_price_offset;
    wire first_quantity_exact = first_valid && !desc_quantity_constant &&
        first_offset_reg == desc_quantity_offset;
    wire second_price_exact = second_valid && !desc_price_constant &&
        s_field_offset == desc_price_offset;
    wire second_quantity_exact = second_valid && !desc_quantity_constant &&
        s_field_offset == desc_quantity_offset;

    // Take the constant, else the later exact field
    wire [31:0] load_price_lanes = price_constant ? desc_price_word :
        second_price_exact ? s_field_data : first_price_exact ? first_data_reg : 32'd0;
    wire [31:0] load_quantity_lanes = quantity_constant ? desc_quantity_word :
        second_quantity_exact ? s_field_data : first_quantity_exact ? first_data_reg : 32'd0;
    wire load_fault = (first_price_touch && !first_price_exact) ||
        (first_quantity_touch && !first_quantity_exact) ||
        (second_price_touch && !second_price_exact) ||
        (second_quantity_touch && !second_quantity_exact);
    wire [VW-1:0] load_touches = {{(VW - 1) {1'b0}}, first_price_touch || first_quantity_touch} +
        {{(VW - 1) {1'b0}}, second_price_touch || second_quantity_touch};

    // Check a field from cycle 2 against the held offset ranges
    // These compares feed the commit mask on the decision port in the same cycle, so they use
    // only registered limits.
    wire field_applies = s_field_valid && order_open && active_reg && !order_start;
    wire [OW:0] field_offset_wide = {1'b0, s_field_offset};
    wire price_touch = field_offset_wide >= {1'b0, price_low_reg} &&
        field_offset_wide <= price_high_reg;
    wire quantity_touch = field_offset_wide >= {1'b0, quantity_low_reg} &&
        field_offset_wide <= quantity_high_reg;
    wire price_exact = !price_constant_reg && s_field_offset == price_offset_reg;
    wire quantity_exact = !quantity_constant_reg && s_field_offset == quantity_offset_reg;

    assign field_touch = field_applies && (price_touch || quantity_touch);

    // Follow the order phase
    always @(posedge clk) begin
        if (rst) begin
            load_reg        <= 1'b0;
            active_reg      <= 1'b0;
            first_valid_reg <= 1'b0;
        end else begin
            load_reg        <= order_start;
            first_valid_reg <= order_start && order_open && s_field_valid;
            if (order_start) begin
                active_reg <= 1'b0;
            end else if (load_reg) begin
                active_reg <= desc_valid;
            end
        end
    end

    // Hold the field of cycle 0 until the descriptor arrives
    always @(posedge clk) begin
        if (order_start) begin
            first_offset_reg <= s_field_offset;
            first_data_reg   <= s_field_data;
        end
    end

    // Copy the descriptor
    always @(posedge clk) begin
        if (load_reg) begin
            price_offset_reg      <= desc_price_offset;
            quantity_offset_reg   <= desc_quantity_offset;
            price_low_reg         <= low_limit(desc_price_offset);
            quantity_low_reg      <= low_limit(desc_quantity_offset);
            price_high_reg        <= {1'b0, desc_price_offset} + REACH;
            quantity_high_reg     <= {1'b0, desc_quantity_offset} + REACH;
            price_constant_reg    <= desc_price_constant;
            quantity_constant_reg <= desc_quantity_constant;
            big_endian_reg        <= desc_big_endian;
        end
    end

    // Load the values in cycle 1, then apply one field per cycle
    always @(posedge clk) begin
        if (load_reg) begin
            price_reg    <= to_value(load_price_lanes, desc_big_endian);
            quantity_reg <= to_value(load_quantity_lanes, desc_big_endian);
        end else if (field_applies) begin
            if (price_exact) price_reg <= to_value(s_field_data, big_endian_reg);
            if (quantity_exact) quantity_reg <= to_value(s_field_data, big_endian_reg);
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            price_set_reg    <= 1'b0;
            quantity_set_reg <= 1'b0;
            field_fault_reg  <= 1'b0;
            version_reg      <= {VW{1'b0}};
        end else if (load_reg) begin
            price_set_reg    <= price_constant || first_price_exact || second_price_exact;
            quantity_set_reg <= quantity_constant || first_quantity_exact || second_quantity_exact;
            field_fault_reg  <= load_fault;
            version_reg      <= version_reg + load_touches;
        end else if (field_applies) begin
            if (price_exact) price_set_reg <= 1'b1;
            if (quantity_exact) quantity_set_reg <= 1'b1;
            if ((price_touch && !price_exact) || (quantity_touch && !quantity_exact)) begin
                field_fault_reg <= 1'b1;
            end
            if (price_touch || quantity_touch) version_reg <= version_reg + 1'b1;
        end
    end

    assign price        = price_reg;
    assign quantity     = quantity_reg;
    assign price_set    = price_set_reg;
    assign quantity_set = quantity_set_reg;
    assign field_fault  = field_fault_reg;
    assign version      = version_reg;

endmodule

// Risk gate notional multiplier

module coa_risk_check_multiply (
    input  wire        clk,
    input  wire [31:0] multiplicand,
    input  wire [31:0] multiplier,
    output wire [63:0] product
);

    localparam HALF = 16;

    // Partial products
    reg [2*HALF-1:0] low_low_reg;
    reg [2*HALF-1:0] low_high_reg;
    reg [2*HALF-1:0] high_low_reg;
    reg [2*HALF-1:0] high_high_reg;

    // Low word and the carry-save high word
    reg [31:0] low_word_reg;
    reg low_carry_reg;
    reg [31:0] high_sum_reg;
    reg [31:0] high_carry_reg;

    reg [63:0] product_reg;

    // Form the four 16 x 16 partial products
    wire [HALF-1:0] multiplicand_low = multiplicand[HALF-1:0];
    wire [HALF-1:0] multiplicand_high = multiplicand[2*HALF-1:HALF];
    wire [HALF-1:0] multiplier_low = multiplier[HALF-1:0];
    wire [HALF-1:0] multiplier_high = multiplier[2*HALF-1:HALF];

    always @(posedge clk) begin
        low_low_reg   <= multiplicand_low * multiplier_low;
        low_high_reg  <= multiplicand_low * multiplier_high;
        high_low_reg  <= multiplicand_high * multiplier_low;
        high_high_reg <= multiplicand_high * multiplier_high;
    end

    // Compress the three rows into two and add the low word
    // The product is below 2^64, so carries out of bit 63 are dropped.
    wire [63:0] row_outer = {high_high_reg, low_low_reg};
    wire [63:0] row_left = {{HALF{1'b0}}, low_high_reg, {HALF{1'b0}}};
    wire [63:0] row_right = {{HALF{1'b0}}, high_low_reg, {HALF{1'b0}}};
    wire [63:0] row_sum = row_outer ^ row_left ^ row_right;
    wire [62:0] row_majority = (row_outer[62:0] & row_left[62:0]) |
        (row_outer[62:0] & row_right[62:0]) | (row_left[62:0] & row_right[62:0]);
    wire [63:0] row_carry = {row_majority, 1'b0};
    wire [32:0] low_word = {1'b0, row_sum[31:0]} + {1'b0, row_carry[31:0]};

    always @(posedge clk) begin
        low_word_reg   <= low_word[31:0];
        low_carry_reg  <= low_word[32];
        high_sum_reg   <= row_sum[63:32];
        high_carry_reg <= row_carry[63:32];
    end

    // Add the high word
    always @(posedge clk) begin
        product_reg <= {high_sum_reg + high_carry_reg + {31'd0, low_carry_reg}, low_word_reg};
    end

    assign product = product_reg;

endmodule

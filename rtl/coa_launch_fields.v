// Coari-TOE late-field file

module coa_launch_fields (
    input  wire        clk,
    input  wire        rst,
    input  wire        clear,
    input  wire [ 8:0] field_offset,
    input  wire [31:0] field_data,
    input  wire        field_offer,
    input  wire        field_write,
    output wire        overlap,
    output wire        full,
    input  wire [ 7:0] merge_beat,
    output reg  [31:0] merge_data,
    output reg  [15:0] add_sum,
    output reg         add_carry,
    output reg  [15:0] sub_sum,
    output reg         sub_carry
);

    localparam ENTRIES = 8;
    localparam INDEX_W = 3;

    reg [ENTRIES-1:0] valid_reg;
    reg [8:0] offset_reg[0:ENTRIES-1];
    reg [7:0] beat_reg[0:ENTRIES-1];
    reg [7:0] beat_next_reg[0:ENTRIES-1];
    reg [ENTRIES-1:0] spans_reg;
    reg [31:0] low_part_reg[0:ENTRIES-1];
    reg [31:0] high_part_reg[0:ENTRIES-1];
    reg [15:0] sum_reg[0:ENTRIES-1];

    reg delta_valid_reg;
    reg [15:0] delta_add_reg;
    reg [15:0] delta_sub_reg;

    reg [ENTRIES-1:0] same;
    reg [ENTRIES-1:0] near;
    reg [INDEX_W-1:0] same_index;
    reg [INDEX_W-1:0] free_index;
    reg [15:0] same_sum;
    integer i;
    integer m;

    // Align the field and sum its checksum words
    wire [1:0] shift = field_offset[1:0];
    wire [15:0] word_first = field_offset[0] ? {field_data[15:8], field_data[7:0]}
                                             : {field_data[7:0], field_data[15:8]};
    wire [15:0] word_second = field_offset[0] ? {field_data[31:24], field_data[23:16]}
                                              : {field_data[23:16], field_data[31:24]};
    wire [16:0] pair_sum = {1'b0, word_first} + {1'b0, word_second};
    wire [15:0] field_sum = pair_sum[15:0] + {15'd0, pair_sum[16]};

    // Compare against held offsets
    always @* begin
        same       = {ENTRIES{1'b0}};
        near       = {ENTRIES{1'b0}};
        same_index = {INDEX_W{1'b0}};
        free_index = {INDEX_W{1'b0}};
        same_sum   = 16'd0;
        for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
            same[i] = valid_reg[i] && offset_reg[i] == field_offset;
            near[i] = valid_reg[i] && ({1'b0, offset_reg[i]} < {1'b0, field_offset} + 10'd4) &&
                ({1'b0, field_offset} < {1'b0, offset_reg[i]} + 10'd4);
            if (same[i]) begin
                same_index = i[INDEX_W-1:0];
                same_sum   = sum_reg[i];
            end
            if (!valid_reg[i]) free_index = i[INDEX_W-1:0];
        end
    end

    assign overlap = |(near & ~same);
    assign full    = &valid_reg && !(|same);

    // Replace the entry at the same offset, else take a free one
    wire [INDEX_W-1:0] write_index = (|same) ? same_index : free_index;

    // Write or replace an entry
    always @(posedge clk) begin
        if (rst || clear) begin
            valid_reg <= {ENTRIES{1'b0}};
        end else if (field_write) begin
            valid_reg[write_index] <= 1'b1;
        end
    end

    // Store the data of every offered field
    // Only an accepted field sets its valid bit. A refused field that lands on a held entry leaves
    // its order forced, and no beat it could reach is loaded after that.
    always @(posedge clk) begin
        if (field_offer) begin
            offset_reg[write_index] <= field_offset;
            beat_reg[write_index] <= {1'b0, field_offset[8:2]};
            beat_next_reg[write_index] <= {1'b0, field_offset[8:2]} + 8'd1;
            spans_reg[write_index] <= shift != 2'd0;
            low_part_reg[write_index] <= field_data << {shift, 3'b000};
            high_part_reg[write_index] <= field_data >> {~shift + 2'd1, 3'b000};
            sum_reg[write_index] <= field_sum;
        end
    end

    // Queue the checksum change
    // A replaced field adds the ones' complement of its old sum to a second accumulator, so each
    // accumulator takes one add per cycle.
    always @(posedge clk) begin
        if (rst || clear) begin
            delta_valid_reg <= 1'b0;
        end else begin
            delta_valid_reg <= field_write;
        end
        delta_add_reg <= field_sum;
        delta_sub_reg <= (|same) ? ~same_sum : 16'd0;
    end

    // Accumulate with end-around carry
    always @(posedge clk) begin
        if (rst || clear) begin
            add_sum   <= 16'd0;
            add_carry <= 1'b0;
            sub_sum   <= 16'd0;
            sub_carry <= 1'b0;
        end else if (delta_valid_reg) begin
            {add_carry, add_sum} <= {1'b0, add_sum} + {1'b0, delta_add_reg} + {16'd0, add_carry};
            {sub_carry, sub_sum} <= {1'b0, sub_sum} + {1'b0, delta_sub_reg} + {16'd0, sub_carry};
        end
    end

    // Merge held fields into one beat
    always @* begin
        merge_data = 32'd0;
        for (m = 0; m < ENTRIES; m = m + 1) begin
            if (valid_reg[m] && beat_reg[m] == merge_beat)
                merge_data = merge_data | low_part_reg[m];
            if (valid_reg[m] && spans_reg[m] && beat_next_reg[m] == merge_beat)
                merge_data = merge_data | high_part_reg[m];
        end
    end

endmodule

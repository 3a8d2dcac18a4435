// One-read one-write RAM wrapper

module coa_ram_1r1w #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 256,
    parameter ADDR_WIDTH = 8
) (
    input  wire                  clk,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data
);

    // Keep a memory of up to 4096 bits in flops, the largest the flow accepts without a macro
    localparam BITS = WIDTH * DEPTH;
    localparam USE_FLOPS = BITS <= 4096;
    localparam MACRO_WIDTH = 64;
    localparam MACRO_ADDR_WIDTH = 7;
    localparam MACRO_DEPTH = 1 << MACRO_ADDR_WIDTH;

    // Two words of up to 32 bits share a row through the write mask
    localparam HALF_BITS = WIDTH <= 32 ? 1 : 0;
    localparam LANE_WIDTH = WIDTH <= 32 ? 32 : 64;
    localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam ROWS = HALF_BITS != 0 ? (DEPTH + 1) / 2 : DEPTH;
    localparam BANKS = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam BANK_WIDTH = BANKS > 1 ? $clog2(BANKS) : 1;
    localparam ROW_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam WIDE = ADDR_WIDTH + MACRO_ADDR_WIDTH + BANK_WIDTH;

    generate
        if (USE_FLOPS) begin : g_flops
            reg [WIDTH-1:0] mem[0:DEPTH-1];
            reg [WIDTH-1:0] rd_data_reg;

            // Write one word
            always @(posedge clk) begin
                if (wr_en) begin
                    mem[wr_addr] <= wr_data;
                end
            end

            // Read the old word on a collision
            always @(posedge clk) begin
                if (rd_en) begin
                    rd_data_reg <= mem[rd_addr];
                end
            end

            assign rd_data = rd_data_reg;
        end else begin : g_macro
            // Split the addresses into half, row and bank
            /* verilator lint_off UNUSEDSIGNAL */
            wire [WIDE-1:0] wr_wide = {{(WIDE - ADDR_WIDTH) {1'b0}}, wr_addr};
            wire [WIDE-1:0] rd_wide = {{(WIDE - ADDR_WIDTH) {1'b0}}, rd_addr};
            wire [WIDE-1:0] wr_row = wr_wide >> HALF_BITS;
            wire [WIDE-1:0] rd_row = rd_wide >> HALF_BITS;
            wire [ROW_WIDTH+WIDTH-1:0] data_wide = {{ROW_WIDTH{1'b0}}, wr_data};
            wire [ROW_WIDTH-1:0] bank_rdata[0:BANKS-1];
            wire [ROW_WIDTH-1:0] read_row;
            /* verilator lint_on UNUSEDSIGNAL */
            wire [BANK_WIDTH-1:0] wr_bank = wr_row[MACRO_ADDR_WIDTH+:BANK_WIDTH];
            wire [BANK_WIDTH-1:0] rd_bank = rd_row[MACRO_ADDR_WIDTH+:BANK_WIDTH];
            wire [ROW_WIDTH-1:0] row_data;
            wire [ROW_WIDTH-1:0] row_mask;
            reg [BANK_WIDTH-1:0] rd_bank_reg;

            // Place the word in its lane and read it back from there
            if (HALF_BITS != 0) begin : g_packed
                wire wr_half = wr_wide[0];
                wire [LANE_WIDTH-1:0] lane_data = data_wide[LANE_WIDTH-1:0];
                wire [LANE_WIDTH-1:0] lane_ones = {LANE_WIDTH{1'b1}};
                reg rd_half_reg;

                assign row_data = {lane_data, lane_data};
                assign row_mask = wr_half ? {lane_ones, {LANE_WIDTH{1'b0}}} :
                    {{LANE_WIDTH{1'b0}}, lane_ones};

                always @(posedge clk) begin
                    if (rd_en) begin
                        rd_half_reg <= rd_wide[0];
                    end
                end

                assign rd_data = rd_half_reg ? read_row[LANE_WIDTH+:WIDTH] : read_row[WIDTH-1:0];
            end else begin : g_whole
                assign row_data = data_wide[ROW_WIDTH-1:0];
                assign row_mask = {ROW_WIDTH{1'b1}};
                assign rd_data  = read_row[WIDTH-1:0];
            end

            genvar i;
            genvar j;
            for (i = 0; i < BANKS; i = i + 1) begin : g_bank
                for (j = 0; j < COLUMNS; j = j + 1) begin : g_column
                    fakeregfile_128x64 u_ram (
                        .rclk     (clk),
                        .wclk     (clk),
                        .rdata_out(bank_rdata[i][j*MACRO_WIDTH+:MACRO_WIDTH]),
                        .wen_in   (wr_en && (wr_bank == i)),
                        .ren_in   (rd_en && (rd_bank == i)),
                        .raddr_in (rd_row[MACRO_ADDR_WIDTH-1:0]),
                        .waddr_in (wr_row[MACRO_ADDR_WIDTH-1:0]),
                        .wdata_in (row_data[j*MACRO_WIDTH+:MACRO_WIDTH]),
                        .wmask_in (row_mask[j*MACRO_WIDTH+:MACRO_WIDTH])
                    );
                end
            end

            // Hold the bank of the last read
            always @(posedge clk) begin
                if (rd_en) begin
                    rd_bank_reg <= rd_bank;
                end
            end

            assign read_row = bank_rdata[rd_bank_reg];
        end
    endgenerate

endmodule

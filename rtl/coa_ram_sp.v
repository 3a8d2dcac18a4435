// Single-port RAM wrapper

module coa_ram_sp #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 256,
    parameter ADDR_WIDTH = 8
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

    // Keep a memory of up to 4096 bits in flops, the largest the flow accepts without a macro
    localparam BITS = WIDTH * DEPTH;
    localparam USE_FLOPS = BITS <= 4096;
    localparam USE_NARROW = (WIDTH <= 32) && (DEPTH <= 1024) && (DEPTH % 256 == 0);
    localparam MACRO_WIDTH = USE_NARROW ? 32 : 39;
    localparam MACRO_ADDR_WIDTH = USE_NARROW ? 8 : 11;
    localparam MACRO_DEPTH = 1 << MACRO_ADDR_WIDTH;
    localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam BANK_WIDTH = BANKS > 1 ? $clog2(BANKS) : 1;

    generate
        if (USE_FLOPS) begin : g_flops
            reg [WIDTH-1:0] mem[0:DEPTH-1];
            reg [WIDTH-1:0] rdata_reg;

            // Write or read one word
            always @(posedge clk) begin
                if (en) begin
                    if (we) begin
                        mem[addr] <= wdata;
                    end else begin
                        rdata_reg <= mem[addr];
                    end
                end
            end

            assign rdata = rdata_reg;
        end else begin : g_macro
            // Pad address and data to the macro width
            /* verilator lint_off UNUSEDSIGNAL */
            wire [ADDR_WIDTH+MACRO_ADDR_WIDTH-1:0] addr_wide = {{MACRO_ADDR_WIDTH{1'b0}}, addr};
            wire [MACRO_WIDTH+WIDTH-1:0] wdata_wide = {{MACRO_WIDTH{1'b0}}, wdata};
            wire [MACRO_WIDTH-1:0] bank_rdata[0:BANKS-1];
            wire [MACRO_WIDTH-1:0] read_word;
            /* verilator lint_on UNUSEDSIGNAL */
            wire [MACRO_ADDR_WIDTH-1:0] macro_addr = addr_wide[MACRO_ADDR_WIDTH-1:0];
            wire [BANK_WIDTH-1:0] bank = addr_wide[MACRO_ADDR_WIDTH+:BANK_WIDTH];
            wire [MACRO_WIDTH-1:0] macro_wdata = wdata_wide[MACRO_WIDTH-1:0];
            reg [BANK_WIDTH-1:0] bank_reg;

            genvar i;
            for (i = 0; i < BANKS; i = i + 1) begin : g_bank
                wire bank_en = en && (bank == i);

                if (USE_NARROW) begin : g_narrow
                    fakeram7_256x32 u_ram (
                        .clk    (clk),
                        .rd_out (bank_rdata[i]),
                        .we_in  (we),
                        .ce_in  (bank_en),
                        .addr_in(macro_addr),
                        .wd_in  (macro_wdata)
                    );
                end else begin : g_wide
                    fakeram7_2048x39 u_ram (
                        .clk    (clk),
                        .rd_out (bank_rdata[i]),
                        .we_in  (we),
                        .ce_in  (bank_en),
                        .addr_in(macro_addr),
                        .wd_in  (macro_wdata)
                    );
                end
            end

            // Hold the bank of the last read
            always @(posedge clk) begin
                if (en && !we) begin
                    bank_reg <= bank;
                end
            end

            assign read_word = bank_rdata[bank_reg];
            assign rdata = read_word[WIDTH-1:0];
        end
    endgenerate

endmodule

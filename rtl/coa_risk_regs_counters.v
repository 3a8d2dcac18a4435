// Risk gate counters

module coa_risk_regs_counters (
    input wire clk,
    input wire rst,
    input wire clear,

    // Counted sources
    input wire       verdict_valid,
    input wire [3:0] verdict_code,
    input wire       result_valid,
    input wire [3:0] result_code,
    input wire       decision_drop,
    input wire       result_drop,
    input wire       undo,
    input wire       trigger,

    // Read port
    input  wire [ 4:0] read_slot,
    output wire [31:0] read_data
);

    `include "coa_risk_defs.vh"

    // Counter slots, one word each from 0x100
    localparam SLOTS = 32;
    localparam SLOT_RESULT_COMMITTED = 16;
    localparam SLOT_RESULT_ABORTED = 17;
    localparam SLOT_RESULT_REFUSED = 18;
    localparam SLOT_RESULT_FORCED = 19;
    localparam SLOT_RESULT_OTHER = 20;
    localparam SLOT_DECISION_DROPS = 24;
    localparam SLOT_RESULT_DROPS = 25;
    localparam SLOT_UNDOS = 26;
    localparam SLOT_TRIGGERS = 27;
    localparam [SLOTS-1:0] SLOT_USED = 32'h0F1F_1FFF;

    // Decode the sources
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SLOTS-1:0] increment_next;
    /* verilator lint_on UNUSEDSIGNAL */

    wire result_refused = result_code >= ENGINE_REFUSED_FIRST && result_code <= ENGINE_REFUSED_LAST;
    wire result_forced = result_code >= ENGINE_FORCED_FIRST && result_code <= ENGINE_FORCED_LAST;

    integer code;

    always @* begin
        increment_next = {SLOTS{1'b0}};
        for (code = 0; code < VERDICT_CODES; code = code + 1) begin
            increment_next[code] = verdict_valid && verdict_code == code[3:0];
        end
        increment_next[SLOT_RESULT_COMMITTED] = result_valid && result_code == ENGINE_COMMITTED;
        increment_next[SLOT_RESULT_ABORTED] = result_valid && result_code == ENGINE_ABORTED;
        increment_next[SLOT_RESULT_REFUSED] = result_valid && result_refused;
        increment_next[SLOT_RESULT_FORCED] = result_valid && result_forced;
        increment_next[SLOT_RESULT_OTHER] = result_valid && result_code != ENGINE_COMMITTED &&
            result_code != ENGINE_ABORTED && !result_refused && !result_forced;
        increment_next[SLOT_DECISION_DROPS] = decision_drop;
        increment_next[SLOT_RESULT_DROPS] = result_drop;
        increment_next[SLOT_UNDOS] = undo;
        increment_next[SLOT_TRIGGERS] = trigger;
    end

    // Count a cycle after the source, so a clear wins over the sources of the cycle before it
    wire [31:0] slot_count[0:SLOTS-1];

    genvar slot;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
            if (SLOT_USED[slot]) begin : g_counter
                reg increment_reg;
                reg [31:0] count_reg;

                always @(posedge clk) begin
                    increment_reg <= increment_next[slot];
                    if (rst) begin
                        increment_reg <= 1'b0;
                    end
                end

                always @(posedge clk) begin
                    if (increment_reg) begin
                        count_reg <= count_reg + 32'd1;
                    end
                    if (rst || clear) begin
                        count_reg <= 32'd0;
                    end
                end

                assign slot_count[slot] = count_reg;
            end else begin : g_reserved
                assign slot_count[slot] = 32'd0;
            end
        end
    endgenerate

    assign read_data = slot_count[read_slot];

endmodule

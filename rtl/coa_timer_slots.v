// Timer wheel slots

module coa_timer_slots #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    input wire [31:0] time_now,

    // Transmit timer arms, one slot per session
    input wire [  (1<<SESSION_WIDTH)-1:0] tx_arm,
    input wire [5*(1<<SESSION_WIDTH)-1:0] tx_arm_slot,

    // Delayed ACK arm
    input wire                     ack_arm,
    input wire [SESSION_WIDTH-1:0] ack_arm_session,
    input wire [              4:0] ack_arm_slot,

    // Timer put back by the expiry pipeline
    input wire                     extra_set,
    input wire [              4:0] extra_slot,
    input wire [SESSION_WIDTH : 0] extra_index,

    // Visit, held while a segment takes the pipeline
    input  wire                     visit_hold,
    output wire                     visit_take,
    output wire [SESSION_WIDTH : 0] visit_index
);

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam TIMERS = 2 * SESSIONS;
    localparam TIMER_WIDTH = SESSION_WIDTH + 1;
    localparam SLOTS = 32;

    integer timer;

    // Slots, ACK timers in the upper half
    wire [TIMERS-1:0] wheel_mem[0:SLOTS-1];
    reg [TIMERS-1:0] visit_reg;
    reg [4:0] visit_slot_reg;
    reg [31:0] visited_reg;

    // Start the next slot once the previous visit is done
    reg visit_found;
    reg [TIMER_WIDTH-1:0] visit_lowest;
    wire visit_empty = visit_reg == {TIMERS{1'b0}};
    wire [4:0] next_slot = visited_reg[4:0] + 5'd1;
    wire visit_start = visit_empty && visited_reg != time_now;
    wire visit_now = visit_found && !visit_hold;

    // Find the lowest set timer of the slot
    always @* begin
        visit_found  = 1'b0;
        visit_lowest = {TIMER_WIDTH{1'b0}};
        for (timer = TIMERS - 1; timer >= 0; timer = timer - 1) begin
            if (visit_reg[timer]) begin
                visit_found  = 1'b1;
                visit_lowest = timer[TIMER_WIDTH-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            visit_reg      <= {TIMERS{1'b0}};
            visit_slot_reg <= 5'd0;
            visited_reg    <= 32'd0;
        end else if (visit_start) begin
            visit_reg      <= wheel_mem[next_slot];
            visit_slot_reg <= next_slot;
            visited_reg    <= visited_reg + 32'd1;
        end else if (visit_now) begin
            visit_reg[visit_lowest] <= 1'b0;
        end
    end

    // Set and clear wheel bits
    // A set wins over the visit's clear of the same bit.
    wire [  TIMERS-1:0] visit_clear = {{(TIMERS - 1) {1'b0}}, 1'b1} << visit_lowest;
    wire [SESSIONS-1:0] ack_hot = {{(SESSIONS - 1) {1'b0}}, 1'b1} << ack_arm_session;
    wire [  TIMERS-1:0] extra_hot = {{(TIMERS - 1) {1'b0}}, 1'b1} << extra_index;

    genvar slot;
    genvar column;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
            localparam [4:0] SLOT = slot;

            reg [TIMERS-1:0] bits_reg;
            wire [SESSIONS-1:0] tx_set;
            wire ack_here = ack_arm && ack_arm_slot == SLOT;
            wire extra_here = extra_set && extra_slot == SLOT;
            wire [SESSIONS-1:0] ack_set = ack_here ? ack_hot : {SESSIONS{1'b0}};
            wire [TIMERS-1:0] extra_bits = extra_here ? extra_hot : {TIMERS{1'b0}};
            wire [TIMERS-1:0] set_bits = {ack_set, tx_set} | extra_bits;

            for (column = 0; column < SESSIONS; column = column + 1) begin : g_column
                assign tx_set[column] = tx_arm[column] && tx_arm_slot[5*column+:5] == SLOT;
            end

            always @(posedge clk) begin
                if (rst) begin
                    bits_reg <= {TIMERS{1'b0}};
                end else if (visit_now && visit_slot_reg == SLOT) begin
                    bits_reg <= (bits_reg & ~visit_clear) | set_bits;
                end else begin
                    bits_reg <= bits_reg | set_bits;
                end
            end

            assign wheel_mem[slot] = bits_reg;
        end
    endgenerate

    assign visit_take  = visit_now;
    assign visit_index = visit_lowest;

endmodule

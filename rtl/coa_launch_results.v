// Coari-TOE order result queue

module coa_launch_results #(
    parameter SESSION_WIDTH = 6
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [                3:0] push_valid,
    input  wire [            4*4-1:0] push_code,
    input  wire [4*SESSION_WIDTH-1:0] push_session,
    input  wire [           4*32-1:0] push_seq,
    input  wire [            4*9-1:0] push_length,
    input  wire [                3:0] push_forced,
    output wire                       m_result_valid,
    output wire [                3:0] m_result_code,
    output wire [  SESSION_WIDTH-1:0] m_result_session,
    output wire [               31:0] m_result_seq,
    output wire [                8:0] m_result_length,
    output wire                       m_result_order_forced,
    output reg                        overflow
);

    localparam DEPTH = 4;
    localparam COUNT_W = 3;

    // Entry fields
    localparam LENGTH_W = 9;
    localparam SEQ_LSB = LENGTH_W;
    localparam SESSION_LSB = SEQ_LSB + 32;
    localparam CODE_LSB = SESSION_LSB + SESSION_WIDTH;
    localparam FORCED_BIT = CODE_LSB + 4;
    localparam ENTRY_W = FORCED_BIT + 1;

    reg     [ENTRY_W-1:0] entry_reg  [0:DEPTH-1];
    reg     [ENTRY_W-1:0] entry_next [0:DEPTH-1];
    reg     [ENTRY_W-1:0] candidate  [      0:3];
    reg     [COUNT_W-1:0] rank       [      0:3];
    reg     [COUNT_W-1:0] count_reg;
    reg     [COUNT_W-1:0] count_next;
    reg     [COUNT_W-1:0] base;
    reg     [ENTRY_W-1:0] pushed;
    reg                   taken;
    reg                   valid_reg;
    integer               i;
    integer               j;
    integer               p;
    integer               k;

    // Rank the pushes behind the entries that stay
    always @* begin
        base = (count_reg != {COUNT_W{1'b0}}) ? count_reg - 1'b1 : count_reg;
        for (j = 0; j < 4; j = j + 1) begin
            candidate[j] = {
                push_forced[j],
                push_code[4*j+:4],
                push_session[SESSION_WIDTH*j+:SESSION_WIDTH],
                push_seq[32*j+:32],
                push_length[LENGTH_W*j+:LENGTH_W]
            };
        end
        rank[0] = base;
        rank[1] = base + {2'b00, push_valid[0]};
        rank[2] = rank[1] + {2'b00, push_valid[1]};
        rank[3] = rank[2] + {2'b00, push_valid[2]};
        count_next = rank[3] + {2'b00, push_valid[3]};
        overflow = count_next > DEPTH[COUNT_W-1:0];
        if (overflow) count_next = DEPTH[COUNT_W-1:0];
    end

    // Shift out the head and place each push at its rank
    always @* begin
        for (i = 0; i < DEPTH; i = i + 1) begin
            pushed = {ENTRY_W{1'b0}};
            taken  = 1'b0;
            for (p = 0; p < 4; p = p + 1) begin
                if (push_valid[p] && rank[p] == i[COUNT_W-1:0]) begin
                    pushed = pushed | candidate[p];
                    taken  = 1'b1;
                end
            end
            if (taken) entry_next[i] = pushed;
            else if (i < DEPTH - 1) entry_next[i] = entry_reg[i+1];
            else entry_next[i] = entry_reg[i];
        end
    end

    // Register the queue
    always @(posedge clk) begin
        if (rst) begin
            count_reg <= {COUNT_W{1'b0}};
            valid_reg <= 1'b0;
        end else begin
            count_reg <= count_next;
            valid_reg <= count_next != {COUNT_W{1'b0}};
        end
    end

    always @(posedge clk) begin
        for (k = 0; k < DEPTH; k = k + 1) begin
            entry_reg[k] <= entry_next[k];
        end
    end

    assign m_result_valid        = valid_reg;
    assign m_result_code         = entry_reg[0][CODE_LSB+:4];
    assign m_result_session      = entry_reg[0][SESSION_LSB+:SESSION_WIDTH];
    assign m_result_seq          = entry_reg[0][SEQ_LSB+:32];
    assign m_result_length       = entry_reg[0][0+:LENGTH_W];
    assign m_result_order_forced = entry_reg[0][FORCED_BIT];

endmodule

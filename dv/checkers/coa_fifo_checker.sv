// Flop FIFO checker

module coa_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data
);

    // Track the words held from the handshakes alone
    localparam LEVEL_W = $clog2(DEPTH + 2) + 1;
    reg [LEVEL_W-1:0] level_reg;
    wire push = s_valid && s_ready;
    wire pop = m_valid && m_ready;

    always @(posedge clk) begin
        if (rst) level_reg <= '0;
        else level_reg <= level_reg + LEVEL_W'(push) - LEVEL_W'(pop);
    end

    no_ready_in_reset :
    assert property (@(posedge clk) rst |-> !s_ready);
    no_valid_after_reset :
    assert property (@(posedge clk) rst |=> !m_valid);
    capacity :
    assert property (@(posedge clk) disable iff (rst) level_reg <= LEVEL_W'(DEPTH + 1));
    valid_means_held :
    assert property (@(posedge clk) disable iff (rst) m_valid |-> level_reg != '0);
    empty_means_idle :
    assert property (@(posedge clk) disable iff (rst) level_reg == '0 |-> !m_valid);
    output_held :
    assert property (@(posedge clk) disable iff (rst)
        m_valid && !m_ready |=> m_valid && $stable(m_data));

    // Formal proof properties

    // Keep a reference copy of the held words
    localparam INDEX_W = $clog2(DEPTH + 2) + 1;
    reg [WIDTH-1:0] shadow_reg[0:(1 << INDEX_W)-1];
    reg [INDEX_W-1:0] shadow_in_reg;
    reg [INDEX_W-1:0] shadow_out_reg;

    always @(posedge clk) begin
        if (rst) begin
            shadow_in_reg  <= '0;
            shadow_out_reg <= '0;
        end else begin
            if (push) begin
                shadow_reg[shadow_in_reg] <= s_data;
                shadow_in_reg <= shadow_in_reg + 1'b1;
            end
            if (pop) shadow_out_reg <= shadow_out_reg + 1'b1;
        end
    end

    // Give out every word once, in order and unchanged
    word_in_order :
    assert property (@(posedge clk) disable iff (rst) pop |-> m_data == shadow_reg[shadow_out_reg]);
    valid_when_held :
    assert property (@(posedge clk) disable iff (rst) m_valid == (shadow_in_reg != shadow_out_reg));

    // End of formal proof properties

endmodule

bind coa_fifo coa_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_coa_fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

// Flop FIFO proof harness

module coa_fifo_formal #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready
);

    localparam INDEX_W = $clog2(DEPTH + 2) + 1;

    wire s_ready;
    wire m_valid;
    wire [WIDTH-1:0] m_data;

    coa_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data)
    );

    // Start in reset
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst);

    // Number the words in and out
    wire push = s_valid && s_ready;
    wire pop = m_valid && m_ready;
    reg [INDEX_W-1:0] push_count_reg;
    reg [INDEX_W-1:0] pop_count_reg;
    always @(posedge clk) begin
        if (rst) begin
            push_count_reg <= {INDEX_W{1'b0}};
            pop_count_reg  <= {INDEX_W{1'b0}};
        end else begin
            push_count_reg <= push_count_reg + {{(INDEX_W - 1) {1'b0}}, push};
            pop_count_reg  <= pop_count_reg + {{(INDEX_W - 1) {1'b0}}, pop};
        end
    end

    // Watch one word, chosen freely and held
    reg [INDEX_W-1:0] watch_reg;
    always @(posedge clk) watch_reg <= watch_reg;

    reg watch_held_reg;
    reg [WIDTH-1:0] watch_data_reg;
    wire watch_push = push && push_count_reg == watch_reg;
    wire watch_pop = pop && pop_count_reg == watch_reg;
    always @(posedge clk) begin
        if (rst) begin
            watch_held_reg <= 1'b0;
        end else if (watch_push) begin
            watch_held_reg <= 1'b1;
        end else if (watch_pop) begin
            watch_held_reg <= 1'b0;
        end
        if (watch_push) watch_data_reg <= s_data;
    end

    wire [INDEX_W-1:0] held = push_count_reg - pop_count_reg;

    // Give the watched word out once, in its turn and unchanged
    watch_in_order :
    assert property (@(posedge clk) rst || !watch_pop || watch_held_reg);
    watch_unchanged :
    assert property (@(posedge clk) rst || !watch_pop || m_data == watch_data_reg);

    // Offer a word exactly while one is held, and hold at most DEPTH + 1
    valid_when_held :
    assert property (@(posedge clk) rst || m_valid == (held != {INDEX_W{1'b0}}));
    capacity :
    assert property (@(posedge clk) rst || held <= DEPTH + 1);

    // Tie the count to the FIFO's own state, so induction closes
    localparam PTR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
    localparam [PTR_WIDTH-1:0] STEP = DEPTH > 1 ? 1 : 0;
    localparam COUNT_WIDTH = $clog2(DEPTH + 1);
    wire [INDEX_W-1:0] position = watch_reg - pop_count_reg;
    wire [PTR_WIDTH-1:0] stored_at = dut.rd_ptr_reg + (position[PTR_WIDTH-1:0] - STEP);
    wire [PTR_WIDTH-1:0] pointer_gap = dut.wr_ptr_reg - dut.rd_ptr_reg;
    wire [INDEX_W-1:0] stored = {{(INDEX_W - COUNT_WIDTH) {1'b0}}, dut.count_reg};

    count_matches :
    assert property (@(posedge clk) rst || held == stored + {{(INDEX_W - 1) {1'b0}}, m_valid});
    pointers_match :
    assert property (@(posedge clk) rst || DEPTH == 1 || pointer_gap == stored[PTR_WIDTH-1:0]);
    ready_when_room :
    assert property (@(posedge clk) rst || !dut.s_ready_reg || stored < DEPTH);
    watch_position :
    assert property (@(posedge clk) rst || watch_held_reg == (position < held));
    watch_in_output :
    assert property (@(posedge clk) rst || !watch_held_reg || position != 0 ||
        m_data == watch_data_reg);
    genvar i;
    generate
        for (i = 0; i < DEPTH; i = i + 1) begin : g_store
            watch_in_store :
            assert property (@(posedge clk) rst || !watch_held_reg || position == 0 ||
                stored_at != i || dut.u_formal_store.store[i] == watch_data_reg);
        end
    endgenerate

    // Reach a full FIFO and a pop of the watched word
    cover_full :
    cover property (@(posedge clk) !rst && held == DEPTH + 1);
    cover_watch :
    cover property (@(posedge clk) !rst && watch_pop && watch_reg == DEPTH + 1);

endmodule

// Expose the FIFO store, which a hierarchical name cannot read
module coa_fifo_formal_store #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [WIDTH-1:0] store[0:DEPTH-1]
    /* verilator lint_on UNUSEDSIGNAL */
);
endmodule

bind coa_fifo coa_fifo_formal_store #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_formal_store (
    .store(mem)
);

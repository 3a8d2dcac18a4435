// Timer wheel slots checker

module coa_timer_slots_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                     clk,
    input wire                     rst,
    input wire [             31:0] time_now,
    input wire [             31:0] visited_reg,
    input wire [2*(1<<SESSION_WIDTH)-1:0] visit_reg,
    input wire                     visit_hold,
    input wire                     visit_take,
    input wire [SESSION_WIDTH : 0] visit_index
);

    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] behind = time_now - visited_reg;
    /* verilator lint_on UNUSEDSIGNAL */

    // Visits never run ahead of the time
    visited_not_ahead :
    assert property (@(posedge clk) disable iff (rst) !behind[31]);

    // A visit takes a set bit, and never in a cycle held by a segment
    take_set_bit :
    assert property (@(posedge clk) disable iff (rst) visit_take |-> visit_reg[visit_index]);
    take_not_held :
    assert property (@(posedge clk) disable iff (rst) !(visit_take && visit_hold));

    // Every set bit of the visit is taken in index order
    take_lowest :
    assert property (@(posedge clk) disable iff (rst)
        visit_take |-> (visit_reg & ((1 << visit_index) - 1)) == '0);

endmodule

bind coa_timer_slots coa_timer_slots_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk        (clk),
    .rst        (rst),
    .time_now   (time_now),
    .visited_reg(visited_reg),
    .visit_reg  (visit_reg),
    .visit_hold (visit_hold),
    .visit_take (visit_take),
    .visit_index(visit_index)
);

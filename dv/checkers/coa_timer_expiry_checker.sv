// Timer expiry pipeline checker

module coa_timer_expiry_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                     clk,
    input wire                     rst,
    input wire [             31:0] time_now,
    input wire                     seg_valid,
    input wire                     rto_valid,
    input wire                     req_valid,
    input wire [              2:0] req_type,
    input wire                     expire_valid,
    input wire [              1:0] expire_code,
    input wire                     two_valid_reg,
    input wire [              1:0] two_kind_reg,
    input wire [             31:0] two_deadline_reg,
    input wire                     two_wnd_zero_reg,
    input wire [              3:0] two_state_reg,
    input wire                     two_time_wait,
    input wire                     three_valid_reg,
    input wire [              1:0] three_kind_reg,
    input wire                     act_retry_write,
    input wire                     act_rto_out,
    input wire                     act_req_out,
    input wire                     write_tx,
    input wire                     write_recheck,
    input wire                     write_ack_clear
);

    `include "coa_defs.vh"
    `include "coa_timer_defs.vh"

    localparam SEG_SPACING = 15;

    reg [7:0] seg_gap_reg;
    reg [31:0] deadline_three_reg;
    reg [1:0] kind_out_reg;
    reg [31:0] deadline_out_reg;
    reg segment_time_wait_reg;

    // One expiry per cycle, with a known type
    outputs_one_hot :
    assert property (@(posedge clk) disable iff (rst) $onehot0({rto_valid, req_valid, expire_valid}));
    req_known :
    assert property (@(posedge clk) disable iff (rst)
        req_valid |-> req_type == REQUEST_ACK || req_type == REQUEST_PROBE ||
            req_type == REQUEST_KEEPALIVE);
    expire_known :
    assert property (@(posedge clk) disable iff (rst) expire_valid |-> expire_code != 2'd0);

    // Parser segments are at least 15 cycles apart
    always @(posedge clk) begin
        if (rst) begin
            seg_gap_reg <= 8'hFF;
        end else if (seg_valid) begin
            seg_gap_reg <= 8'd1;
        end else if (seg_gap_reg != 8'hFF) begin
            seg_gap_reg <= seg_gap_reg + 8'd1;
        end
    end

    seg_spacing :
    assert property (@(posedge clk) disable iff (rst) seg_valid |-> seg_gap_reg >= SEG_SPACING);

    // A timer that expires was due when stage two read it
    always @(posedge clk) begin
        deadline_three_reg <= two_deadline_reg;
        deadline_out_reg   <= deadline_three_reg;
        kind_out_reg       <= three_valid_reg && !rst ? three_kind_reg : KIND_SEGMENT;
    end

    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] late = time_now - deadline_out_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    expiry_due :
    assert property (@(posedge clk) disable iff (rst)
        (rto_valid || req_valid || expire_valid) && kind_out_reg != KIND_SEGMENT |-> !late[31]);

    // An expiry into a zero window of a synchronized session neither goes back nor counts a retry
    zero_window_no_retry :
    assert property (@(posedge clk) disable iff (rst)
        two_valid_reg && two_kind_reg == KIND_TX && two_wnd_zero_reg && two_state_reg != STATE_SYN_SENT |->
            !act_retry_write && !act_rto_out);

    // A transmit timer in SYN_SENT requests no ACK or probe, whatever the window
    syn_sent_no_request :
    assert property (@(posedge clk) disable iff (rst)
        two_valid_reg && two_kind_reg == KIND_TX && two_state_reg == STATE_SYN_SENT |-> !act_req_out);

    // A write taken after an action re-evaluates only the transmit timer
    recheck_transmit_only :
    assert property (@(posedge clk) disable iff (rst)
        write_recheck |-> three_valid_reg && three_kind_reg != KIND_ACK);
    ack_clear_ack_only :
    assert property (@(posedge clk) disable iff (rst)
        write_ack_clear |-> three_valid_reg && three_kind_reg == KIND_ACK);

    // A segment that found TIME_WAIT leaves the transmit timer alone, whatever SND.NXT writes follow
    always @(posedge clk) begin
        segment_time_wait_reg <= two_valid_reg && two_kind_reg == KIND_SEGMENT && two_time_wait && !rst;
    end

    segment_keeps_time_wait :
    assert property (@(posedge clk) disable iff (rst)
        segment_time_wait_reg |-> !write_tx);

endmodule

bind coa_timer_expiry coa_timer_expiry_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk             (clk),
    .rst             (rst),
    .time_now        (time_now),
    .seg_valid       (seg_valid),
    .rto_valid       (rto_valid),
    .req_valid       (req_valid),
    .req_type        (req_type),
    .expire_valid    (expire_valid),
    .expire_code     (expire_code),
    .two_valid_reg   (two_valid_reg),
    .two_kind_reg    (two_kind_reg),
    .two_deadline_reg(two_deadline_reg),
    .two_wnd_zero_reg(two_wnd_zero_reg),
    .two_state_reg   (two_state_reg),
    .two_time_wait   (two_time_wait),
    .three_valid_reg (three_valid_reg),
    .three_kind_reg  (three_kind_reg),
    .act_retry_write (act_retry_write),
    .act_rto_out     (act_rto_out),
    .act_req_out     (act_req_out),
    .write_tx        (write_tx),
    .write_recheck   (write_recheck),
    .write_ack_clear (write_ack_clear)
);

// Control counters checker

module coa_ctrl_counters_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                          clk,
    input wire                          rst,
    input wire [                   4:0] push,
    input wire                          result_valid,
    input wire                          seg_valid,
    input wire                          drop_valid,
    input wire                          rtx_sent_valid,
    input wire                          rtx_fast_valid,
    input wire                          expire_valid,
    input wire                          field_drop,
    input wire                          decision_drop,
    input wire                          rto_valid,
    input wire [     SESSION_WIDTH-1:0] rto_session,
    input wire                          give_up_push,
    input wire [     SESSION_WIDTH-1:0] expire_session,
    input wire [(1<<SESSION_WIDTH)-1:0] rto_pending_reg,
    input wire [(1<<SESSION_WIDTH)-1:0] give_up_pending_reg,
    input wire                          timer_taken,
    input wire                          timer_pick_give_up,
    input wire [     SESSION_WIDTH-1:0] timer_pick,
    input wire [                   4:0] queue_ready,
    input wire                          host_valid,
    input wire                          host_done,
    input wire                          host_issue,
    input wire                          host_op_pending_reg,
    input wire                          increment_issue,
    input wire                          s2_valid_reg,
    input wire [                   1:0] s2_op_reg,
    input wire [                   5:0] error_status_reg,
    input wire [                   5:0] error_enable,
    input wire                          irq
);

    // Sources are reset with the counters, so none reports an event in the first cycle after reset
    assert property (@(posedge clk) disable iff (rst) $past(
        rst
    ) |-> !(result_valid || seg_valid || drop_valid || rtx_sent_valid || rtx_fast_valid ||
            rto_valid || expire_valid || field_drop || decision_drop))
    else $error("coa_ctrl_counters: event in the first cycle after reset");

    // No counter queue overflows
    assert property (@(posedge clk) disable iff (rst) (push & ~queue_ready) == 5'd0)
    else
        $error(
            "coa_ctrl_counters: counter queue full, an increment is lost (push %b ready %b)",
            push,
            queue_ready
        );

    // A session's timer fires again only after its last expiry was counted
    assert property (@(posedge clk) disable iff (rst)
        rto_valid |-> !rto_pending_reg[rto_session] ||
            (timer_taken && !timer_pick_give_up && timer_pick == rto_session))
    else $error("coa_ctrl_counters: RTO of a session while its last one is still pending");
    assert property (@(posedge clk) disable iff (rst)
        give_up_push |-> !give_up_pending_reg[expire_session] ||
            (timer_taken && timer_pick_give_up && timer_pick == expire_session))
    else $error("coa_ctrl_counters: give-up of a session while its last one is still pending");

    // A waiting host operation gets its slot within its wait bound: 15 cycles of refreshed
    // snapshots, then every op of full queues and every pending timer bit
    localparam HOST_WAIT_BOUND = 15 + 5 * 5 * 3 + 2 * (1 << SESSION_WIDTH) + 4;
    reg [15:0] host_wait_reg;

    always @(posedge clk) begin
        if (rst || !host_op_pending_reg || host_issue) host_wait_reg <= 16'd0;
        else host_wait_reg <= host_wait_reg + 16'd1;
    end

    assert property (@(posedge clk) disable iff (rst) host_wait_reg <= 16'(HOST_WAIT_BOUND))
    else $error("coa_ctrl_counters: host operation waited %0d cycles", host_wait_reg);

    // Host slot only when no increment is issued
    assert property (@(posedge clk) disable iff (rst) !(host_issue && increment_issue))
    else $error("coa_ctrl_counters: host access and increment in one slot");

    // A response answers a request
    assert property (@(posedge clk) disable iff (rst) host_done |-> host_valid)
    else $error("coa_ctrl_counters: host response without a request");
    assert property (@(posedge clk) disable iff (rst) host_done |=> !host_done)
    else $error("coa_ctrl_counters: host response longer than one cycle");

    // A host operation leaves the pipeline only for a waiting request
    assert property (@(posedge clk) disable iff (rst)
        s2_valid_reg && s2_op_reg != 2'd0 |-> host_valid)
    else $error("coa_ctrl_counters: host operation without a request");

    // An enabled error raises the interrupt two cycles later
    assert property (@(posedge clk) disable iff (rst)
        (error_status_reg & error_enable) != 6'd0 ##1 (error_status_reg & error_enable) != 6'd0 |=> irq)
    else $error("coa_ctrl_counters: enabled error without irq");

endmodule

bind coa_ctrl_counters coa_ctrl_counters_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_coa_ctrl_counters_checker (
    .clk                (clk),
    .rst                (rst),
    .push               (push),
    .result_valid       (result_valid),
    .seg_valid          (seg_valid),
    .drop_valid         (drop_valid),
    .rtx_sent_valid     (rtx_sent_valid),
    .rtx_fast_valid     (rtx_fast_valid),
    .expire_valid       (expire_valid),
    .field_drop         (field_drop),
    .decision_drop      (decision_drop),
    .rto_valid          (rto_valid),
    .rto_session        (rto_session),
    .give_up_push       (give_up_push),
    .expire_session     (expire_session),
    .rto_pending_reg    (rto_pending_reg),
    .give_up_pending_reg(give_up_pending_reg),
    .timer_taken        (timer_taken),
    .timer_pick_give_up (timer_pick_give_up),
    .timer_pick         (timer_pick),
    .queue_ready        (queue_ready),
    .host_valid         (host_valid),
    .host_done          (host_done),
    .host_issue         (host_issue),
    .host_op_pending_reg(host_op_pending_reg),
    .increment_issue    (increment_issue),
    .s2_valid_reg       (s2_valid_reg),
    .s2_op_reg          (s2_op_reg),
    .error_status_reg   (error_status_reg),
    .error_enable       (error_enable),
    .irq                (irq)
);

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
    input wire [(1<<SESSION_WIDTH)-1:0] rto_taken,
    input wire [(1<<SESSION_WIDTH)-1:0] give_up_taken,
    input wire [                   4:0] queue_ready,
    input wire                          s_host_valid,
    input wire                          s_host_done,
    input wire                          host_issue,
    input wire                          host_op_pending_reg,
    input wire                          increment_issue,
    input wire                          issue_valid,
    input wire                          s2_valid_reg,
    input wire [                   1:0] s2_op_reg,
    input wire [                   5:0] error_status_reg,
    input wire [                   5:0] error_enable,
    input wire                          irq,

    // Ports for the proof properties
    input wire [ 5*(24+SESSION_WIDTH)-1:0] push_data,
    input wire [(1<<SESSION_WIDTH)-1:0]    rto_set,
    input wire [(1<<SESSION_WIDTH)-1:0]    give_up_set,
    input wire [                    4:0]   head_valid,
    input wire [      SESSION_WIDTH+3:0]   issue_addr,
    input wire [                   10:0]   issue_amount,
    input wire [      SESSION_WIDTH+3:0]   s2_addr_reg,
    input wire [                   31:0]   counter_base,
    input wire                             wr_valid_reg,
    input wire [      SESSION_WIDTH+3:0]   wr_addr_reg,
    input wire [                   31:0]   wr_data_reg,
    input wire                             s1_valid_reg,
    input wire [                    1:0]   s1_op_reg,
    input wire [                    3:0]   result_hit,
    input wire [      SESSION_WIDTH-1:0]   result_session,
    input wire [                 4*11-1:0] result_row,
    input wire [(4*11<<SESSION_WIDTH)-1:0] pending_reg,
    input wire                             take_valid,
    input wire [      SESSION_WIDTH-1:0]   take_session,
    input wire [                    2:0]   take_slot
);

    `include "coa_defs.vh"

    localparam QUEUES = 5;
    localparam [1:0] OP_INCREMENT = 2'd0;
    localparam [1:0] OP_CLEAR = 2'd2;

    // No event in the first cycle after reset, because the sources reset with the counters
    assert property (@(posedge clk) disable iff (rst)
        $past(rst) |-> !(result_valid || seg_valid || drop_valid || rtx_sent_valid ||
            rtx_fast_valid || rto_valid || expire_valid || field_drop || decision_drop))
    else $error("coa_ctrl_counters: event in the first cycle after reset");

    // No counter queue overflows
    assert property (@(posedge clk) disable iff (rst) (push & ~queue_ready) == {QUEUES{1'b0}})
    else
        $error(
            "coa_ctrl_counters: counter queue full, an increment is lost (push %b ready %b)",
            push,
            queue_ready
        );

    // A session's timer fires again only after its last expiry was counted
    assert property (@(posedge clk) disable iff (rst)
        rto_valid |-> !rto_pending_reg[rto_session] || rto_taken[rto_session])
    else $error("coa_ctrl_counters: RTO of a session while its last one is still pending");
    assert property (@(posedge clk) disable iff (rst)
        give_up_push |-> !give_up_pending_reg[expire_session] || give_up_taken[expire_session])
    else $error("coa_ctrl_counters: give-up of a session while its last one is still pending");

    // No pending result count wraps
    localparam PW = 11;
    reg [3:0] pending_full;
    integer f;

    always @* begin
        for (f = 0; f < 4; f = f + 1) begin
            pending_full[f] = result_hit[f] && result_row[f*PW+:PW] == {PW{1'b1}} &&
                !(take_valid && take_session == result_session && take_slot == 3'(f));
        end
    end

    assert property (@(posedge clk) disable iff (rst) pending_full == 4'd0)
    else
        $error(
            "coa_ctrl_counters: pending count full, an increment is lost (session %0d slots %b)",
            result_session,
            pending_full
        );

    // Bound the wait of a host operation. The bound adds 15 cycles of renewed lists and every
    // increment of full queues (results 2, segments 3, the others 1 per entry).
    localparam HOST_WAIT_BOUND = 15 + 5 * (2 + 3 + 1 + 1 + 1);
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
    assert property (@(posedge clk) disable iff (rst) s_host_done |-> s_host_valid)
    else $error("coa_ctrl_counters: host response without a request");
    assert property (@(posedge clk) disable iff (rst) s_host_done |=> !s_host_done)
    else $error("coa_ctrl_counters: host response longer than one cycle");

    // A host operation leaves the pipeline only for a waiting request
    assert property (@(posedge clk) disable iff (rst)
        s2_valid_reg && s2_op_reg != OP_INCREMENT |-> s_host_valid)
    else $error("coa_ctrl_counters: host operation without a request");

    // An enabled error raises the interrupt two cycles later
    assert property (@(posedge clk) disable iff (rst)
        (error_status_reg & error_enable) != 6'd0 ##1 (error_status_reg & error_enable) != 6'd0 |=> irq)
    else $error("coa_ctrl_counters: enabled error without irq");

    // Track what each counter word is owed and its last written value
    localparam SW = SESSION_WIDTH;
    localparam COUNTS = 13;
    localparam QW = 24 + SW;
    localparam WORDS = 16 << SW;
    localparam [3:0] SLOT_COUNTERS[0:3] = '{
        COUNT_ORDERS_LAUNCHED,
        COUNT_ORDERS_ABORTED,
        COUNT_ORDERS_FORCED,
        COUNT_ORDERS_REFUSED
    };
    reg [31:0] owed_reg[0:WORDS-1];
    reg [31:0] owed_total_reg;
    reg [31:0] shadow_reg[0:WORDS-1];
    reg [WORDS-1:0] known_reg;
    reg [31:0] owed_next[0:WORDS-1];
    reg [31:0] total_next;
    reg [QW-1:0] entry;
    integer q;
    integer c;
    integer w;

    always @* begin
        for (w = 0; w < WORDS; w = w + 1) owed_next[w] = owed_reg[w];
        total_next = owed_total_reg;
        for (q = 0; q < QUEUES; q = q + 1) begin
            entry = push_data[q*QW+:QW];
            if (push[q] && queue_ready[q]) begin
                for (c = 0; c < COUNTS; c = c + 1) begin
                    if (entry[SW+c]) begin
                        w = {entry[SW-1:0], 4'(c)};
                        if (c == COUNT_BYTES_COMMITTED || c == COUNT_BYTES_DELIVERED) begin
                            owed_next[w] = owed_next[w] + {21'd0, entry[SW+COUNTS+:11]};
                            total_next = total_next + {21'd0, entry[SW+COUNTS+:11]};
                        end else begin
                            owed_next[w] = owed_next[w] + 32'd1;
                            total_next = total_next + 32'd1;
                        end
                    end
                end
            end
        end
        for (w = 0; w < (1 << SW); w = w + 1) begin
            if (rto_set[w]) begin
                owed_next[{w[SW-1:0], COUNT_RTO_TIMEOUTS}] =
                    owed_next[{w[SW-1:0], COUNT_RTO_TIMEOUTS}] + 32'd1;
                total_next = total_next + 32'd1;
            end
            if (give_up_set[w]) begin
                owed_next[{w[SW-1:0], COUNT_RTO_TIMEOUTS}] =
                    owed_next[{w[SW-1:0], COUNT_RTO_TIMEOUTS}] + 32'd1;
                total_next = total_next + 32'd1;
            end
        end
        for (w = 0; w < 4; w = w + 1) begin
            if (result_hit[w]) begin
                owed_next[{result_session, SLOT_COUNTERS[w]}] =
                    owed_next[{result_session, SLOT_COUNTERS[w]}] + 32'd1;
                total_next = total_next + 32'd1;
            end
        end

        // A host operation settles the pending count it takes, added by a read or dropped by a clear
        if (issue_valid) begin
            owed_next[issue_addr] = owed_next[issue_addr] - {21'd0, issue_amount};
            total_next = total_next - {21'd0, issue_amount};
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            for (w = 0; w < WORDS; w = w + 1) owed_reg[w] <= 32'd0;
            owed_total_reg <= 32'd0;
            known_reg <= {WORDS{1'b0}};
        end else begin
            for (w = 0; w < WORDS; w = w + 1) owed_reg[w] <= owed_next[w];
            owed_total_reg <= total_next;
            if (wr_valid_reg) begin
                shadow_reg[wr_addr_reg] <= wr_data_reg;
                known_reg[wr_addr_reg] <= 1'b1;
            end
        end
    end

    // Issue only increments and pending counts that a source asked for, once each
    wire [31:0] owed_at_issue = owed_reg[issue_addr];
    issue_was_owed :
    assert property (@(posedge clk) disable iff (rst)
        issue_valid |-> owed_at_issue >= {21'd0, issue_amount});

    // Owe nothing once the queues, pending counts and the increment in issue are empty
    wire quiet = head_valid == {QUEUES{1'b0}} && rto_pending_reg == '0 &&
        give_up_pending_reg == '0 && pending_reg == '0 && push == {QUEUES{1'b0}} &&
        rto_set == '0 && give_up_set == '0 && result_hit == 4'd0;
    nothing_lost :
    assert property (@(posedge clk) disable iff (rst) quiet |-> owed_total_reg == 32'd0);

    // Start every read and increment from the newest value of its word
    wire wr_at_s2 = wr_valid_reg && wr_addr_reg == s2_addr_reg;
    wire [31:0] shadow_at_s2 = wr_at_s2 ? wr_data_reg : shadow_reg[s2_addr_reg];
    newest_value :
    assert property (@(posedge clk) disable iff (rst)
        s2_valid_reg && s2_op_reg != OP_CLEAR && (known_reg[s2_addr_reg] || wr_at_s2)
        |-> counter_base == shadow_at_s2)
    else
        $error(
            "coa_ctrl_counters: word %0d starts from %0h, last written %0h (known %0b, write %0b)",
            s2_addr_reg,
            counter_base,
            shadow_at_s2,
            known_reg[s2_addr_reg],
            wr_at_s2
        );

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
    .rto_taken          (rto_taken),
    .give_up_taken      (give_up_taken),
    .queue_ready        (queue_ready),
    .s_host_valid       (s_host_valid),
    .s_host_done        (s_host_done),
    .host_issue         (host_issue),
    .host_op_pending_reg(host_op_pending_reg),
    .increment_issue    (increment_issue),
    .issue_valid        (issue_valid),
    .s2_valid_reg       (s2_valid_reg),
    .s2_op_reg          (s2_op_reg),
    .error_status_reg   (error_status_reg),
    .error_enable       (error_enable),
    .irq                (irq),
    .push_data          (push_data),
    .rto_set            (rto_set),
    .give_up_set        (give_up_set),
    .head_valid         (head_valid),
    .issue_addr         (issue_addr),
    .issue_amount       (issue_amount),
    .s2_addr_reg        (s2_addr_reg),
    .counter_base       (counter_base),
    .wr_valid_reg       (wr_valid_reg),
    .wr_addr_reg        (wr_addr_reg),
    .wr_data_reg        (wr_data_reg),
    .s1_valid_reg       (s1_valid_reg),
    .s1_op_reg          (s1_op_reg),
    .result_hit         (result_hit),
    .result_session     (result_session),
    .result_row         (result_row),
    .pending_reg        (pending_reg),
    .take_valid         (take_valid),
    .take_session       (take_session),
    .take_slot          (take_slot)
);

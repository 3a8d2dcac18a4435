// Counter pipeline proof harness

module coa_ctrl_counters_formal #(
    parameter SESSION_WIDTH = 1,
    // Watched word {session, counter}
    parameter WATCH         = 5'h11,
    // Low bits of the sums that are compared
    parameter SUM_WIDTH     = 32
) (
    input wire clk,
    input wire rst,

    input wire                     result_valid,
    input wire [              3:0] result_code,
    input wire [SESSION_WIDTH-1:0] result_session,
    input wire [              8:0] result_length,
    input wire                     result_order_forced,
    input wire                     field_drop,
    input wire                     decision_drop,
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_dup,
    input wire [             10:0] seg_delivered,
    input wire                     drop_valid,
    input wire [              3:0] drop_reason,
    input wire                     drop_session_valid,
    input wire [SESSION_WIDTH-1:0] drop_session,
    input wire                     rtx_sent_valid,
    input wire [SESSION_WIDTH-1:0] rtx_sent_session,
    input wire                     rtx_fast_valid,
    input wire [SESSION_WIDTH-1:0] rtx_fast_session,
    input wire                     rto_valid,
    input wire [SESSION_WIDTH-1:0] rto_session,
    input wire                     expire_valid,
    input wire [SESSION_WIDTH-1:0] expire_session,
    input wire [              1:0] expire_code,
    input wire                     note_valid,
    input wire [SESSION_WIDTH-1:0] note_session,
    input wire [              4:0] note_events,
    input wire [              3:0] note_last_error,
    input wire [              5:0] error_enable,
    input wire [              4:0] event_enable,
    input wire                     s_host_valid,
    input wire                     s_host_write,
    input wire [             20:2] s_host_addr,
    input wire [              5:0] s_host_wdata
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam QUEUES = 5;
    localparam COUNTS = 13;
    localparam QW = 11 + COUNTS + SW;
    localparam ADDR_WIDTH = SW + 4;
    localparam QUEUE_DEPTH = 4;

    // Counter pipeline operations
    localparam [1:0] OP_INCREMENT = 2'd0;
    localparam [1:0] OP_CLEAR = 2'd2;
    localparam [1:0] OP_NONE = 2'd3;

    wire s_host_done;
    wire [31:0] s_host_rdata;

    coa_ctrl_counters #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) dut (
        .clk               (clk),
        .rst               (rst),
        .result_valid      (result_valid),
        .result_code       (result_code),
        .result_session    (result_session),
        .result_length     (result_length),
        .result_order_forced(result_order_forced),
        .field_drop        (field_drop),
        .decision_drop     (decision_drop),
        .seg_valid         (seg_valid),
        .seg_session       (seg_session),
        .seg_dup           (seg_dup),
        .seg_delivered     (seg_delivered),
        .drop_valid        (drop_valid),
        .drop_reason       (drop_reason),
        .drop_session_valid(drop_session_valid),
        .drop_session      (drop_session),
        .rtx_sent_valid    (rtx_sent_valid),
        .rtx_sent_session  (rtx_sent_session),
        .rtx_fast_valid    (rtx_fast_valid),
        .rtx_fast_session  (rtx_fast_session),
        .rto_valid         (rto_valid),
        .rto_session       (rto_session),
        .expire_valid      (expire_valid),
        .expire_session    (expire_session),
        .expire_code       (expire_code),
        .note_valid        (note_valid),
        .note_session      (note_session),
        .note_events       (note_events),
        .note_last_error   (note_last_error),
        .error_enable      (error_enable),
        .event_enable      (event_enable),
        .s_host_valid      (s_host_valid),
        .s_host_write      (s_host_write),
        .s_host_addr       (s_host_addr),
        .s_host_wdata      (s_host_wdata),
        .s_host_done       (s_host_done),
        .s_host_rdata      (s_host_rdata),
        .irq               ()
    );

    // Start in reset
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst);

    // Watch one counter word
    wire [ADDR_WIDTH-1:0] watch_reg = WATCH;
    wire [SW-1:0] watch_session = watch_reg[ADDR_WIDTH-1:4];
    wire [3:0] watch_counter = watch_reg[3:0];
    wire watch_bytes = watch_counter == COUNT_BYTES_COMMITTED ||
        watch_counter == COUNT_BYTES_DELIVERED;
    wire watch_timer = watch_counter == COUNT_RTO_TIMEOUTS;

    // Pending result slot of the watched counter, if it has one
    localparam PW = 11;
    wire watch_pended = watch_counter == COUNT_ORDERS_LAUNCHED ||
        watch_counter == COUNT_ORDERS_ABORTED || watch_counter == COUNT_ORDERS_FORCED ||
        watch_counter == COUNT_ORDERS_REFUSED;
    wire [1:0] watch_slot = watch_counter == COUNT_ORDERS_LAUNCHED ? 2'd0 :
        watch_counter == COUNT_ORDERS_ABORTED ? 2'd1 :
        watch_counter == COUNT_ORDERS_FORCED ? 2'd2 : 2'd3;
    wire [PW-1:0] watch_pending = dut.pending_reg[watch_session*4*PW+watch_slot*PW+:PW];
    wire watch_hit = watch_pended && dut.result_hit[watch_slot] &&
        dut.result_session == watch_session;
    wire watch_take = dut.take_valid && dut.take_session == watch_session &&
        dut.take_slot == {1'b0, watch_slot};

    // Amount that a queue entry still owes the watched counter. Sums are kept to 16 bits, or to
    // the compared bits when fewer, because at most 28 amounts of 11 bits are outstanding.
    localparam CW = SUM_WIDTH;
    localparam OW = SUM_WIDTH < 16 ? SUM_WIDTH : 16;
    function [OW-1:0] owed;
        input [QW-1:0] entry;
        input [COUNTS-1:0] served;
        begin
            owed = OW'(0);
            if (entry[SW-1:0] == watch_session && entry[SW+watch_counter] && !served[watch_counter]) begin
                owed = watch_bytes ? OW'(entry[SW+COUNTS+:11]) : OW'(1);
            end
        end
    endfunction

    // Assume no push into a full queue and no timer event of a session before its last one is
    // counted
    wire [QUEUES-1:0] push = dut.push;
    wire [QUEUES-1:0] queue_ready = dut.queue_ready;
    wire [(1<<SW)-1:0] rto_held = dut.rto_pending_reg & ~dut.rto_taken;
    wire [(1<<SW)-1:0] give_up_held = dut.give_up_pending_reg & ~dut.give_up_taken;
    reg [20:2] held_addr_reg;
    reg held_write_reg;
    always @(posedge clk) begin
        if (dut.host_accept) begin
            held_addr_reg  <= s_host_addr;
            held_write_reg <= s_host_write;
        end
    end
    wire host_clear_watch = s_host_valid && s_host_write && s_host_addr[20:12] == 9'h020 &&
        s_host_addr[SW+5:6] == watch_session && s_host_addr[5:2] == watch_counter;
    always @(*) begin
        if (!rst) begin
            assume ((push & ~queue_ready) == {QUEUES{1'b0}});
            assume ((dut.rto_set & rto_held) == 0);
            assume ((dut.give_up_set & give_up_held) == 0);
            assume (!(watch_hit && !watch_take && watch_pending == {PW{1'b1}}));

            // Hold a counter request until it is answered, and never clear the watched word
            assume (!dut.host_busy_reg ||
                (s_host_addr == held_addr_reg && s_host_write == held_write_reg));
            assume (!host_clear_watch);
        end
    end

    // Add up what every accepted event owes the watched counter
    reg [OW-1:0] added;
    integer q;
    always @(*) begin
        added = OW'(0);
        for (q = 0; q < QUEUES; q = q + 1) begin
            if (push[q]) added = added + owed(dut.push_data[q*QW+:QW], {COUNTS{1'b0}});
        end
        if (watch_timer) begin
            added = added + OW'(dut.rto_set[watch_session]) + OW'(dut.give_up_set[watch_session]);
        end
        if (watch_hit) added = added + OW'(1);
    end

    reg based_reg;
    reg [CW-1:0] expected_reg;

    // Take the counter value after reset and add every event owed since
    wire [31:0] stored = dut.u_counters.u_formal_store.store[watch_reg];
    wire [31:0] current = (dut.wr_valid_reg && dut.wr_addr_reg == watch_reg) ? dut.wr_data_reg : stored;

    // Sum what is still on its way: pipeline, queue entries and pending counts. A read carries
    // the pending count that it took.
    wire s1_owes = dut.s1_valid_reg && dut.s1_op_reg != OP_CLEAR &&
        dut.s1_addr_reg == watch_reg;
    wire s2_owes = dut.s2_valid_reg && dut.s2_op_reg != OP_CLEAR &&
        dut.s2_addr_reg == watch_reg;
    reg [OW-1:0] waiting;
    genvar g;
    generate
        for (g = 0; g < QUEUES; g = g + 1) begin : g_queue
            wire [QW-1:0] head = dut.g_queue[g].u_queue.m_data_reg;
            wire head_valid = dut.g_queue[g].u_queue.m_valid_reg;
            wire [2:0] count = dut.g_queue[g].u_queue.count_reg;
            wire [1:0] read_pointer = dut.g_queue[g].u_queue.rd_ptr_reg;
            wire [1:0] write_pointer = dut.g_queue[g].u_queue.wr_ptr_reg;
            wire [COUNTS-1:0] served = dut.served_reg[g*COUNTS+:COUNTS];
            wire [OW-1:0] owed_head = head_valid ? owed(head, served) : OW'(0);
            wire [OW-1:0] owed_store[0:QUEUE_DEPTH-1];
            wire [OW-1:0] owed_sum = owed_head + owed_store[0] + owed_store[1] + owed_store[2] +
                owed_store[3];
            // Counters that each source can name
            localparam [COUNTS-1:0] ALLOWED = g == 0 ? 13'h0022 : g == 1 ? 13'h0E00 :
                g == 2 ? 13'h1000 : g == 3 ? 13'h0040 : 13'h0100;
            head_mask :
            assert property (@(posedge clk) rst || !head_valid ||
                (head[SW+:COUNTS] != {COUNTS{1'b0}} && (head[SW+:COUNTS] & ~ALLOWED) == {COUNTS{1'b0}}));

            genvar e;
            for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin : g_entry
                wire [1:0] position = e[1:0] - read_pointer;
                wire held = {1'b0, position} < count;
                wire [QW-1:0] entry = dut.g_queue[g].u_queue.u_formal_store.store[e];
                assign owed_store[e] = held ? owed(entry, {COUNTS{1'b0}}) : OW'(0);
                entry_mask :
                assert property (@(posedge clk) rst || !held ||
                    (entry[SW+:COUNTS] != {COUNTS{1'b0}} && (entry[SW+:COUNTS] & ~ALLOWED) == {COUNTS{1'b0}}));
            end

            // Keep each queue's own bookkeeping consistent
            queue_pointers :
            assert property (@(posedge clk) rst || write_pointer - read_pointer == count[1:0]);
            queue_room :
            assert property (@(posedge clk) rst || count <= 3'd4);
            queue_ready_room :
            assert property (@(posedge clk) rst || !dut.g_queue[g].u_queue.s_ready_reg || count < 3'd4);
            queue_head_first :
            assert property (@(posedge clk) rst || head_valid || count == 3'd0);
            served_only_head :
            assert property (@(posedge clk) rst || head_valid || served == {COUNTS{1'b0}});
            served_in_mask :
            assert property (@(posedge clk) rst || (served & ~head[SW+:COUNTS]) == {COUNTS{1'b0}});
            head_left :
            assert property (@(posedge clk) rst || !head_valid ||
                (head[SW+:COUNTS] & ~served) != {COUNTS{1'b0}});
        end
    endgenerate

    always @(*) begin
        waiting = g_queue[0].owed_sum + g_queue[1].owed_sum + g_queue[2].owed_sum +
            g_queue[3].owed_sum + g_queue[4].owed_sum;
        if (s1_owes) waiting = waiting + OW'(dut.s1_amount_reg);
        if (s2_owes) waiting = waiting + OW'(dut.s2_amount_reg);
        if (watch_timer) begin
            waiting = waiting + OW'(dut.rto_pending_reg[watch_session]) +
                OW'(dut.give_up_pending_reg[watch_session]);
        end
        if (watch_pended) waiting = waiting + OW'(watch_pending);
    end

    // Compare the low bits only when the task asks for fewer
    wire [CW-1:0] total = CW'(current) + CW'(waiting);

    always @(posedge clk) begin
        if (rst) begin
            based_reg <= 1'b0;
        end else begin
            based_reg <= 1'b1;
            expected_reg <= (based_reg ? expected_reg : total) + CW'(added);
        end
    end

    // Lose and repeat no increment of the watched counter
    conserved :
    assert property (@(posedge clk) rst || !based_reg || total == expected_reg);

    // Carry no clear of the watched word, which the host never asks for
    wire s1_host = dut.s1_valid_reg && dut.s1_op_reg != OP_INCREMENT;
    wire s2_host = dut.s2_valid_reg && dut.s2_op_reg != OP_INCREMENT;
    ops_known :
    assert property (@(posedge clk) rst || ((!dut.s1_valid_reg || dut.s1_op_reg != OP_NONE) &&
        (!dut.s2_valid_reg || dut.s2_op_reg != OP_NONE)));
    host_op_busy :
    assert property (@(posedge clk) rst || !(s1_host || s2_host) ||
        (dut.host_busy_reg && !dut.host_op_pending_reg && !(s1_host && s2_host)));
    busy_has_op :
    assert property (@(posedge clk) rst || !dut.host_busy_reg || dut.host_op_pending_reg ||
        s1_host || s2_host);
    pending_when_busy :
    assert property (@(posedge clk) rst || !dut.host_op_pending_reg || dut.host_busy_reg);
    held_not_watch :
    assert property (@(posedge clk) rst || !dut.host_busy_reg || !held_write_reg ||
        {held_addr_reg[SW+5:6], held_addr_reg[5:2]} != watch_reg);
    no_clear_s1 :
    assert property (@(posedge clk) rst || !dut.s1_valid_reg || dut.s1_addr_reg != watch_reg ||
        dut.s1_op_reg != OP_CLEAR);
    no_clear_s2 :
    assert property (@(posedge clk) rst || !dut.s2_valid_reg || dut.s2_addr_reg != watch_reg ||
        dut.s2_op_reg != OP_CLEAR);

    // Forward the writes that a read in flight has missed
    wire h1_hit = dut.history1_valid_reg && dut.history1_addr_reg == watch_reg;
    wire h2_hit = dut.history2_valid_reg && dut.history2_addr_reg == watch_reg;
    wire wr_hit = dut.wr_valid_reg && dut.wr_addr_reg == watch_reg;
    wire [31:0] s1_view = wr_hit ? dut.wr_data_reg : h1_hit ? dut.history1_data_reg :
        dut.counter_rd_data;
    history1_written :
    assert property (@(posedge clk) rst || !h1_hit || stored == dut.history1_data_reg);
    history2_written :
    assert property (@(posedge clk) rst || !h2_hit || h1_hit || stored == dut.history2_data_reg);
    s1_base :
    assert property (@(posedge clk) rst || !dut.s1_valid_reg || dut.s1_addr_reg != watch_reg ||
        s1_view == current);

    // Let every read or increment of the watched word start from its newest value
    s2_base :
    assert property (@(posedge clk) rst || !dut.s2_valid_reg || dut.s2_addr_reg != watch_reg ||
        dut.s2_op_reg == OP_CLEAR || dut.counter_base == current);

endmodule

// Expose the RAM words, which a hierarchical name cannot read
module coa_ram_formal_store #(
    parameter WIDTH = 32,
    parameter DEPTH = 32
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [WIDTH-1:0] store[0:DEPTH-1]
    /* verilator lint_on UNUSEDSIGNAL */
);
endmodule

bind coa_ram_1r1w coa_ram_formal_store #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_formal_store (
    .store(g_flops.mem)
);

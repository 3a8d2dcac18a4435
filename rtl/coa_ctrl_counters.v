// Coari-TOE counters and error status

module coa_ctrl_counters #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Launch
    input wire                     result_valid,
    input wire [              3:0] result_code,
    input wire [SESSION_WIDTH-1:0] result_session,
    input wire [              8:0] result_length,
    input wire                     result_order_forced,
    input wire                     field_drop,
    input wire                     decision_drop,

    // Parser
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_dup,
    input wire [             10:0] seg_delivered,
    input wire                     drop_valid,
    input wire [              3:0] drop_reason,
    input wire                     drop_session_valid,
    input wire [SESSION_WIDTH-1:0] drop_session,

    // Retransmission and timers
    input wire                     rtx_sent_valid,
    input wire [SESSION_WIDTH-1:0] rtx_sent_session,
    input wire                     rtx_fast_valid,
    input wire [SESSION_WIDTH-1:0] rtx_fast_session,
    input wire                     rto_valid,
    input wire [SESSION_WIDTH-1:0] rto_session,
    input wire                     expire_valid,
    input wire [SESSION_WIDTH-1:0] expire_session,
    input wire [              1:0] expire_code,

    // Session events from the state machine
    input wire                     note_valid,
    input wire [SESSION_WIDTH-1:0] note_session,
    input wire [              4:0] note_events,
    input wire [              3:0] note_last_error,

    // Interrupt enables
    input wire [5:0] error_enable,
    input wire [4:0] event_enable,

    // Host access
    input  wire        s_host_valid,
    input  wire        s_host_write,
    input  wire [20:2] s_host_addr,
    input  wire [ 5:0] s_host_wdata,
    output wire        s_host_done,
    output wire [31:0] s_host_rdata,

    output wire irq
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam SESSIONS = 1 << SW;
    localparam COUNTS = 13;
    localparam DROP_REASONS = 12;
    localparam ADDR_WIDTH = SW + 4;

    // Queue entry: amount, counter mask, session
    localparam QUEUES = 5;
    localparam AMOUNT_WIDTH = 11;
    localparam QW = AMOUNT_WIDTH + COUNTS + SW;
    localparam QUEUE_DEPTH = 4;
    localparam LEVEL_WIDTH = $clog2(QUEUE_DEPTH + 2);
    localparam [3:0] HOST_WAIT_LIMIT = 4'd15;

    // Pending counts per session: four result counters and the timer expiries
    localparam RESULT_SLOTS = 4;
    localparam SLOTS = RESULT_SLOTS + 1;
    localparam PENDING_WIDTH = AMOUNT_WIDTH;
    localparam ROW = RESULT_SLOTS * PENDING_WIDTH;
    localparam [2:0] SLOT_LAUNCHED = 3'd0;
    localparam [2:0] SLOT_ABORTED = 3'd1;
    localparam [2:0] SLOT_FORCED = 3'd2;
    localparam [2:0] SLOT_REFUSED = 3'd3;
    localparam [2:0] SLOT_TIMER = 3'd4;
    localparam [4*SLOTS-1:0] SLOT_COUNTERS = {
        COUNT_RTO_TIMEOUTS,
        COUNT_ORDERS_REFUSED,
        COUNT_ORDERS_FORCED,
        COUNT_ORDERS_ABORTED,
        COUNT_ORDERS_LAUNCHED
    };

    localparam QUEUE_RESULT = 0;
    localparam QUEUE_SEGMENT = 1;
    localparam QUEUE_DROP = 2;
    localparam QUEUE_RTX_SENT = 3;
    localparam QUEUE_RTX_FAST = 4;

    // Register addresses
    localparam [8:0] ADDR_ERROR_STATUS = 9'h080;
    localparam [8:0] ADDR_IRQ_STATUS = 9'h08C;
    localparam [8:0] ADDR_EVENT_SESSIONS_LO = 9'h090;
    localparam [8:0] ADDR_EVENT_SESSIONS_HI = 9'h094;
    localparam [8:0] ADDR_FIELD_DROPS = 9'h0C0;
    localparam [8:0] ADDR_DECISION_DROPS = 9'h0C4;
    localparam [8:0] ADDR_DROP_COUNT = 9'h0C8;
    localparam [8:0] ADDR_DROP_COUNT_LAST = 9'h0F4;
    localparam [3:0] STATUS_EVENTS = 4'd7;
    localparam [3:0] STATUS_LAST_ERROR = 4'd8;

    // Pipeline operations
    localparam [1:0] OP_INCREMENT = 2'd0;
    localparam [1:0] OP_READ = 2'd1;
    localparam [1:0] OP_CLEAR = 2'd2;

    // Decode the host address
    wire [8:0] global_offset = {s_host_addr[8:2], 2'b00};
    wire region_global = s_host_addr[20:9] == 12'd0;
    wire region_status = s_host_addr[20:12] == 9'h010;
    wire region_counter = s_host_addr[20:12] == 9'h020;
    wire [SW-1:0] host_session = s_host_addr[SW+5:6];
    wire [3:0] host_offset = s_host_addr[5:2];
    wire host_counter = region_counter && {28'd0, host_offset} < COUNTS;
    wire [3:0] drop_index = global_offset[5:2] - 4'd2;
    wire host_drop_count = region_global && global_offset >= ADDR_DROP_COUNT &&
        global_offset <= ADDR_DROP_COUNT_LAST;

    // Status, events and global counters
    reg [5:0] error_status_reg;
    reg [5*SESSIONS-1:0] session_events_reg;
    reg [4*SESSIONS-1:0] last_error_reg;
    reg [31:0] field_drops_reg;
    reg [31:0] decision_drops_reg;
    reg [32*DROP_REASONS-1:0] drop_counts_reg;
    reg [SESSIONS-1:0] event_sessions_reg;
    reg error_hit_reg;
    reg irq_reg;
    wire event_hit = |event_sessions_reg;

    // Host access
    reg host_busy_reg;
    reg host_done_reg;
    reg [31:0] host_rdata_reg;
    wire host_accept = s_host_valid && !host_busy_reg && !host_done_reg;

    // Counter pipeline
    reg s1_valid_reg;
    reg [1:0] s1_op_reg;
    reg [ADDR_WIDTH-1:0] s1_addr_reg;
    reg [10:0] s1_amount_reg;
    reg s2_valid_reg;
    reg [1:0] s2_op_reg;
    reg [ADDR_WIDTH-1:0] s2_addr_reg;
    reg [10:0] s2_amount_reg;
    reg [31:0] s2_data_reg;
    reg wr_valid_reg;
    reg [ADDR_WIDTH-1:0] wr_addr_reg;
    reg [31:0] wr_data_reg;
    reg history1_valid_reg;
    reg [ADDR_WIDTH-1:0] history1_addr_reg;
    reg [31:0] history1_data_reg;
    reg history2_valid_reg;
    reg [ADDR_WIDTH-1:0] history2_addr_reg;
    reg [31:0] history2_data_reg;

    // Turn each source event into a counter mask or pending counts
    wire result_forced = result_code >= RESULT_FORCED_DEADLINE &&
        result_code <= RESULT_FORCED_RESET;
    wire result_refused = result_code >= RESULT_REFUSED_STATE &&
        result_code <= RESULT_REFUSED_CREDIT;
    wire result_committed = result_code == RESULT_COMMITTED;
    wire result_aborted = result_code == RESULT_ABORTED;
    reg [COUNTS-1:0] result_mask;
    reg [RESULT_SLOTS-1:0] result_hit;
    reg [COUNTS-1:0] segment_mask;

    always @* begin
        result_mask = {COUNTS{1'b0}};
        result_mask[COUNT_ORDERS_COMMITTED] = 1'b1;
        result_mask[COUNT_BYTES_COMMITTED] = result_length != 9'd0;

        result_hit = {RESULT_SLOTS{1'b0}};
        result_hit[SLOT_LAUNCHED[1:0]] = result_valid && (result_committed || result_aborted);
        result_hit[SLOT_ABORTED[1:0]] = result_valid && result_aborted && !result_order_forced;
        result_hit[SLOT_FORCED[1:0]] = result_valid && result_forced;
        result_hit[SLOT_REFUSED[1:0]] = result_valid && result_refused;

        segment_mask = {COUNTS{1'b0}};
        segment_mask[COUNT_SEGMENTS_RECEIVED] = 1'b1;
        segment_mask[COUNT_DUP_ACKS] = seg_dup;
        segment_mask[COUNT_BYTES_DELIVERED] = seg_delivered != 11'd0;
    end

    wire [COUNTS-1:0] single_one = {{(COUNTS - 1) {1'b0}}, 1'b1};
    wire [COUNTS-1:0] drop_mask = single_one << COUNT_SEGMENTS_DROPPED;
    wire [COUNTS-1:0] rtx_sent_mask = single_one << COUNT_RETRANSMITTED;
    wire [COUNTS-1:0] rtx_fast_mask = single_one << COUNT_FAST_RETRANSMITS;

    wire [QUEUES-1:0] push;
    assign push[QUEUE_RESULT] = result_valid && result_committed;
    assign push[QUEUE_SEGMENT] = seg_valid;
    assign push[QUEUE_DROP] = drop_valid && drop_session_valid;
    assign push[QUEUE_RTX_SENT] = rtx_sent_valid;
    assign push[QUEUE_RTX_FAST] = rtx_fast_valid;
    wire give_up_push = expire_valid && expire_code == EXPIRE_RTX_GIVE_UP;

    wire [QUEUES*QW-1:0] push_data = {
        {11'd1, rtx_fast_mask, rtx_fast_session},
        {11'd1, rtx_sent_mask, rtx_sent_session},
        {11'd1, drop_mask, drop_session},
        {seg_delivered, segment_mask, seg_session},
        {2'd0, result_length, result_mask, result_session}
    };

    // Queue per source
    wire [QUEUES-1:0] queue_ready;
    wire [QUEUES-1:0] pop;
    wire [QUEUES-1:0] head_valid;
    wire [QUEUES*QW-1:0] head_data;

    genvar q;
    generate
        for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
            coa_fifo #(
                .WIDTH(QW),
                .DEPTH(QUEUE_DEPTH)
            ) u_queue (
                .clk    (clk),
                .rst    (rst),
                .s_valid(push[q]),
                .s_ready(queue_ready[q]),
                .s_data (push_data[q*QW+:QW]),
                .m_valid(head_valid[q]),
                .m_ready(pop[q]),
                .m_data (head_data[q*QW+:QW])
            );
        end
    endgenerate

    // Loop indices
    integer t;
    integer k;
    integer m;
    integer n;
    integer p;
    integer r;
    integer w;
    integer d;
    integer e;
    integer j;
    integer a;
    integer b;
    integer c;
    integer s;
    integer u;
    integer v;

    // Hold timer events as one pending bit per session, because the wheel can fire every session
    // in consecutive cycles
    reg [SESSIONS-1:0] rto_pending_reg;
    reg [SESSIONS-1:0] give_up_pending_reg;
    reg host_op_pending_reg;

    // Hold result counts per session, because results of any session can come in every cycle and
    // a refused or aborted order hardly uses the line
    reg [ROW*SESSIONS-1:0] pending_reg;

    // Count the entries held in each queue
    reg [QUEUES*LEVEL_WIDTH-1:0] level_reg;
    reg [QUEUES*LEVEL_WIDTH-1:0] level_next;
    reg [QUEUES*LEVEL_WIDTH-1:0] owed_reg;
    reg [QUEUES-1:0] owed;

    always @* begin
        for (k = 0; k < QUEUES; k = k + 1) begin
            owed[k] = owed_reg[k*LEVEL_WIDTH+:LEVEL_WIDTH] != {LEVEL_WIDTH{1'b0}};
        end
    end

    always @* begin
        for (m = 0; m < QUEUES; m = m + 1) begin
            level_next[m*LEVEL_WIDTH+:LEVEL_WIDTH] = level_reg[m*LEVEL_WIDTH+:LEVEL_WIDTH] +
                {{(LEVEL_WIDTH - 1) {1'b0}}, push[m] && queue_ready[m]} -
                {{(LEVEL_WIDTH - 1) {1'b0}}, pop[m]};
        end
    end

    // Pick the first queue with work and its lowest counter left
    wire [QUEUES-1:0] head_ready = host_op_pending_reg ? head_valid & owed : head_valid;
    reg [QUEUES*COUNTS-1:0] served_reg;
    reg [QUEUES-1:0] pick_queue;
    reg [QW-1:0] pick_head;
    reg [COUNTS-1:0] pick_left;
    reg [COUNTS-1:0] pick_served;
    reg [3:0] pick_index;

    always @* begin
        pick_queue  = {QUEUES{1'b0}};
        pick_head   = {QW{1'b0}};
        pick_served = {COUNTS{1'b0}};
        for (n = QUEUES - 1; n >= 0; n = n - 1) begin
            if (head_ready[n]) begin
                pick_queue  = {{(QUEUES - 1) {1'b0}}, 1'b1} << n;
                pick_head   = head_data[n*QW+:QW];
                pick_served = served_reg[n*COUNTS+:COUNTS];
            end
        end
        pick_left  = pick_head[SW+:COUNTS] & ~pick_served;
        pick_index = 4'd0;
        for (j = COUNTS - 1; j >= 0; j = j - 1) begin
            if (pick_left[j]) begin
                pick_index = j[3:0];
            end
        end
    end

    wire queue_issue = |head_ready;
    wire [COUNTS-1:0] pick_bit = single_one << pick_index;
    wire pick_last = (pick_left & ~pick_bit) == {COUNTS{1'b0}};
    wire pick_bytes = pick_index == COUNT_BYTES_COMMITTED || pick_index == COUNT_BYTES_DELIVERED;
    wire [10:0] pick_amount = pick_bytes ? pick_head[SW+COUNTS+:AMOUNT_WIDTH] : 11'd1;
    assign pop = pick_last ? pick_queue : {QUEUES{1'b0}};

    // Mark the sessions with pending counts
    wire [SESSIONS-1:0] session_one = {{(SESSIONS - 1) {1'b0}}, 1'b1};
    wire [SLOTS-1:0] slot_one = {{(SLOTS - 1) {1'b0}}, 1'b1};
    reg [SESSIONS-1:0] session_waiting;

    always @* begin
        for (s = 0; s < SESSIONS; s = s + 1) begin
            session_waiting[s] = |pending_reg[s*ROW+:ROW] || rto_pending_reg[s] ||
                give_up_pending_reg[s];
        end
    end

    // Visit the next waiting session after the current one, wrapping to the lowest
    reg visit_valid_reg;
    reg [SW-1:0] visit_session_reg;
    reg [2:0] visit_slot_reg;
    reg [SW-1:0] next_session;
    wire [SESSIONS-1:0] visit_bit = session_one << visit_session_reg;
    wire [SESSIONS-1:0] after_visit = session_waiting & ~(visit_bit | (visit_bit - session_one));

    always @* begin
        next_session = {SW{1'b0}};
        for (t = SESSIONS - 1; t >= 0; t = t - 1) begin
            if (session_waiting[t]) begin
                next_session = t[SW-1:0];
            end
        end
        for (t = SESSIONS - 1; t >= 0; t = t - 1) begin
            if (after_visit[t]) begin
                next_session = t[SW-1:0];
            end
        end
    end

    // Flush the lowest pending slot of the visit not passed yet
    wire [ROW-1:0] visit_row = pending_reg[visit_session_reg*ROW+:ROW];
    wire visit_timer_rto = rto_pending_reg[visit_session_reg];
    wire visit_timer_give_up = give_up_pending_reg[visit_session_reg];
    reg [SLOTS-1:0] visit_waiting;
    reg [2:0] flush_slot;

    always @* begin
        for (a = 0; a < RESULT_SLOTS; a = a + 1) begin
            visit_waiting[a] = |visit_row[a*PENDING_WIDTH+:PENDING_WIDTH];
        end
        visit_waiting[SLOT_TIMER] = visit_timer_rto || visit_timer_give_up;
    end

    wire [SLOTS-1:0] visit_passed = (slot_one << visit_slot_reg) - slot_one;
    wire [SLOTS-1:0] visit_left = visit_valid_reg ? visit_waiting & ~visit_passed : {SLOTS{1'b0}};

    always @* begin
        flush_slot = SLOT_LAUNCHED;
        for (b = SLOTS - 1; b >= 0; b = b - 1) begin
            if (visit_left[b]) begin
                flush_slot = b[2:0];
            end
        end
    end

    wire flush_ready = |visit_left;
    wire flush_more = |(visit_left & ~(slot_one << flush_slot));
    wire [PENDING_WIDTH-1:0] visit_timer_amount = {
        {(PENDING_WIDTH - 2) {1'b0}}, {1'b0, visit_timer_rto} + {1'b0, visit_timer_give_up}
    };
    wire [PENDING_WIDTH-1:0] flush_amount = flush_slot == SLOT_TIMER ? visit_timer_amount :
        visit_row[flush_slot*PENDING_WIDTH+:PENDING_WIDTH];
    wire [3:0] flush_counter = SLOT_COUNTERS[flush_slot*4+:4];

    // Find the pending count of the host's counter
    reg host_pended;
    reg [2:0] host_slot;

    always @* begin
        host_pended = 1'b1;
        host_slot   = SLOT_LAUNCHED;
        case (host_offset)
            COUNT_ORDERS_LAUNCHED: host_slot = SLOT_LAUNCHED;
            COUNT_ORDERS_ABORTED: host_slot = SLOT_ABORTED;
            COUNT_ORDERS_FORCED: host_slot = SLOT_FORCED;
            COUNT_ORDERS_REFUSED: host_slot = SLOT_REFUSED;
            COUNT_RTO_TIMEOUTS: host_slot = SLOT_TIMER;
            default: host_pended = 1'b0;
        endcase
    end

    wire [ROW-1:0] host_row = pending_reg[host_session*ROW+:ROW];
    wire [PENDING_WIDTH-1:0] host_timer_amount = {
        {(PENDING_WIDTH - 2) {1'b0}},
        {1'b0, rto_pending_reg[host_session]} + {1'b0, give_up_pending_reg[host_session]}
    };
    wire [PENDING_WIDTH-1:0] host_amount = !host_pended ? {PENDING_WIDTH{1'b0}} :
        host_slot == SLOT_TIMER ? host_timer_amount :
        host_row[host_slot*PENDING_WIDTH+:PENDING_WIDTH];

    // Give the host the slot after the queued increments it waits for, ahead of later ones, and
    // fill the cycles left over with pending counts
    wire host_issue = host_op_pending_reg && owed == {QUEUES{1'b0}};
    wire flush_issue = flush_ready && !queue_issue && !host_issue;
    wire increment_issue = queue_issue || flush_issue;

    // Move on after the last pending slot of the visit
    wire visit_done = !flush_ready || (flush_issue && !flush_more);

    always @(posedge clk) begin
        if (visit_done) begin
            visit_valid_reg   <= |session_waiting;
            visit_session_reg <= next_session;
            visit_slot_reg    <= 3'd0;
        end else if (flush_issue) begin
            visit_slot_reg <= flush_slot + 3'd1;
        end
        if (rst) begin
            visit_valid_reg   <= 1'b0;
            visit_session_reg <= {SW{1'b0}};
            visit_slot_reg    <= 3'd0;
        end
    end

    // Take a pending count into the operation issued for it. A result in the same cycle stays
    // pending, so the operation counts every result up to the cycle before.
    wire take_valid = flush_issue || (host_issue && host_pended);
    wire [SW-1:0] take_session = flush_issue ? visit_session_reg : host_session;
    wire [2:0] take_slot = flush_issue ? flush_slot : host_slot;
    wire take_timer = take_valid && take_slot == SLOT_TIMER;

    // Set and take the pending timer bits
    wire host_snapshot = host_accept && host_counter;
    wire [SESSIONS-1:0] rto_taken = take_timer ? session_one << take_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] give_up_taken = rto_taken;
    wire [SESSIONS-1:0] rto_set = rto_valid ? session_one << rto_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] give_up_set = give_up_push ? session_one << expire_session :
        {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] rto_pending_next = rto_pending_reg & ~rto_taken | rto_set;
    wire [SESSIONS-1:0] give_up_pending_next = give_up_pending_reg & ~give_up_taken | give_up_set;

    always @(posedge clk) begin
        rto_pending_reg <= rto_pending_next;
        give_up_pending_reg <= give_up_pending_next;
        if (rst) begin
            rto_pending_reg <= {SESSIONS{1'b0}};
            give_up_pending_reg <= {SESSIONS{1'b0}};
        end
    end

    // Add each result to its session's pending counts, one adder per slot
    wire [ROW-1:0] result_row = pending_reg[result_session*ROW+:ROW];
    reg  [ROW-1:0] result_row_next;

    always @* begin
        for (c = 0; c < RESULT_SLOTS; c = c + 1) begin
            result_row_next[c*PENDING_WIDTH+:PENDING_WIDTH] =
                result_row[c*PENDING_WIDTH+:PENDING_WIDTH] + {{(PENDING_WIDTH - 1) {1'b0}}, 1'b1};
        end
    end

    always @(posedge clk) begin
        for (u = 0; u < SESSIONS; u = u + 1) begin
            for (v = 0; v < RESULT_SLOTS; v = v + 1) begin
                if (take_valid && take_session == u[SW-1:0] && take_slot == v[2:0]) begin
                    pending_reg[u*ROW+v*PENDING_WIDTH+:PENDING_WIDTH] <= {
                        {(PENDING_WIDTH - 1) {1'b0}}, result_hit[v] && result_session == u[SW-1:0]
                    };
                end else if (result_hit[v] && result_session == u[SW-1:0]) begin
                    pending_reg[u*ROW+v*PENDING_WIDTH+:PENDING_WIDTH] <=
                        result_row_next[v*PENDING_WIDTH+:PENDING_WIDTH];
                end
            end
        end
        if (rst) begin
            pending_reg <= {(ROW * SESSIONS) {1'b0}};
        end
    end

    // Note the queued increments that a host operation waits for. The list is renewed in the first
    // 15 cycles of the wait to take in a burst still arriving, then frozen to bound the wait.
    reg [3:0] host_wait_reg;
    wire host_refresh = host_snapshot ||
        (host_op_pending_reg && !host_issue && host_wait_reg != HOST_WAIT_LIMIT);

    always @(posedge clk) begin
        if (host_snapshot) begin
            host_wait_reg <= 4'd0;
        end else if (host_refresh) begin
            host_wait_reg <= host_wait_reg + 4'd1;
        end
        if (rst) begin
            host_wait_reg <= 4'd0;
        end
    end

    always @(posedge clk) begin
        level_reg <= level_next;
        for (p = 0; p < QUEUES; p = p + 1) begin
            if (pop[p] && owed[p]) begin
                owed_reg[p*LEVEL_WIDTH+:LEVEL_WIDTH] <= owed_reg[p*LEVEL_WIDTH+:LEVEL_WIDTH] -
                    {{(LEVEL_WIDTH - 1) {1'b0}}, 1'b1};
            end
        end
        if (host_refresh) begin
            owed_reg <= level_next;
        end
        if (rst) begin
            level_reg <= {(QUEUES * LEVEL_WIDTH) {1'b0}};
            owed_reg  <= {(QUEUES * LEVEL_WIDTH) {1'b0}};
        end
    end

    // Mark counters served until the head leaves its queue
    always @(posedge clk) begin
        for (r = 0; r < QUEUES; r = r + 1) begin
            if (pick_queue[r]) begin
                served_reg[r*COUNTS+:COUNTS] <= pick_last ? {COUNTS{1'b0}} : pick_served | pick_bit;
            end
        end
        if (rst) begin
            served_reg <= {(QUEUES * COUNTS) {1'b0}};
        end
    end

    wire [1:0] issue_op = increment_issue ? OP_INCREMENT : s_host_write ? OP_CLEAR : OP_READ;
    wire [ADDR_WIDTH-1:0] issue_addr = queue_issue ? {pick_head[SW-1:0], pick_index} :
        flush_issue ? {visit_session_reg, flush_counter} : {host_session, host_offset};
    wire [10:0] issue_amount = queue_issue ? pick_amount : flush_issue ? flush_amount : host_amount;
    wire issue_valid = increment_issue || host_issue;

    wire [31:0] counter_rd_data;

    coa_ram_1r1w #(
        .WIDTH     (32),
        .DEPTH     (SESSIONS * 16),
        .ADDR_WIDTH(ADDR_WIDTH)
    ) u_counters (
        .clk    (clk),
        .wr_en  (wr_valid_reg),
        .wr_addr(wr_addr_reg),
        .wr_data(wr_data_reg),
        .rd_en  (issue_valid),
        .rd_addr(issue_addr),
        .rd_data(counter_rd_data)
    );

    // Forward the three writes that the RAM read missed, newest first
    reg [31:0] counter_base;

    always @* begin
        if (wr_valid_reg && wr_addr_reg == s2_addr_reg) begin
            counter_base = wr_data_reg;
        end else if (history1_valid_reg && history1_addr_reg == s2_addr_reg) begin
            counter_base = history1_data_reg;
        end else if (history2_valid_reg && history2_addr_reg == s2_addr_reg) begin
            counter_base = history2_data_reg;
        end else begin
            counter_base = s2_data_reg;
        end
    end

    wire [31:0] counter_sum = counter_base + {21'd0, s2_amount_reg};

    // Counter pipeline with reset. A read writes back too, with the pending count it took.
    always @(posedge clk) begin
        s1_valid_reg <= issue_valid;
        s2_valid_reg <= s1_valid_reg;
        wr_valid_reg <= s2_valid_reg;
        history1_valid_reg <= wr_valid_reg;
        history2_valid_reg <= history1_valid_reg;
        if (rst) begin
            s1_valid_reg <= 1'b0;
            s2_valid_reg <= 1'b0;
            wr_valid_reg <= 1'b0;
            history1_valid_reg <= 1'b0;
            history2_valid_reg <= 1'b0;
        end
    end

    // Counter pipeline data
    always @(posedge clk) begin
        s1_op_reg <= issue_op;
        s1_addr_reg <= issue_addr;
        s1_amount_reg <= issue_amount;
        s2_op_reg <= s1_op_reg;
        s2_addr_reg <= s1_addr_reg;
        s2_amount_reg <= s1_amount_reg;
        s2_data_reg <= counter_rd_data;
        wr_addr_reg <= s2_addr_reg;
        wr_data_reg <= s2_op_reg == OP_CLEAR ? 32'd0 : counter_sum;
        history1_addr_reg <= wr_addr_reg;
        history1_data_reg <= wr_data_reg;
        history2_addr_reg <= history1_addr_reg;
        history2_data_reg <= history1_data_reg;
    end

    // Answer host access to flops in the next cycle
    wire host_flop_write = host_accept && s_host_write;
    wire host_pipe_done = s2_valid_reg && s2_op_reg != OP_INCREMENT;
    reg [31:0] flop_rdata;
    reg [63:0] event_sessions_wide;

    always @* begin
        event_sessions_wide = 64'd0;
        for (w = 0; w < SESSIONS; w = w + 1) begin
            event_sessions_wide[w] = event_sessions_reg[w];
        end
    end

    always @* begin
        flop_rdata = 32'd0;
        if (region_global) begin
            case (global_offset)
                ADDR_ERROR_STATUS: flop_rdata = {26'd0, error_status_reg};
                ADDR_IRQ_STATUS: flop_rdata = {30'd0, event_hit, error_hit_reg};
                ADDR_EVENT_SESSIONS_LO: flop_rdata = event_sessions_wide[31:0];
                ADDR_EVENT_SESSIONS_HI: flop_rdata = event_sessions_wide[63:32];
                ADDR_FIELD_DROPS: flop_rdata = field_drops_reg;
                ADDR_DECISION_DROPS: flop_rdata = decision_drops_reg;
                default: begin
                    if (host_drop_count) begin
                        flop_rdata = drop_counts_reg[32*drop_index+:32];
                    end
                end
            endcase
        end else if (region_status && host_offset == STATUS_EVENTS) begin
            flop_rdata = {27'd0, session_events_reg[5*host_session+:5]};
        end else if (region_status && host_offset == STATUS_LAST_ERROR) begin
            flop_rdata = {28'd0, last_error_reg[4*host_session+:4]};
        end
    end

    always @(posedge clk) begin
        host_done_reg <= 1'b0;
        if (host_accept && host_counter) begin
            host_busy_reg <= 1'b1;
            host_op_pending_reg <= 1'b1;
        end else if (host_accept) begin
            host_done_reg  <= 1'b1;
            host_rdata_reg <= s_host_write ? 32'd0 : flop_rdata;
        end
        if (host_issue) begin
            host_op_pending_reg <= 1'b0;
        end
        if (host_pipe_done) begin
            host_busy_reg  <= 1'b0;
            host_done_reg  <= 1'b1;
            host_rdata_reg <= s2_op_reg == OP_READ ? counter_sum : 32'd0;
        end
        if (rst) begin
            host_busy_reg <= 1'b0;
            host_done_reg <= 1'b0;
            host_rdata_reg <= 32'd0;
            host_op_pending_reg <= 1'b0;
        end
    end

    // Count global drops, where a clear wins over an increment
    wire clear_field = host_flop_write && region_global && global_offset == ADDR_FIELD_DROPS;
    wire clear_decision = host_flop_write && region_global && global_offset == ADDR_DECISION_DROPS;
    wire drop_counted = drop_valid && drop_reason >= DROP_MAC_ERROR && drop_reason <= DROP_STATE;
    wire [3:0] drop_slot = drop_reason - 4'd1;

    always @(posedge clk) begin
        if (clear_field) begin
            field_drops_reg <= 32'd0;
        end else if (field_drop) begin
            field_drops_reg <= field_drops_reg + 32'd1;
        end
        if (clear_decision) begin
            decision_drops_reg <= 32'd0;
        end else if (decision_drop) begin
            decision_drops_reg <= decision_drops_reg + 32'd1;
        end
        for (d = 0; d < DROP_REASONS; d = d + 1) begin
            if (host_flop_write && host_drop_count && drop_index == d[3:0]) begin
                drop_counts_reg[32*d+:32] <= 32'd0;
            end else if (drop_counted && drop_slot == d[3:0]) begin
                drop_counts_reg[32*d+:32] <= drop_counts_reg[32*d+:32] + 32'd1;
            end
        end
        if (rst) begin
            field_drops_reg <= 32'd0;
            decision_drops_reg <= 32'd0;
            drop_counts_reg <= {(32 * DROP_REASONS) {1'b0}};
        end
    end

    // Set sticky error bits, which win over a clear
    reg [5:0] error_set;

    always @* begin
        error_set = 6'd0;
        error_set[ERROR_RTX_GIVE_UP] = note_valid && note_last_error == LAST_ERROR_RTX_GIVE_UP;
        error_set[ERROR_KEEPALIVE_GIVE_UP] = note_valid && note_last_error == LAST_ERROR_KEEPALIVE;
        error_set[ERROR_RST_RECEIVED] = note_valid && note_last_error == LAST_ERROR_RST;
        error_set[ERROR_FIFO_DROP] = drop_valid && drop_reason == DROP_FIFO_FULL;
        error_set[ERROR_FORCED_ABORT] = result_valid && result_forced;
        error_set[ERROR_STRATEGY_DROP] = field_drop || decision_drop;
    end

    wire clear_errors = host_flop_write && region_global && global_offset == ADDR_ERROR_STATUS;
    wire clear_events = host_flop_write && region_status && host_offset == STATUS_EVENTS;

    always @(posedge clk) begin
        if (clear_errors) begin
            error_status_reg <= (error_status_reg & ~s_host_wdata[5:0]) | error_set;
        end else begin
            error_status_reg <= error_status_reg | error_set;
        end
        if (clear_events) begin
            session_events_reg[5*host_session+:5] <=
                session_events_reg[5*host_session+:5] & ~s_host_wdata[4:0];
        end
        if (note_valid) begin
            session_events_reg[5*note_session+:5] <= note_events | (
                clear_events && host_session == note_session ?
                session_events_reg[5*note_session+:5] & ~s_host_wdata[4:0] :
                session_events_reg[5*note_session+:5]);
            if (note_last_error != LAST_ERROR_NONE) begin
                last_error_reg[4*note_session+:4] <= note_last_error;
            end
        end
        if (rst) begin
            error_status_reg <= 6'd0;
            session_events_reg <= {(5 * SESSIONS) {1'b0}};
            last_error_reg <= {(4 * SESSIONS) {1'b0}};
        end
    end

    // Raise the interrupt two cycles after a status or enable change
    always @(posedge clk) begin
        for (e = 0; e < SESSIONS; e = e + 1) begin
            event_sessions_reg[e] <= |(session_events_reg[5*e+:5] & event_enable);
        end
        error_hit_reg <= |(error_status_reg & error_enable);
        irq_reg <= error_hit_reg || event_hit;
        if (rst) begin
            event_sessions_reg <= {SESSIONS{1'b0}};
            error_hit_reg <= 1'b0;
            irq_reg <= 1'b0;
        end
    end

    assign s_host_done = host_done_reg;
    assign s_host_rdata = host_rdata_reg;
    assign irq = irq_reg;

    // Leave the queue readies to the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_ready = &{1'b0, queue_ready};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule

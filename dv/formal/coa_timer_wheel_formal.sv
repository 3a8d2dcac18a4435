// Timer wheel proof harness

module coa_timer_wheel_formal #(
    parameter SESSION_WIDTH     = 1,
    // Fewest cycles from one microsecond to the next
    parameter TICK_GAP          = 160,
    // Let SND.NXT writes reach the watched session while it is in TIME_WAIT
    parameter SEND_IN_TIME_WAIT = 0
) (
    input wire clk,
    input wire rst,

    input wire [19:0] cfg_rto_min,
    input wire [19:0] cfg_rto_max,
    input wire [19:0] cfg_rto_initial,
    input wire [ 7:0] cfg_retry_limit,
    input wire [15:0] cfg_delack_time,
    input wire [31:0] cfg_keepalive_idle,
    input wire [31:0] cfg_keepalive_interval,
    input wire [ 7:0] cfg_keepalive_count,

    input wire [31:0] st_snd_una,
    input wire [31:0] st_snd_nxt,
    input wire [13:0] st_credit,
    input wire [10:0] st_eff_mss,
    input wire        st_wnd_zero,
    input wire        st_fin_sent,

    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire                     nxt_wr_valid,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire [             31:0] nxt_wr_value,

    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_una_en,
    input wire [             31:0] seg_una,
    input wire                     seg_ack_delay,
    input wire                     seg_ack_full,
    input wire [             31:0] seg_rcv_nxt,
    input wire                     seg_fin,

    input wire                     rtx_sent_valid,
    input wire [SESSION_WIDTH-1:0] rtx_sent_session,
    input wire                     launch_ack_valid,
    input wire [SESSION_WIDTH-1:0] launch_ack_session,
    input wire [             31:0] launch_ack_value,
    input wire                     arb_ack_valid,
    input wire [SESSION_WIDTH-1:0] arb_ack_session,
    input wire [             31:0] arb_ack_value,
    input wire                     rtx_ack_valid,
    input wire [SESSION_WIDTH-1:0] rtx_ack_session,
    input wire [             31:0] rtx_ack_value,

    input wire                     result_valid,
    input wire [              3:0] result_code,
    input wire [SESSION_WIDTH-1:0] result_session
);

    `include "coa_defs.vh"
    `include "coa_timer_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam TIMERS = 2 * SESSIONS;

    // Hold the configuration for the whole run
    reg [15:0] increment_reg;
    reg [15:0] modulus_reg;
    reg [31:0] time_wait_reg;
    always @(posedge clk) begin
        increment_reg <= increment_reg;
        modulus_reg   <= modulus_reg;
        time_wait_reg <= time_wait_reg;
    end
    wire [15:0] cfg_tick_increment = increment_reg;
    wire [15:0] cfg_tick_modulus = modulus_reg;
    wire [31:0] cfg_time_wait = time_wait_reg;

    wire [31:0] time_now;
    wire [SESSION_WIDTH-1:0] st_rd_session;
    wire rto_valid;
    wire [SESSION_WIDTH-1:0] rto_session;
    wire req_valid;
    wire [SESSION_WIDTH-1:0] req_session;
    wire [2:0] req_type;
    wire expire_valid;
    wire [SESSION_WIDTH-1:0] expire_session;
    wire [1:0] expire_code;

    // Keep each session's state as control writes it, for the table read port
    reg [3:0] state_reg[0:SESSIONS-1];
    integer k;
    always @(posedge clk) begin
        if (rst) begin
            for (k = 0; k < SESSIONS; k = k + 1) state_reg[k] <= STATE_CLOSED;
        end else if (state_wr_valid) begin
            state_reg[state_wr_session] <= state_wr_state;
        end
    end
    wire [3:0] st_state = state_reg[st_rd_session];
    wire [3:0] watch_state;

    // Connect by name, so the harness fits every port list of the wheel that keeps these names
    coa_timer_wheel #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) dut (.*);

    // Start in reset
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst);

    // Space the microsecond ticks, which the job cuts free, by at least TICK_GAP cycles
    wire tick = dut.u_tick.tick_reg;
    reg [7:0] gap_reg;
    always @(posedge clk) begin
        if (rst || tick) gap_reg <= 8'd0;
        else if (gap_reg != 8'hFF) gap_reg <= gap_reg + 8'd1;
    end
    always @(*) if (!rst && tick) assume (gap_reg >= TICK_GAP - 1);

    // Count the cycles since reset, because configuration takes 3 cycles to reach the deadlines
    reg [1:0] settle_reg;
    always @(posedge clk) begin
        if (rst) settle_reg <= 2'd0;
        else if (settle_reg != 2'd3) settle_reg <= settle_reg + 2'd1;
    end

    // Space segments as the parser does, and keep the last one
    reg [3:0] seg_gap_reg;
    reg last_fin_reg;
    reg [SESSION_WIDTH-1:0] last_session_reg;
    always @(posedge clk) begin
        if (rst) seg_gap_reg <= 4'd15;
        else if (seg_valid) seg_gap_reg <= 4'd0;
        else if (seg_gap_reg != 4'd15) seg_gap_reg <= seg_gap_reg + 4'd1;
        if (seg_valid) begin
            last_fin_reg     <= seg_fin;
            last_session_reg <= seg_session;
        end
    end

    // Watch the TIME_WAIT timer of one session from the state write that arms it
    reg [SESSION_WIDTH-1:0] watch_reg;
    always @(posedge clk) watch_reg <= watch_reg;

    assign watch_state = state_reg[watch_reg];
    wire arm = state_wr_valid && state_wr_session == watch_reg && state_wr_state == STATE_TIME_WAIT;
    wire fire = expire_valid && expire_session == watch_reg && expire_code == EXPIRE_TIME_WAIT;
    reg armed_reg;
    reg fired_reg;
    reg [31:0] arm_time_reg;
    reg [31:0] deadline_reg;
    wire [31:0] delay = time_wait_reg[31] ? 32'h7FFF_FFFF : time_wait_reg == 32'd0 ? 32'd1 :
        time_wait_reg;

    always @(posedge clk) begin
        if (rst) begin
            armed_reg <= 1'b0;
            fired_reg <= 1'b0;
        end else begin
            if (arm && !armed_reg) begin
                armed_reg    <= 1'b1;
                arm_time_reg <= time_now;
                deadline_reg <= time_now + delay;
            end
            if (armed_reg && fire) fired_reg <= 1'b1;
        end
    end
    wire waiting = armed_reg && !fired_reg;

    // Keep the inputs to the contract
    // The watched timer is not set again until it fires. In TIME_WAIT control writes only TIME_WAIT or
    // CLOSED, open stops the timer and a FIN restarts it, so none of these reaches the session. A FIN up
    // to the arm, such as the one that moves the session to TIME_WAIT, is free.
    wire seg_watch = seg_valid && seg_session == watch_reg;
    wire fin_recent = seg_gap_reg != 4'd15 && last_fin_reg && last_session_reg == watch_reg;
    wire set_again = (state_wr_valid && state_wr_session == watch_reg) ||
        (init_valid && init_session == watch_reg) || (seg_watch && seg_fin);
    wire send_watch = nxt_wr_valid && nxt_wr_session == watch_reg;
    always @(*) begin
        assume (!seg_valid || seg_gap_reg == 4'd15);
        assume (!state_wr_valid || state_wr_state <= STATE_LAST_ACK);
        if (settle_reg != 2'd3) assume (!arm);
        if (!rst && arm && !armed_reg) assume (!(init_valid && init_session == watch_reg));
        if (!rst && waiting) begin
            assume (!set_again);
            if (SEND_IN_TIME_WAIT == 0) assume (!send_watch);
        end
    end

    // Fire no earlier than the deadline, and at most 2 us after it
    wire [31:0] late = time_now - deadline_reg;
    not_early :
    assert property (@(posedge clk) rst || !waiting || !fire || !late[31]);
    not_late :
    assert property (@(posedge clk) rst || !waiting || late[31] || late <= 32'd2);

    // Reach an expiry of the watched timer
    cover_fire :
    cover property (@(posedge clk) !rst && waiting && fire);

    // Lemmas for the induction

    // Tick settings as used
    lemma_delay :
    assert property (@(posedge clk) rst || settle_reg == 2'd0 || dut.u_tick.time_wait_delay_reg == delay);
    lemma_deadline_ready :
    assert property (@(posedge clk) rst || settle_reg != 2'd3 ||
        dut.u_tick.time_wait_deadline_reg == time_now + delay);

    // Segments: the estimator runs each one 9 cycles, then it takes a pipeline item
    wire [7:0] steps = dut.u_rtt.step_reg;
    lemma_steps :
    assert property (@(posedge clk) rst || steps == (seg_gap_reg < 4'd8 ? 8'd1 << seg_gap_reg : 8'd0));
    lemma_done_gap :
    assert property (@(posedge clk) rst || !dut.u_rtt.done_valid_reg || seg_gap_reg == 4'd8);
    lemma_rtt_session :
    assert property (@(posedge clk) rst || seg_gap_reg == 4'd15 ||
        dut.u_rtt.session_reg == last_session_reg);
    lemma_done_session :
    assert property (@(posedge clk) rst || seg_gap_reg != 4'd8 ||
        dut.u_rtt.done_session_reg == last_session_reg);
    lemma_seg_flags :
    assert property (@(posedge clk) rst || seg_gap_reg == 4'd15 ||
        dut.u_expiry.seg_session_reg == last_session_reg);

    // Pipeline items
    wire one_valid = dut.u_expiry.one_valid_reg;
    wire [1:0] one_kind = dut.u_expiry.one_kind_reg;
    wire [SESSION_WIDTH-1:0] one_session = dut.u_expiry.one_session_reg;
    wire two_valid = dut.u_expiry.two_valid_reg;
    wire [1:0] two_kind = dut.u_expiry.two_kind_reg;
    wire [SESSION_WIDTH-1:0] two_session = dut.u_expiry.two_session_reg;
    wire three_valid = dut.u_expiry.three_valid_reg;
    wire [1:0] three_kind = dut.u_expiry.three_kind_reg;
    wire [SESSION_WIDTH-1:0] three_session = dut.u_expiry.three_session_reg;

    lemma_kinds :
    assert property (@(posedge clk) rst || ((!one_valid || one_kind != 2'd3) &&
        (!two_valid || two_kind != 2'd3) && (!three_valid || three_kind != 2'd3)));
    lemma_read_session :
    assert property (@(posedge clk) rst || !one_valid || dut.u_expiry.st_rd_session_reg == one_session);
    lemma_one_segment :
    assert property (@(posedge clk) rst || !one_valid || one_kind != KIND_SEGMENT ||
        (seg_gap_reg == 4'd9 && one_session == last_session_reg));
    lemma_two_segment :
    assert property (@(posedge clk) rst || !two_valid || two_kind != KIND_SEGMENT ||
        (seg_gap_reg == 4'd10 && two_session == last_session_reg));
    lemma_three_segment :
    assert property (@(posedge clk) rst || !three_valid || three_kind != KIND_SEGMENT ||
        (seg_gap_reg == 4'd11 && three_session == last_session_reg));

    // Visits: one slot per microsecond, started in the cycle TIME_NOW moves, each done within
    // TIMERS + 1 cycles plus one for a segment
    wire [TIMERS-1:0] visit = dut.u_slots.visit_reg;
    wire [31:0] visited = dut.u_slots.visited_reg;
    wire visit_empty = visit == {TIMERS{1'b0}};
    reg [7:0] visit_count;
    integer b;
    always @(*) begin
        visit_count = 8'd0;
        for (b = 0; b < TIMERS; b = b + 1) visit_count = visit_count + {7'd0, visit[b]};
    end
    wire held_in_visit = seg_gap_reg >= 4'd9 && {4'd0, seg_gap_reg} <= gap_reg + 8'd7;

    lemma_visit_slot :
    assert property (@(posedge clk) rst || dut.u_slots.visit_slot_reg == visited[4:0]);
    lemma_visit_behind :
    assert property (@(posedge clk) rst || visited == time_now ||
        (visited + 32'd1 == time_now && gap_reg == 8'd0 && visit_empty));
    lemma_tick_visit :
    assert property (@(posedge clk) rst || settle_reg != 2'd3 || gap_reg != 8'd0 ||
        visited + 32'd1 == time_now);
    lemma_visit_short :
    assert property (@(posedge clk) rst || visit_empty ||
        (visited == time_now && gap_reg != 8'd0 &&
         visit_count + gap_reg <= TIMERS + 1 + (held_in_visit ? 1 : 0)));
    lemma_one_visit :
    assert property (@(posedge clk) rst || !one_valid || one_kind == KIND_SEGMENT ||
        (visited == time_now && gap_reg >= 8'd2 && gap_reg <= TIMERS + 2));
    lemma_two_visit :
    assert property (@(posedge clk) rst || !two_valid || two_kind == KIND_SEGMENT ||
        (visited == time_now && gap_reg >= 8'd3 && gap_reg <= TIMERS + 3));
    lemma_three_visit :
    assert property (@(posedge clk) rst || !three_valid || three_kind == KIND_SEGMENT ||
        (visited == time_now && gap_reg >= 8'd4 && gap_reg <= TIMERS + 4));

    // The watched timer: its use and deadline, its slot bit and its items
    wire [SESSION_WIDTH:0] watch_index = {1'b0, watch_reg};
    wire [2:0] mode_of[0:SESSIONS-1];
    wire [31:0] deadline_of[0:SESSIONS-1];
    wire [31:0] watch_bits;
    genvar g;
    generate
        for (g = 0; g < SESSIONS; g = g + 1) begin : g_session
            assign mode_of[g] = dut.u_state.g_session[g].mode_reg;
            assign deadline_of[g] = dut.u_state.g_session[g].deadline_reg;
        end
        for (g = 0; g < 32; g = g + 1) begin : g_slot
            assign watch_bits[g] = dut.u_slots.g_slot[g].bits_reg[watch_index];
        end
    endgenerate
    // A FIN up to the arm restarts the timer from its own pipeline item, up to 1 us later
    wire [31:0] current = deadline_of[watch_reg];
    wire [31:0] current_late = time_now - current;
    wire [4:0] watch_slot = current[4:0];
    wire watch_bit = watch_bits[watch_slot];

    wire one_watch = one_valid && one_kind == KIND_TX && one_session == watch_reg;
    wire two_watch = two_valid && two_kind == KIND_TX && two_session == watch_reg &&
        !dut.u_expiry.two_kill_reg;
    wire three_watch = three_valid && three_kind == KIND_TX && three_session == watch_reg &&
        !dut.u_expiry.three_kill_reg;
    wire two_read = dut.u_expiry.two_mode_reg == MODE_TIME_WAIT &&
        dut.u_expiry.two_deadline_reg == current && dut.u_expiry.two_state_reg == STATE_TIME_WAIT;
    wire three_expires = dut.u_expiry.three_expire_out_reg &&
        dut.u_expiry.three_expire_code_reg == EXPIRE_TIME_WAIT;
    wire three_kept = dut.u_expiry.three_keep_reg && dut.u_expiry.three_keep_slot_reg == watch_slot;
    wire two_segment_watch = two_valid && two_kind == KIND_SEGMENT && two_session == watch_reg &&
        !dut.u_expiry.two_kill_reg;
    wire three_segment_watch = three_valid && three_kind == KIND_SEGMENT && three_session == watch_reg &&
        !dut.u_expiry.three_kill_reg;

    lemma_state :
    assert property (@(posedge clk) rst || !waiting || watch_state == STATE_TIME_WAIT);
    lemma_timer :
    assert property (@(posedge clk) rst || !waiting || fire ||
        (mode_of[watch_reg] == MODE_TIME_WAIT &&
         (current == deadline_reg || current == deadline_reg + 32'd1)));
    lemma_fin_window :
    assert property (@(posedge clk) rst || !waiting || !fin_recent || time_now == arm_time_reg ||
        (time_now == arm_time_reg + 32'd1 && gap_reg <= {4'd0, seg_gap_reg}));
    lemma_deadline :
    assert property (@(posedge clk) rst || !armed_reg || deadline_reg == arm_time_reg + delay);
    lemma_two_item :
    assert property (@(posedge clk) rst || !waiting || fire || !two_watch || two_read);
    lemma_settled :
    assert property (@(posedge clk) rst || !armed_reg || settle_reg == 2'd3);
    lemma_only_tx_expires :
    assert property (@(posedge clk) rst || !three_valid || three_kind == KIND_TX ||
        !dut.u_expiry.three_expire_out_reg);
    lemma_ack_item :
    assert property (@(posedge clk) rst || !three_valid || three_kind != KIND_ACK ||
        !dut.u_expiry.three_tx_write_reg);
    lemma_three_item :
    assert property (@(posedge clk) rst || !waiting || fire || !three_watch ||
        (dut.u_expiry.three_mode_before_reg == MODE_TIME_WAIT &&
         ((three_kept && !dut.u_expiry.three_tx_write_reg && !dut.u_expiry.three_expire_out_reg) ||
          (three_expires && !dut.u_expiry.three_keep_reg && current_late == 32'd0))));
    lemma_two_segment_quiet :
    assert property (@(posedge clk) rst || !waiting || fire || !two_segment_watch ||
        (dut.u_expiry.two_mode_reg == MODE_TIME_WAIT && dut.u_expiry.two_state_reg == STATE_TIME_WAIT));
    lemma_three_segment_quiet :
    assert property (@(posedge clk) rst || !waiting || fire || !three_segment_watch ||
        (!dut.u_expiry.three_nxt_seen_reg && dut.u_expiry.three_mode_before_reg == MODE_TIME_WAIT &&
         (!dut.u_expiry.three_tx_write_reg || (last_fin_reg && dut.u_expiry.three_mode_reg == MODE_TIME_WAIT &&
          dut.u_expiry.three_delay_reg == delay))));
    lemma_fire_due :
    assert property (@(posedge clk) rst || !waiting || !fire || late == 32'd0 || late == 32'd1);

    // Where the watched timer is: in its slot, or taken by the visit of its slot
    lemma_token :
    assert property (@(posedge clk) rst || !waiting || fire || watch_bit ||
        (dut.u_slots.visit_slot_reg == watch_slot &&
         (one_watch || (two_watch && two_read) || (three_watch && (three_kept || three_expires)))));

    // Before the deadline, or in its microsecond and handed on by its visit
    lemma_ahead :
    assert property (@(posedge clk) rst || !waiting || fire || current_late == 32'd0 ||
        (current_late[31] && current - time_now <= delay));
    lemma_due_slot :
    assert property (@(posedge clk) rst || !waiting || fire || current_late != 32'd0 ||
        gap_reg != 8'd0 || watch_bit);
    lemma_due_visit :
    assert property (@(posedge clk) rst || !waiting || fire || current_late != 32'd0 || gap_reg == 8'd0 ||
        (visited == time_now && (visit[watch_index] || one_watch || (two_watch && two_read) ||
         (three_watch && three_expires))));

endmodule

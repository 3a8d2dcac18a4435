// Coari-TOE launch checker

module coa_launch_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                     clk,
    input wire                     rst,
    input wire [             31:0] m_order_tdata,
    input wire [              3:0] m_order_tkeep,
    input wire                     m_order_tvalid,
    input wire                     m_order_tready,
    input wire                     m_order_tlast,
    input wire                     m_order_tuser,
    input wire [              1:0] slot_valid_reg,
    input wire [              1:0] slot_decided_reg,
    input wire [              1:0] slot_loaded_reg,
    input wire                     head_reg,
    input wire                     out_slot_reg,
    input wire [              3:0] push_valid,
    input wire [             15:0] push_code,
    input wire                     nxt_wr_valid,
    input wire                     nxt_wr_fin,
    input wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input wire                     ack_sent_valid,
    input wire [SESSION_WIDTH-1:0] ack_sent_session,
    input wire                     stage1_valid,
    input wire                     stage1_held,
    input wire                     check_refuse,
    input wire [              3:0] refuse_code,
    input wire                     fifo_overflow,
    input wire                     result_overflow,

    // Ports for the proof properties
    input wire                     s_trig_valid,
    input wire                     s_trig_ready,
    input wire [SESSION_WIDTH-1:0] s_trig_session,
    input wire                     s_decision_commit,
    input wire                     s_decision_abort,
    input wire                     alloc_slot,
    input wire [             31:0] nxt_wr_value
);

    `include "coa_defs.vh"

    // Hold a stalled beat
    property p_stable;
        @(posedge clk) disable iff (rst)
        m_order_tvalid && !m_order_tready |=> m_order_tvalid &&
            $stable(
            m_order_tdata
        ) && $stable(
            m_order_tkeep
        ) && $stable(
            m_order_tlast
        ) && $stable(
            m_order_tuser
        );
    endproperty
    a_stable :
    assert property (p_stable);

    // Keep tvalid high inside a frame
    property p_no_gap;
        @(posedge clk) disable iff (rst) m_order_tvalid && !m_order_tlast |=> m_order_tvalid;
    endproperty
    a_no_gap :
    assert property (p_no_gap);

    // Set tuser on the last beat only
    property p_user_last;
        @(posedge clk) disable iff (rst) m_order_tvalid && m_order_tuser |-> m_order_tlast;
    endproperty
    a_user_last :
    assert property (p_user_last);

    // Allow only full beats before the last
    property p_keep_full;
        @(posedge clk) disable iff (rst) m_order_tvalid && !m_order_tlast |-> m_order_tkeep == 4'hF;
    endproperty
    a_keep_full :
    assert property (p_keep_full);

    // Keep at most one order open
    property p_one_open;
        @(posedge clk) disable iff (rst) !(&(slot_valid_reg & ~slot_decided_reg));
    endproperty
    a_one_open :
    assert property (p_one_open);

    // Never lose a result or a word
    property p_result_room;
        @(posedge clk) disable iff (rst) !result_overflow;
    endproperty
    a_result_room :
    assert property (p_result_room);

    property p_fifo_room;
        @(posedge clk) disable iff (rst) !fifo_overflow;
    endproperty
    a_fifo_room :
    assert property (p_fifo_room);

    // Never advance SND.NXT for a poisoned frame
    property p_no_advance_on_error;
        @(posedge clk) disable iff (rst)
        m_order_tvalid && m_order_tready && m_order_tlast && m_order_tuser |->
            !(nxt_wr_valid && !nxt_wr_fin);
    endproperty
    a_no_advance_on_error :
    assert property (p_no_advance_on_error);

    // Report the acknowledgment in the cycle after every order end, and only then
    // The look-back takes no write from a cycle in reset, because the pulse is cleared there.
    property p_ack_with_order_end;
        @(posedge clk) disable iff (rst)
        ack_sent_valid == $past(!rst && nxt_wr_valid && !nxt_wr_fin);
    endproperty
    a_ack_with_order_end :
    assert property (p_ack_with_order_end);

    property p_ack_session;
        @(posedge clk) disable iff (rst) ack_sent_valid |-> ack_sent_session == $past(nxt_wr_session);
    endproperty
    a_ack_session :
    assert property (p_ack_session);

    // Note how each slot's last frame left
    reg [1:0] clean_end_reg;
    always @(posedge clk) begin
        if (rst) begin
            clean_end_reg <= 2'b00;
        end else if (m_order_tvalid && m_order_tready && m_order_tlast) begin
            clean_end_reg[out_slot_reg] <= !m_order_tuser;
        end
    end

    // Spare an order whose last beat was loaded before the reset
    wire older = head_reg;
    wire newer = ~head_reg;
    wire older_forced_reset = push_valid[0] && push_code[3:0] == RESULT_FORCED_RESET;
    wire newer_forced_reset = push_valid[2] && push_code[11:8] == RESULT_FORCED_RESET;

    property p_reset_spares_loaded;
        @(posedge clk) disable iff (rst)
        !(older_forced_reset && slot_loaded_reg[older]) &&
            !(newer_forced_reset && slot_loaded_reg[newer]);
    endproperty
    a_reset_spares_loaded :
    assert property (p_reset_spares_loaded);

    // Report ABORTED exactly for a frame that left with tuser
    wire older_end = push_valid[1] && (push_code[7:4] == RESULT_COMMITTED ||
        push_code[7:4] == RESULT_ABORTED);
    wire newer_end = push_valid[3] && (push_code[15:12] == RESULT_COMMITTED ||
        push_code[15:12] == RESULT_ABORTED);

    property p_end_matches_frame;
        @(posedge clk) disable iff (rst)
        (!older_end || (push_code[7:4] == RESULT_COMMITTED) == clean_end_reg[older]) &&
            (!newer_end || (push_code[15:12] == RESULT_COMMITTED) == clean_end_reg[newer]);
    endproperty
    a_end_matches_frame :
    assert property (p_end_matches_frame);

    // Refuse a trigger that saw a held template in cycle 1
    property p_held_refused;
        @(posedge clk) disable iff (rst)
        stage1_valid && stage1_held |=> check_refuse && refuse_code <= RESULT_REFUSED_TEMPLATE;
    endproperty
    a_held_refused :
    assert property (p_held_refused);

    // Concurrent forms of the proof properties

    // Follow every accepted order by its slot, taking the first decision after its handshake
    wire formal_fire = s_trig_valid && s_trig_ready;
    wire formal_decision = s_decision_commit || s_decision_abort;
    wire formal_transfer = m_order_tvalid && m_order_tready;
    wire formal_last = formal_transfer && m_order_tlast;
    reg formal_current_reg;
    reg [1:0] formal_decided_reg;
    reg [1:0] formal_abort_reg;
    reg [SESSION_WIDTH-1:0] formal_session_reg[0:1];
    reg [10:0] formal_bytes_reg[0:1];
    reg [15:0] formal_seq_high_reg[0:1];
    reg [15:0] formal_seq_low_reg[0:1];

    wire [2:0] formal_keep_bytes = {2'd0, m_order_tkeep[0]} + {2'd0, m_order_tkeep[1]} +
        {2'd0, m_order_tkeep[2]} + {2'd0, m_order_tkeep[3]};
    wire [10:0] formal_bytes_now = formal_bytes_reg[out_slot_reg] + {8'd0, formal_keep_bytes};
    wire [8:0] formal_beat = formal_bytes_reg[out_slot_reg][10:2];
    wire formal_decided_now = formal_decided_reg[out_slot_reg] ||
        (formal_decision && !formal_fire && formal_current_reg == out_slot_reg);
    wire formal_abort_now = formal_decided_reg[out_slot_reg] ? formal_abort_reg[out_slot_reg] :
        s_decision_abort;

    always @(posedge clk) begin
        if (rst) begin
            formal_decided_reg <= 2'b11;
        end else begin
            if (formal_fire) begin
                formal_current_reg <= alloc_slot;
                formal_decided_reg[alloc_slot] <= formal_decision;
                formal_abort_reg[alloc_slot] <= s_decision_abort;
                formal_session_reg[alloc_slot] <= s_trig_session;
                formal_bytes_reg[alloc_slot] <= 11'd0;
            end else if (formal_decision && !formal_decided_reg[formal_current_reg]) begin
                formal_decided_reg[formal_current_reg] <= 1'b1;
                formal_abort_reg[formal_current_reg] <= s_decision_abort;
            end
            if (formal_transfer) begin
                formal_bytes_reg[out_slot_reg] <= formal_bytes_now;
                if (formal_beat == BEAT_SEQ_HIGH) begin
                    formal_seq_high_reg[out_slot_reg] <= {m_order_tdata[23:16], m_order_tdata[31:24]};
                end
                if (formal_beat == BEAT_SEQ_LOW) begin
                    formal_seq_low_reg[out_slot_reg] <= {m_order_tdata[7:0], m_order_tdata[15:8]};
                end
            end
        end
    end

    // Advance SND.NXT exactly in the last transfer of a frame without tuser
    write_at_clean_end :
    assert property (@(posedge clk) disable iff (rst)
        nxt_wr_valid && !nxt_wr_fin |-> formal_last && !m_order_tuser);
    clean_end_writes :
    assert property (@(posedge clk) disable iff (rst)
        formal_last && !m_order_tuser |-> nxt_wr_valid && !nxt_wr_fin);

    // End an aborted order's frame with tuser, and send a frame without tuser only when committed
    aborted_frame_flagged :
    assert property (@(posedge clk) disable iff (rst)
        formal_last && formal_decided_now && formal_abort_now |-> m_order_tuser);
    clean_frame_committed :
    assert property (@(posedge clk) disable iff (rst)
        formal_last && !m_order_tuser |-> formal_decided_now && !formal_abort_now);

    // Advance SND.NXT of the order's session to its sequence number plus its message length
    wire [SESSION_WIDTH-1:0] formal_out_session = formal_session_reg[out_slot_reg];
    wire [31:0] formal_out_seq = {formal_seq_high_reg[out_slot_reg], formal_seq_low_reg[out_slot_reg]};
    wire [31:0] formal_end_value = formal_out_seq + {21'd0, formal_bytes_now} - HEADER_BYTES;
    advance_by_length :
    assert property (@(posedge clk) disable iff (rst)
        formal_last && !m_order_tuser |-> nxt_wr_session == formal_out_session &&
        nxt_wr_value == formal_end_value);

    // Note the last three cycles of each trigger
    // The history restarts with rst, so the checks hold from the first cycle after a short reset.
    reg [1:0] formal_trigger_age_reg;
    reg [2:0] formal_undecided_age_reg;
    reg formal_refusal_reg;
    always @(posedge clk) begin
        if (rst) begin
            formal_trigger_age_reg   <= 2'b00;
            formal_undecided_age_reg <= 3'b000;
            formal_refusal_reg       <= 1'b0;
        end else begin
            formal_trigger_age_reg <= {formal_trigger_age_reg[0], formal_fire};
            formal_undecided_age_reg <= {formal_undecided_age_reg[1:0] & {2{!formal_decision}},
                                         formal_fire && !formal_decision};
            formal_refusal_reg <= check_refuse;
        end
    end

    // Hold the trigger ready low in cycles 1 and 2 of every trigger
    ready_low_after_trigger :
    assert property (@(posedge clk) disable iff (rst)
        formal_trigger_age_reg != 2'b00 |-> !s_trig_ready);

    // Raise it in cycle 3 of an order undecided through cycle 2 exactly when the order was refused
    ready_tells_refusal :
    assert property (@(posedge clk) disable iff (rst)
        formal_undecided_age_reg[2] |-> s_trig_ready == formal_refusal_reg);

endmodule

bind coa_launch coa_launch_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_launch_checker (
    .clk              (clk),
    .rst              (rst),
    .m_order_tdata    (m_order_tdata),
    .m_order_tkeep    (m_order_tkeep),
    .m_order_tvalid   (m_order_tvalid),
    .m_order_tready   (m_order_tready),
    .m_order_tlast    (m_order_tlast),
    .m_order_tuser    (m_order_tuser),
    .slot_valid_reg   (slot_valid_reg),
    .slot_decided_reg (slot_decided_reg),
    .slot_loaded_reg  (slot_loaded_reg),
    .head_reg         (head_reg),
    .out_slot_reg     (out_slot_reg),
    .push_valid       (push_valid),
    .push_code        (push_code),
    .nxt_wr_valid     (nxt_wr_valid),
    .nxt_wr_fin       (nxt_wr_fin),
    .nxt_wr_session   (nxt_wr_session),
    .ack_sent_valid   (ack_sent_valid),
    .ack_sent_session (ack_sent_session),
    .stage1_valid     (stage1_valid_reg),
    .stage1_held      (stage1_held),
    .check_refuse     (check_refuse),
    .refuse_code      (refuse_code),
    .fifo_overflow    (fifo_overflow),
    .result_overflow  (result_overflow),
    .s_trig_valid     (s_trig_valid),
    .s_trig_ready     (s_trig_ready),
    .s_trig_session   (s_trig_session),
    .s_decision_commit(s_decision_commit),
    .s_decision_abort (s_decision_abort),
    .alloc_slot       (alloc_slot),
    .nxt_wr_value     (nxt_wr_value)
);

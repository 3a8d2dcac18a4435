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
    input wire                     result_overflow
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
        m_order_tvalid && m_order_tready && m_order_tlast && m_order_tuser |=>
            !(nxt_wr_valid && !nxt_wr_fin);
    endproperty
    a_no_advance_on_error :
    assert property (p_no_advance_on_error);

    // Report the acknowledgment with every order end, and only then
    property p_ack_with_order_end;
        @(posedge clk) disable iff (rst) ack_sent_valid == (nxt_wr_valid && !nxt_wr_fin);
    endproperty
    a_ack_with_order_end :
    assert property (p_ack_with_order_end);

    property p_ack_session;
        @(posedge clk) disable iff (rst) ack_sent_valid |-> ack_sent_session == nxt_wr_session;
    endproperty
    a_ack_session :
    assert property (p_ack_session);

    // Refuse a trigger that saw a held template in cycle 1
    property p_held_refused;
        @(posedge clk) disable iff (rst)
        stage1_valid && stage1_held |=> check_refuse && refuse_code <= RESULT_REFUSED_TEMPLATE;
    endproperty
    a_held_refused :
    assert property (p_held_refused);

endmodule

bind coa_launch coa_launch_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_launch_checker (
    .clk             (clk),
    .rst             (rst),
    .m_order_tdata   (m_order_tdata),
    .m_order_tkeep   (m_order_tkeep),
    .m_order_tvalid  (m_order_tvalid),
    .m_order_tready  (m_order_tready),
    .m_order_tlast   (m_order_tlast),
    .m_order_tuser   (m_order_tuser),
    .slot_valid_reg  (slot_valid_reg),
    .slot_decided_reg(slot_decided_reg),
    .nxt_wr_valid    (nxt_wr_valid),
    .nxt_wr_fin      (nxt_wr_fin),
    .nxt_wr_session  (nxt_wr_session),
    .ack_sent_valid  (ack_sent_valid),
    .ack_sent_session(ack_sent_session),
    .stage1_valid    (stage1_valid_reg),
    .stage1_held     (stage1_held),
    .check_refuse    (check_refuse),
    .refuse_code     (refuse_code),
    .fifo_overflow   (fifo_overflow),
    .result_overflow (result_overflow)
);

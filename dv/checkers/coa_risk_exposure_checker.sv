// Risk exposure store checker

module coa_risk_exposure_checker #(
    parameter SESSION_WIDTH    = 6,
    parameter INSTRUMENT_WIDTH = 8,
    // Cycles an undo may wait, and cycles from a host handshake to its answer outside the clear
    parameter UNDO_WAIT_LIMIT  = 8,
    parameter HOST_WAIT_LIMIT  = 18
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        base_valid,
    input wire                        s_commit_add_valid,
    input wire [   SESSION_WIDTH-1:0] s_commit_add_session,
    input wire                        s_undo_valid,
    input wire [INSTRUMENT_WIDTH-1:0] s_undo_instrument,
    input wire                        s_undo_side,
    input wire [   SESSION_WIDTH-1:0] s_undo_session,
    input wire                        m_take_valid,
    input wire [   SESSION_WIDTH-1:0] m_take_session,
    input wire                        m_give_valid,
    input wire [   SESSION_WIDTH-1:0] m_give_session,
    input wire                        clearing,
    input wire                        s_host_valid,
    input wire                        s_host_ready,
    input wire                        m_host_done,
    input wire                        take_adjust,
    input wire                        request_adjust,
    input wire                        undo_push,
    input wire [                 2:0] undo_count_reg,
    input wire [INSTRUMENT_WIDTH-1:0] undo_instrument,
    input wire                        undo_side
);

    localparam UNDO_DEPTH = 4;
    localparam SHADOW_DEPTH = 8;
    localparam KEY_WIDTH = INSTRUMENT_WIDTH + 1 + SESSION_WIDTH;

    // Count cycles for the wait stamps
    reg [31:0] now_reg;

    always @(posedge clk) begin
        if (rst) now_reg <= '0;
        else now_reg <= now_reg + 1;
    end

    // Commit adds are taken in their own cycle
    commit_taken_at_once :
    assert property (@(posedge clk) disable iff (rst)
        s_commit_add_valid |-> m_take_valid && m_take_session == s_commit_add_session);
    take_only_for_commit :
    assert property (@(posedge clk) disable iff (rst) m_take_valid |-> s_commit_add_valid);
    commit_not_in_cycle_one :
    assert property (@(posedge clk) disable iff (rst) !(s_commit_add_valid && base_valid));
    commit_not_while_clearing :
    assert property (@(posedge clk) disable iff (rst) !(s_commit_add_valid && clearing));

    // Cycle 1 of an order and the clear take nothing
    no_update_in_cycle_one :
    assert property (@(posedge clk) disable iff (rst)
        base_valid |-> !m_take_valid && !m_give_valid && !take_adjust);
    no_update_while_clearing :
    assert property (@(posedge clk) disable iff (rst)
        clearing |-> !m_take_valid && !m_give_valid && !take_adjust);
    one_update_per_cycle :
    assert property (@(posedge clk) disable iff (rst)
        $onehot0({m_take_valid, m_give_valid, take_adjust}));

    // Shadow queue of waiting undos, the arriving one included
    reg [KEY_WIDTH-1:0] shadow_key_reg[0:SHADOW_DEPTH-1];
    reg [31:0] shadow_stamp_reg[0:SHADOW_DEPTH-1];
    reg [2:0] shadow_head_reg;
    reg [2:0] shadow_tail_reg;
    reg [3:0] shadow_count_reg;

    wire [KEY_WIDTH-1:0] undo_key = {s_undo_instrument, s_undo_side, s_undo_session};
    wire shadow_held = shadow_count_reg != 0;
    wire [KEY_WIDTH-1:0] oldest_key = shadow_held ? shadow_key_reg[shadow_head_reg] : undo_key;
    wire [31:0] oldest_stamp = shadow_held ? shadow_stamp_reg[shadow_head_reg] : now_reg;
    wire shadow_push = s_undo_valid && (shadow_held || !m_give_valid);
    wire shadow_pop = m_give_valid && shadow_held;

    always @(posedge clk) begin
        if (rst) begin
            shadow_head_reg  <= '0;
            shadow_tail_reg  <= '0;
            shadow_count_reg <= '0;
        end else begin
            if (shadow_push) begin
                shadow_key_reg[shadow_tail_reg] <= undo_key;
                shadow_stamp_reg[shadow_tail_reg] <= now_reg;
                shadow_tail_reg <= shadow_tail_reg + 1'b1;
            end
            if (shadow_pop) shadow_head_reg <= shadow_head_reg + 1'b1;
            shadow_count_reg <= shadow_count_reg + 4'(shadow_push) - 4'(shadow_pop);
        end
    end

    // Give each undo once, oldest first, within the bound
    give_only_when_waiting :
    assert property (@(posedge clk) disable iff (rst)
        m_give_valid |-> shadow_held || s_undo_valid);
    give_oldest_first :
    assert property (@(posedge clk) disable iff (rst)
        m_give_valid |-> {undo_instrument, undo_side, m_give_session} == oldest_key);
    undo_wait_bounded :
    assert property (@(posedge clk) disable iff (rst)
        shadow_held && !clearing |-> now_reg - oldest_stamp <= UNDO_WAIT_LIMIT);
    undo_queue_matches :
    assert property (@(posedge clk) disable iff (rst)
        {1'b0, undo_count_reg} == shadow_count_reg);
    undo_queue_no_overflow :
    assert property (@(posedge clk) disable iff (rst)
        !(undo_push && undo_count_reg == 3'(UNDO_DEPTH)));

    // Host request outstanding from its handshake until its answer
    reg host_open_reg;
    reg adjust_open_reg;
    reg [31:0] host_wait_reg;
    wire host_handshake = s_host_valid && s_host_ready;

    always @(posedge clk) begin
        if (rst) begin
            host_open_reg <= 1'b0;
            adjust_open_reg <= 1'b0;
            host_wait_reg <= '0;
        end else begin
            if (host_handshake) begin
                host_open_reg <= 1'b1;
                adjust_open_reg <= request_adjust && !take_adjust;
                host_wait_reg <= 1;
            end else begin
                if (m_host_done) host_open_reg <= 1'b0;
                if (take_adjust) adjust_open_reg <= 1'b0;
                if (host_open_reg && !clearing) host_wait_reg <= host_wait_reg + 1;
            end
        end
    end

    // Answer every request once, within the bound
    no_ready_in_reset :
    assert property (@(posedge clk) rst |-> !s_host_ready);
    no_ready_while_open :
    assert property (@(posedge clk) disable iff (rst) host_open_reg |-> !s_host_ready);
    done_only_when_open :
    assert property (@(posedge clk) disable iff (rst) m_host_done |-> host_open_reg);
    host_wait_bounded :
    assert property (@(posedge clk) disable iff (rst)
        host_open_reg |-> host_wait_reg <= HOST_WAIT_LIMIT);

    // Take each adjustment once, before its answer
    adjust_taken_once :
    assert property (@(posedge clk) disable iff (rst)
        take_adjust |-> adjust_open_reg || (host_handshake && request_adjust));
    adjust_before_done :
    assert property (@(posedge clk) disable iff (rst) m_host_done |-> !adjust_open_reg);

endmodule

bind coa_risk_exposure coa_risk_exposure_checker #(
    .SESSION_WIDTH   (SESSION_WIDTH),
    .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
) u_coa_risk_exposure_checker (
    .clk                 (clk),
    .rst                 (rst),
    .base_valid          (base_valid),
    .s_commit_add_valid  (s_commit_add_valid),
    .s_commit_add_session(s_commit_add_session),
    .s_undo_valid        (s_undo_valid),
    .s_undo_instrument   (s_undo_instrument),
    .s_undo_side         (s_undo_side),
    .s_undo_session      (s_undo_session),
    .m_take_valid        (m_take_valid),
    .m_take_session      (m_take_session),
    .m_give_valid        (m_give_valid),
    .m_give_session      (m_give_session),
    .clearing            (clearing),
    .s_host_valid        (s_host_valid),
    .s_host_ready        (s_host_ready),
    .m_host_done         (m_host_done),
    .take_adjust         (take_adjust),
    .request_adjust      (request_adjust),
    .undo_push           (undo_push),
    .undo_count_reg      (undo_count_reg),
    .undo_instrument     (undo_instrument),
    .undo_side           (undo_side)
);

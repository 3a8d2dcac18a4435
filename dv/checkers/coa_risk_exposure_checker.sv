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
    input wire                        undo_side,

    // Update amounts, views and host answers
    input wire [INSTRUMENT_WIDTH-1:0] base_instrument,
    input wire                        base_side,
    input wire [   SESSION_WIDTH-1:0] base_session,
    input wire [INSTRUMENT_WIDTH-1:0] s_commit_add_instrument,
    input wire                        s_commit_add_side,
    input wire [                31:0] s_commit_add_quantity,
    input wire [                63:0] s_commit_add_notional,
    input wire [                31:0] s_undo_quantity,
    input wire [                63:0] s_undo_notional,
    input wire [                63:0] view_exposure,
    input wire [                63:0] view_used,
    input wire [                63:0] m_host_rdata,
    input wire                        take_read,
    input wire                        request_used,
    input wire [                10:0] request_index,
    input wire [                63:0] request_wdata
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
    reg [31:0] shadow_quantity_reg[0:SHADOW_DEPTH-1];
    reg [63:0] shadow_notional_reg[0:SHADOW_DEPTH-1];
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
                shadow_quantity_reg[shadow_tail_reg] <= s_undo_quantity;
                shadow_notional_reg[shadow_tail_reg] <= s_undo_notional;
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

    // Formal proof properties

    localparam ENTRY_WIDTH = INSTRUMENT_WIDTH + 1;
    localparam ENTRIES = 1 << ENTRY_WIDTH;
    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam [63:0] MOST = {1'b0, {63{1'b1}}};
    localparam [63:0] LEAST = {1'b1, 63'd0};

    // Add a signed delta and clamp to the signed 64-bit range
    function automatic [63:0] clamp_add(input [63:0] value, input [65:0] delta);
        reg [65:0] sum;
        sum = {{2{value[63]}}, value} + delta;
        if (!sum[65] && sum[64:63] != 2'b00) return MOST;
        if (sum[65] && sum[64:63] != 2'b11) return LEAST;
        return sum[63:0];
    endfunction

    // Clear for 2 x 2^I cycles after reset
    reg [ENTRY_WIDTH:0] clear_left_reg;
    always @(posedge clk) begin
        if (rst) clear_left_reg <= (ENTRY_WIDTH + 1)'(ENTRIES);
        else if (clear_left_reg != 0) clear_left_reg <= clear_left_reg - 1'b1;
    end
    clear_timing :
    assert property (@(posedge clk) disable iff (rst) clearing == (clear_left_reg != 0));

    // Keep every entry as the sum of the updates taken for it
    reg [63:0] exposure_reg[0:ENTRIES-1];
    reg [63:0] used_reg[0:SESSIONS-1];
    wire [31:0] head_quantity = shadow_held ? shadow_quantity_reg[shadow_head_reg] : s_undo_quantity;
    wire [63:0] head_notional = shadow_held ? shadow_notional_reg[shadow_head_reg] : s_undo_notional;
    wire [ENTRY_WIDTH-1:0] commit_entry = {s_commit_add_instrument, s_commit_add_side};
    wire [ENTRY_WIDTH-1:0] undo_entry = {undo_instrument, undo_side};
    wire [ENTRY_WIDTH-1:0] adjust_entry = request_index[ENTRY_WIDTH-1:0];
    wire [SESSION_WIDTH-1:0] adjust_session = request_index[SESSION_WIDTH-1:0];
    wire [65:0] adjust_delta = {{2{request_wdata[63]}}, request_wdata};
    integer e;

    always @(posedge clk) begin
        if (rst) begin
            for (e = 0; e < ENTRIES; e = e + 1) exposure_reg[e] <= 64'd0;
            for (e = 0; e < SESSIONS; e = e + 1) used_reg[e] <= 64'd0;
        end else if (m_take_valid) begin
            exposure_reg[commit_entry] <= clamp_add(exposure_reg[commit_entry], {34'd0, s_commit_add_quantity});
            used_reg[m_take_session] <= clamp_add(used_reg[m_take_session], {2'd0, s_commit_add_notional});
        end else if (m_give_valid) begin
            exposure_reg[undo_entry] <= clamp_add(exposure_reg[undo_entry], -{34'd0, head_quantity});
            used_reg[m_give_session] <= clamp_add(used_reg[m_give_session], -{2'd0, head_notional});
        end else if (take_adjust && request_used) begin
            used_reg[adjust_session] <= clamp_add(used_reg[adjust_session], adjust_delta);
        end else if (take_adjust) begin
            exposure_reg[adjust_entry] <= clamp_add(exposure_reg[adjust_entry], adjust_delta);
        end
    end

    // Show the open order every update taken two or more cycles earlier, from cycle 3 of an
    // order whose base read follows the clear
    reg view_reg;
    reg view_ready_reg;
    reg [ENTRY_WIDTH-1:0] view_entry_reg;
    reg [SESSION_WIDTH-1:0] view_session_reg;
    reg [63:0] view_exposure_reg;
    reg [63:0] view_used_reg;

    always @(posedge clk) begin
        if (rst) begin
            view_reg <= 1'b0;
            view_ready_reg <= 1'b0;
        end else begin
            if (base_valid) view_reg <= !clearing;
            view_ready_reg <= view_reg && !base_valid;
        end
        if (base_valid) begin
            view_entry_reg <= {base_instrument, base_side};
            view_session_reg <= base_session;
        end
        view_exposure_reg <= exposure_reg[view_entry_reg];
        view_used_reg <= used_reg[view_session_reg];
    end

    view_matches :
    assert property (@(posedge clk) disable iff (rst) view_ready_reg && !clearing |->
        view_exposure == view_exposure_reg && view_used == view_used_reg);

    // Answer a host read with every update taken before it
    wire [63:0] read_value = request_used ? used_reg[adjust_session] : exposure_reg[adjust_entry];
    read_answer :
    assert property (@(posedge clk) disable iff (rst) take_read |-> ##2 m_host_done && m_host_rdata == $past(read_value, 2));

    // End of formal proof properties

endmodule

bind coa_risk_exposure coa_risk_exposure_checker #(
    .SESSION_WIDTH   (SESSION_WIDTH),
    .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
) u_coa_risk_exposure_checker (
    .clk                     (clk),
    .rst                     (rst),
    .base_valid              (base_valid),
    .s_commit_add_valid      (s_commit_add_valid),
    .s_commit_add_session    (s_commit_add_session),
    .s_undo_valid            (s_undo_valid),
    .s_undo_instrument       (s_undo_instrument),
    .s_undo_side             (s_undo_side),
    .s_undo_session          (s_undo_session),
    .m_take_valid            (m_take_valid),
    .m_take_session          (m_take_session),
    .m_give_valid            (m_give_valid),
    .m_give_session          (m_give_session),
    .clearing                (clearing),
    .s_host_valid            (s_host_valid),
    .s_host_ready            (s_host_ready),
    .m_host_done             (m_host_done),
    .take_adjust             (take_adjust),
    .request_adjust          (request_adjust),
    .undo_push               (undo_push),
    .undo_count_reg          (undo_count_reg),
    .undo_instrument         (undo_instrument),
    .undo_side               (undo_side),
    .base_instrument         (base_instrument),
    .base_side               (base_side),
    .base_session            (base_session),
    .s_commit_add_instrument (s_commit_add_instrument),
    .s_commit_add_side       (s_commit_add_side),
    .s_commit_add_quantity   (s_commit_add_quantity),
    .s_commit_add_notional   (s_commit_add_notional),
    .s_undo_quantity         (s_undo_quantity),
    .s_undo_notional         (s_undo_notional),
    .view_exposure           (view_exposure),
    .view_used               (view_used),
    .m_host_rdata            (m_host_rdata),
    .take_read               (take_read),
    .request_used            (request_used),
    .request_index           (request_index),
    .request_wdata           (request_wdata)
);

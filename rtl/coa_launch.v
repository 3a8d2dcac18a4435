// Coari-TOE order launch

`include "coa_widths.vh"

module coa_launch #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5,
    // Ring size is not used by launch
    /* verilator lint_off UNUSEDPARAM */
    parameter RING_WIDTH     = 13
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                                        clk,
    input  wire                                        rst,
    input  wire                                        s_trig_valid,
    output wire                                        s_trig_ready,
    input  wire [                   SESSION_WIDTH-1:0] s_trig_session,
    input  wire [                  TEMPLATE_WIDTH-1:0] s_trig_template,
    input  wire                                        s_field_valid,
    input  wire [                                 8:0] s_field_offset,
    input  wire [                                31:0] s_field_data,
    input  wire                                        s_decision_commit,
    input  wire                                        s_decision_abort,
    output wire                                        m_result_valid,
    output wire [                                 3:0] m_result_code,
    output wire [                   SESSION_WIDTH-1:0] m_result_session,
    output wire [                                31:0] m_result_seq,
    output wire [                                 8:0] m_result_length,
    output wire                                        m_result_order_forced,
    output wire [                                31:0] m_order_tdata,
    output wire [                                 3:0] m_order_tkeep,
    output wire                                        m_order_tvalid,
    input  wire                                        m_order_tready,
    output wire                                        m_order_tlast,
    output wire                                        m_order_tuser,
    output wire                                        order_wait,
    output wire                                        order_checked,
    output wire                                        desc_rd_en,
    output wire [    SESSION_WIDTH+TEMPLATE_WIDTH-1:0] desc_rd_addr,
    input  wire [                 `COA_DESC_WIDTH-1:0] desc_rd_data,
    input  wire                                        desc_rd_valid,
    output wire                                        hdr_rd_en,
    output wire [                   SESSION_WIDTH+3:0] hdr_rd_addr,
    input  wire [                                31:0] hdr_rd_data,
    output wire                                        msg_rd_en,
    output wire [    SESSION_WIDTH+TEMPLATE_WIDTH+5:0] msg_rd_addr,
    input  wire [                                31:0] msg_rd_data,
    output wire [                                 1:0] use_valid,
    output wire [2*(SESSION_WIDTH+TEMPLATE_WIDTH)-1:0] use_addr,
    input  wire                                        hold_valid,
    input  wire [    SESSION_WIDTH+TEMPLATE_WIDTH-1:0] hold_addr,
    output wire [                   SESSION_WIDTH-1:0] st_rd_session,
    input  wire [                                 3:0] st_state,
    input  wire                                        st_closing,
    input  wire [                                13:0] st_credit,
    input  wire [                                10:0] st_eff_mss,
    input  wire [                                31:0] st_snd_nxt,
    input  wire [                                31:0] st_rcv_nxt,
    input  wire                                        st_ws_ok,
    input  wire [                                15:0] st_rcv_wnd,
    input  wire [                                15:0] st_syn_wnd,
    input  wire [                                15:0] st_ip_sum,
    input  wire [                                15:0] st_tcp_sum,
    output wire                                        nxt_wr_valid,
    output wire [                   SESSION_WIDTH-1:0] nxt_wr_session,
    output wire [                                31:0] nxt_wr_value,
    output wire                                        nxt_wr_fin,
    output reg                                         ack_sent_valid,
    output reg  [                   SESSION_WIDTH-1:0] ack_sent_session,
    output reg  [                                31:0] ack_sent_value,
    output reg                                         tap_valid,
    output reg  [                   SESSION_WIDTH-1:0] tap_session,
    output reg  [                                31:0] tap_seq,
    output reg  [                                31:0] tap_data,
    output reg  [                                 3:0] tap_keep,
    output reg                                         tap_first,
    output reg                                         tap_last,
    output reg                                         tap_commit,
    input  wire                                        s_fin_req_valid,
    output wire                                        s_fin_req_ready,
    input  wire [                   SESSION_WIDTH-1:0] s_fin_req_session,
    output reg                                         fin_done_valid,
    output reg  [                   SESSION_WIDTH-1:0] fin_done_session,
    input  wire                                        reset_valid,
    input  wire [                   SESSION_WIDTH-1:0] reset_session,
    output wire [                                 1:0] inflight_valid,
    output wire [                 2*SESSION_WIDTH-1:0] inflight_session,
    output reg                                         field_drop,
    output reg                                         decision_drop
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam TW = TEMPLATE_WIDTH;
    localparam BEAT_W = 8;
    localparam LENGTH_W = DESC_LENGTH_W;
    localparam [8:0] FIELD_FIRST = HEADER_BYTES;
    localparam [9:0] FIELD_SLACK = HEADER_BYTES - 4;
    localparam [BEAT_W-1:0] BEAT_DEADLINE_SLACK = 8'd3;
    localparam [BEAT_W-1:0] BEAT_IN_ORDER_LIMIT = 8'd9;

    // Split the descriptor word
    wire [LENGTH_W-1:0] desc_length = desc_rd_data[DESC_LENGTH_LSB+:DESC_LENGTH_W];
    wire desc_pad_mode = desc_rd_data[DESC_PAD_MODE];
    wire [8:0] desc_pad = desc_rd_data[DESC_PAD_LSB+:DESC_PAD_W];
    wire [15:0] desc_sum = desc_rd_data[DESC_SUM_LSB+:DESC_SUM_W];
    wire [9:0] desc_end = {1'b0, desc_length} + HEADER_BYTES - 1;

    // Order slots
    reg [1:0] slot_valid_reg;
    reg [1:0] slot_checked_reg;
    reg [1:0] slot_decided_reg;
    reg [1:0] slot_commit_reg;
    reg [1:0] slot_forced_reg;
    reg [1:0] slot_pending_reg;
    reg [1:0] slot_reset_hit_reg;
    reg [1:0] slot_cut_reg;
    reg [1:0] slot_loaded_reg;
    reg [1:0] slot_first_tx_reg;
    reg [1:0] slot_tx_done_reg;
    reg [1:0] slot_desc_ok_reg;
    reg [1:0] slot_pad_mode_reg;
    reg [3:0] slot_pending_code_reg[0:1];
    reg [SW-1:0] slot_session_reg[0:1];
    reg [TW-1:0] slot_template_reg[0:1];
    reg [LENGTH_W-1:0] slot_length_reg[0:1];
    reg [8:0] slot_pad_reg[0:1];
    reg [15:0] slot_template_sum_reg[0:1];
    reg [9:0] slot_sum_with_reg[0:1];
    reg [BEAT_W-1:0] slot_last_beat_reg[0:1];
    reg [3:0] slot_last_keep_reg[0:1];
    reg [31:0] slot_seq_reg[0:1];
    reg [31:0] slot_seq_end_reg[0:1];
    reg [31:0] slot_ack_reg[0:1];
    reg [15:0] slot_window_reg[0:1];
    reg [15:0] slot_ip_sum_reg[0:1];
    reg [15:0] slot_tcp_sum_reg[0:1];
    reg head_reg;

    // Check pipeline
    reg stage1_valid_reg;
    reg stage1_slot_reg;
    reg stage2_valid_reg;
    reg stage2_slot_reg;
    reg early_valid_reg;
    reg [8:0] early_offset_reg;
    reg [SW-1:0] st_session_reg;
    reg st_for_fin_reg;
    reg started_reg;
    reg refused_reg;

    // Loader and output register
    reg load_slot_reg;
    reg [BEAT_W-1:0] load_beat_reg;
    reg [15:0] load_carry_reg;
    reg out_valid_reg;
    reg [31:0] out_data_reg;
    reg [3:0] out_keep_reg;
    reg out_last_reg;
    reg out_user_reg;
    reg out_slot_reg;
    reg [BEAT_W-1:0] out_beat_reg;

    // Close request
    reg fin_busy_reg;
    reg [SW-1:0] fin_session_reg;

    integer c;
    integer u;
    integer a;
    integer d;
    integer f;
    integer r;

    // Accept triggers
    wire open_any = |(slot_valid_reg & ~slot_decided_reg);
    wire open_slot = slot_valid_reg[1] && !slot_decided_reg[1];
    wire trig_fire = s_trig_valid && s_trig_ready;
    wire alloc_slot = slot_valid_reg[head_reg] ? ~head_reg : head_reg;

    // Hold the ready low in cycles 1 and 2 of every trigger
    // A trigger decided in its handshake cycle is no longer open, but its check is still to come.
    // Waiting for it leaves cycle 3 of a refusal to background frames, so retries cannot starve them.
    assign s_trig_ready = started_reg && !rst && !open_any && !(&slot_valid_reg) &&
        !stage1_valid_reg && !stage2_valid_reg;
    assign desc_rd_en = trig_fire;
    assign desc_rd_addr = {s_trig_session, s_trig_template};

    // Check the order in cycle 2
    // Both credit sums are formed in cycle 1 to leave this stage only the session mux and a 14-bit
    // compare. The sequence add after the mux feeds only slot registers and the refusal result.
    wire check_slot = stage2_slot_reg;
    wire check_other = ~stage2_slot_reg;
    wire        other_inflight = slot_valid_reg[check_other] && slot_checked_reg[check_other] &&
        slot_commit_reg[check_other] && !slot_forced_reg[check_other] &&
        !slot_tx_done_reg[check_other] &&
        slot_session_reg[check_other] == slot_session_reg[check_slot];
    wire [9:0]  check_sum = other_inflight ? slot_sum_with_reg[check_slot]
                                           : {1'b0, slot_length_reg[check_slot]};
    wire [31:0] check_seq = st_snd_nxt +
        (other_inflight ? {23'd0, slot_length_reg[check_other]} : 32'd0);
    wire refuse_state = slot_reset_hit_reg[check_slot] ||
        !(st_state == STATE_ESTABLISHED || st_state == STATE_CLOSE_WAIT);
    wire refuse_closing = st_closing;
    wire refuse_template = !slot_desc_ok_reg[check_slot];
    wire refuse_mss = {2'b00, slot_length_reg[check_slot]} > st_eff_mss;
    wire refuse_credit = {4'd0, check_sum} > st_credit;
    wire refuse_any = refuse_state || refuse_closing || refuse_template || refuse_mss ||
        refuse_credit;
    wire check_pass = stage2_valid_reg && !refuse_any;
    wire check_refuse = stage2_valid_reg && refuse_any;
    wire [3:0] refuse_code = refuse_state    ? RESULT_REFUSED_STATE :
                             refuse_closing  ? RESULT_REFUSED_CLOSING :
                             refuse_template ? RESULT_REFUSED_TEMPLATE :
                             refuse_mss      ? RESULT_REFUSED_MSS : RESULT_REFUSED_CREDIT;
    wire [1:0] pass_now = check_pass ? (2'b01 << check_slot) : 2'b00;
    wire [1:0] refuse_now = check_refuse ? (2'b01 << check_slot) : 2'b00;

    // Pick the open order
    wire target_valid = trig_fire || open_any;
    wire target_slot = trig_fire ? alloc_slot : open_slot;
    wire target_new = trig_fire;
    wire target_in_stage1 = stage1_valid_reg && stage1_slot_reg == target_slot && !target_new;

    // Apply decisions
    wire decision_any = s_decision_commit || s_decision_abort;
    wire [1:0] decision_now = (decision_any && target_valid) ? (2'b01 << target_slot) : 2'b00;
    wire [1:0] abort_now = s_decision_abort ? decision_now : 2'b00;
    wire [1:0] commit_now = s_decision_abort ? 2'b00 : decision_now;

    // Check late fields
    wire [LENGTH_W-1:0] field_length = target_in_stage1 ? desc_length : slot_length_reg[target_slot];
    wire field_pad_mode = target_in_stage1 ? desc_pad_mode : slot_pad_mode_reg[target_slot];
    wire [8:0] field_pad = target_in_stage1 ? desc_pad : slot_pad_reg[target_slot];
    wire [BEAT_W-1:0] field_beat = {1'b0, s_field_offset[8:2]};
    wire [BEAT_W-1:0] field_loaded = (load_slot_reg == target_slot) ? load_beat_reg : {BEAT_W{1'b0}};
    wire field_range = s_field_offset < FIELD_FIRST ||
        {1'b0, s_field_offset} > FIELD_SLACK + {1'b0, field_length};
    wire field_pad_bad = field_pad_mode && {1'b0, s_field_offset} + 10'd4 > {1'b0, field_pad};
    wire field_late = field_loaded + BEAT_DEADLINE_SLACK >= field_beat ||
        (!field_pad_mode && field_loaded >= BEAT_IN_ORDER_LIMIT);
    wire [1:0] unit_overlap;
    wire [1:0] unit_full;
    wire field_overlap = unit_overlap[target_slot];
    wire field_full = unit_full[target_slot];

    // Check the handshake-cycle field in cycle 1
    // A field that arrives with the trigger is stored unchecked, because the length is not known
    // yet. Aborts found before the check are held until cycle 2, because a refusal discards them.
    wire early_range = early_offset_reg < FIELD_FIRST ||
        {1'b0, early_offset_reg} > FIELD_SLACK + {1'b0, desc_length};
    wire early_pad_bad = desc_pad_mode && {1'b0, early_offset_reg} + 10'd4 > {1'b0, desc_pad};
    wire early_fail = early_valid_reg && stage1_valid_reg && (early_range || early_pad_bad);
    wire [3:0] early_code = early_range ? RESULT_FORCED_RANGE : RESULT_FORCED_PAD;

    wire target_forced = !target_new && (slot_forced_reg[target_slot] || slot_pending_reg[target_slot] ||
        (early_fail && target_in_stage1));
    wire field_active = s_field_valid && target_valid && !target_forced;
    wire field_fail = !target_new && (field_range || field_pad_bad || field_late || field_overlap ||
        field_full);
    wire [3:0] field_code = field_range   ? RESULT_FORCED_RANGE :
                            field_pad_bad ? RESULT_FORCED_PAD :
                            field_late    ? RESULT_FORCED_DEADLINE :
                            field_overlap ? RESULT_FORCED_OVERLAP : RESULT_FORCED_COUNT;
    wire field_write = field_active && !field_fail;
    wire [1:0] field_fail_now = (field_active && field_fail) ? (2'b01 << target_slot) : 2'b00;

    // Match session resets
    // An order whose last beat was loaded before the reset's cycle is spared. That beat can no
    // longer take tuser, so the order finishes as decided and may still advance SND.NXT.
    reg [1:0] reset_hit;
    always @* begin
        for (r = 0; r < 2; r = r + 1) begin
            reset_hit[r] = reset_valid && slot_valid_reg[r] && !slot_loaded_reg[r] &&
                slot_session_reg[r] == reset_session;
        end
    end

    // Words from the reader
    wire src_valid;
    wire [31:0] src_data;
    wire src_slot;

    // Load the output register
    wire load_slot = load_slot_reg;
    wire can_load = !out_valid_reg || m_order_tready;
    wire load_ready = slot_valid_reg[load_slot] && !slot_loaded_reg[load_slot] &&
        (slot_checked_reg[load_slot] || pass_now[load_slot]);
    wire do_load = can_load && load_ready && src_valid && src_slot == load_slot;
    wire natural_last = load_beat_reg == slot_last_beat_reg[load_slot];

    // Raise forced aborts
    reg [1:0] forced_now;
    reg [3:0] forced_code[0:1];
    reg [1:0] undecided_now;
    reg [1:0] cut_now;
    reg [1:0] can_force;
    always @* begin
        for (f = 0; f < 2; f = f + 1) begin
            undecided_now[f] = do_load && load_slot == f[0] && natural_last && !slot_decided_reg[f] &&
                !decision_now[f];
            can_force[f] = slot_valid_reg[f] && !slot_forced_reg[f] &&
                (slot_checked_reg[f] || pass_now[f]);
            forced_now[f] = 1'b0;
            forced_code[f] = RESULT_FORCED_RESET;
            if (can_force[f]) begin
                if (pass_now[f] && slot_pending_reg[f]) begin
                    forced_now[f]  = 1'b1;
                    forced_code[f] = slot_pending_code_reg[f];
                end else if (field_fail_now[f]) begin
                    forced_now[f]  = 1'b1;
                    forced_code[f] = field_code;
                end else if (reset_hit[f]) begin
                    forced_now[f]  = 1'b1;
                    forced_code[f] = RESULT_FORCED_RESET;
                end else if (undecided_now[f]) begin
                    forced_now[f]  = 1'b1;
                    forced_code[f] = RESULT_FORCED_UNDECIDED;
                end
            end
            cut_now[f] = slot_cut_reg[f] || abort_now[f] || forced_now[f];
        end
    end

    wire beat_last = natural_last || cut_now[load_slot];
    wire beat_user = cut_now[load_slot];
    wire [1:0] cut_flush = (do_load && beat_last && !natural_last) ? (2'b01 << load_slot) : 2'b00;
    wire [1:0] flush_now = refuse_now | cut_flush;

    // Track transfers
    wire transfer = out_valid_reg && m_order_tready;
    wire transfer_last = transfer && out_last_reg;
    wire out_slot = out_slot_reg;

    // Advance SND.NXT in the transfer cycle
    // A last beat in the output register can no longer be forced, so the advance is taken from
    // registers and tready only, which keeps the readers' forwards off the check and field logic.
    wire advance_held = out_valid_reg && out_last_reg && !out_user_reg &&
        slot_commit_reg[out_slot] && !slot_forced_reg[out_slot];
    wire order_advance = advance_held && m_order_tready;

    // Finish orders
    reg [1:0] final_now;
    always @* begin
        for (d = 0; d < 2; d = d + 1) begin
            final_now[d] = slot_valid_reg[d] && slot_tx_done_reg[d] &&
                (slot_decided_reg[d] || decision_now[d]);
        end
    end
    wire [ 1:0] free_now = final_now | refuse_now;

    // Keep checksums and late fields per slot and build the loaded beat
    wire [31:0] beat_data;

    coa_launch_beat #(
        .LENGTH_W(LENGTH_W)
    ) u_beat (
        .clk                 (clk),
        .rst                 (rst),
        .slot_length_in      ({slot_length_reg[1], slot_length_reg[0]}),
        .slot_seq_in         ({slot_seq_reg[1], slot_seq_reg[0]}),
        .slot_ack_in         ({slot_ack_reg[1], slot_ack_reg[0]}),
        .slot_window_in      ({slot_window_reg[1], slot_window_reg[0]}),
        .slot_ip_sum_in      ({slot_ip_sum_reg[1], slot_ip_sum_reg[0]}),
        .slot_tcp_sum_in     ({slot_tcp_sum_reg[1], slot_tcp_sum_reg[0]}),
        .slot_template_sum_in({slot_template_sum_reg[1], slot_template_sum_reg[0]}),
        .slot_pad_mode_in    ({slot_pad_mode_reg[1], slot_pad_mode_reg[0]}),
        .slot_pad_in         ({slot_pad_reg[1], slot_pad_reg[0]}),
        .slot_last_keep_in   ({slot_last_keep_reg[1], slot_last_keep_reg[0]}),
        .free                (free_now),
        .field_offset        (s_field_offset),
        .field_data          (s_field_data),
        .field_offer         (field_active ? (2'b01 << target_slot) : 2'b00),
        .field_write         (field_write ? (2'b01 << target_slot) : 2'b00),
        .overlap             (unit_overlap),
        .full                (unit_full),
        .load_slot           (load_slot),
        .load_beat           (load_beat_reg),
        .load_carry          (load_carry_reg),
        .src_data            (src_data),
        .natural_last        (natural_last),
        .beat_data           (beat_data)
    );

    // Read header and message words ahead of the loader
    wire [1:0] slot_alloc = trig_fire ? (2'b01 << alloc_slot) : 2'b00;

    // Read by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire fifo_overflow;
    /* verilator lint_on UNUSEDSIGNAL */

    coa_launch_reader #(
        .SESSION_WIDTH (SESSION_WIDTH),
        .TEMPLATE_WIDTH(TEMPLATE_WIDTH)
    ) u_reader (
        .clk           (clk),
        .rst           (rst),
        .slot_alloc    (slot_alloc),
        .slot_valid    (slot_valid_reg),
        .slot_loaded   (slot_loaded_reg),
        .slot_flush    (flush_now),
        .slot_cut      (cut_flush),
        .slot_refuse   (refuse_now),
        .slot_ending   (slot_cut_reg | reset_hit),
        .head          (head_reg),
        .slot_session  ({slot_session_reg[1], slot_session_reg[0]}),
        .slot_template ({slot_template_reg[1], slot_template_reg[0]}),
        .slot_last_beat({slot_last_beat_reg[1], slot_last_beat_reg[0]}),
        .load_slot     (load_slot),
        .pop           (do_load),
        .hdr_rd_en     (hdr_rd_en),
        .hdr_rd_addr   (hdr_rd_addr),
        .hdr_rd_data   (hdr_rd_data),
        .msg_rd_en     (msg_rd_en),
        .msg_rd_addr   (msg_rd_addr),
        .msg_rd_data   (msg_rd_data),
        .word_valid    (src_valid),
        .word_data     (src_data),
        .word_slot     (src_slot),
        .overflow      (fifo_overflow)
    );

    // Advance the loader
    always @(posedge clk) begin
        if (rst) begin
            load_slot_reg <= 1'b0;
            load_beat_reg <= {BEAT_W{1'b0}};
            out_valid_reg <= 1'b0;
            out_last_reg  <= 1'b0;
            out_user_reg  <= 1'b0;
        end else begin
            if (do_load && beat_last) begin
                load_slot_reg <= ~load_slot;
                load_beat_reg <= {BEAT_W{1'b0}};
            end else if (do_load) begin
                load_beat_reg <= load_beat_reg + 1'b1;
            end else if (refuse_now[load_slot]) begin
                load_slot_reg <= (load_slot == head_reg) ? ~load_slot : load_slot;
                load_beat_reg <= {BEAT_W{1'b0}};
            end
            if (can_load) out_valid_reg <= do_load;
            if (can_load && do_load) begin
                out_last_reg <= beat_last;
                out_user_reg <= beat_user;
            end
        end
        if (do_load) begin
            load_carry_reg <= (load_beat_reg < BEAT_PAYLOAD) ? 16'd0 : src_data[31:16];
        end
        if (can_load && do_load) begin
            out_data_reg <= beat_data;
            out_keep_reg <= natural_last ? slot_last_keep_reg[load_slot] : 4'hF;
            out_slot_reg <= load_slot;
            out_beat_reg <= load_beat_reg;
        end
    end

    assign m_order_tdata  = out_data_reg;
    assign m_order_tkeep  = out_keep_reg;
    assign m_order_tvalid = out_valid_reg;
    assign m_order_tlast  = out_last_reg;
    assign m_order_tuser  = out_user_reg;

    // Allocate and free slots
    always @(posedge clk) begin
        if (rst) begin
            slot_valid_reg <= 2'b00;
            head_reg       <= 1'b0;
        end else begin
            if (free_now[head_reg]) head_reg <= ~head_reg;
            for (a = 0; a < 2; a = a + 1) begin
                if (trig_fire && alloc_slot == a[0]) begin
                    slot_valid_reg[a] <= 1'b1;
                end else if (free_now[a]) begin
                    slot_valid_reg[a] <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        for (u = 0; u < 2; u = u + 1) begin
            if (trig_fire && alloc_slot == u[0]) begin
                slot_session_reg[u]   <= s_trig_session;
                slot_template_reg[u]  <= s_trig_template;
                slot_checked_reg[u]   <= 1'b0;
                slot_decided_reg[u]   <= decision_now[u];
                slot_commit_reg[u]    <= commit_now[u];
                slot_forced_reg[u]    <= 1'b0;
                slot_pending_reg[u]   <= 1'b0;
                slot_reset_hit_reg[u] <= reset_valid && reset_session == s_trig_session;
                slot_cut_reg[u]       <= abort_now[u];
                slot_loaded_reg[u]    <= 1'b0;
                slot_first_tx_reg[u]  <= 1'b0;
                slot_tx_done_reg[u]   <= 1'b0;
            end else begin
                if (decision_now[u]) begin
                    slot_decided_reg[u] <= 1'b1;
                    slot_commit_reg[u]  <= commit_now[u];
                end
                if (forced_now[u]) slot_forced_reg[u] <= 1'b1;
                if (pass_now[u]) slot_checked_reg[u] <= 1'b1;
                if (stage1_valid_reg && stage1_slot_reg == u[0] && !slot_pending_reg[u]) begin
                    if (early_fail) begin
                        slot_pending_reg[u]      <= 1'b1;
                        slot_pending_code_reg[u] <= early_code;
                    end else if (field_fail_now[u]) begin
                        slot_pending_reg[u]      <= 1'b1;
                        slot_pending_code_reg[u] <= field_code;
                    end
                end
                if (reset_hit[u] && !slot_checked_reg[u] && !pass_now[u])
                    slot_reset_hit_reg[u] <= 1'b1;
                if (cut_now[u]) slot_cut_reg[u] <= 1'b1;
                if (do_load && load_slot == u[0] && beat_last) slot_loaded_reg[u] <= 1'b1;
                if (transfer && out_slot == u[0] && out_beat_reg == {BEAT_W{1'b0}})
                    slot_first_tx_reg[u] <= 1'b1;
                if (transfer_last && out_slot == u[0]) slot_tx_done_reg[u] <= 1'b1;
            end
        end

        // Clear the order flags
        if (rst) begin
            slot_checked_reg   <= 2'b00;
            slot_decided_reg   <= 2'b00;
            slot_commit_reg    <= 2'b00;
            slot_forced_reg    <= 2'b00;
            slot_pending_reg   <= 2'b00;
            slot_reset_hit_reg <= 2'b00;
            slot_cut_reg       <= 2'b00;
            slot_loaded_reg    <= 2'b00;
            slot_first_tx_reg  <= 2'b00;
            slot_tx_done_reg   <= 2'b00;
        end
    end

    // Treat a template held for a host write as not valid
    // The compare runs in cycle 1 against the store's registered hold, so the check in cycle 2 sees
    // only a flop. A trigger that misses the hold was in flight when it rose, and the write waits.
    wire stage1_held = hold_valid &&
        hold_addr == {slot_session_reg[stage1_slot_reg], slot_template_reg[stage1_slot_reg]};

    // Capture descriptor and session fields
    always @(posedge clk) begin
        for (c = 0; c < 2; c = c + 1) begin
            if (stage1_valid_reg && stage1_slot_reg == c[0]) begin
                slot_length_reg[c]       <= desc_length;
                slot_pad_mode_reg[c]     <= desc_pad_mode;
                slot_pad_reg[c]          <= desc_pad;
                slot_template_sum_reg[c] <= desc_sum;
                slot_desc_ok_reg[c]      <= desc_rd_valid && !stage1_held;
                slot_sum_with_reg[c]     <= {1'b0, desc_length} + {1'b0, slot_length_reg[~c[0]]};
                slot_last_beat_reg[c]    <= desc_end[9:2];
                case (desc_end[1:0])
                    2'd0: slot_last_keep_reg[c] <= 4'b0001;
                    2'd1: slot_last_keep_reg[c] <= 4'b0011;
                    2'd2: slot_last_keep_reg[c] <= 4'b0111;
                    default: slot_last_keep_reg[c] <= 4'b1111;
                endcase
            end
            if (stage2_valid_reg && stage2_slot_reg == c[0]) begin
                slot_seq_reg[c]     <= check_seq;
                slot_ack_reg[c]     <= st_rcv_nxt;
                slot_window_reg[c]  <= st_ws_ok ? st_rcv_wnd : st_syn_wnd;
                slot_ip_sum_reg[c]  <= st_ip_sum;
                slot_tcp_sum_reg[c] <= st_tcp_sum;
            end
            slot_seq_end_reg[c] <= slot_seq_reg[c] + {23'd0, slot_length_reg[c]};
        end
    end

    // Step the check pipeline
    always @(posedge clk) begin
        if (rst) begin
            stage1_valid_reg <= 1'b0;
            stage2_valid_reg <= 1'b0;
            early_valid_reg  <= 1'b0;
            st_for_fin_reg   <= 1'b0;
            started_reg      <= 1'b0;
            refused_reg      <= 1'b0;
        end else begin
            stage1_valid_reg <= trig_fire;
            stage2_valid_reg <= stage1_valid_reg;
            early_valid_reg  <= trig_fire && field_active;
            st_for_fin_reg   <= !stage1_valid_reg && fin_busy_reg;
            started_reg      <= 1'b1;
            refused_reg      <= check_refuse;
        end
        stage1_slot_reg  <= alloc_slot;
        stage2_slot_reg  <= stage1_slot_reg;
        early_offset_reg <= s_field_offset;
        st_session_reg   <= stage1_valid_reg ? slot_session_reg[stage1_slot_reg] : fin_session_reg;
    end

    assign st_rd_session = st_session_reg;

    // Send the FIN once the session is quiet
    // A session reset drops a waiting FIN without fin_done, so it cannot land on a reopened session.
    wire fin_blocked = (slot_valid_reg[0] && slot_session_reg[0] == fin_session_reg) ||
        (slot_valid_reg[1] && slot_session_reg[1] == fin_session_reg) ||
        (trig_fire && s_trig_session == fin_session_reg);
    wire fin_reset = fin_busy_reg && reset_valid && reset_session == fin_session_reg;

    // Keep the FIN write, a cycle later, clear of an order's last transfer
    wire last_load_near = slot_valid_reg[load_slot] && slot_checked_reg[load_slot] &&
        !slot_loaded_reg[load_slot] && natural_last;
    wire advance_near = (out_valid_reg && out_last_reg) || last_load_near;
    wire fin_now = st_for_fin_reg && fin_busy_reg && !fin_blocked && !fin_reset &&
        st_credit != {ENTRY_CREDIT_W{1'b0}} && !advance_near;

    assign s_fin_req_ready = started_reg && !rst && !fin_busy_reg;

    always @(posedge clk) begin
        if (rst) begin
            fin_busy_reg <= 1'b0;
        end else if (s_fin_req_valid && s_fin_req_ready) begin
            fin_busy_reg <= 1'b1;
        end else if (fin_now || fin_reset) begin
            fin_busy_reg <= 1'b0;
        end
        if (s_fin_req_valid && s_fin_req_ready) fin_session_reg <= s_fin_req_session;
    end

    // Write SND.NXT for an order end or a FIN
    // The order write is combinational in the transfer cycle, and the slot's transfer flag takes
    // the order out of the in-flight length at the same edge. The FIN write is registered.
    reg [31:0] fin_nxt_reg;

    assign nxt_wr_valid   = order_advance || fin_done_valid;
    assign nxt_wr_session = fin_done_valid ? fin_done_session : slot_session_reg[out_slot];
    assign nxt_wr_value   = fin_done_valid ? fin_nxt_reg : slot_seq_end_reg[out_slot];
    assign nxt_wr_fin     = fin_done_valid;

    // Register the FIN, tap and strobes
    always @(posedge clk) begin
        if (rst) begin
            ack_sent_valid <= 1'b0;
            fin_done_valid <= 1'b0;
            tap_valid      <= 1'b0;
            field_drop     <= 1'b0;
            decision_drop  <= 1'b0;
        end else begin
            ack_sent_valid <= order_advance;
            fin_done_valid <= fin_now;
            tap_valid      <= transfer && out_beat_reg >= BEAT_PAYLOAD;
            field_drop     <= s_field_valid && !target_valid;
            decision_drop  <= decision_any && !target_valid;
        end
        fin_nxt_reg <= st_snd_nxt + 32'd1;
        ack_sent_session <= slot_session_reg[out_slot];
        ack_sent_value <= slot_ack_reg[out_slot];
        fin_done_session <= fin_session_reg;
        tap_session <= slot_session_reg[out_slot];
        tap_seq <= slot_seq_reg[out_slot];
        tap_data <= out_data_reg;
        tap_keep <= (out_beat_reg == BEAT_PAYLOAD) ? (out_keep_reg & 4'b1100) : out_keep_reg;
        tap_first <= out_beat_reg == BEAT_PAYLOAD;
        tap_last <= out_last_reg;
        tap_commit <= order_advance;
    end

    // Push results, older order first
    wire               older = head_reg;
    wire               newer = ~head_reg;
    reg     [     3:0] push_valid;
    reg     [ 4*4-1:0] push_code;
    reg     [4*SW-1:0] push_session;
    reg     [4*32-1:0] push_seq;
    reg     [ 4*9-1:0] push_length;
    reg     [     3:0] push_forced;
    reg                order_slot;
    integer            p;

    always @* begin
        for (p = 0; p < 2; p = p + 1) begin
            order_slot = (p == 0) ? older : newer;
            push_valid[2*p] = forced_now[order_slot];
            push_valid[2*p+1] = refuse_now[order_slot] || final_now[order_slot];
            push_code[8*p+:4] = forced_code[order_slot];
            push_code[8*p+4+:4] = refuse_now[order_slot] ? refuse_code :
                (slot_commit_reg[order_slot] && !slot_forced_reg[order_slot] &&
                 !forced_now[order_slot] && !decision_now[order_slot]) ? RESULT_COMMITTED :
                RESULT_ABORTED;
            push_session[2*p*SW+:SW] = slot_session_reg[order_slot];
            push_session[(2*p+1)*SW+:SW] = slot_session_reg[order_slot];
            push_seq[64*p+:32]    = (stage2_valid_reg && stage2_slot_reg == order_slot) ? check_seq :
                slot_seq_reg[order_slot];
            push_seq[64*p+32+:32] = push_seq[64*p+:32];
            push_length[18*p+:9] = slot_length_reg[order_slot];
            push_length[18*p+9+:9] = slot_length_reg[order_slot];
            push_forced[2*p] = 1'b1;
            push_forced[2*p+1] = !refuse_now[order_slot] &&
                (slot_forced_reg[order_slot] || forced_now[order_slot]);
        end
    end

    // Read by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire result_overflow;
    /* verilator lint_on UNUSEDSIGNAL */

    coa_launch_results #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_results (
        .clk                  (clk),
        .rst                  (rst),
        .push_valid           (push_valid),
        .push_code            (push_code),
        .push_session         (push_session),
        .push_seq             (push_seq),
        .push_length          (push_length),
        .push_forced          (push_forced),
        .m_result_valid       (m_result_valid),
        .m_result_code        (m_result_code),
        .m_result_session     (m_result_session),
        .m_result_seq         (m_result_seq),
        .m_result_length      (m_result_length),
        .m_result_order_forced(m_result_order_forced),
        .overflow             (result_overflow)
    );

    // Report waiting and in-flight orders
    // A handshake in the cycle after a refusal does not hold background frames, so triggers
    // retried at the port rate still let one background frame start per refusal. The refusal is
    // taken from a register to keep the check out of the arbiter's select path.
    wire [1:0] wait_checked = slot_valid_reg & slot_checked_reg & ~slot_first_tx_reg;
    wire [1:0] wait_unchecked = slot_valid_reg & ~slot_checked_reg;
    assign order_wait = |wait_checked || |wait_unchecked || (trig_fire && !refused_reg);
    assign order_checked = |wait_checked;
    assign use_valid = slot_valid_reg & ~slot_tx_done_reg;
    assign use_addr = {
        slot_session_reg[1], slot_template_reg[1], slot_session_reg[0], slot_template_reg[0]
    };
    assign inflight_valid = use_valid;
    assign inflight_session = {slot_session_reg[1], slot_session_reg[0]};

endmodule

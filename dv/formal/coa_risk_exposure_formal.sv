// Risk exposure store proof harness

module coa_risk_exposure_formal #(
    parameter SESSION_WIDTH    = 1,
    parameter INSTRUMENT_WIDTH = 1,
    // Keep the update rates of the engine contract, and prove the wait bounds
    parameter RATES            = 0,
    parameter UNDO_WAIT        = 8,
    parameter ADJUST_WAIT      = 16
) (
    input wire clk,
    input wire rst,

    input wire                        base_valid,
    input wire [INSTRUMENT_WIDTH-1:0] base_instrument,
    input wire                        base_side,
    input wire [   SESSION_WIDTH-1:0] base_session,

    input wire                        s_commit_add_valid,
    input wire [INSTRUMENT_WIDTH-1:0] s_commit_add_instrument,
    input wire                        s_commit_add_side,
    input wire [   SESSION_WIDTH-1:0] s_commit_add_session,
    input wire [                31:0] s_commit_add_quantity,
    input wire [                63:0] s_commit_add_notional,

    input wire                        s_undo_valid,
    input wire [INSTRUMENT_WIDTH-1:0] s_undo_instrument,
    input wire                        s_undo_side,
    input wire [   SESSION_WIDTH-1:0] s_undo_session,
    input wire [                31:0] s_undo_quantity,
    input wire [                63:0] s_undo_notional,

    input wire        s_host_valid,
    input wire        s_host_write,
    input wire [ 1:0] s_host_select,
    input wire [10:0] s_host_index,
    input wire [ 2:0] s_host_word,
    input wire [63:0] s_host_wdata,

    // Watched exposure entry and session, chosen freely and held
    input wire [INSTRUMENT_WIDTH:0] watch_entry,
    input wire [SESSION_WIDTH-1:0]  watch_session,

    // Engine choice: a committed order ends COMMITTED and needs no undo
    input wire resolve
);

    `include "coa_risk_defs.vh"

    localparam ENTRY_WIDTH = INSTRUMENT_WIDTH + 1;
    localparam ENTRIES = 1 << ENTRY_WIDTH;
    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam UNDO_DEPTH = 4;
    localparam UNDO_WIDTH = ENTRY_WIDTH + SESSION_WIDTH + 32 + 64;
    localparam [63:0] MOST = {1'b0, {63{1'b1}}};
    localparam [63:0] LEAST = {1'b1, 63'd0};

    wire [63:0] view_exposure;
    wire [63:0] view_used;
    wire m_take_valid;
    wire [SESSION_WIDTH-1:0] m_take_session;
    wire m_give_valid;
    wire [SESSION_WIDTH-1:0] m_give_session;
    wire clearing;
    wire s_host_ready;
    wire m_host_done;
    wire [63:0] m_host_rdata;

    coa_risk_exposure #(
        .SESSION_WIDTH   (SESSION_WIDTH),
        .INSTRUMENT_WIDTH(INSTRUMENT_WIDTH)
    ) dut (
        .clk                    (clk),
        .rst                    (rst),
        .base_valid             (base_valid),
        .base_instrument        (base_instrument),
        .base_side              (base_side),
        .base_session           (base_session),
        .s_commit_add_valid     (s_commit_add_valid),
        .s_commit_add_instrument(s_commit_add_instrument),
        .s_commit_add_side      (s_commit_add_side),
        .s_commit_add_session   (s_commit_add_session),
        .s_commit_add_quantity  (s_commit_add_quantity),
        .s_commit_add_notional  (s_commit_add_notional),
        .s_undo_valid           (s_undo_valid),
        .s_undo_instrument      (s_undo_instrument),
        .s_undo_side            (s_undo_side),
        .s_undo_session         (s_undo_session),
        .s_undo_quantity        (s_undo_quantity),
        .s_undo_notional        (s_undo_notional),
        .view_exposure          (view_exposure),
        .view_used              (view_used),
        .m_take_valid           (m_take_valid),
        .m_take_session         (m_take_session),
        .m_give_valid           (m_give_valid),
        .m_give_session         (m_give_session),
        .event_undo             (),
        .clearing               (clearing),
        .s_host_valid           (s_host_valid),
        .s_host_ready           (s_host_ready),
        .s_host_write           (s_host_write),
        .s_host_select          (s_host_select),
        .s_host_index           (s_host_index),
        .s_host_word            (s_host_word),
        .s_host_wdata           (s_host_wdata),
        .m_host_done            (m_host_done),
        .m_host_rdata           (m_host_rdata)
    );

    // Add a signed delta and clamp to the signed 64-bit range
    function [63:0] clamp_add;
        input [63:0] value;
        input [65:0] delta;
        reg [65:0] sum;
        begin
            sum = {{2{value[63]}}, value} + delta;
            if (!sum[65] && sum[64:63] != 2'b00) clamp_add = MOST;
            else if (sum[65] && sum[64:63] != 2'b11) clamp_add = LEAST;
            else clamp_add = sum[63:0];
        end
    endfunction

    // Start in reset, watch fixed entries
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst);

    reg [ENTRY_WIDTH-1:0] watch_entry_reg;
    reg [SESSION_WIDTH-1:0] watch_session_reg;
    always @(posedge clk) begin
        watch_entry_reg <= watch_entry;
        watch_session_reg <= watch_session;
    end
    always @(*) if (started_reg) assume (watch_entry == watch_entry_reg && watch_session == watch_session_reg);

    // Clear after reset, one entry per cycle
    reg [ENTRY_WIDTH:0] clear_left_reg;
    wire clear = clear_left_reg != {(ENTRY_WIDTH + 1) {1'b0}};
    always @(posedge clk) begin
        if (rst) clear_left_reg <= ENTRIES[ENTRY_WIDTH:0];
        else if (clear) clear_left_reg <= clear_left_reg - 1'b1;
    end

    // Host requests: one outstanding, an adjustment waits until the store takes it
    wire host_handshake = s_host_valid && s_host_ready;
    wire host_store = s_host_select == HOST_STORE_EXPOSURE || s_host_select == HOST_STORE_USED;
    wire host_adjust = host_store && s_host_write && s_host_word == HOST_STORE_ADJUST;
    wire host_read = host_store && !s_host_write;
    reg adjust_reg;
    reg read_reg;
    reg adjust_used_reg;
    reg [ENTRY_WIDTH-1:0] adjust_index_reg;
    reg [63:0] adjust_delta_reg;

    wire adjust_waiting = adjust_reg || (host_handshake && host_adjust);
    wire read_waiting = read_reg || (host_handshake && host_read);
    wire request_used = adjust_reg || read_reg ? adjust_used_reg : s_host_select == HOST_STORE_USED;
    wire [ENTRY_WIDTH-1:0] request_index = adjust_reg || read_reg ? adjust_index_reg :
        s_host_index[ENTRY_WIDTH-1:0];
    wire [63:0] request_delta = adjust_reg ? adjust_delta_reg : s_host_wdata;

    // Undos wait in arrival order
    reg [UNDO_WIDTH-1:0] undo_reg[0:UNDO_DEPTH-1];
    reg [2:0] undo_count_reg;
    wire undo_waiting = undo_count_reg != 3'd0 || s_undo_valid;
    wire [UNDO_WIDTH-1:0] undo_arriving = {
        s_undo_instrument, s_undo_side, s_undo_session, s_undo_quantity, s_undo_notional
    };
    wire [UNDO_WIDTH-1:0] undo_head = undo_count_reg != 3'd0 ? undo_reg[0] : undo_arriving;
    wire [ENTRY_WIDTH-1:0] undo_entry = undo_head[UNDO_WIDTH-1-:ENTRY_WIDTH];
    wire [SESSION_WIDTH-1:0] undo_session = undo_head[96+:SESSION_WIDTH];
    wire [31:0] undo_quantity = undo_head[64+:32];
    wire [63:0] undo_notional = undo_head[63:0];

    // Take at most one update a cycle: commit add, then the oldest undo, then the host
    wire port_free = !clear && !base_valid;
    wire take_commit = port_free && s_commit_add_valid;
    wire take_undo = port_free && !s_commit_add_valid && undo_waiting;
    wire take_host = port_free && !s_commit_add_valid && !undo_waiting;
    wire take_adjust = take_host && adjust_waiting;
    wire take_read = take_host && read_waiting;

    integer i;
    always @(posedge clk) begin
        if (rst) begin
            undo_count_reg <= 3'd0;
        end else begin
            // Pop the head and append the arrival that was not taken at once
            if (take_undo && undo_count_reg != 3'd0) begin
                for (i = 0; i < UNDO_DEPTH - 1; i = i + 1) undo_reg[i] <= undo_reg[i+1];
            end
            if (s_undo_valid && !(take_undo && undo_count_reg == 3'd0)) begin
                for (i = 0; i < UNDO_DEPTH; i = i + 1) begin
                    if (i == undo_count_reg - (take_undo ? 3'd1 : 3'd0)) undo_reg[i] <= undo_arriving;
                end
            end
            undo_count_reg <= undo_count_reg + (s_undo_valid ? 3'd1 : 3'd0) - (take_undo ? 3'd1 : 3'd0);
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            adjust_reg <= 1'b0;
            read_reg <= 1'b0;
        end else begin
            adjust_reg <= adjust_waiting && !take_adjust;
            read_reg <= read_waiting && !take_read;
        end
        if (host_handshake) begin
            adjust_used_reg <= s_host_select == HOST_STORE_USED;
            adjust_index_reg <= s_host_index[ENTRY_WIDTH-1:0];
            adjust_delta_reg <= s_host_wdata;
        end
    end

    // Values of the watched entries with every update taken up to the previous cycle, and the
    // same one cycle later
    wire [65:0] quantity_delta = {34'd0, take_commit ? s_commit_add_quantity : undo_quantity};
    wire [65:0] notional_delta = {2'd0, take_commit ? s_commit_add_notional : undo_notional};
    wire [65:0] adjust_delta = {{2{request_delta[63]}}, request_delta};
    wire [ENTRY_WIDTH-1:0] update_entry = take_commit ?
        {s_commit_add_instrument, s_commit_add_side} : undo_entry;
    wire [SESSION_WIDTH-1:0] update_session = take_commit ? s_commit_add_session : undo_session;

    reg [63:0] exposure_reg;
    reg [63:0] exposure_1_reg;
    reg [63:0] used_reg;
    reg [63:0] used_1_reg;
    always @(posedge clk) begin
        if (rst) begin
            exposure_reg <= 64'd0;
            used_reg <= 64'd0;
        end else if ((take_commit || take_undo) && update_entry == watch_entry_reg ||
            take_adjust && !request_used && request_index == watch_entry_reg) begin
            exposure_reg <= clamp_add(exposure_reg, take_adjust ? adjust_delta :
                take_undo ? -quantity_delta : quantity_delta);
        end
        if (!rst && ((take_commit || take_undo) && update_session == watch_session_reg ||
            take_adjust && request_used && request_index[SESSION_WIDTH-1:0] == watch_session_reg)) begin
            used_reg <= clamp_add(used_reg, take_adjust ? adjust_delta :
                take_undo ? -notional_delta : notional_delta);
        end
        exposure_1_reg <= exposure_reg;
        used_1_reg <= used_reg;
    end

    // Contract of the tracker and the registers
    always @(*) begin
        if (started_reg && !rst) begin
            // Commit adds never meet cycle 1 of an order or the clear, and the undo queue has room
            assume (!s_commit_add_valid || (!base_valid && !clear));
            assume (!(s_undo_valid && undo_count_reg == 3'(UNDO_DEPTH) && !take_undo));

            // Address only entries the build has
            assume (!(host_handshake && host_store) || s_host_index < (s_host_select == HOST_STORE_USED ?
                SESSIONS : ENTRIES));
        end
    end

    // Follow the view's entries from the base read on
    reg view_reg;
    reg view_1_reg;
    reg [ENTRY_WIDTH-1:0] view_entry_reg;
    reg [SESSION_WIDTH-1:0] view_session_reg;
    always @(posedge clk) begin
        if (rst) begin
            view_reg <= 1'b0;
            view_1_reg <= 1'b0;
        end else begin
            if (base_valid) view_reg <= !clear;
            view_1_reg <= view_reg && !base_valid;
        end
        if (base_valid) begin
            view_entry_reg <= {base_instrument, base_side};
            view_session_reg <= base_session;
        end
    end

    // Host answers
    wire take_other = host_handshake && !host_adjust && !host_read;
    reg done_1_reg;
    always @(posedge clk) begin
        if (rst) done_1_reg <= 1'b0;
        else done_1_reg <= take_adjust || take_other;
    end

    reg read_answer_1_reg;
    reg read_answer_2_reg;
    reg answer_used_1_reg;
    reg answer_used_2_reg;
    reg read_watched_1_reg;
    reg read_watched_2_reg;
    reg [63:0] read_value_1_reg;
    reg [63:0] read_value_2_reg;
    wire read_watched = request_used ? request_index[SESSION_WIDTH-1:0] == watch_session_reg :
        request_index == watch_entry_reg;
    always @(posedge clk) begin
        if (rst) begin
            read_answer_1_reg <= 1'b0;
            read_answer_2_reg <= 1'b0;
        end else begin
            read_answer_1_reg <= take_read;
            read_answer_2_reg <= read_answer_1_reg;
        end
        answer_used_1_reg <= request_used;
        answer_used_2_reg <= answer_used_1_reg;
        read_watched_1_reg <= read_watched;
        read_watched_2_reg <= read_watched_1_reg;
        read_value_1_reg <= request_used ? used_reg : exposure_reg;
        read_value_2_reg <= read_value_1_reg;
    end

    // Clear for exactly 2 x 2^I cycles after reset
    clear_timing :
    assert property (@(posedge clk) !started_reg || rst || clearing == clear);

    // Take each commit add at once and each undo in arrival order, exactly when the update
    // order says
    take_matches :
    assert property (@(posedge clk) !started_reg || rst || m_take_valid == take_commit);
    take_session :
    assert property (@(posedge clk) !m_take_valid || m_take_session == s_commit_add_session);
    give_matches :
    assert property (@(posedge clk) !started_reg || rst || m_give_valid == take_undo);
    adjust_matches :
    assert property (@(posedge clk) !started_reg || rst || dut.take_adjust == take_adjust);

    // Answer every host request once
    host_done_matches :
    assert property (@(posedge clk) !started_reg || rst || m_host_done == (done_1_reg || read_answer_2_reg));

    // Lemmas tying the store to the harness, so the induction closes
    reg busy_reg;
    reg base_1_reg;
    reg write_exposure_1_reg;
    reg write_used_1_reg;
    reg read_exposure_1_reg;
    reg read_used_1_reg;
    reg [ENTRY_WIDTH-1:0] entry_1_reg;
    reg [SESSION_WIDTH-1:0] session_1_reg;
    wire write_exposure = take_commit || take_undo || take_adjust && !request_used;
    wire write_used = take_commit || take_undo || take_adjust && request_used;
    wire [ENTRY_WIDTH-1:0] write_entry = take_adjust || take_read ? request_index :
        base_valid ? {base_instrument, base_side} : update_entry;
    wire [SESSION_WIDTH-1:0] write_session = take_adjust || take_read ? request_index[SESSION_WIDTH-1:0] :
        base_valid ? base_session : update_session;
    always @(posedge clk) begin
        if (rst) begin
            busy_reg <= 1'b0;
            base_1_reg <= 1'b0;
            write_exposure_1_reg <= 1'b0;
            write_used_1_reg <= 1'b0;
        end else begin
            if (host_handshake) busy_reg <= 1'b1;
            else if (m_host_done) busy_reg <= 1'b0;
            base_1_reg <= base_valid;
            write_exposure_1_reg <= write_exposure;
            write_used_1_reg <= write_used;
        end
        read_exposure_1_reg <= !rst && !clear && (base_valid || write_exposure || take_read && !request_used);
        read_used_1_reg <= !rst && !clear && (base_valid || write_used || take_read && request_used);
        entry_1_reg <= write_entry;
        session_1_reg <= write_session;
    end

    wire [ENTRY_WIDTH:0] cleared = ENTRIES[ENTRY_WIDTH:0] - clear_left_reg;

    wire [4:0] host_stage = {adjust_reg, read_reg, read_answer_1_reg, read_answer_2_reg, done_1_reg};
    lemma_clear_left :
    assert property (@(posedge clk) !started_reg || clear_left_reg <= ENTRIES[ENTRY_WIDTH:0]);
    lemma_clear :
    assert property (@(posedge clk) !started_reg || rst || !clear ||
        (dut.clear_index_reg == cleared[ENTRY_WIDTH-1:0] && !dut.store_exposure_reg &&
        !dut.store_used_reg && !dut.retire_exposure_reg && !dut.retire_used_reg &&
        !dut.fetch_exposure_reg && !dut.fetch_used_reg));
    lemma_host_stage :
    assert property (@(posedge clk) !started_reg || rst ||
        (busy_reg == |host_stage && (host_stage & (host_stage - 5'd1)) == 5'd0));
    lemma_host :
    assert property (@(posedge clk) !started_reg || rst ||
        (dut.host_busy_reg == busy_reg && dut.host_waiting_reg == (adjust_reg || read_reg) &&
        dut.fetch_host_reg == read_answer_1_reg &&
        dut.host_done_reg == (done_1_reg || read_answer_2_reg)));
    lemma_host_request :
    assert property (@(posedge clk) !started_reg || rst || !(adjust_reg || read_reg) ||
        ((dut.host_select_reg == HOST_STORE_USED) == adjust_used_reg &&
        dut.host_index_reg[ENTRY_WIDTH-1:0] == adjust_index_reg &&
        (dut.host_select_reg == HOST_STORE_USED || dut.host_select_reg == HOST_STORE_EXPOSURE) &&
        dut.host_write_reg == adjust_reg && (!adjust_reg || dut.host_word_reg == HOST_STORE_ADJUST)));
    lemma_host_answer :
    assert property (@(posedge clk) !started_reg || rst || !read_answer_1_reg ||
        dut.fetch_host_used_reg == answer_used_1_reg);
    lemma_fetch :
    assert property (@(posedge clk) !started_reg || rst ||
        (dut.fetch_exposure_reg == write_exposure_1_reg && dut.fetch_used_reg == write_used_1_reg &&
        dut.fetch_base_reg == base_1_reg));
    lemma_fetch_keys :
    assert property (@(posedge clk) !started_reg || rst ||
        (!read_exposure_1_reg || dut.fetch_exposure_key_reg == entry_1_reg) &&
        (!read_used_1_reg || dut.fetch_used_key_reg == session_1_reg));
    lemma_view_clear :
    assert property (@(posedge clk) !started_reg || rst || !clear || (!view_reg && !view_1_reg));
    lemma_view_base :
    assert property (@(posedge clk) !started_reg || rst || !view_1_reg || view_reg);
    lemma_view :
    assert property (@(posedge clk) !started_reg || rst || !view_reg ||
        (dut.view_exposure_key_reg == view_entry_reg && dut.view_used_key_reg == view_session_reg));
    lemma_undo_count :
    assert property (@(posedge clk) !started_reg || rst || (dut.undo_count_reg == undo_count_reg &&
        undo_count_reg <= 3'(UNDO_DEPTH) && dut.undo_write_reg - dut.undo_read_reg == undo_count_reg[1:0]));

    genvar k;
    generate
        if (RATES == 0) begin : g_values
            wire [63:0] exposure_ram = dut.u_exposure_ram.u_formal_ram.data[watch_entry_reg];
            wire [63:0] used_ram = dut.u_used_ram.u_formal_ram.data[watch_session_reg];
            wire [63:0] stored_exposure = dut.store_exposure_reg &&
                dut.store_exposure_key_reg == watch_entry_reg ? dut.store_exposure_value_reg : exposure_ram;
            wire [63:0] stored_used = dut.store_used_reg &&
                dut.store_used_key_reg == watch_session_reg ? dut.store_used_value_reg : used_ram;

            // Give the undo at the head of the queue
            give_session :
            assert property (@(posedge clk) !started_reg || rst || !m_give_valid ||
                m_give_session == undo_session);

            // Store the sum of every update taken for the watched entries, neither lost nor doubled
            exposure_stored :
            assert property (@(posedge clk) !started_reg || rst || clear ||
                stored_exposure == exposure_1_reg);
            used_stored :
            assert property (@(posedge clk) !started_reg || rst || clear || stored_used == used_1_reg);

            // Show the open order every update taken two or more cycles earlier
            exposure_view :
            assert property (@(posedge clk) !started_reg || rst || !view_1_reg || clear ||
                view_entry_reg != watch_entry_reg || view_exposure == exposure_1_reg);
            used_view :
            assert property (@(posedge clk) !started_reg || rst || !view_1_reg || clear ||
                view_session_reg != watch_session_reg || view_used == used_1_reg);

            // Answer a host read with every update taken before it
            read_answer :
            assert property (@(posedge clk) !started_reg || rst || !read_answer_2_reg ||
                !read_watched_2_reg || m_host_rdata == read_value_2_reg);

            // Lemmas on the values
            lemma_clear_values :
            assert property (@(posedge clk) !started_reg || rst || !clear ||
                (exposure_reg == 64'd0 && used_reg == 64'd0 &&
                (cleared == 0 || (exposure_1_reg == 64'd0 && used_1_reg == 64'd0))));
            lemma_clear_exposure :
            assert property (@(posedge clk) !started_reg || rst || !clear ||
                {1'b0, watch_entry_reg} >= cleared || exposure_ram == 64'd0);
            lemma_clear_used :
            assert property (@(posedge clk) !started_reg || rst || !clear ||
                {1'b0, watch_session_reg} >= cleared || used_ram == 64'd0);
            lemma_host_delta :
            assert property (@(posedge clk) !started_reg || rst || !adjust_reg ||
                dut.host_wdata_reg == adjust_delta_reg);
            lemma_fetch_exposure :
            assert property (@(posedge clk) !started_reg || rst || !read_exposure_1_reg ||
                entry_1_reg != watch_entry_reg || dut.exposure_old == exposure_1_reg);
            lemma_fetch_used :
            assert property (@(posedge clk) !started_reg || rst || !read_used_1_reg ||
                session_1_reg != watch_session_reg || dut.used_old == used_1_reg);
            lemma_sum_exposure :
            assert property (@(posedge clk) !started_reg || rst || !write_exposure_1_reg ||
                entry_1_reg != watch_entry_reg || dut.exposure_sum == exposure_reg);
            lemma_sum_used :
            assert property (@(posedge clk) !started_reg || rst || !write_used_1_reg ||
                session_1_reg != watch_session_reg || dut.used_sum == used_reg);
            lemma_retire :
            assert property (@(posedge clk) !started_reg || rst || clear ||
                (!(dut.retire_exposure_reg && dut.retire_exposure_key_reg == watch_entry_reg) ||
                dut.retire_exposure_value_reg == exposure_ram) &&
                (!(dut.retire_used_reg && dut.retire_used_key_reg == watch_session_reg) ||
                dut.retire_used_value_reg == used_ram));

            for (k = 0; k < UNDO_DEPTH; k = k + 1) begin : g_undo
                wire [1:0] slot = dut.undo_read_reg + k[1:0];
                wire [UNDO_WIDTH-1:0] stored_undo = dut.u_formal_undo.data[slot];
                wire [UNDO_WIDTH-1:0] shadow_undo = undo_reg[k];
                lemma_undo :
                assert property (@(posedge clk) !started_reg || rst || undo_count_reg <= k ||
                    stored_undo == shadow_undo);
            end

        // Reach updates of the watched entry back to back, a saturated sum, a full undo queue and a
        // read of the watched entry
        cover_back_to_back :
        cover property (@(posedge clk) !rst && take_undo && write_exposure_1_reg && update_entry == watch_entry_reg &&
            entry_1_reg == watch_entry_reg);
        cover_saturated :
        cover property (@(posedge clk) !rst && exposure_reg == MOST);
        cover_queue_full :
        cover property (@(posedge clk) !rst && undo_count_reg == 3'(UNDO_DEPTH));
        cover_read :
        cover property (@(posedge clk) !rst && read_answer_2_reg && read_watched_2_reg && m_host_rdata != 64'd0);
        end

        if (RATES != 0) begin : g_rates
            // Orders start 3 cycles apart at the least and commit 10 apart, and each undo
            // follows a commit add of an order still awaiting its result, of which there are
            // at most TRACK_DEPTH
            reg [3:0] base_gap_reg;
            reg [3:0] commit_gap_reg;
            reg [2:0] credit_reg;
            reg [4:0] adjust_wait_reg;
            reg [3:0] undo_wait_reg[0:UNDO_DEPTH-1];
            wire undo_gone = s_undo_valid || resolve;

            always @(posedge clk) begin
                if (rst) begin
                    base_gap_reg <= 4'd15;
                    commit_gap_reg <= 4'd15;
                    credit_reg <= 3'd0;
                end else begin
                    base_gap_reg <= base_valid ? 4'd0 : base_gap_reg + {3'd0, base_gap_reg != 4'd15};
                    commit_gap_reg <= s_commit_add_valid ? 4'd0 :
                        commit_gap_reg + {3'd0, commit_gap_reg != 4'd15};
                    credit_reg <= credit_reg + {2'd0, s_commit_add_valid} - {2'd0, undo_gone};
                end
                if (rst || host_handshake) adjust_wait_reg <= 5'd0;
                else if (adjust_reg && !clear) adjust_wait_reg <= adjust_wait_reg + {4'd0, adjust_wait_reg != 5'd31};
            end

            always @(*) begin
                if (started_reg && !rst) begin
                    assume (!base_valid || base_gap_reg >= 4'd2);
                    assume (!s_commit_add_valid || commit_gap_reg >= 4'd9);
                    assume (!undo_gone || (credit_reg != 3'd0 && !clear));
                    assume (!(s_undo_valid && resolve));
                    assume (credit_reg + {2'd0, s_commit_add_valid} <= 3'(TRACK_DEPTH));
                end
            end

            // Age the waiting undos with the queue
            integer j;
            always @(posedge clk) begin
                for (j = 0; j < UNDO_DEPTH; j = j + 1) begin
                    if (j < undo_count_reg) undo_wait_reg[j] <= undo_wait_reg[j] + 4'd1;
                end
                if (take_undo && undo_count_reg != 3'd0) begin
                    for (j = 0; j < UNDO_DEPTH - 1; j = j + 1) undo_wait_reg[j] <= undo_wait_reg[j+1] + 4'd1;
                end
                if (s_undo_valid && !(take_undo && undo_count_reg == 3'd0)) begin
                    for (j = 0; j < UNDO_DEPTH; j = j + 1) begin
                        if (j == undo_count_reg - (take_undo ? 3'd1 : 3'd0)) undo_wait_reg[j] <= 4'd1;
                    end
                end
            end

            // Take an undo within UNDO_WAIT cycles of its arrival and an adjustment within
            // ADJUST_WAIT cycles of its handshake, the clear aside
            for (k = 0; k < UNDO_DEPTH; k = k + 1) begin : g_undo_wait
                wire [3:0] waited = undo_wait_reg[k];
                undo_bounded :
                assert property (@(posedge clk) !started_reg || rst || undo_count_reg <= k ||
                    waited <= UNDO_WAIT);
            end
            adjust_bounded :
            assert property (@(posedge clk) !started_reg || rst || !adjust_reg || adjust_wait_reg <= ADJUST_WAIT);

            // Reach the longest waits
            cover_undo_wait :
            cover property (@(posedge clk) !rst && take_undo && undo_count_reg != 3'd0 && g_undo_wait[0].waited == 4'd4);
            cover_adjust_wait :
            cover property (@(posedge clk) !rst && take_adjust && adjust_wait_reg == 5'd9);
        end
    endgenerate

endmodule

// Expose the undo queue and the RAM words, which a hierarchical name cannot read
module coa_risk_exposure_formal_words #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [WIDTH-1:0] data[0:DEPTH-1]
    /* verilator lint_on UNUSEDSIGNAL */
);
endmodule

bind coa_risk_exposure coa_risk_exposure_formal_words #(
    .WIDTH(UNDO_WIDTH),
    .DEPTH(UNDO_DEPTH)
) u_formal_undo (
    .data(undo_mem)
);

bind coa_ram_1r1w coa_risk_exposure_formal_words #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_formal_ram (
    .data(g_flops.mem)
);

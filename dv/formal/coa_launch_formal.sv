// Order launch proof harness

`include "coa_widths.vh"

module coa_launch_formal #(
    parameter SESSION_WIDTH  = 1,
    parameter TEMPLATE_WIDTH = 1
) (
    input wire clk,
    input wire rst,

    input wire                      s_trig_valid,
    input wire [SESSION_WIDTH-1:0]  s_trig_session,
    input wire [TEMPLATE_WIDTH-1:0] s_trig_template,
    input wire                      s_field_valid,
    input wire [               8:0] s_field_offset,
    input wire [              31:0] s_field_data,
    input wire                      s_decision_commit,
    input wire                      s_decision_abort,
    input wire                      m_order_tready,

    input wire [`COA_DESC_WIDTH-1:0] desc_rd_data,
    input wire                       desc_rd_valid,
    input wire [               31:0] hdr_rd_data,
    input wire [               31:0] msg_rd_data,
    input wire                       hold_valid,
    input wire [SESSION_WIDTH+TEMPLATE_WIDTH-1:0] hold_addr,

    input wire [ 3:0] st_state,
    input wire        st_closing,
    input wire [13:0] st_credit,
    input wire [10:0] st_eff_mss,
    input wire [31:0] st_rcv_nxt,
    input wire        st_ws_ok,
    input wire [15:0] st_rcv_wnd,
    input wire [15:0] st_syn_wnd,
    input wire [15:0] st_ip_sum,
    input wire [15:0] st_tcp_sum,

    input wire                     s_fin_req_valid,
    input wire [SESSION_WIDTH-1:0] s_fin_req_session,
    input wire                     reset_valid,
    input wire [SESSION_WIDTH-1:0] reset_session,

    // Pick the watched order among the accepted triggers
    input wire watch_pick
);

    `include "coa_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam [10:0] HEADER = 11'd54;

    wire s_trig_ready;
    wire [31:0] m_order_tdata;
    wire [3:0] m_order_tkeep;
    wire m_order_tvalid;
    wire m_order_tlast;
    wire m_order_tuser;
    wire [SESSION_WIDTH-1:0] st_rd_session;
    wire [31:0] st_snd_nxt;
    wire nxt_wr_valid;
    wire [SESSION_WIDTH-1:0] nxt_wr_session;
    wire [31:0] nxt_wr_value;
    wire nxt_wr_fin;
    wire hdr_rd_en;
    wire [SESSION_WIDTH+3:0] hdr_rd_addr;
    wire msg_rd_en;
    wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] msg_rd_addr;

    coa_launch #(
        .SESSION_WIDTH (SESSION_WIDTH),
        .TEMPLATE_WIDTH(TEMPLATE_WIDTH),
        .RING_WIDTH    (12)
    ) dut (
        .clk              (clk),
        .rst              (rst),
        .s_trig_valid     (s_trig_valid),
        .s_trig_ready     (s_trig_ready),
        .s_trig_session   (s_trig_session),
        .s_trig_template  (s_trig_template),
        .s_field_valid    (s_field_valid),
        .s_field_offset   (s_field_offset),
        .s_field_data     (s_field_data),
        .s_decision_commit(s_decision_commit),
        .s_decision_abort (s_decision_abort),
        .m_result_valid   (),
        .m_result_code    (),
        .m_result_session (),
        .m_result_seq     (),
        .m_result_length  (),
        .m_order_tdata    (m_order_tdata),
        .m_order_tkeep    (m_order_tkeep),
        .m_order_tvalid   (m_order_tvalid),
        .m_order_tready   (m_order_tready),
        .m_order_tlast    (m_order_tlast),
        .m_order_tuser    (m_order_tuser),
        .order_wait       (),
        .order_checked    (),
        .desc_rd_en       (),
        .desc_rd_addr     (),
        .desc_rd_data     (desc_rd_data),
        .desc_rd_valid    (desc_rd_valid),
        .hdr_rd_en        (hdr_rd_en),
        .hdr_rd_addr      (hdr_rd_addr),
        .hdr_rd_data      (hdr_rd_data),
        .msg_rd_en        (msg_rd_en),
        .msg_rd_addr      (msg_rd_addr),
        .msg_rd_data      (msg_rd_data),
        .use_valid        (),
        .use_addr         (),
        .hold_valid       (hold_valid),
        .hold_addr        (hold_addr),
        .st_rd_session    (st_rd_session),
        .st_state         (st_state),
        .st_closing       (st_closing),
        .st_credit        (st_credit),
        .st_eff_mss       (st_eff_mss),
        .st_snd_nxt       (st_snd_nxt),
        .st_rcv_nxt       (st_rcv_nxt),
        .st_ws_ok         (st_ws_ok),
        .st_rcv_wnd       (st_rcv_wnd),
        .st_syn_wnd       (st_syn_wnd),
        .st_ip_sum        (st_ip_sum),
        .st_tcp_sum       (st_tcp_sum),
        .nxt_wr_valid     (nxt_wr_valid),
        .nxt_wr_session   (nxt_wr_session),
        .nxt_wr_value     (nxt_wr_value),
        .nxt_wr_fin       (nxt_wr_fin),
        .ack_sent_valid   (),
        .ack_sent_session (),
        .ack_sent_value   (),
        .tap_valid        (),
        .tap_session      (),
        .tap_seq          (),
        .tap_data         (),
        .tap_keep         (),
        .tap_first        (),
        .tap_last         (),
        .tap_commit       (),
        .s_fin_req_valid  (s_fin_req_valid),
        .s_fin_req_ready  (),
        .s_fin_req_session(s_fin_req_session),
        .fin_done_valid   (),
        .fin_done_session (),
        .reset_valid      (reset_valid),
        .reset_session    (reset_session),
        .inflight_valid   (),
        .inflight_session (),
        .field_drop       (),
        .decision_drop    ()
    );

    // Start in reset
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst);

    // Keep SND.NXT of each session from the writes of launch, as the table would
    reg [31:0] snd_nxt_reg[0:SESSIONS-1];
    always @(posedge clk) begin
        if (nxt_wr_valid) snd_nxt_reg[nxt_wr_session] <= nxt_wr_value;
    end
    assign st_snd_nxt = snd_nxt_reg[st_rd_session];

    // Frame ends on the order stream
    wire trig_fire = s_trig_valid && s_trig_ready;
    wire transfer = m_order_tvalid && m_order_tready;
    wire transfer_last = transfer && m_order_tlast;
    wire order_write = nxt_wr_valid && !nxt_wr_fin;
    wire clean_end = transfer_last && !m_order_tuser;

    // Advance SND.NXT exactly in the last transfer of a frame without tuser
    write_at_clean_end :
    assert property (@(posedge clk) rst || !order_write || clean_end);
    clean_end_writes :
    assert property (@(posedge clk) rst || !clean_end || order_write);

    // Watch one accepted order, chosen freely. Its frame is told apart by the launch slot it
    // was given, which is free again only after the order has finished or been refused.
    reg watching_reg;
    reg watch_slot_reg;
    reg [SESSION_WIDTH-1:0] watch_session_reg;
    reg decided_reg;
    reg abort_reg;
    reg frame_done_reg;
    reg [10:0] bytes_reg;

    wire decision = s_decision_commit || s_decision_abort;
    wire watch_start = trig_fire && watch_pick && !watching_reg;
    wire slot_reused = trig_fire && watching_reg && dut.alloc_slot == watch_slot_reg;
    wire watch_beat = watching_reg && !frame_done_reg && transfer && dut.out_slot_reg == watch_slot_reg;
    wire [2:0] keep_bytes = {2'd0, m_order_tkeep[0]} + {2'd0, m_order_tkeep[1]} +
        {2'd0, m_order_tkeep[2]} + {2'd0, m_order_tkeep[3]};
    wire [10:0] bytes_now = bytes_reg + {8'd0, keep_bytes};
    wire watch_last = watch_beat && m_order_tlast;

    // Take the first decision after the handshake, before any later trigger is accepted
    wire decided_now = decided_reg || (watching_reg && decision && !trig_fire);
    wire abort_now = decided_reg ? abort_reg : s_decision_abort;

    always @(posedge clk) begin
        if (rst) begin
            watching_reg <= 1'b0;
        end else begin
            if (watch_start) begin
                watching_reg      <= 1'b1;
                watch_slot_reg    <= dut.alloc_slot;
                watch_session_reg <= s_trig_session;
                decided_reg       <= decision;
                abort_reg         <= s_decision_abort;
                frame_done_reg    <= 1'b0;
                bytes_reg         <= 11'd0;
            end else if (slot_reused) begin
                watching_reg <= 1'b0;
            end else if (watching_reg) begin
                if (!decided_reg && decision && !trig_fire) begin
                    decided_reg <= 1'b1;
                    abort_reg   <= s_decision_abort;
                end
                if (trig_fire) decided_reg <= 1'b1;
                if (watch_beat) bytes_reg <= bytes_now;
                if (watch_last) frame_done_reg <= 1'b1;
            end
        end
    end

    // End an aborted order's frame with tuser, and send a frame without tuser only when committed
    aborted_frame_flagged :
    assert property (@(posedge clk) rst || !watch_last || !decided_now || !abort_now ||
        m_order_tuser);
    clean_frame_committed :
    assert property (@(posedge clk) rst || !watch_last || m_order_tuser ||
        (decided_now && !abort_now));

    // Advance SND.NXT of the order's session by its message length
    wire [31:0] watched_nxt = snd_nxt_reg[watch_session_reg];
    wire [10:0] message_bytes = bytes_now - HEADER;
    advance_by_length :
    assert property (@(posedge clk) rst || !watch_last || m_order_tuser ||
        (order_write && nxt_wr_session == watch_session_reg &&
         nxt_wr_value == watched_nxt + {21'd0, message_bytes}));

    // Tie the watch to the slot state of launch to close the induction
    wire [1:0] slot_valid = dut.slot_valid_reg;
    wire [1:0] slot_decided = dut.slot_decided_reg;
    wire [1:0] slot_commit = dut.slot_commit_reg;
    wire [1:0] slot_forced = dut.slot_forced_reg;
    wire [1:0] slot_checked = dut.slot_checked_reg;
    wire [1:0] slot_loaded = dut.slot_loaded_reg;
    wire [1:0] slot_tx_done = dut.slot_tx_done_reg;
    wire out_valid = dut.out_valid_reg;
    wire out_slot = dut.out_slot_reg;
    wire out_clean_last = out_valid && m_order_tlast && !m_order_tuser;
    wire out_committed = slot_decided[out_slot] && slot_commit[out_slot] && !slot_forced[out_slot];
    wire stage2_on_out = dut.stage2_valid_reg && dut.stage2_slot_reg == out_slot;
    wire stage1_on_out = dut.stage1_valid_reg && dut.stage1_slot_reg == out_slot;

    lemma_out_slot_valid :
    assert property (@(posedge clk) rst || !out_valid || (slot_valid[out_slot] && slot_checked[out_slot]));
    lemma_out_not_staged :
    assert property (@(posedge clk) rst || !out_valid || (!stage2_on_out && !stage1_on_out));
    lemma_out_last_loaded :
    assert property (@(posedge clk) rst || !out_valid || !m_order_tlast || slot_loaded[out_slot]);
    lemma_out_not_last :
    assert property (@(posedge clk) rst || !out_valid || m_order_tlast || !slot_loaded[out_slot]);
    lemma_out_flag :
    assert property (@(posedge clk) rst || !out_valid || !m_order_tlast ||
        m_order_tuser == !out_committed);
    lemma_out_not_done :
    assert property (@(posedge clk) rst || !out_valid || !slot_tx_done[out_slot]);
    lemma_loaded_decided :
    assert property (@(posedge clk) rst || !slot_valid[0] || !slot_loaded[0] || slot_decided[0] ||
        slot_forced[0]);
    lemma_loaded_decided_1 :
    assert property (@(posedge clk) rst || !slot_valid[1] || !slot_loaded[1] || slot_decided[1] ||
        slot_forced[1]);
    lemma_done_loaded :
    assert property (@(posedge clk) rst || !slot_valid[0] || !slot_tx_done[0] || slot_loaded[0]);
    lemma_done_loaded_1 :
    assert property (@(posedge clk) rst || !slot_valid[1] || !slot_tx_done[1] || slot_loaded[1]);
    lemma_load_not_loaded :
    assert property (@(posedge clk) rst || !slot_valid[dut.load_slot_reg] ||
        !slot_loaded[dut.load_slot_reg] || slot_loaded[~dut.load_slot_reg]);

    wire watch_valid = watching_reg && slot_valid[watch_slot_reg];
    lemma_watch_decided :
    assert property (@(posedge clk) rst || !watch_valid || decided_reg == slot_decided[watch_slot_reg]);
    lemma_watch_abort :
    assert property (@(posedge clk) rst || !watch_valid || !decided_reg ||
        abort_reg == !slot_commit[watch_slot_reg]);
    lemma_watch_done :
    assert property (@(posedge clk) rst || !watch_valid || frame_done_reg == slot_tx_done[watch_slot_reg]);
    lemma_watch_freed :
    assert property (@(posedge clk) rst || !watching_reg || watch_valid || frame_done_reg ||
        !(out_valid && out_slot == watch_slot_reg));
    genvar k;
    generate
        for (k = 0; k < 2; k = k + 1) begin : g_slot_lemma
            wire valid = slot_valid[k];
            wire cut = dut.slot_cut_reg[k];
            lemma_abort_cut :
            assert property (@(posedge clk) rst || !valid || !slot_decided[k] || slot_commit[k] || cut);
            lemma_forced_cut :
            assert property (@(posedge clk) rst || !valid || !slot_forced[k] || cut);
            lemma_cut_not_clean :
            assert property (@(posedge clk) rst || !valid || !cut || slot_forced[k] ||
                (slot_decided[k] && !slot_commit[k]));
            lemma_stage2_unchecked :
            assert property (@(posedge clk) rst || !dut.stage2_valid_reg ||
                dut.stage2_slot_reg != k || (valid && !slot_checked[k] && !slot_loaded[k]));
            lemma_unchecked_staged :
            assert property (@(posedge clk) rst || !valid || slot_checked[k] ||
                (dut.stage1_valid_reg && dut.stage1_slot_reg == k) ||
                (dut.stage2_valid_reg && dut.stage2_slot_reg == k));
            lemma_stage1_unchecked :
            assert property (@(posedge clk) rst || !dut.stage1_valid_reg ||
                dut.stage1_slot_reg != k || (valid && !slot_checked[k] && !slot_loaded[k]));
        end
    endgenerate

    // Relate sequence numbers, lengths and beat counts of the slots
    wire head = dut.head_reg;
    wire watch_slot = watch_slot_reg;
    wire [7:0] out_beat = dut.out_beat_reg;
    wire [7:0] load_beat = dut.load_beat_reg;
    wire load_slot = dut.load_slot_reg;
    generate
        for (k = 0; k < 2; k = k + 1) begin : g_sequence_lemma
            wire valid = slot_valid[k];
            wire other = slot_valid[1-k];
            wire [8:0] length = dut.u_formal_slots.length[k];
            wire [9:0] frame_end = {1'b0, length} + HEADER[9:0] - 10'd1;
            wire [SESSION_WIDTH-1:0] session = dut.u_formal_slots.session[k];
            wire other_counts = other && head == (1 - k) && slot_checked[1-k] && slot_commit[1-k] &&
                !slot_forced[1-k] && !slot_tx_done[1-k] && dut.u_formal_slots.session[1-k] == session;
            wire [31:0] expected_seq = snd_nxt_reg[session] +
                (other_counts ? {23'd0, dut.u_formal_slots.length[1-k]} : 32'd0);
            lemma_seq :
            assert property (@(posedge clk) rst || !valid || !slot_checked[k] || slot_forced[k] ||
                slot_tx_done[k] || dut.u_formal_slots.seq[k] == expected_seq);
            lemma_seq_end :
            assert property (@(posedge clk) rst || !valid || !dut.slot_first_tx_reg[k] ||
                dut.u_formal_slots.seq_end[k] == dut.u_formal_slots.seq[k] + {23'd0, length});
            lemma_last_beat :
            assert property (@(posedge clk) rst || !valid || !slot_checked[k] ||
                dut.u_formal_slots.last_beat[k] == frame_end[9:2]);
            lemma_last_keep :
            assert property (@(posedge clk) rst || !valid || !slot_checked[k] ||
                dut.u_formal_slots.last_keep[k] == (frame_end[1:0] == 2'd0 ? 4'b0001 :
                frame_end[1:0] == 2'd1 ? 4'b0011 : frame_end[1:0] == 2'd2 ? 4'b0111 : 4'b1111));
            lemma_loaded_on_line :
            assert property (@(posedge clk) rst || !valid || !slot_loaded[k] || slot_tx_done[k] ||
                (out_valid && out_slot == k && m_order_tlast));
            lemma_first_checked :
            assert property (@(posedge clk) rst || !valid || !dut.slot_first_tx_reg[k] || slot_checked[k]);
            lemma_first_sent :
            assert property (@(posedge clk) rst || !valid || !slot_tx_done[k] || dut.slot_first_tx_reg[k]);
            lemma_older_leaving :
            assert property (@(posedge clk) rst || !out_valid || out_slot != k || !other ||
                head != (1 - k) || (slot_tx_done[1-k] && out_beat == 8'd0));
            lemma_loading_next :
            assert property (@(posedge clk) rst || !out_valid || out_slot != k || m_order_tlast ||
                (load_slot == k && load_beat == out_beat + 8'd1));
        end
    endgenerate
    lemma_load_position :
    assert property (@(posedge clk) rst || load_beat == 8'd0 ||
        (slot_valid[load_slot] && !slot_loaded[load_slot] && slot_checked[load_slot] &&
         load_beat <= dut.u_formal_slots.last_beat[load_slot]));
    lemma_out_position :
    assert property (@(posedge clk) rst || !out_valid ||
        out_beat <= dut.u_formal_slots.last_beat[out_slot]);
    lemma_older_decided :
    assert property (@(posedge clk) rst || !slot_valid[~head] || slot_decided[head]);
    lemma_load_head :
    assert property (@(posedge clk) rst ||
        load_slot == ((slot_valid[head] && slot_loaded[head] &&
        !(slot_valid[~head] && slot_loaded[~head])) ? ~head : head));
    lemma_younger_waits :
    assert property (@(posedge clk) rst || !slot_valid[~head] || slot_tx_done[head] ||
        (!slot_loaded[~head] && !dut.slot_first_tx_reg[~head] && !(out_valid && out_slot == ~head)));
    lemma_younger_after_load :
    assert property (@(posedge clk) rst || !slot_valid[~head] || slot_loaded[head] ||
        (load_slot == head && !slot_loaded[~head]));
    lemma_order_write :
    assert property (@(posedge clk) rst || !order_write ||
        (out_valid && out_slot == head && slot_valid[head] && !slot_tx_done[head] &&
         slot_decided[head] && slot_commit[head] && !slot_forced[head] &&
         nxt_wr_session == dut.u_formal_slots.session[head] &&
         nxt_wr_value == dut.u_formal_slots.seq[head] + {23'd0, dut.u_formal_slots.length[head]}));
    lemma_fin_write :
    assert property (@(posedge clk) rst || !nxt_wr_valid || !nxt_wr_fin ||
        (!(slot_valid[0] && dut.u_formal_slots.session[0] == nxt_wr_session) &&
         !(slot_valid[1] && dut.u_formal_slots.session[1] == nxt_wr_session)));
    lemma_first_beat_flag :
    assert property (@(posedge clk) rst || !out_valid ||
        dut.slot_first_tx_reg[out_slot] == (out_beat != 8'd0));
    lemma_load_first :
    assert property (@(posedge clk) rst || load_beat == 8'd0 || (out_valid && out_slot == load_slot) ||
        dut.slot_first_tx_reg[load_slot]);
    lemma_load_not_first :
    assert property (@(posedge clk) rst || load_beat != 8'd0 || !slot_valid[load_slot] ||
        slot_loaded[load_slot] || !dut.slot_first_tx_reg[load_slot]);
    lemma_check_order2 :
    assert property (@(posedge clk) rst || !dut.stage2_valid_reg || dut.stage2_slot_reg == head ||
        !slot_valid[head] || slot_checked[head]);
    lemma_check_order1 :
    assert property (@(posedge clk) rst || !dut.stage1_valid_reg || dut.stage1_slot_reg == head ||
        !slot_valid[head] || slot_checked[head] ||
        (dut.stage2_valid_reg && dut.stage2_slot_reg == head));
    lemma_checked_in_order :
    assert property (@(posedge clk) rst || !slot_valid[~head] || !slot_checked[~head] ||
        slot_checked[head]);
    lemma_head_valid :
    assert property (@(posedge clk) rst || slot_valid == 2'b00 || slot_valid[head]);
    lemma_clean_last_natural :
    assert property (@(posedge clk) rst || !out_clean_last ||
        (out_beat == dut.u_formal_slots.last_beat[out_slot] && m_order_tkeep == dut.u_formal_slots.last_keep[out_slot]));
    lemma_full_beats :
    assert property (@(posedge clk) rst || !out_valid || m_order_tlast || m_order_tkeep == 4'hF);

    // Count the watched frame's bytes from the loader's position
    wire [7:0] watch_sent = (out_valid && out_slot == watch_slot) ? out_beat :
        (load_slot == watch_slot && !slot_loaded[watch_slot]) ? load_beat : 8'd0;
    lemma_watch_bytes :
    assert property (@(posedge clk) rst || !watch_valid || frame_done_reg ||
        bytes_reg == {1'b0, watch_sent, 2'b00});
    lemma_watch_session :
    assert property (@(posedge clk) rst || !watch_valid || watch_session_reg == dut.u_formal_slots.session[watch_slot]);

    lemma_stages_apart :
    assert property (@(posedge clk) rst || !dut.stage1_valid_reg || !dut.stage2_valid_reg ||
        dut.stage1_slot_reg != dut.stage2_slot_reg);
    lemma_one_open :
    assert property (@(posedge clk) rst || (slot_valid & ~slot_decided) != 2'b11);
    lemma_free_quiet :
    assert property (@(posedge clk) rst || !out_valid || slot_valid[out_slot]);

    // Hold the trigger ready low in cycles 1 and 2 of every trigger
    reg [1:0] trigger_age_reg;
    reg [2:0] undecided_age_reg;
    reg refusal_reg;
    always @(posedge clk) begin
        if (rst) begin
            trigger_age_reg   <= 2'b00;
            undecided_age_reg <= 3'b000;
            refusal_reg       <= 1'b0;
        end else begin
            trigger_age_reg   <= {trigger_age_reg[0], trig_fire};
            undecided_age_reg <= {undecided_age_reg[1:0] & {2{!decision}}, trig_fire && !decision};
            refusal_reg       <= dut.check_refuse;
        end
    end
    ready_low_after_trigger :
    assert property (@(posedge clk) rst || trigger_age_reg == 2'b00 || !s_trig_ready);

    // Raise it in cycle 3 of an order undecided through cycle 2 exactly when the order was refused
    ready_tells_refusal :
    assert property (@(posedge clk) rst || !undecided_age_reg[2] || s_trig_ready == refusal_reg);
    lemma_trigger_stages :
    assert property (@(posedge clk) rst ||
        trigger_age_reg == {dut.stage2_valid_reg, dut.stage1_valid_reg});

    // Tag every template word with its address
    // The reader and the loader never branch on a word's value, so memories whose words carry
    // their own address in the low bits show every word that is lost, repeated or out of place.
    localparam TAG_WIDTH = SESSION_WIDTH + TEMPLATE_WIDTH + 7;

    function [TAG_WIDTH-1:0] word_tag;
        input [SESSION_WIDTH-1:0] session;
        input [TEMPLATE_WIDTH-1:0] template;
        input [7:0] beat;
        begin
            if (beat < BEAT_PAYLOAD) begin
                word_tag = {1'b1, {(TEMPLATE_WIDTH + 2) {1'b0}}, session, beat[3:0]};
            end else begin
                word_tag = {1'b0, session, template, beat[5:0] - BEAT_PAYLOAD[5:0]};
            end
        end
    endfunction

    reg header_read_reg;
    reg [SESSION_WIDTH+3:0] header_address_reg;
    reg message_read_reg;
    reg [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] message_address_reg;
    always @(posedge clk) begin
        header_read_reg     <= hdr_rd_en;
        header_address_reg  <= hdr_rd_addr;
        message_read_reg    <= msg_rd_en;
        message_address_reg <= msg_rd_addr;
    end

    wire [TAG_WIDTH-1:0] header_tag = {1'b1, {(TEMPLATE_WIDTH + 2) {1'b0}}, header_address_reg};
    wire [TAG_WIDTH-1:0] message_tag = {1'b0, message_address_reg};
    always @(*) begin
        if (header_read_reg) assume (hdr_rd_data[TAG_WIDTH-1:0] == header_tag);
        if (message_read_reg) assume (msg_rd_data[TAG_WIDTH-1:0] == message_tag);
    end

    // Keep tvalid high from a frame's first beat to its last
    reg frame_open_reg;
    always @(posedge clk) frame_open_reg <= !rst && m_order_tvalid && !m_order_tlast;
    no_gap :
    assert property (@(posedge clk) rst || !frame_open_reg || m_order_tvalid);

    // Load every beat with the word of its own index, from the first header word on
    // The expected tags are formed in wires, because the function called inside a clocked
    // assertion gave a false basecase failure under read_slang.
    wire [SESSION_WIDTH-1:0] load_session = dut.u_formal_slots.session[load_slot];
    wire [TEMPLATE_WIDTH-1:0] load_template = dut.u_formal_slots.template[load_slot];
    wire [TAG_WIDTH-1:0] load_tag = word_tag(load_session, load_template, load_beat);
    wire [TAG_WIDTH-1:0] source_tag = dut.src_data[TAG_WIDTH-1:0];
    wire load_now = dut.do_load;
    word_in_order :
    assert property (@(posedge clk) rst || !load_now || source_tag == load_tag);

    // Name the reader's registers
    wire read_slot = dut.u_reader.slot_reg;
    wire [7:0] read_beat = dut.u_reader.beat_reg;
    wire [1:0] read_done = dut.u_reader.done_reg;
    wire [1:0] read_count = dut.u_reader.count_reg;
    wire [1:0] read_tag = dut.u_reader.tag_reg;
    wire read_pending = dut.u_reader.pending_reg;
    wire read_pending_slot = dut.u_reader.pending_slot_reg;
    wire read_pending_header = dut.u_reader.pending_header_reg;
    wire first_valid = dut.u_reader.first_valid_reg;
    wire first_slot = dut.u_reader.first_slot_reg;
    wire first_pending = dut.u_reader.first_pending_reg;
    wire first_pending_slot = dut.u_reader.first_pending_slot_reg;
    wire [TAG_WIDTH-1:0] first_tag = dut.u_reader.first_data_reg[TAG_WIDTH-1:0];
    wire [TAG_WIDTH-1:0] held_tag_0 = dut.u_reader.u_formal_words.data[0][TAG_WIDTH-1:0];
    wire [TAG_WIDTH-1:0] held_tag_1 = dut.u_reader.u_formal_words.data[1][TAG_WIDTH-1:0];
    wire [TAG_WIDTH-1:0] flight_tag = read_pending_header ? header_tag : message_tag;
    wire flight_read = read_pending_header ? header_read_reg : message_read_reg;
    wire [1:0] slot_live = slot_valid & ~slot_loaded;

    // Tie the reader's slot to the head and its words to live slots
    lemma_read_slot_open :
    assert property (@(posedge clk) rst || !slot_valid[read_slot] || !read_done[read_slot] ||
        slot_loaded[read_slot]);
    lemma_loaded_read :
    assert property (@(posedge clk) rst || (read_done | ~(slot_valid & slot_loaded)) == 2'b11);
    lemma_read_back :
    assert property (@(posedge clk) rst || read_slot != head || !slot_valid[head] ||
        !read_done[head] || (slot_valid[~head] && read_done[~head]));
    lemma_read_head :
    assert property (@(posedge clk) rst || read_slot == head ||
        (slot_valid[head] && read_done[head]));
    lemma_held_live :
    assert property (@(posedge clk) rst || ((read_count == 2'd0 || slot_live[read_tag[0]]) &&
        (read_count != 2'd2 || slot_live[read_tag[1]]) && (!first_valid || slot_live[first_slot])));
    lemma_held_order :
    assert property (@(posedge clk) rst || read_count != 2'd2 || read_tag[0] == read_tag[1] ||
        read_tag[0] == load_slot);

    // Count each live slot's words from the loader's beat through the reader's beat
    generate
        for (k = 0; k < 2; k = k + 1) begin : g_reader_lemma
            wire live = slot_live[k];
            wire [SESSION_WIDTH-1:0] session = dut.u_formal_slots.session[k];
            wire [TEMPLATE_WIDTH-1:0] template = dut.u_formal_slots.template[k];
            wire sizing = dut.stage1_valid_reg && dut.stage1_slot_reg == k;
            wire [7:0] read_end = dut.u_formal_slots.last_beat[k] + 8'd1;
            wire first_held_valid = first_valid && first_slot == k;
            wire first_held_flight = first_pending && first_pending_slot == k;
            wire first_held = first_held_valid || first_held_flight;
            wire held_0 = read_count != 2'd0 && read_tag[0] == k;
            wire held_1 = read_count == 2'd2 && read_tag[1] == k;
            wire flight = read_pending && read_pending_slot == k;
            wire [7:0] loaded_beats = (load_slot == k) ? load_beat : 8'd0;
            wire [7:0] after_first = loaded_beats + {7'd0, first_held};
            wire [7:0] after_held = after_first + {7'd0, held_0} + {7'd0, held_1};
            wire [7:0] after_flight = after_held + {7'd0, flight};
            wire [TAG_WIDTH-1:0] first_expected = word_tag(session, template, 8'd0);
            wire [TAG_WIDTH-1:0] held_expected_0 = word_tag(session, template, after_first);
            wire [TAG_WIDTH-1:0] held_expected_1 =
                word_tag(session, template, after_first + {7'd0, held_0});
            wire [TAG_WIDTH-1:0] flight_expected = word_tag(session, template, after_held);
            wire other_complete = !g_reader_lemma[1-k].flight &&
                g_reader_lemma[1-k].after_held == g_reader_lemma[1-k].read_end;

            lemma_first_word_first :
            assert property (@(posedge clk) rst || !live || !first_held || loaded_beats == 8'd0);
            lemma_first_word_tag :
            assert property (@(posedge clk) rst || !live || !first_held_valid ||
                first_tag == first_expected);
            lemma_first_word_read :
            assert property (@(posedge clk) rst || !live || !first_held_flight ||
                (header_read_reg && header_tag == first_expected));
            lemma_held_tag_0 :
            assert property (@(posedge clk) rst || !live || !held_0 ||
                held_tag_0 == held_expected_0);
            lemma_held_tag_1 :
            assert property (@(posedge clk) rst || !live || !held_1 ||
                held_tag_1 == held_expected_1);
            lemma_flight_tag :
            assert property (@(posedge clk) rst || !live || !flight ||
                (flight_read && flight_tag == flight_expected));
            lemma_read_position :
            assert property (@(posedge clk) rst || !live || read_slot != k || read_done[k] ||
                read_beat == after_flight);
            lemma_read_sizing :
            assert property (@(posedge clk) rst || !live || !sizing ||
                (after_flight == 8'd0 && !read_done[k]));
            lemma_read_bound :
            assert property (@(posedge clk) rst || !live || sizing || after_flight <= read_end);
            lemma_read_all :
            assert property (@(posedge clk) rst || !live || sizing ||
                read_done[k] == (after_flight == read_end));
            lemma_read_not_started :
            assert property (@(posedge clk) rst || !live || read_slot == k || read_done[k] ||
                (!held_0 && !held_1 && !flight && loaded_beats == 8'd0));
            lemma_read_behind_load :
            assert property (@(posedge clk) rst || !live || load_slot == k ||
                !(held_0 || held_1 || flight) || !slot_live[1-k] || other_complete);
        end
    endgenerate

    // Reach an order in a slot whose look-ahead word was dropped
    // The reader moves on while its look-ahead word belongs to a slot refused, cut or freed in
    // the same cycle, which is where a word counted as read but never kept shifts a frame.
    wire next_read = ~read_slot;
    wire lookahead_next = (first_valid && first_slot == next_read) ||
        (first_pending && first_pending_slot == next_read) || dut.u_reader.first_go;
    wire next_unwanted = !slot_live[next_read] || dut.flush_now[next_read];
    wire read_moves = dut.cut_flush[read_slot] || (dut.refuse_now[read_slot] && read_slot == head) ||
        (dut.u_reader.main_go && dut.u_reader.read_last);
    wire lookahead_dropped = lookahead_next && next_unwanted && read_moves;
    reg dropped_reg;
    reg dropped_slot_reg;
    always @(posedge clk) begin
        if (rst) begin
            dropped_reg <= 1'b0;
        end else if (lookahead_dropped) begin
            dropped_reg      <= 1'b1;
            dropped_slot_reg <= next_read;
        end
    end
    cover_lookahead_dropped :
    cover property (@(posedge clk) !rst && lookahead_dropped);
    cover_after_dropped :
    cover property (@(posedge clk) !rst && dropped_reg && transfer && out_slot == dropped_slot_reg &&
        out_beat == 8'd1);

    // Reach both ends of a watched order
    cover_committed :
    cover property (@(posedge clk) !rst && watch_last && !m_order_tuser);
    cover_aborted :
    cover property (@(posedge clk) !rst && watch_last && m_order_tuser && decided_now);

endmodule

// Expose the slot arrays, which a hierarchical name cannot read
module coa_launch_formal_slots #(
    parameter SESSION_WIDTH  = 1,
    parameter TEMPLATE_WIDTH = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [             31:0] seq        [0:1],
    input wire [             31:0] seq_end    [0:1],
    input wire [              7:0] last_beat  [0:1],
    input wire [              3:0] last_keep  [0:1],
    input wire [              8:0] length     [0:1],
    input wire [SESSION_WIDTH-1:0] session    [0:1],
    input wire [TEMPLATE_WIDTH-1:0] template  [0:1]
    /* verilator lint_on UNUSEDSIGNAL */
);
endmodule

bind coa_launch coa_launch_formal_slots #(
    .SESSION_WIDTH (SESSION_WIDTH),
    .TEMPLATE_WIDTH(TEMPLATE_WIDTH)
) u_formal_slots (
    .seq      (slot_seq_reg),
    .seq_end  (slot_seq_end_reg),
    .last_beat(slot_last_beat_reg),
    .last_keep(slot_last_keep_reg),
    .length   (slot_length_reg),
    .session  (slot_session_reg),
    .template (slot_template_reg)
);

// Expose the reader's held words
module coa_launch_formal_words (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] data[0:1]
    /* verilator lint_on UNUSEDSIGNAL */
);
endmodule

bind coa_launch_reader coa_launch_formal_words u_formal_words (.data(data_reg));

// Receive FIFO proof harness

module coa_rx_fifo_formal #(
    parameter SESSION_WIDTH = 1
) (
    input wire clk,
    input wire rst,

    input wire        s_beat_valid,
    input wire [31:0] s_beat_data,
    input wire        s_beat_last,
    input wire        plan_valid,
    input wire        plan_enable,
    input wire [ 8:0] plan_start_beat,
    input wire [ 1:0] plan_shift,
    input wire [ 8:0] plan_words,

    input wire                     commit_valid,
    input wire [SESSION_WIDTH-1:0] commit_session,
    input wire [             10:0] commit_bytes,

    input wire m_axis_host_tready,

    // Pick the watched packet among the commits
    input wire watch_pick
);

    wire [10:0] free_words;
    wire packet_room;
    wire [31:0] m_axis_host_tdata;
    wire [3:0] m_axis_host_tkeep;
    wire m_axis_host_tvalid;
    wire m_axis_host_tlast;
    wire [SESSION_WIDTH-1:0] m_axis_host_tdest;

    // Take the word count from the bytes, as the parser does
    wire [8:0] commit_words = commit_bytes[10:2] + {8'd0, commit_bytes[1:0] != 2'd0};

    coa_rx_fifo #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) dut (
        .clk               (clk),
        .rst               (rst),
        .s_beat_valid      (s_beat_valid),
        .s_beat_data       (s_beat_data),
        .s_beat_last       (s_beat_last),
        .plan_valid        (plan_valid),
        .plan_enable       (plan_enable),
        .plan_start_beat   (plan_start_beat),
        .plan_shift        (plan_shift),
        .plan_words        (plan_words),
        .commit_valid      (commit_valid),
        .commit_session    (commit_session),
        .commit_bytes      (commit_bytes),
        .commit_words      (commit_words),
        .free_words        (free_words),
        .packet_room       (packet_room),
        .m_axis_host_tdata (m_axis_host_tdata),
        .m_axis_host_tkeep (m_axis_host_tkeep),
        .m_axis_host_tvalid(m_axis_host_tvalid),
        .m_axis_host_tready(m_axis_host_tready),
        .m_axis_host_tlast (m_axis_host_tlast),
        .m_axis_host_tdest (m_axis_host_tdest)
    );

    // Start in reset
    reg started_reg = 1'b0;
    always @(posedge clk) started_reg <= 1'b1;
    always @(*) if (!started_reg) assume (rst);

    // Count the cycles since the last commit
    reg [1:0] commit_gap_reg;
    always @(posedge clk) begin
        if (rst) commit_gap_reg <= 2'd3;
        else if (commit_valid) commit_gap_reg <= 2'd0;
        else if (commit_gap_reg != 2'd3) commit_gap_reg <= commit_gap_reg + 2'd1;
    end

    // Restrict commits to the parser's contract
    // A commit holds 1 to 1460 bytes, fits the words and packets reported free, and comes at least
    // 3 cycles after the previous one.
    always @(*) begin
        if (!rst && commit_valid) begin
            assume (commit_bytes != 11'd0 && commit_bytes <= 11'd1460);
            assume ({2'd0, commit_words} <= free_words && packet_room);
            assume (commit_gap_reg >= 2'd2);
        end
    end

    // Number the packets committed and delivered
    wire pop = m_axis_host_tvalid && m_axis_host_tready;
    reg [5:0] committed_reg;
    reg [5:0] delivered_reg;
    always @(posedge clk) begin
        if (rst) begin
            committed_reg <= 6'd0;
            delivered_reg <= 6'd0;
        end else begin
            if (commit_valid) committed_reg <= committed_reg + 6'd1;
            if (pop && m_axis_host_tlast) delivered_reg <= delivered_reg + 6'd1;
        end
    end

    // Watch one packet from its commit to its last beat
    reg watching_reg;
    reg [5:0] watch_index_reg;
    reg [SESSION_WIDTH-1:0] watch_session_reg;
    reg [8:0] watch_words_reg;
    reg [10:0] watch_bytes_reg;
    reg [8:0] beats_reg;
    wire watch_beat = watching_reg && pop && delivered_reg == watch_index_reg;
    wire watch_last_beat = beats_reg == watch_words_reg - 9'd1;
    wire [1:0] watch_tail = watch_bytes_reg[1:0];
    wire [3:0] tail_keep = watch_tail == 2'd1 ? 4'b0001 : watch_tail == 2'd2 ? 4'b0011 :
        watch_tail == 2'd3 ? 4'b0111 : 4'b1111;

    always @(posedge clk) begin
        if (rst) begin
            watching_reg <= 1'b0;
        end else if (!watching_reg) begin
            if (commit_valid && watch_pick) begin
                watching_reg      <= 1'b1;
                watch_index_reg   <= committed_reg;
                watch_session_reg <= commit_session;
                watch_words_reg   <= commit_words;
                watch_bytes_reg   <= commit_bytes;
                beats_reg         <= 9'd0;
            end
        end else if (watch_beat) begin
            beats_reg <= beats_reg + 9'd1;
            if (m_axis_host_tlast) watching_reg <= 1'b0;
        end
    end

    // Give out beats only for committed packets
    beat_committed :
    assert property (@(posedge clk) rst || !pop || committed_reg != delivered_reg);

    // Give the watched packet its words in full, tagged with its session, ending at its last word
    watch_dest :
    assert property (@(posedge clk) rst || !watch_beat || m_axis_host_tdest == watch_session_reg);
    watch_last :
    assert property (@(posedge clk) rst || !watch_beat || m_axis_host_tlast == watch_last_beat);
    watch_keep :
    assert property (@(posedge clk) rst || !watch_beat ||
        m_axis_host_tkeep == (m_axis_host_tlast ? tail_keep : 4'b1111));

    // Tie the watch to the FIFO's packet queue, read state and output buffer so induction closes
    wire [5:0] queued = dut.packet_count_reg;
    wire [5:0] head_index = committed_reg - queued;
    wire [5:0] relative = watch_index_reg - head_index;
    wire in_queue = relative < queued;
    wire reading = dut.read_active_reg;
    wire watch_reading = watching_reg && reading && watch_index_reg == head_index - 6'd1;
    wire [1:0] out_count = dut.out_count_reg;
    wire inflight = dut.inflight_reg;
    wire [4:0] queue_slot = dut.packet_rd_reg + relative[4:0];
    wire [SESSION_WIDTH+10:0] queue_entry = dut.u_formal_state.packet[queue_slot];

    // Place each buffered beat, oldest first, with the packet it belongs to
    wire [2:0] position_valid = {out_count == 2'd3, out_count >= 2'd2, out_count >= 2'd1};
    wire position_last[0:3];
    wire [3:0] position_keep[0:3];
    wire [SESSION_WIDTH-1:0] position_dest[0:3];
    wire [3:0] position_used = {inflight, position_valid};
    wire [5:0] position_packet[0:3];
    wire [8:0] position_ordinal[0:3];
    genvar i;
    generate
        for (i = 0; i < 3; i = i + 1) begin : g_out
            assign position_last[i] = dut.u_formal_state.out_last[i];
            assign position_keep[i] = dut.u_formal_state.out_keep[i];
            assign position_dest[i] = dut.u_formal_state.out_dest[i];
        end
    endgenerate
    assign position_last[3] = dut.inflight_last_reg;
    assign position_keep[3] = dut.inflight_keep_reg;
    assign position_dest[3] = dut.inflight_dest_reg;

    // Number the positions by packet and by beat within the watched packet
    assign position_packet[0] = delivered_reg;
    assign position_ordinal[0] = beats_reg + 9'd1;
    generate
        for (i = 1; i < 4; i = i + 1) begin : g_order
            wire earlier_watch = position_used[i-1] && position_packet[i-1] == watch_index_reg;
            assign position_packet[i] = position_packet[i-1] +
                {5'd0, position_used[i-1] && position_last[i-1]};
            assign position_ordinal[i] = position_ordinal[i-1] + {8'd0, earlier_watch};
        end
    endgenerate

    // Count the watched beats still to come out
    wire [2:0] buffered_watch = {2'd0, position_used[0] && position_packet[0] == watch_index_reg} +
        {2'd0, position_used[1] && position_packet[1] == watch_index_reg} +
        {2'd0, position_used[2] && position_packet[2] == watch_index_reg} +
        {2'd0, position_used[3] && position_packet[3] == watch_index_reg};
    wire [2:0] buffered_last = {2'd0, position_used[0] && position_last[0]} +
        {2'd0, position_used[1] && position_last[1]} + {2'd0, position_used[2] && position_last[2]} +
        {2'd0, position_used[3] && position_last[3]};
    wire [8:0] issue_left = watch_reading ? dut.read_words_reg : 9'd0;

    held_counted :
    assert property (@(posedge clk) rst || dut.held_count_reg == committed_reg - delivered_reg);
    room_reported :
    assert property (@(posedge clk) rst || commit_gap_reg == 2'd0 || !packet_room ||
        dut.held_count_reg < 6'd32);
    held_limit :
    assert property (@(posedge clk) rst || dut.held_count_reg <= 6'd32);
    packets_counted :
    assert property (@(posedge clk) rst ||
        committed_reg - delivered_reg == queued + {5'd0, reading} + {3'd0, buffered_last});
    queue_pointers :
    assert property (@(posedge clk) rst ||
        (queued <= 6'd32 && dut.packet_wr_reg - dut.packet_rd_reg == queued[4:0]));
    buffer_room :
    assert property (@(posedge clk) rst || {1'b0, out_count} + {2'd0, inflight} <= 3'd3);
    reading_words :
    assert property (@(posedge clk) rst || !reading || dut.read_words_reg != 9'd0);
    watch_queued :
    assert property (@(posedge clk) rst || !watching_reg || !in_queue ||
        queue_entry == {watch_session_reg, watch_bytes_reg});
    wire tail_open = inflight ? !position_last[3] :
        out_count != 2'd0 && !position_last[out_count - 2'd1];
    buffer_tail_read :
    assert property (@(posedge clk) rst || !tail_open || reading);
    watch_beats_range :
    assert property (@(posedge clk) rst || !watching_reg ||
        ({1'b0, beats_reg} + {7'd0, buffered_watch} + {1'b0, issue_left} == {1'b0, watch_words_reg} &&
         beats_reg < watch_words_reg) || in_queue);
    watch_not_started :
    assert property (@(posedge clk) rst || !watching_reg || watch_index_reg == delivered_reg ||
        beats_reg == 9'd0);
    watch_outstanding :
    assert property (@(posedge clk) rst || !watching_reg ||
        watch_index_reg - delivered_reg < committed_reg - delivered_reg);
    watch_queued_whole :
    assert property (@(posedge clk) rst || !watching_reg || !in_queue ||
        (beats_reg == 9'd0 && buffered_watch == 3'd0));
    watch_read_state :
    assert property (@(posedge clk) rst || !watch_reading ||
        (dut.read_dest_reg == watch_session_reg && dut.read_tail_reg == watch_bytes_reg[1:0]));
    watch_words_left :
    assert property (@(posedge clk) rst || !watching_reg || in_queue ||
        beats_reg + {6'd0, buffered_watch} + issue_left == watch_words_reg);
    watch_not_passed :
    assert property (@(posedge clk) rst || !watching_reg || in_queue || watch_reading ||
        buffered_watch != 3'd0 || beats_reg == watch_words_reg);
    generate
        for (i = 0; i < 4; i = i + 1) begin : g_position
            wire watched = watching_reg && position_used[i] && position_packet[i] == watch_index_reg;
            wire final_beat = position_ordinal[i] == watch_words_reg;
            position_beat :
            assert property (@(posedge clk) rst || !watched ||
                (position_dest[i] == watch_session_reg && position_last[i] == final_beat &&
                 position_keep[i] == (final_beat ? tail_keep : 4'b1111)));
        end
    endgenerate
    watch_bytes_range :
    assert property (@(posedge clk) rst || !watching_reg ||
        (watch_bytes_reg != 11'd0 && watch_bytes_reg <= 11'd1460));
    generate
        for (i = 0; i < 32; i = i + 1) begin : g_queue_entry
            wire [4:0] offset = i[4:0] - dut.packet_rd_reg;
            wire [10:0] bytes = dut.u_formal_state.packet[i][10:0];
            entry_bytes :
            assert property (@(posedge clk) rst || {1'b0, offset} >= queued ||
                (bytes != 11'd0 && bytes <= 11'd1460));
        end
    endgenerate
    watch_words_known :
    assert property (@(posedge clk) rst || !watching_reg ||
        watch_words_reg == watch_bytes_reg[10:2] + {8'd0, watch_bytes_reg[1:0] != 2'd0});

    // Reach the end of a watched packet of two words
    cover_packet :
    cover property (@(posedge clk) !rst && watch_beat && m_axis_host_tlast && watch_words_reg == 9'd2);

endmodule

// Expose the packet queue and output buffer, which a hierarchical name cannot read
module coa_rx_fifo_formal_state #(
    parameter SESSION_WIDTH = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [SESSION_WIDTH+10:0] packet   [0:31],
    input wire [               3:0] out_keep [ 0:2],
    input wire                      out_last [ 0:2],
    input wire [ SESSION_WIDTH-1:0] out_dest [ 0:2]
    /* verilator lint_on UNUSEDSIGNAL */
);
endmodule

bind coa_rx_fifo coa_rx_fifo_formal_state #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_formal_state (
    .packet  (packet_mem),
    .out_keep(out_keep_reg),
    .out_last(out_last_reg),
    .out_dest(out_dest_reg)
);

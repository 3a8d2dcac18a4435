// Retransmit ring and builder checkers

module coa_rtx_checker #(
    parameter SESSION_WIDTH = 6,
    parameter RING_WIDTH    = 13
) (
    input wire                                clk,
    input wire                                rst,
    input wire                                tap_valid,
    input wire                                tap_first,
    input wire                                tap_last,
    input wire                                tap_commit,
    input wire                                s_host_valid,
    input wire                                s_host_ready,
    input wire [SESSION_WIDTH+RING_WIDTH-3:0] s_host_addr,
    input wire                                s_host_rsp_valid,
    input wire                                write_valid_reg,
    input wire                                flush_reg,
    input wire                                tap_valid_reg,
    input wire                                builder_read,
    input wire                                host_read,
    input wire [                        10:0] cfg_bg_cap,
    input wire [                        31:0] m_rtx_tdata,
    input wire [                         3:0] m_rtx_tkeep,
    input wire                                m_rtx_tvalid,
    input wire                                m_rtx_tready,
    input wire                                m_rtx_tlast,
    input wire                                m_rtx_tuser,
    input wire                                sent_valid,
    input wire                                sent_fast,
    input wire                                fin_fast_valid,
    input wire                                fast_valid,
    input wire                                fast_held_reg,
    input wire                                m_hdr_rd_en,
    input wire [           SESSION_WIDTH+3:0] m_hdr_rd_addr,
    input wire                                m_hdr_rd_grant,
    input wire                                req_valid,
    input wire [                         2:0] req_type
);

    `include "coa_defs.vh"

    // Count the cycles since reset, so that no look back reaches into a reset
    reg [1:0] since_reset_reg;

    always @(posedge clk) begin
        if (rst) since_reset_reg <= 2'd0;
        else if (since_reset_reg != 2'd3) since_reset_reg <= since_reset_reg + 2'd1;
    end

    // Hold a refused request until it is taken
    host_request_held :
    assert property (@(posedge clk) disable iff (rst)
        s_host_valid && !s_host_ready |=> s_host_valid && $stable(
        s_host_addr
    ));

    // Answer every accepted request once, two cycles later, and nothing in the two cycles after reset
    host_one_response :
    assert property (@(posedge clk) disable iff (rst)
        s_host_rsp_valid == (since_reset_reg >= 2'd2 && $past(s_host_valid && s_host_ready, 2)));

    // Take no request in reset or in the cycle after it
    host_ready_in_reset :
    assert property (@(posedge clk) rst |-> !s_host_ready);
    host_ready_after_reset :
    assert property (@(posedge clk) $past(rst) |-> !s_host_ready);

    // Leave the ring port to a tap write
    host_yields_to_tap :
    assert property (@(posedge clk) disable iff (rst) s_host_ready |-> !write_valid_reg);
    builder_yields_to_tap :
    assert property (@(posedge clk) disable iff (rst) builder_read |-> !write_valid_reg);
    builder_yields_to_host :
    assert property (@(posedge clk) disable iff (rst) builder_read |-> !host_read);

    // Flush a carried word only between frames
    flush_between_frames :
    assert property (@(posedge clk) disable iff (rst) flush_reg |-> !tap_valid_reg);

    // Commit only on the last beat of a frame
    commit_on_last :
    assert property (@(posedge clk) disable iff (rst) tap_valid && tap_commit |-> tap_last);
    first_not_after_first :
    assert property (@(posedge clk) disable iff (rst)
        tap_valid && tap_first && !tap_last |=> !(tap_valid && tap_first));

    // Hold a stalled beat
    stream_held :
    assert property (@(posedge clk) disable iff (rst)
        m_rtx_tvalid && !m_rtx_tready |=> m_rtx_tvalid && $stable(
        {m_rtx_tdata, m_rtx_tkeep, m_rtx_tlast, m_rtx_tuser}
    ));

    // Poison only a last beat
    stream_user_last :
    assert property (@(posedge clk) disable iff (rst) m_rtx_tvalid && m_rtx_tuser |-> m_rtx_tlast);

    // Keep tvalid high to the last beat
    stream_no_gap :
    assert property (@(posedge clk) disable iff (rst)
        m_rtx_tvalid && m_rtx_tready && !m_rtx_tlast |=> m_rtx_tvalid);

    // Fill every beat but the last, whose lanes start at lane 0
    stream_keep_full :
    assert property (@(posedge clk) disable iff (rst)
        m_rtx_tvalid && !m_rtx_tlast |-> m_rtx_tkeep == 4'b1111);
    stream_keep_last :
    assert property (@(posedge clk) disable iff (rst)
        m_rtx_tvalid && m_rtx_tlast |-> m_rtx_tkeep == 4'b0001 || m_rtx_tkeep == 4'b0011 ||
        m_rtx_tkeep == 4'b0111 || m_rtx_tkeep == 4'b1111);

    // Offer nothing in reset or in the cycle after it
    stream_idle_after_reset :
    assert property (@(posedge clk) rst |=> !m_rtx_tvalid);

    // Count frame bytes against the cap, which counts the FCS
    localparam [10:0] CAP_MIN = 11'd64;
    reg  [11:0] beat_bytes;
    reg  [11:0] frame_bytes;
    wire [10:0] cap = cfg_bg_cap < CAP_MIN ? CAP_MIN : cfg_bg_cap;
    always @(*) begin
        beat_bytes = {
            9'd0, 3'(m_rtx_tkeep[0]) + 3'(m_rtx_tkeep[1]) + 3'(m_rtx_tkeep[2]) + 3'(m_rtx_tkeep[3])
        };
    end
    always @(posedge clk) begin
        if (rst) begin
            frame_bytes <= 12'd0;
        end else if (m_rtx_tvalid && m_rtx_tready) begin
            frame_bytes <= m_rtx_tlast ? 12'd0 : frame_bytes + beat_bytes;
        end
    end
    frame_within_cap :
    assert property (@(posedge clk) disable iff (rst)
        m_rtx_tvalid && m_rtx_tready && m_rtx_tlast |-> frame_bytes + beat_bytes + 12'd4 <= {
        1'b0, cap
    });

    // Hold a header read until it is granted
    header_read_held :
    assert property (@(posedge clk) disable iff (rst)
        m_hdr_rd_en && !m_hdr_rd_grant |=> m_hdr_rd_en && $stable(
        m_hdr_rd_addr
    ));

    // Ask only for a SYN or a FIN
    request_kind :
    assert property (@(posedge clk) disable iff (rst)
        req_valid |-> req_type == REQUEST_SYN || req_type == REQUEST_FIN);

    // Report a fast retransmit only for a resent data segment or a FIN request, each once
    fast_from_segment :
    assert property (@(posedge clk) disable iff (rst) sent_fast |-> sent_valid);
    fast_report :
    assert property (@(posedge clk) disable iff (rst) fast_valid |-> $past(
        sent_fast || fin_fast_valid || fast_held_reg
    ));
    fast_report_kept :
    assert property (@(posedge clk) disable iff (rst)
        sent_fast || fin_fast_valid || fast_held_reg |=> fast_valid);
    fast_hold_single :
    assert property (@(posedge clk) disable iff (rst) fast_held_reg |-> !sent_fast && !fin_fast_valid);

endmodule

module coa_rtx_sched_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                          clk,
    input wire                          rst,
    input wire                          m_job_valid,
    input wire [                  31:0] m_job_start,
    input wire [                  10:0] m_job_length,
    input wire [                  31:0] plan_una_reg,
    input wire [                  31:0] plan_nxt_reg,
    input wire [                  31:0] plan_wnd_reg,
    input wire                          close_valid,
    input wire [     SESSION_WIDTH-1:0] close_session,
    input wire                          dup_set,
    input wire [(1<<SESSION_WIDTH)-1:0] work_reg,
    input wire [(1<<SESSION_WIDTH)-1:0] fast_reg,
    input wire [(1<<SESSION_WIDTH)-1:0] recovery_reg,
    input wire [(1<<SESSION_WIDTH)-1:0] clear_hit,
    input wire                          exit_valid_reg,
    input wire                          plan_fin_sent_reg,
    input wire [                  10:0] cap_payload_reg,
    input wire [                  10:0] plan_mss_reg,
    input wire                          m_job_end_valid,
    input wire                          job_take,
    input wire                          build_valid_reg,
    input wire                          fin_fast_valid_reg,
    input wire                          dup_fin,
    input wire                          plan_chained_reg,
    input wire                          plan_chain_lost_reg,
    input wire [                   2:0] plan_state_reg,
    input wire                          res_restart,
    input wire [     SESSION_WIDTH-1:0] res_session,
    input wire [     SESSION_WIDTH-1:0] plan_session_reg,
    input wire [     SESSION_WIDTH-1:0] build_session_reg,
    input wire [     SESSION_WIDTH-1:0] m_job_session,
    input wire                          plan_fast_reg,
    input wire                          plan_finish,
    input wire                          build_advance,
    input wire                          chain_now
);

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam [2:0] PLAN_TABLE = 3'd1;
    localparam [2:0] PLAN_WAIT = 3'd6;

    wire [31:0] start_past_una = m_job_start - plan_una_reg;
    wire [31:0] end_past_window = m_job_start + {21'd0, m_job_length} - plan_una_reg - plan_wnd_reg;
    wire [31:0] end_past_nxt = m_job_start + {21'd0, m_job_length} + {31'd0, plan_fin_sent_reg} -
        plan_nxt_reg;

    // Resend only bytes of [SND.UNA, SND.NXT) as read for the segment, and never the FIN
    segment_after_una :
    assert property (@(posedge clk) disable iff (rst) m_job_valid |-> !start_past_una[31]);
    segment_before_nxt :
    assert property (@(posedge clk) disable iff (rst)
        m_job_valid |-> end_past_nxt[31] || end_past_nxt == 32'd0);

    // Stay inside the peer's window
    segment_in_window :
    assert property (@(posedge clk) disable iff (rst)
        m_job_valid |-> end_past_window[31] || end_past_window == 32'd0);

    // Enter recovery only by a fast retransmit, one session at a time
    recovery_entry :
    assert property (@(posedge clk) disable iff (rst) (recovery_reg & ~$past(
        recovery_reg
    )) != {SESSIONS{1'b0}} |-> $past(
        dup_set
    ) && $onehot(
        recovery_reg & ~$past(recovery_reg)
    ));

    // Leave recovery only on an ACK, an open or a session reset; a reset of the block clears it
    recovery_exit :
    assert property (@(posedge clk) disable iff (rst)
        !$past(rst) && ($past(recovery_reg) & ~recovery_reg) != {SESSIONS{1'b0}} |->
        $past(exit_valid_reg || clear_hit != {SESSIONS{1'b0}}));

    // Drop all work of a session that enters CLOSED
    close_clears :
    assert property (@(posedge clk) disable iff (rst) close_valid |=> !work_reg[$past(
        close_session
    )] && !fast_reg[$past(
        close_session
    )] && !recovery_reg[$past(
        close_session
    )]);

    // Keep every segment within the MSS and the cap
    segment_length :
    assert property (@(posedge clk) disable iff (rst)
        m_job_valid |-> m_job_length != 11'd0 && m_job_length <= cap_payload_reg &&
        m_job_length <= plan_mss_reg);

    // Hear back from the builder only for a job it holds, and hand it one job at a time
    job_end_when_busy :
    assert property (@(posedge clk) disable iff (rst) m_job_end_valid |-> build_valid_reg);
    job_one_at_a_time :
    assert property (@(posedge clk) disable iff (rst) job_take |-> !build_valid_reg);

    // Reach a plan given up behind a lost segment, and one waiting behind a segment
    cover_chain_lost :
    cover property (@(posedge clk) disable iff (rst) plan_chain_lost_reg);
    cover_wait :
    cover property (@(posedge clk) disable iff (rst) plan_state_reg == PLAN_WAIT);

    // Wait after a finished plan only behind the segment it follows
    wait_chained :
    assert property (@(posedge clk) disable iff (rst)
        plan_state_reg == PLAN_WAIT |-> plan_chained_reg && (build_valid_reg || plan_chain_lost_reg));

    // Report a lone FIN of a fast retransmit once, in the cycle after it is asked for
    fin_fast_report :
    assert property (@(posedge clk) disable iff (rst)
        fin_fast_valid_reg == (!$past(rst) && $past(dup_fin)));

    // Track go-back rounds, one bit per session toggled by every restart, open, reset and
    // close. A plan belongs to the round of its table read, and a job keeps its plan's round.
    localparam [SESSIONS-1:0] SESSION_ONE = {{(SESSIONS - 1) {1'b0}}, 1'b1};
    wire [SESSIONS-1:0] restart_hit = res_restart ? SESSION_ONE << res_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] round_change = restart_hit | clear_hit;
    reg [SESSIONS-1:0] round_reg;
    reg plan_round_reg;
    reg build_round_reg;

    always @(posedge clk) begin
        if (rst) begin
            round_reg <= {SESSIONS{1'b0}};
        end else begin
            round_reg <= round_reg ^ round_change;
        end
        if (plan_state_reg == PLAN_TABLE) begin
            plan_round_reg <= round_reg[plan_session_reg];
        end
        if (job_take) begin
            build_round_reg <= plan_round_reg;
        end
    end

    wire plan_current = plan_round_reg == round_reg[plan_session_reg] &&
        !round_change[plan_session_reg];
    wire build_current = build_round_reg == round_reg[build_session_reg] &&
        !round_change[build_session_reg];

    // Hand over, chain behind, clear the go-back work and move the resend point only within the
    // current round
    round_job :
    assert property (@(posedge clk) disable iff (rst)
        job_take |-> plan_current && m_job_session == plan_session_reg);
    round_chain :
    assert property (@(posedge clk) disable iff (rst)
        plan_state_reg == PLAN_TABLE && chain_now |-> build_current &&
        !round_change[plan_session_reg]);
    round_finish :
    assert property (@(posedge clk) disable iff (rst)
        plan_finish && !plan_fast_reg |-> plan_current);
    round_advance :
    assert property (@(posedge clk) disable iff (rst) build_advance |-> build_current);

    // Reach a restart while a plan waits, and one while a go-back segment is built
    cover_restart_waiting :
    cover property (@(posedge clk) disable iff (rst)
        plan_state_reg == PLAN_WAIT && restart_hit[plan_session_reg]);
    cover_restart_building :
    cover property (@(posedge clk) disable iff (rst)
        build_valid_reg && restart_hit[build_session_reg]);

endmodule

module coa_rtx_builder_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                     sent_valid,
    input wire [SESSION_WIDTH-1:0] sent_session,
    input wire                     offer_valid,
    input wire [SESSION_WIDTH-1:0] offer_session,
    input wire                     reset_valid,
    input wire [SESSION_WIDTH-1:0] reset_session,
    input wire                     close_valid,
    input wire [SESSION_WIDTH-1:0] close_session,
    input wire [SESSION_WIDTH-1:0] held_session_0,
    input wire [SESSION_WIDTH-1:0] held_session_1,
    input wire                     clk,
    input wire                     rst,
    input wire                     s_job_valid,
    input wire                     s_job_ready,
    input wire                     fetch_pending_reg,
    input wire [              1:0] spare_count_reg,
    input wire                     out_valid_reg,
    input wire                     m_rtx_tvalid,
    input wire [              1:0] slot_full_reg,
    input wire                     send_slot_reg,
    input wire                     stage_wr_en,
    input wire                     fetch,
    input wire                     build_slot_reg,
    input wire                     send_active_reg,
    input wire                     send_drop,
    input wire                     m_rtx_tready,
    input wire                     m_rtx_tlast,
    input wire                     m_rtx_tuser,
    input wire                     cut_hit,
    input wire                     cut_pending_reg,
    input wire                     cut_done_reg,
    input wire [              1:0] slot_hit
);

    // Never push into a full output queue
    queue_room :
    assert property (@(posedge clk) disable iff (rst)
        fetch_pending_reg |-> {1'b0, spare_count_reg} + {2'b00, out_valid_reg} <= 3'd2);

    // Offer only beats of a complete frame
    stream_from_full_slot :
    assert property (@(posedge clk) disable iff (rst) m_rtx_tvalid |-> slot_full_reg[send_slot_reg]);

    // Never build into the slot being sent
    build_apart_from_send :
    assert property (@(posedge clk) disable iff (rst)
        stage_wr_en && send_active_reg |-> build_slot_reg != send_slot_reg);

    // Offer nothing of a frame dropped before its first beat
    drop_before_offer :
    assert property (@(posedge clk) disable iff (rst) send_drop |-> !m_rtx_tvalid);
    drop_ends_send :
    assert property (@(posedge clk) disable iff (rst)
        send_drop |=> !m_rtx_tvalid && !send_active_reg);

    fetch_only_when_sending :
    assert property (@(posedge clk) disable iff (rst) fetch |-> send_active_reg);

    // End an offered frame of a reset session at the next beat loaded
    cut_at_next_load :
    assert property (@(posedge clk) disable iff (rst)
        (cut_hit || cut_pending_reg) && m_rtx_tready |=> m_rtx_tvalid && m_rtx_tlast && m_rtx_tuser);
    cut_waits_for_load :
    assert property (@(posedge clk) disable iff (rst)
        (cut_hit || cut_pending_reg) && !m_rtx_tready |=> cut_pending_reg && m_rtx_tvalid && !m_rtx_tlast);
    cover_cut_waits :
    cover property (@(posedge clk) disable iff (rst) cut_pending_reg);

    cut_stops_reads :
    assert property (@(posedge clk) disable iff (rst) cut_done_reg |-> !fetch);
    cut_only_after_reset :
    assert property (@(posedge clk) disable iff (rst)
        m_rtx_tvalid && m_rtx_tuser && !$past(m_rtx_tvalid && m_rtx_tuser) |-> $past(
        cut_hit || cut_pending_reg
    ));

    // Poison the frame on offer when its session resets or closes and the held beat leaves
    wire [SESSION_WIDTH-1:0] send_session = send_slot_reg ? held_session_1 : held_session_0;
    wire send_reset = (reset_valid && reset_session == send_session) ||
        (close_valid && close_session == send_session);
    reset_poisons :
    assert property (@(posedge clk) disable iff (rst)
        send_active_reg && m_rtx_tvalid && !m_rtx_tlast && send_reset && m_rtx_tready |=>
        m_rtx_tvalid && m_rtx_tlast && m_rtx_tuser);

    // Report a first beat only for a frame still shown as offered in the cycle before, so
    // no report of a session follows the fall of its offer
    report_while_offered :
    assert property (@(posedge clk) disable iff (rst)
        sent_valid |-> $past(offer_valid) && $past(offer_session) == sent_session);
    offer_held_to_end :
    assert property (@(posedge clk) disable iff (rst)
        m_rtx_tvalid |-> offer_valid && offer_session == send_session);

endmodule

bind coa_rtx coa_rtx_checker #(
    .SESSION_WIDTH(SESSION_WIDTH),
    .RING_WIDTH   (RING_WIDTH)
) u_checker (
    .clk             (clk),
    .rst             (rst),
    .tap_valid       (tap_valid),
    .tap_first       (tap_first),
    .tap_last        (tap_last),
    .tap_commit      (tap_commit),
    .s_host_valid    (s_host_valid),
    .s_host_ready    (s_host_ready),
    .s_host_addr     (s_host_addr),
    .s_host_rsp_valid(s_host_rsp_valid),
    .write_valid_reg (write_valid_reg),
    .flush_reg       (flush_reg),
    .tap_valid_reg   (tap_valid_reg),
    .builder_read    (builder_read),
    .host_read       (host_read),
    .cfg_bg_cap      (cfg_bg_cap),
    .m_rtx_tdata     (m_rtx_tdata),
    .m_rtx_tkeep     (m_rtx_tkeep),
    .m_rtx_tvalid    (m_rtx_tvalid),
    .m_rtx_tready    (m_rtx_tready),
    .m_rtx_tlast     (m_rtx_tlast),
    .m_rtx_tuser     (m_rtx_tuser),
    .sent_valid      (sent_valid),
    .sent_fast       (sent_fast),
    .fin_fast_valid  (fin_fast_valid),
    .fast_valid      (fast_valid),
    .fast_held_reg   (fast_held_reg),
    .m_hdr_rd_en     (m_hdr_rd_en),
    .m_hdr_rd_addr   (m_hdr_rd_addr),
    .m_hdr_rd_grant  (m_hdr_rd_grant),
    .req_valid       (req_valid),
    .req_type        (req_type)
);

bind coa_rtx_sched coa_rtx_sched_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk                (clk),
    .rst                (rst),
    .plan_wnd_reg       (plan_wnd_reg),
    .close_valid        (close_valid),
    .close_session      (close_session),
    .dup_set            (dup_set),
    .work_reg           (work_reg),
    .fast_reg           (fast_reg),
    .recovery_reg       (recovery_reg),
    .clear_hit          (clear_hit),
    .exit_valid_reg     (exit_valid_reg),
    .m_job_valid        (m_job_valid),
    .m_job_start        (m_job_start),
    .m_job_length       (m_job_length),
    .plan_una_reg       (plan_una_reg),
    .plan_nxt_reg       (plan_nxt_reg),
    .plan_fin_sent_reg  (plan_fin_sent_reg),
    .cap_payload_reg    (cap_payload_reg),
    .plan_mss_reg       (plan_mss_reg),
    .m_job_end_valid    (m_job_end_valid),
    .job_take           (job_take),
    .build_valid_reg    (build_valid_reg),
    .fin_fast_valid_reg (fin_fast_valid_reg),
    .dup_fin            (dup_fin),
    .plan_chained_reg   (plan_chained_reg),
    .plan_chain_lost_reg(plan_chain_lost_reg),
    .plan_state_reg     (plan_state_reg),
    .res_restart        (res_restart),
    .res_session        (res_session),
    .plan_session_reg   (plan_session_reg),
    .build_session_reg  (build_session_reg),
    .m_job_session      (m_job_session),
    .plan_fast_reg      (plan_fast_reg),
    .plan_finish        (plan_finish),
    .build_advance      (build_advance),
    .chain_now          (chain_now)
);

bind coa_rtx_builder coa_rtx_builder_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .sent_valid       (sent_valid),
    .sent_session     (sent_session),
    .offer_valid      (offer_valid),
    .offer_session    (offer_session),
    .reset_valid      (reset_valid),
    .reset_session    (reset_session),
    .close_valid      (close_valid),
    .close_session    (close_session),
    .held_session_0   (held_session_0),
    .held_session_1   (held_session_1),
    .clk              (clk),
    .rst              (rst),
    .s_job_valid      (s_job_valid),
    .s_job_ready      (s_job_ready),
    .fetch_pending_reg(fetch_pending_reg),
    .spare_count_reg  (spare_count_reg),
    .out_valid_reg    (out_valid_reg),
    .m_rtx_tvalid     (m_rtx_tvalid),
    .slot_full_reg    (slot_full_reg),
    .send_slot_reg    (send_slot_reg),
    .stage_wr_en      (stage_wr_en),
    .fetch            (fetch),
    .build_slot_reg   (build_slot_reg),
    .send_active_reg  (send_active_reg),
    .send_drop        (send_drop),
    .m_rtx_tready     (m_rtx_tready),
    .m_rtx_tlast      (m_rtx_tlast),
    .m_rtx_tuser      (m_rtx_tuser),
    .cut_hit          (cut_hit),
    .cut_pending_reg  (cut_pending_reg),
    .cut_done_reg     (cut_done_reg),
    .slot_hit         (slot_hit)
);

module coa_rtx_resolve_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                          clk,
    input wire                          rst,
    input wire                          load,
    input wire                          plan_load,
    input wire [                   1:0] stage_reg,
    input wire                          apply,
    input wire [     SESSION_WIDTH-1:0] session,
    input wire [(1<<SESSION_WIDTH)-1:0] recovery,
    input wire [(1<<SESSION_WIDTH)-1:0] clear_hit,
    input wire                          dup_set,
    input wire                          dup_fin,
    input wire                          dup_fast,
    input wire [(1<<SESSION_WIDTH)-1:0] work,
    input wire                          rto_syn,
    input wire                          rto_fin,
    input wire                          rto_go_back
);

    localparam [1:0] RESOLVE_IDLE = 2'd0;

    // Count the cycles since reset, so that no look back reaches into a reset
    reg [1:0] since_reset_reg;

    always @(posedge clk) begin
        if (rst) since_reset_reg <= 2'd0;
        else if (since_reset_reg != 2'd3) since_reset_reg <= since_reset_reg + 2'd1;
    end

    // Take one event at a time, in a cycle the planner leaves the table port
    resolve_one_at_a_time :
    assert property (@(posedge clk) disable iff (rst)
        load |-> stage_reg == RESOLVE_IDLE && !plan_load);

    // Apply three cycles after the table read was asked for, never for a load before a reset
    resolve_latency :
    assert property (@(posedge clk) disable iff (rst) apply |-> since_reset_reg == 2'd3 && $past(load, 3));

    // Never apply to a session cleared in the apply cycle
    wire cleared = clear_hit[session];
    resolve_not_cleared :
    assert property (@(posedge clk) disable iff (rst) apply |-> !cleared);

    // Enter recovery only from outside it, and resend at most one way
    wire in_recovery = recovery[session];
    resolve_recovery_entry :
    assert property (@(posedge clk) disable iff (rst) dup_set |-> !in_recovery);
    resolve_fast_kind :
    assert property (@(posedge clk) disable iff (rst)
        dup_fin || dup_fast |-> dup_set && !(dup_fin && dup_fast));

    // Resend nothing for a third duplicate ACK during a go-back
    wire in_go_back = work[session];
    resolve_no_fast_in_go_back :
    assert property (@(posedge clk) disable iff (rst) dup_fin || dup_fast |-> !in_go_back);
    resolve_rto_kind :
    assert property (@(posedge clk) disable iff (rst)
        rto_syn || rto_fin || rto_go_back |-> apply && $onehot({rto_syn, rto_fin, rto_go_back}));

endmodule

bind coa_rtx_resolve coa_rtx_resolve_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk        (clk),
    .rst        (rst),
    .load       (load),
    .plan_load  (plan_load),
    .stage_reg  (stage_reg),
    .apply      (apply),
    .session    (session),
    .recovery   (recovery),
    .clear_hit  (clear_hit),
    .dup_set    (dup_set),
    .dup_fin    (dup_fin),
    .dup_fast   (dup_fast),
    .work       (work),
    .rto_syn    (rto_syn),
    .rto_fin    (rto_fin),
    .rto_go_back(rto_go_back)
);

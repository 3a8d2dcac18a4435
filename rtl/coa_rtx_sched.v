// Retransmit scheduler

module coa_rtx_sched #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [              3:0] st_state,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire [             31:0] st_snd_wnd,
    input  wire                     st_fin_sent,
    input  wire [             10:0] st_eff_mss,
    input  wire [             31:0] st_rcv_nxt,
    input  wire [             15:0] st_rcv_wnd,
    input  wire [             15:0] st_syn_wnd,
    input  wire                     st_ws_ok,
    input  wire [             15:0] st_ip_sum,
    input  wire [             15:0] st_tcp_sum,

    // Session events
    input wire                     rto_valid,
    input wire [SESSION_WIDTH-1:0] rto_session,
    input wire                     seg_valid,
    input wire [SESSION_WIDTH-1:0] seg_session,
    input wire                     seg_una_en,
    input wire [             31:0] seg_una,
    input wire                     seg_dup_third,
    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire [             31:0] init_isn,
    input wire                     reset_valid,
    input wire [SESSION_WIDTH-1:0] reset_session,
    input wire                     close_valid,
    input wire [SESSION_WIDTH-1:0] close_session,
    input wire [             10:0] cfg_bg_cap,

    // Requests and reports
    output wire                     req_valid,
    output wire [SESSION_WIDTH-1:0] req_session,
    output wire [              2:0] req_type,
    output wire                     fin_fast_valid,
    output wire [SESSION_WIDTH-1:0] fin_fast_session,

    // Builder jobs
    input  wire                     m_job_ready,
    output wire                     m_job_valid,
    output wire [SESSION_WIDTH-1:0] m_job_session,
    output wire [             31:0] m_job_start,
    output wire [             10:0] m_job_length,
    output wire [             31:0] m_job_ack,
    output wire [             15:0] m_job_window,
    output wire [             15:0] m_job_ip_sum,
    output wire [             15:0] m_job_tcp_sum,
    output wire                     m_job_fast,
    output wire                     m_job_discard,
    input  wire                     m_job_end_valid,
    input  wire                     m_job_end_built,
    input  wire [              1:0] held_valid,
    input  wire [SESSION_WIDTH-1:0] held_session_0,
    input  wire [SESSION_WIDTH-1:0] held_session_1
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam SESSIONS = 1 << SESSION_WIDTH;

    // Planner states
    localparam [2:0] PLAN_PICK = 3'd0;
    localparam [2:0] PLAN_TABLE = 3'd1;
    localparam [2:0] PLAN_START = 3'd2;
    localparam [2:0] PLAN_AVAIL = 3'd3;
    localparam [2:0] PLAN_LENGTH = 3'd4;
    localparam [2:0] PLAN_HANDOFF = 3'd5;
    localparam [2:0] PLAN_WAIT = 3'd6;

    // Background cap, which counts the 54 header bytes and the FCS
    localparam [10:0] CAP_MIN = 11'd64;
    localparam [10:0] CAP_OVERHEAD = 11'd58;

    localparam [SESSIONS-1:0] ONE_HOT = {{(SESSIONS - 1) {1'b0}}, 1'b1};

    function seq_less;
        input [31:0] a;
        input [31:0] b;
        /* verilator lint_off UNUSEDSIGNAL */
        // Only the sign of the difference is kept
        reg [31:0] difference;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            difference = a - b;
            seq_less   = difference[31];
        end
    endfunction

    // Per-session go-back state
    reg [31:0] resend_reg[0:SESSIONS-1];
    reg [31:0] end_reg[0:SESSIONS-1];
    reg [31:0] recover_reg[0:SESSIONS-1];
    reg [SESSIONS-1:0] work_reg;
    reg [SESSIONS-1:0] work_next;
    reg [SESSIONS-1:0] fast_reg;
    reg [SESSIONS-1:0] fast_next;
    reg [SESSIONS-1:0] recovery_reg;
    reg [SESSIONS-1:0] recovery_next;
    reg [SESSIONS-1:0] fin_after_reg;
    reg [SESSIONS-1:0] fin_after_next;
    reg [SESSIONS-1:0] rto_pending_reg;
    reg [SESSIONS-1:0] rto_pending_next;
    reg [SESSIONS-1:0] dup_pending_reg;
    reg [SESSIONS-1:0] dup_pending_next;
    reg [SESSIONS-1:0] syn_req_reg;
    reg [SESSIONS-1:0] syn_req_next;
    reg [SESSIONS-1:0] fin_req_reg;
    reg [SESSIONS-1:0] fin_req_next;

    // Table port
    reg [SW-1:0] st_session_reg;
    reg [10:0] cap_payload_reg;

    // Planner
    reg [2:0] plan_state_reg;
    reg [2:0] plan_state_next;
    reg [SW-1:0] plan_session_reg;
    reg [SW-1:0] plan_pointer_reg;
    reg plan_fast_reg;
    reg plan_restart_reg;
    reg plan_drop_reg;
    reg snoop_valid_reg;
    reg [31:0] snoop_una_reg;
    reg discard_reg;
    reg plan_chained_reg;
    reg plan_chain_lost_reg;
    reg [3:0] plan_st_state_reg;
    reg [31:0] plan_una_reg;
    reg [31:0] plan_nxt_reg;
    reg [31:0] plan_wnd_reg;
    reg plan_fin_sent_reg;
    reg [10:0] plan_mss_reg;
    reg [31:0] plan_ack_reg;
    reg [15:0] plan_window_reg;
    reg [15:0] plan_ip_sum_reg;
    reg [15:0] plan_tcp_sum_reg;
    reg [31:0] plan_resend_reg;
    reg [31:0] plan_end_reg;
    reg [31:0] start_reg;
    reg [31:0] data_end_reg;
    reg [31:0] window_end_reg;
    reg [10:0] seg_max_reg;
    reg fin_open_reg;
    reg [31:0] avail_reg;
    reg [31:0] room_reg;
    reg window_first_reg;
    reg [10:0] length_reg;

    // Job held by the builder
    reg build_valid_reg;
    reg [SW-1:0] build_session_reg;
    reg [31:0] build_start_reg;
    reg [31:0] build_after_reg;
    reg build_fast_reg;
    reg build_restart_reg;
    reg build_drop_reg;
    reg build_snoop_valid_reg;
    reg [31:0] build_snoop_una_reg;
    reg build_discard_reg;

    // Resolver outcome
    wire res_load;
    wire [SW-1:0] res_pick_session;
    wire [SW-1:0] res_session;
    wire rto_syn;
    wire rto_fin;
    wire rto_go_back;
    wire res_restart;
    wire dup_set;
    wire dup_fin;
    wire dup_fast;
    wire [31:0] res_una;
    wire [31:0] res_nxt;
    wire [31:0] res_data_end;
    wire res_fin_sent;

    // Recovery exit, one ACK at a time
    reg exit_valid_reg;
    reg [SW-1:0] exit_session_reg;
    reg [31:0] exit_una_reg;
    reg [31:0] exit_point_reg;

    // Requests and reports
    reg [SW-1:0] req_pointer_reg;
    reg req_valid_reg;
    reg [SW-1:0] req_session_reg;
    reg [2:0] req_type_reg;
    reg fin_fast_valid_reg;
    reg [SW-1:0] fin_fast_session_reg;

    // Decode session events
    wire [SESSIONS-1:0] init_hit = init_valid ? ONE_HOT << init_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] reset_hit = reset_valid ? ONE_HOT << reset_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] close_hit = close_valid ? ONE_HOT << close_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] clear_hit = init_hit | reset_hit | close_hit;
    wire [SESSIONS-1:0] rto_hit = rto_valid ? ONE_HOT << rto_session : {SESSIONS{1'b0}};
    wire [SESSIONS-1:0] dup_hit = seg_valid && seg_dup_third ? ONE_HOT << seg_session :
        {SESSIONS{1'b0}};

    // Hold back a FIN while a data frame of its session is built or waits in a slot
    // The FIN then follows the resent data on the line.
    wire [SESSIONS-1:0] held_mask = (held_valid[0] ? ONE_HOT << held_session_0 : {SESSIONS{1'b0}}) |
        (held_valid[1] ? ONE_HOT << held_session_1 : {SESSIONS{1'b0}}) |
        (build_valid_reg ? ONE_HOT << build_session_reg : {SESSIONS{1'b0}});

    // Pick the next session for the planner and the request port
    wire plan_found;
    wire req_found;
    wire [SW-1:0] plan_pick_session;
    wire [SW-1:0] req_pick_session;

    coa_rtx_pick #(
        .INDEX_WIDTH(SW)
    ) u_plan_pick (
        .requests(work_reg | fast_reg),
        .pointer (plan_pointer_reg),
        .found   (plan_found),
        .index   (plan_pick_session)
    );

    coa_rtx_pick #(
        .INDEX_WIDTH(SW)
    ) u_req_pick (
        .requests(syn_req_reg | (fin_req_reg & ~held_mask)),
        .pointer (req_pointer_reg),
        .found   (req_found),
        .index   (req_pick_session)
    );

    wire plan_load = plan_state_reg == PLAN_PICK && plan_found;

    // Resolve RTOs and third duplicate ACKs in the table cycles the planner leaves
    coa_rtx_resolve #(
        .SESSION_WIDTH(SW)
    ) u_resolve (
        .clk         (clk),
        .rst         (rst),
        .rto_pending (rto_pending_reg),
        .dup_pending (dup_pending_reg),
        .work        (work_reg),
        .recovery    (recovery_reg),
        .clear_hit   (clear_hit),
        .plan_load   (plan_load),
        .load        (res_load),
        .load_session(res_pick_session),
        .st_state    (st_state),
        .st_snd_una  (st_snd_una),
        .st_snd_nxt  (st_snd_nxt),
        .st_fin_sent (st_fin_sent),
        .session     (res_session),
        .rto_syn     (rto_syn),
        .rto_fin     (rto_fin),
        .rto_go_back (rto_go_back),
        .restart     (res_restart),
        .dup_set     (dup_set),
        .dup_fin     (dup_fin),
        .dup_fast    (dup_fast),
        .una         (res_una),
        .nxt         (res_nxt),
        .data_end    (res_data_end),
        .fin_sent    (res_fin_sent)
    );

    // Compare sequence numbers
    wire [31:0] snoop_past = snoop_una_reg - start_reg;
    wire [31:0] build_snoop_past = build_snoop_una_reg - build_start_reg;
    wire plan_resend_behind = seq_less(plan_resend_reg, plan_una_reg);
    wire [31:0] plan_nxt_before_fin = plan_nxt_reg - 32'd1;
    wire exit_below = seq_less(exit_una_reg, exit_point_reg);

    // Decode the end of the built job
    wire job_take = m_job_valid && m_job_ready;
    wire build_end_built = m_job_end_valid && m_job_end_built;
    wire build_end_lost = m_job_end_valid && !m_job_end_built;
    wire build_drop = build_drop_reg || clear_hit[build_session_reg];
    wire build_restart = build_restart_reg || (res_restart && res_session == build_session_reg);

    // Chain a plan behind the go-back segment being built
    // The plan starts where that segment ends and is given up if the segment is lost. The loss
    // is taken from a register to keep the end of the build off the hand-off path. This is safe
    // because the builder takes its next job one cycle after an end at the earliest.
    wire chain_now = build_valid_reg && build_session_reg == plan_session_reg && !build_fast_reg &&
        !build_restart && !build_drop;
    wire plan_chained = plan_state_reg == PLAN_TABLE ? chain_now : plan_chained_reg;
    wire plan_chain_lost = plan_chain_lost_reg || (plan_chained && build_end_lost);

    // Abandon a plan whose session was reset, restarted or acknowledged past the start
    wire plan_holds = plan_state_reg != PLAN_PICK;
    wire plan_drop = plan_drop_reg || clear_hit[plan_session_reg];
    wire plan_restart = plan_restart_reg || (res_restart && res_session == plan_session_reg);
    wire plan_abandon = plan_drop || plan_restart || discard_reg || plan_chain_lost_reg;

    // Snoop SND.UNA of the planned and the built session
    wire plan_seg_una = seg_valid && seg_una_en && seg_session == plan_session_reg;
    wire build_seg_una = seg_valid && seg_una_en && seg_session == build_session_reg;

    always @(posedge clk) begin
        if (plan_holds && plan_seg_una) begin
            snoop_una_reg <= seg_una;
        end
        if (job_take) begin
            build_snoop_una_reg <= plan_seg_una ? seg_una : snoop_una_reg;
        end else if (build_seg_una) begin
            build_snoop_una_reg <= seg_una;
        end
    end

    // Keep the job the builder takes
    always @(posedge clk) begin
        if (job_take) begin
            build_session_reg <= plan_session_reg;
            build_start_reg <= start_reg;
            build_after_reg <= start_reg + {21'd0, length_reg};
            build_fast_reg <= plan_fast_reg;
        end
    end

    // Decide the segment length, or find the go-back finished
    wire plan_dead = plan_st_state_reg == STATE_CLOSED || plan_st_state_reg == STATE_SYN_SENT;
    wire [31:0] usable = window_first_reg ? room_reg : avail_reg;
    wire plan_empty = usable[31] || usable == 32'd0;
    wire plan_long = |usable[31:11] || usable[10:0] > seg_max_reg;
    // A go-back found finished behind a segment still being built waits for that segment
    wire plan_over = plan_state_reg == PLAN_LENGTH && (plan_dead || plan_empty);
    wire chain_pending = plan_chained_reg && build_valid_reg && !build_end_built;
    wire plan_finish = !plan_abandon && ((plan_over && !chain_pending) ||
        (plan_state_reg == PLAN_WAIT && build_end_built));
    wire plan_early_stop = plan_state_reg != PLAN_PICK && plan_abandon;
    wire plan_restore_fast = plan_fast_reg && !plan_drop && plan_early_stop &&
        plan_state_reg != PLAN_TABLE;
    wire build_restore_fast = build_fast_reg && build_end_lost && !build_drop;
    wire build_advance = build_end_built && !build_fast_reg && !build_restart && !build_drop;

    assign st_rd_session = st_session_reg;
    assign m_job_valid = plan_state_reg == PLAN_HANDOFF && !plan_abandon;
    assign m_job_session = plan_session_reg;
    assign m_job_start = start_reg;
    assign m_job_length = length_reg;
    assign m_job_ack = plan_ack_reg;
    assign m_job_window = plan_window_reg;
    assign m_job_ip_sum = plan_ip_sum_reg;
    assign m_job_tcp_sum = plan_tcp_sum_reg;
    assign m_job_fast = plan_fast_reg;
    assign m_job_discard = build_valid_reg && build_discard_reg;
    assign req_valid = req_valid_reg;
    assign req_session = req_session_reg;
    assign req_type = req_type_reg;
    assign fin_fast_valid = fin_fast_valid_reg;
    assign fin_fast_session = fin_fast_session_reg;

    // Step the planner
    always @(*) begin
        plan_state_next = plan_state_reg;
        case (plan_state_reg)
            PLAN_PICK: begin
                if (plan_load) begin
                    plan_state_next = PLAN_TABLE;
                end
            end
            PLAN_TABLE: plan_state_next = PLAN_START;
            PLAN_START: plan_state_next = PLAN_AVAIL;
            PLAN_AVAIL: plan_state_next = PLAN_LENGTH;
            PLAN_LENGTH: begin
                if (!plan_over) begin
                    plan_state_next = PLAN_HANDOFF;
                end else if (chain_pending) begin
                    plan_state_next = PLAN_WAIT;
                end else begin
                    plan_state_next = PLAN_PICK;
                end
            end
            PLAN_HANDOFF: begin
                if (job_take) begin
                    plan_state_next = PLAN_PICK;
                end
            end
            default: begin
                if (build_end_built) begin
                    plan_state_next = PLAN_PICK;
                end
            end
        endcase
        if (plan_early_stop) begin
            plan_state_next = PLAN_PICK;
        end
    end

    // Update the per-session flags
    always @(*) begin
        work_next = work_reg;
        fast_next = fast_reg;
        recovery_next = recovery_reg;
        fin_after_next = fin_after_reg;
        rto_pending_next = rto_pending_reg;
        dup_pending_next = dup_pending_reg;
        syn_req_next = syn_req_reg;
        fin_req_next = fin_req_reg;

        // Take a resolver pick and an issued request
        if (res_load) begin
            rto_pending_next[res_pick_session] = 1'b0;
            dup_pending_next[res_pick_session] = 1'b0;
        end
        if (req_found && syn_req_reg[req_pick_session]) begin
            syn_req_next[req_pick_session] = 1'b0;
        end else if (req_found) begin
            fin_req_next[req_pick_session] = 1'b0;
        end

        // Consume a fast retransmit as the planner reads it
        if (plan_state_reg == PLAN_TABLE && !plan_abandon) begin
            fast_next[plan_session_reg] = 1'b0;
        end

        // Close a finished go-back and ask for the FIN after its data
        // A go-back cut short by the peer's window leaves the FIN to the next expiry, so the FIN
        // never passes unsent data.
        if (plan_finish && !plan_fast_reg) begin
            work_next[plan_session_reg] = 1'b0;
            fin_after_next[plan_session_reg] = 1'b0;
            if (!plan_dead && fin_after_reg[plan_session_reg] && fin_open_reg && !window_first_reg) begin
                fin_req_next[plan_session_reg] = 1'b1;
            end
        end
        if (plan_restore_fast) begin
            fast_next[plan_session_reg] = 1'b1;
        end
        if (build_restore_fast) begin
            fast_next[build_session_reg] = 1'b1;
        end

        // Apply the resolved event
        if (rto_syn) begin
            syn_req_next[res_session] = 1'b1;
        end
        if (rto_fin) begin
            work_next[res_session] = 1'b0;
            fin_after_next[res_session] = 1'b0;
            fin_req_next[res_session] = 1'b1;
        end
        if (rto_go_back) begin
            work_next[res_session] = 1'b1;
            fin_after_next[res_session] = res_fin_sent;
        end
        if (dup_fin) begin
            fin_req_next[res_session] = 1'b1;
        end
        if (dup_fast) begin
            fast_next[res_session] = 1'b1;
        end

        // End recovery on an ACK at or above the recovery point, unless a new one starts
        if (exit_valid_reg && !exit_below) begin
            recovery_next[exit_session_reg] = 1'b0;
        end
        if (dup_set) begin
            recovery_next[res_session] = 1'b1;
        end

        // Note new events
        rto_pending_next = rto_pending_next | rto_hit;
        dup_pending_next = dup_pending_next | dup_hit;

        // Clear everything of a session that opens, resets or closes
        work_next = work_next & ~clear_hit;
        fast_next = fast_next & ~clear_hit;
        recovery_next = recovery_next & ~clear_hit;
        fin_after_next = fin_after_next & ~clear_hit;
        rto_pending_next = rto_pending_next & ~clear_hit;
        dup_pending_next = dup_pending_next & ~clear_hit;
        syn_req_next = syn_req_next & ~clear_hit;
        fin_req_next = fin_req_next & ~clear_hit;
    end

    // Register control state
    always @(posedge clk) begin
        if (rst) begin
            work_reg <= {SESSIONS{1'b0}};
            fast_reg <= {SESSIONS{1'b0}};
            recovery_reg <= {SESSIONS{1'b0}};
            fin_after_reg <= {SESSIONS{1'b0}};
            rto_pending_reg <= {SESSIONS{1'b0}};
            dup_pending_reg <= {SESSIONS{1'b0}};
            syn_req_reg <= {SESSIONS{1'b0}};
            fin_req_reg <= {SESSIONS{1'b0}};
            st_session_reg <= {SW{1'b0}};
            plan_state_reg <= PLAN_PICK;
            plan_session_reg <= {SW{1'b0}};
            plan_pointer_reg <= {SW{1'b0}};
            plan_fast_reg <= 1'b0;
            plan_restart_reg <= 1'b0;
            plan_drop_reg <= 1'b0;
            snoop_valid_reg <= 1'b0;
            discard_reg <= 1'b0;
            plan_chained_reg <= 1'b0;
            plan_chain_lost_reg <= 1'b0;
            build_valid_reg <= 1'b0;
            build_restart_reg <= 1'b0;
            build_drop_reg <= 1'b0;
            build_snoop_valid_reg <= 1'b0;
            build_discard_reg <= 1'b0;
            req_pointer_reg <= {SW{1'b0}};
            req_valid_reg <= 1'b0;
            fin_fast_valid_reg <= 1'b0;
            exit_valid_reg <= 1'b0;
        end else begin
            work_reg <= work_next;
            fast_reg <= fast_next;
            recovery_reg <= recovery_next;
            fin_after_reg <= fin_after_next;
            rto_pending_reg <= rto_pending_next;
            dup_pending_reg <= dup_pending_next;
            syn_req_reg <= syn_req_next;
            fin_req_reg <= fin_req_next;
            plan_state_reg <= plan_state_next;

            // Point the table port at the planner or the resolver
            if (plan_load) begin
                st_session_reg <= plan_pick_session;
            end else if (res_load) begin
                st_session_reg <= res_pick_session;
            end

            // Start a plan
            if (plan_load) begin
                plan_session_reg <= plan_pick_session;
                plan_pointer_reg <= plan_pick_session + 1'b1;
                plan_restart_reg <= 1'b0;
                plan_drop_reg <= 1'b0;
                snoop_valid_reg <= 1'b0;
                discard_reg <= 1'b0;
                plan_chain_lost_reg <= 1'b0;
            end else if (plan_holds) begin
                plan_restart_reg <= plan_restart;
                plan_drop_reg <= plan_drop;
                plan_chain_lost_reg <= plan_chain_lost;

                // Watch SND.UNA from the cycle the table is read
                if (seg_valid && seg_una_en && seg_session == plan_session_reg) begin
                    snoop_valid_reg <= 1'b1;
                end

                // Discard once SND.UNA has passed the start
                if (plan_state_reg >= PLAN_AVAIL && snoop_valid_reg && !snoop_past[31] &&
                    snoop_past != 32'd0) begin
                    discard_reg <= 1'b1;
                end
            end
            if (plan_state_reg == PLAN_TABLE) begin
                plan_fast_reg <= fast_reg[plan_session_reg];
                plan_chained_reg <= chain_now;
            end

            // Hand the plan's state to the job the builder takes
            if (job_take) begin
                build_valid_reg <= 1'b1;
                build_restart_reg <= 1'b0;
                build_drop_reg <= 1'b0;
                build_discard_reg <= 1'b0;
                build_snoop_valid_reg <= snoop_valid_reg || plan_seg_una;
            end else if (m_job_end_valid) begin
                build_valid_reg <= 1'b0;
            end else if (build_valid_reg) begin
                build_restart_reg <= build_restart;
                build_drop_reg <= build_drop;
                if (build_seg_una) begin
                    build_snoop_valid_reg <= 1'b1;
                end
                if (build_snoop_valid_reg && !build_snoop_past[31] && build_snoop_past != 32'd0) begin
                    build_discard_reg <= 1'b1;
                end
            end

            // Issue one frame request per cycle
            req_valid_reg <= req_found;
            if (req_found) begin
                req_pointer_reg <= req_pick_session + 1'b1;
            end

            // Report a FIN resent by fast retransmit
            fin_fast_valid_reg <= dup_fin;

            // Stage an ACK for the recovery check
            exit_valid_reg <= seg_valid && seg_una_en;
        end
    end

    // Clamp the cap and take the room left for payload
    always @(posedge clk) begin
        cap_payload_reg <= (cfg_bg_cap < CAP_MIN ? CAP_MIN : cfg_bg_cap) - CAP_OVERHEAD;
    end

    // Register planner data
    always @(posedge clk) begin
        case (plan_state_reg)
            PLAN_TABLE: begin
                plan_st_state_reg <= st_state;
                plan_una_reg <= st_snd_una;
                plan_nxt_reg <= st_snd_nxt;
                plan_wnd_reg <= st_snd_wnd;
                plan_fin_sent_reg <= st_fin_sent;
                plan_mss_reg <= st_eff_mss == 11'd0 ? 11'd1 : st_eff_mss;
                plan_ack_reg <= st_rcv_nxt;
                plan_window_reg <= st_ws_ok ? st_rcv_wnd : st_syn_wnd;
                plan_ip_sum_reg <= st_ip_sum;
                plan_tcp_sum_reg <= st_tcp_sum;
                plan_resend_reg <= chain_now ? build_after_reg : resend_reg[plan_session_reg];
                plan_end_reg <= end_reg[plan_session_reg];
            end
            PLAN_START: begin
                if (plan_fast_reg || plan_resend_behind) begin
                    start_reg <= plan_una_reg;
                end else begin
                    start_reg <= plan_resend_reg;
                end
                if (!plan_fast_reg) begin
                    data_end_reg <= plan_end_reg;
                end else if (plan_fin_sent_reg) begin
                    data_end_reg <= plan_nxt_before_fin;
                end else begin
                    data_end_reg <= plan_nxt_reg;
                end
                seg_max_reg <= plan_mss_reg < cap_payload_reg ? plan_mss_reg : cap_payload_reg;
                fin_open_reg <= plan_una_reg != plan_nxt_reg;
                window_end_reg <= plan_una_reg + plan_wnd_reg;
            end
            PLAN_AVAIL: begin
                avail_reg <= data_end_reg - start_reg;
                room_reg <= window_end_reg - start_reg;
                window_first_reg <= seq_less(window_end_reg, data_end_reg);
            end
            PLAN_LENGTH: length_reg <= plan_long ? seg_max_reg : usable[10:0];
            default: ;
        endcase
    end

    // Keep the resend, end and recovery points
    genvar g;
    generate
        for (g = 0; g < SESSIONS; g = g + 1) begin : g_point
            localparam [SW-1:0] INDEX = g;

            always @(posedge clk) begin
                if (init_hit[g]) begin
                    resend_reg[g]  <= init_isn;
                    end_reg[g]     <= init_isn;
                    recover_reg[g] <= init_isn;
                end else begin
                    if (rto_go_back && res_session == INDEX) begin
                        resend_reg[g] <= res_una;
                        end_reg[g] <= res_data_end;
                    end else if (build_advance && build_session_reg == INDEX) begin
                        resend_reg[g] <= build_after_reg;
                    end
                    if (dup_set && res_session == INDEX) begin
                        recover_reg[g] <= res_nxt;
                    end
                end
            end
        end
    endgenerate

    // Take the recovery point of an ACK's session, including one written in this cycle
    always @(posedge clk) begin
        exit_session_reg <= seg_session;
        exit_una_reg <= seg_una;
        if (dup_set && res_session == seg_session) begin
            exit_point_reg <= res_nxt;
        end else begin
            exit_point_reg <= recover_reg[seg_session];
        end
    end

    // Register request and report data
    always @(posedge clk) begin
        if (req_found) begin
            req_session_reg <= req_pick_session;
            req_type_reg <= syn_req_reg[req_pick_session] ? REQUEST_SYN : REQUEST_FIN;
        end
        if (dup_fin) begin
            fin_fast_session_reg <= res_session;
        end
    end

endmodule

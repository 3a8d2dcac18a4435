// Retransmit frame builder

module coa_rtx_builder #(
    parameter SESSION_WIDTH = 6,
    parameter RING_WIDTH    = 13
) (
    input wire clk,
    input wire rst,

    // Jobs from the scheduler
    output wire                     s_job_ready,
    input  wire                     s_job_valid,
    input  wire [SESSION_WIDTH-1:0] s_job_session,
    input  wire [             31:0] s_job_start,
    input  wire [             10:0] s_job_length,
    input  wire [             31:0] s_job_ack,
    input  wire [             15:0] s_job_window,
    input  wire [             15:0] s_job_ip_sum,
    input  wire [             15:0] s_job_tcp_sum,
    input  wire                     s_job_fast,
    input  wire                     s_job_discard,
    output wire                     s_job_end_valid,
    output wire                     s_job_end_built,
    output wire [              1:0] held_valid,
    output wire [SESSION_WIDTH-1:0] held_session_0,
    output wire [SESSION_WIDTH-1:0] held_session_1,

    // Session resets
    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     reset_valid,
    input wire [SESSION_WIDTH-1:0] reset_session,
    input wire                     close_valid,
    input wire [SESSION_WIDTH-1:0] close_session,

    // Ring reads
    output wire                                m_ring_rd_en,
    output wire [SESSION_WIDTH+RING_WIDTH-3:0] m_ring_rd_addr,
    input  wire                                m_ring_rd_grant,
    input  wire [                        31:0] m_ring_rd_data,

    // Header template
    output wire                     m_hdr_rd_en,
    output wire [SESSION_WIDTH+3:0] m_hdr_rd_addr,
    input  wire                     m_hdr_rd_grant,
    input  wire [             31:0] m_hdr_rd_data,

    // Retransmit stream
    output wire [31:0] m_rtx_tdata,
    output wire [ 3:0] m_rtx_tkeep,
    output wire        m_rtx_tvalid,
    input  wire        m_rtx_tready,
    output wire        m_rtx_tlast,
    output wire        m_rtx_tuser,

    // Reports
    output wire                     sent_valid,
    output wire [SESSION_WIDTH-1:0] sent_session,
    output wire                     sent_fast,
    output wire                     ack_sent_valid,
    output wire [SESSION_WIDTH-1:0] ack_sent_session,
    output wire [             31:0] ack_sent_value,
    output wire                     offer_valid,
    output wire [SESSION_WIDTH-1:0] offer_session
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam WORD_WIDTH = RING_WIDTH - 2;
    localparam BEAT_WIDTH = 9;
    localparam STAGE_ADDR_WIDTH = BEAT_WIDTH + 1;

    // Two slots of 379 beats (1514 bytes), interleaved word by word. Header beats 0 to 12
    // go to a separate small RAM, so that header and payload writes never wait for each other.
    localparam STAGE_DEPTH = 760;
    localparam HEADER_DEPTH = 32;
    localparam HEADER_ADDR_WIDTH = 5;

    // Build states
    localparam [2:0] BUILD_IDLE = 3'd0;
    localparam [2:0] BUILD_SETUP = 3'd1;
    localparam [2:0] BUILD_READ = 3'd2;
    localparam [2:0] BUILD_CLOSE = 3'd3;

    // Header terms of the TCP checksum, one per cycle
    localparam [3:0] TERM_TCP_SUM = 4'd0;
    localparam [3:0] TERM_LENGTH = 4'd1;
    localparam [3:0] TERM_SEQ_HIGH = 4'd2;
    localparam [3:0] TERM_SEQ_LOW = 4'd3;
    localparam [3:0] TERM_ACK_HIGH = 4'd4;
    localparam [3:0] TERM_ACK_LOW = 4'd5;
    localparam [3:0] TERM_FLAGS = 4'd6;
    localparam [3:0] TERM_WINDOW = 4'd7;
    localparam [3:0] TERM_DONE = 4'd8;

    // Checksum close-out steps
    localparam [1:0] SUM_WAIT = 2'd0;
    localparam [1:0] SUM_FOLD = 2'd1;
    localparam [1:0] SUM_CARRY = 2'd2;
    localparam [1:0] SUM_DONE = 2'd3;

    // Frame constants
    localparam [10:0] IP_HEADERS = 11'd40;
    localparam [10:0] TCP_HEADER = 11'd20;
    localparam [10:0] LANE_OFFSET = 11'd2;
    localparam [10:0] WORD_ROUND = 11'd5;
    localparam [7:0] OFFSET_BYTE = 8'h50;
    localparam [7:0] DATA_FLAGS = TCP_ACK | TCP_PSH;
    localparam [15:0] FLAGS_WORD = {OFFSET_BYTE, DATA_FLAGS};
    localparam [3:0] LAST_TEMPLATE_WORD = BEAT_ACK_LOW;
    localparam [BEAT_WIDTH-1:0] FIRST_PAYLOAD_BEAT = BEAT_PAYLOAD;
    localparam [BEAT_WIDTH-1:0] LAST_HEADER_BEAT = BEAT_TCP_CSUM;
    localparam [3:0] KEEP_ALL = 4'b1111;

    // Output queue entry fields
    localparam QUEUE_KEEP = 32;
    localparam QUEUE_LAST = 36;
    localparam QUEUE_FIRST = 37;
    localparam QUEUE_WIDTH = 38;

    // Build control
    reg [2:0] build_state_reg;
    reg [2:0] build_state_next;
    reg [SW-1:0] build_session_reg;
    reg build_slot_reg;
    reg abort_pending_reg;
    reg payload_done_reg;

    // Job fields
    reg [31:0] seq_reg;
    reg [10:0] length_reg;
    reg [31:0] ack_reg;
    reg [15:0] window_reg;
    reg [15:0] ip_sum_reg;
    reg [15:0] tcp_sum_reg;
    reg fast_reg;

    // Segment shape
    reg [WORD_WIDTH-1:0] rd_word_reg;
    reg [1:0] shift_reg;
    reg [BEAT_WIDTH-1:0] reads_left_reg;
    reg [BEAT_WIDTH-1:0] last_beat_reg;
    reg [3:0] last_keep_reg;
    reg [15:0] ip_length_reg;
    reg [15:0] tcp_length_reg;

    // Ring read pipeline
    reg rd_pending_reg;
    reg word_valid_reg;
    reg [31:0] word_data_reg;
    reg primed_reg;
    reg [31:0] prev_data_reg;
    reg [10:0] remaining_reg;
    reg [BEAT_WIDTH-1:0] align_beat_reg;
    reg frame_valid_reg;
    reg frame_last_reg;
    reg [31:0] frame_data_reg;
    reg [BEAT_WIDTH-1:0] frame_beat_reg;
    reg pair_valid_reg;
    reg [16:0] pair_reg;
    reg [31:0] payload_sum_reg;

    // Header sums
    reg [3:0] term_step_reg;
    reg [19:0] header_sum_reg;
    reg [16:0] ip_partial_reg;
    reg [15:0] ip_csum_reg;
    reg [1:0] sum_step_reg;
    reg [31:0] total_reg;
    reg [16:0] fold_reg;
    reg [15:0] tcp_csum_reg;

    // Header reads
    reg hdr_active_reg;
    reg [3:0] hdr_word_reg;
    reg capture_valid_reg;
    reg [3:0] capture_word_reg;

    // Staging slots
    reg [1:0] slot_full_reg;
    reg [1:0] slot_cancel_reg;
    reg [SW-1:0] slot_session_reg[0:1];
    reg [1:0] slot_fast_reg;
    reg [31:0] slot_ack_reg[0:1];
    reg [BEAT_WIDTH-1:0] slot_last_beat_reg[0:1];
    reg [3:0] slot_last_keep_reg[0:1];

    // Sender
    reg send_active_reg;
    reg send_slot_reg;
    reg [BEAT_WIDTH-1:0] send_beat_reg;
    reg send_reads_done_reg;
    reg fetch_pending_reg;
    reg fetch_header_reg;
    reg fetch_first_reg;
    reg fetch_last_reg;
    reg [3:0] fetch_keep_reg;

    // Reports
    reg sent_valid_reg;
    reg [SW-1:0] sent_session_reg;
    reg sent_fast_reg;
    reg [31:0] ack_sent_value_reg;

    // Output queue, the output register and two spare entries
    reg out_valid_reg;
    reg [QUEUE_WIDTH-1:0] out_data_reg;
    reg out_user_reg;
    reg cut_pending_reg;
    reg cut_done_reg;
    reg [QUEUE_WIDTH-1:0] spare_reg[0:1];
    reg spare_head_reg;
    reg [1:0] spare_count_reg;

    wire [31:0] stage_rd_data;
    wire [31:0] header_rd_data;

    // Match session resets to the build and the slots
    wire build_busy = build_state_reg != BUILD_IDLE;
    wire build_hit = (init_valid && init_session == build_session_reg) ||
        (reset_valid && reset_session == build_session_reg) ||
        (close_valid && close_session == build_session_reg);
    wire [1:0] slot_hit;
    assign slot_hit[0] = (init_valid && init_session == slot_session_reg[0]) ||
        (reset_valid && reset_session == slot_session_reg[0]) ||
        (close_valid && close_session == slot_session_reg[0]);
    assign slot_hit[1] = (init_valid && init_session == slot_session_reg[1]) ||
        (reset_valid && reset_session == slot_session_reg[1]) ||
        (close_valid && close_session == slot_session_reg[1]);

    // End a build early on a discard or a session reset
    // The abort waits for a pending header read to be granted, because the request must be held.
    wire abort_request = build_busy &&
        (build_hit || (s_job_discard && build_state_reg == BUILD_READ));
    wire header_waiting = m_hdr_rd_en && !m_hdr_rd_grant;
    wire build_abort = (abort_request || abort_pending_reg) && !header_waiting;
    wire build_done = build_state_reg == BUILD_CLOSE && !build_abort;
    wire read_done = frame_valid_reg && frame_last_reg;
    wire header_done = !hdr_active_reg && !capture_valid_reg;

    assign s_job_ready = build_state_reg == BUILD_IDLE && !slot_full_reg[build_slot_reg];
    wire job_take = s_job_valid && s_job_ready;
    assign s_job_end_valid = build_done || build_abort;
    assign s_job_end_built = build_done;
    assign held_valid = slot_full_reg;
    assign held_session_0 = slot_session_reg[0];
    assign held_session_1 = slot_session_reg[1];

    // Issue ring reads
    wire ring_read = m_ring_rd_en && m_ring_rd_grant;

    assign m_ring_rd_en   = build_state_reg == BUILD_READ && reads_left_reg != {BEAT_WIDTH{1'b0}};
    assign m_ring_rd_addr = {build_session_reg, rd_word_reg};

    // Align two ring words to frame lanes
    wire [63:0] word_pair = {word_data_reg, prev_data_reg};
    wire [31:0] aligned = word_pair[{1'b0, shift_reg, 3'b000}+:32];
    wire first_payload = align_beat_reg == FIRST_PAYLOAD_BEAT;
    wire [3:0] lane_used;
    assign lane_used[0] = remaining_reg > 11'd0 && !first_payload;
    assign lane_used[1] = remaining_reg > 11'd1 && !first_payload;
    assign lane_used[2] = remaining_reg > 11'd2;
    assign lane_used[3] = remaining_reg > 11'd3;
    wire [31:0] lane_mask = {
        {8{lane_used[3]}}, {8{lane_used[2]}}, {8{lane_used[1]}}, {8{lane_used[0]}}
    };

    // Shape the segment from the job
    wire [RING_WIDTH-1:0] base = seq_reg[RING_WIDTH-1:0] - {{(RING_WIDTH - 2) {1'b0}}, 2'd2};
    wire [10:0] frame_words_wide = length_reg + WORD_ROUND;
    wire [BEAT_WIDTH-1:0] frame_words = frame_words_wide[10:2];

    // Select the header term of this step
    reg [15:0] header_term;
    always @(*) begin
        case (term_step_reg)
            TERM_TCP_SUM: header_term = tcp_sum_reg;
            TERM_LENGTH: header_term = tcp_length_reg;
            TERM_SEQ_HIGH: header_term = seq_reg[31:16];
            TERM_SEQ_LOW: header_term = seq_reg[15:0];
            TERM_ACK_HIGH: header_term = ack_reg[31:16];
            TERM_ACK_LOW: header_term = ack_reg[15:0];
            TERM_FLAGS: header_term = FLAGS_WORD;
            TERM_WINDOW: header_term = window_reg;
            default: header_term = 16'h0000;
        endcase
    end

    // Fill the per-frame fields of a header word
    reg [31:0] header_word;
    always @(*) begin
        case (capture_word_reg)
            BEAT_IP_LENGTH: header_word = {16'h0000, ip_length_reg[7:0], ip_length_reg[15:8]};
            BEAT_IP_CHECKSUM: begin
                header_word = {m_hdr_rd_data[31:16], ip_csum_reg[7:0], ip_csum_reg[15:8]};
            end
            BEAT_SEQ_HIGH: header_word = {seq_reg[23:16], seq_reg[31:24], m_hdr_rd_data[15:0]};
            BEAT_SEQ_LOW:
            header_word = {ack_reg[23:16], ack_reg[31:24], seq_reg[7:0], seq_reg[15:8]};
            BEAT_ACK_LOW: header_word = {DATA_FLAGS, OFFSET_BYTE, ack_reg[7:0], ack_reg[15:8]};
            default: header_word = m_hdr_rd_data;
        endcase
    end

    // Step the build
    always @(*) begin
        build_state_next = build_state_reg;
        case (build_state_reg)
            BUILD_IDLE: begin
                if (job_take) begin
                    build_state_next = BUILD_SETUP;
                end
            end
            BUILD_SETUP: build_state_next = BUILD_READ;
            BUILD_READ: begin
                if (header_done && sum_step_reg == SUM_DONE) begin
                    build_state_next = BUILD_CLOSE;
                end
            end
            default: build_state_next = BUILD_IDLE;
        endcase
        if (build_abort) begin
            build_state_next = BUILD_IDLE;
        end
    end

    // Register build control
    always @(posedge clk) begin
        if (rst) begin
            build_state_reg <= BUILD_IDLE;
            build_session_reg <= {SW{1'b0}};
            build_slot_reg <= 1'b0;
            abort_pending_reg <= 1'b0;
            payload_done_reg <= 1'b0;
            reads_left_reg <= {BEAT_WIDTH{1'b0}};
            rd_pending_reg <= 1'b0;
            word_valid_reg <= 1'b0;
            primed_reg <= 1'b0;
            frame_valid_reg <= 1'b0;
            pair_valid_reg <= 1'b0;
            term_step_reg <= TERM_DONE;
            sum_step_reg <= SUM_WAIT;
            hdr_active_reg <= 1'b0;
            hdr_word_reg <= 4'd0;
            capture_valid_reg <= 1'b0;
        end else begin
            build_state_reg <= build_state_next;

            // Take a job
            if (job_take) begin
                build_session_reg <= s_job_session;
            end
            abort_pending_reg <= (abort_request || abort_pending_reg) && !build_abort;
            if (build_state_reg == BUILD_SETUP) begin
                payload_done_reg <= 1'b0;
            end else if (read_done) begin
                payload_done_reg <= 1'b1;
            end

            // Count ring reads and their data
            if (build_state_reg == BUILD_SETUP) begin
                reads_left_reg <= frame_words + 1'b1;
            end else if (ring_read) begin
                reads_left_reg <= reads_left_reg - 1'b1;
            end
            rd_pending_reg  <= ring_read && !build_abort;
            word_valid_reg  <= rd_pending_reg && !build_abort;
            frame_valid_reg <= word_valid_reg && primed_reg && !build_abort;
            pair_valid_reg  <= frame_valid_reg && !build_abort;
            if (build_state_reg == BUILD_SETUP || build_abort) begin
                primed_reg <= 1'b0;
            end else if (word_valid_reg) begin
                primed_reg <= 1'b1;
            end

            // Step the header terms from the first read cycle
            if (build_state_reg == BUILD_SETUP) begin
                term_step_reg <= TERM_TCP_SUM;
            end else if (term_step_reg != TERM_DONE) begin
                term_step_reg <= term_step_reg + 1'b1;
            end

            // Close the checksum once the payload and header terms are in
            if (build_state_reg == BUILD_SETUP) begin
                sum_step_reg <= SUM_WAIT;
            end else if (sum_step_reg == SUM_WAIT) begin
                if (payload_done_reg && term_step_reg == TERM_DONE && !pair_valid_reg) begin
                    sum_step_reg <= SUM_FOLD;
                end
            end else if (sum_step_reg != SUM_DONE) begin
                sum_step_reg <= sum_step_reg + 1'b1;
            end

            // Read header words alongside the ring, holding each request until granted
            if (build_state_reg == BUILD_SETUP) begin
                hdr_active_reg <= 1'b1;
                hdr_word_reg   <= 4'd0;
            end else if (m_hdr_rd_en && m_hdr_rd_grant) begin
                hdr_word_reg <= hdr_word_reg + 1'b1;
                if (hdr_word_reg == LAST_TEMPLATE_WORD || abort_pending_reg || abort_request) begin
                    hdr_active_reg <= 1'b0;
                end
            end
            if (build_abort) begin
                hdr_active_reg <= 1'b0;
            end
            capture_valid_reg <= m_hdr_rd_en && m_hdr_rd_grant && !build_abort;

            // Hand the finished frame to the sender
            if (build_done) begin
                build_slot_reg <= !build_slot_reg;
            end
        end
    end

    assign m_hdr_rd_en   = hdr_active_reg;
    assign m_hdr_rd_addr = {build_session_reg, hdr_word_reg};

    // Find the lanes of the last beat from (length + 5) mod 4
    reg [3:0] last_keep;
    always @(*) begin
        case (frame_words_wide[1:0])
            2'd1: last_keep = 4'b0011;
            2'd2: last_keep = 4'b0111;
            2'd3: last_keep = 4'b1111;
            default: last_keep = 4'b0001;
        endcase
    end

    // Register build data
    always @(posedge clk) begin
        if (job_take) begin
            seq_reg <= s_job_start;
            length_reg <= s_job_length;
            ack_reg <= s_job_ack;
            window_reg <= s_job_window;
            ip_sum_reg <= s_job_ip_sum;
            tcp_sum_reg <= s_job_tcp_sum;
            fast_reg <= s_job_fast;
        end

        if (build_state_reg == BUILD_SETUP) begin
            rd_word_reg <= base[RING_WIDTH-1:2];
            shift_reg <= base[1:0];
            last_beat_reg <= frame_words + LAST_HEADER_BEAT;
            last_keep_reg <= last_keep;
            ip_length_reg <= {5'd0, length_reg + IP_HEADERS};
            tcp_length_reg <= {5'd0, length_reg + TCP_HEADER};
            remaining_reg <= length_reg + LANE_OFFSET;
            align_beat_reg <= FIRST_PAYLOAD_BEAT;
            payload_sum_reg <= 32'd0;
            header_sum_reg <= 20'd0;
        end else if (ring_read) begin
            rd_word_reg <= rd_word_reg + 1'b1;
        end

        // Capture ring data
        if (rd_pending_reg) begin
            word_data_reg <= m_ring_rd_data;
        end

        // Align, mask and count down the payload
        if (word_valid_reg) begin
            prev_data_reg <= word_data_reg;
        end
        if (word_valid_reg && primed_reg) begin
            frame_data_reg <= aligned & lane_mask;
            frame_last_reg <= remaining_reg <= 11'd4;
            frame_beat_reg <= align_beat_reg;
            remaining_reg  <= remaining_reg - 11'd4;
            align_beat_reg <= align_beat_reg + 1'b1;
        end

        // Add the payload in 16-bit words
        if (frame_valid_reg) begin
            pair_reg <= {1'b0, frame_data_reg[7:0], frame_data_reg[15:8]} +
                {1'b0, frame_data_reg[23:16], frame_data_reg[31:24]};
        end
        if (pair_valid_reg) begin
            payload_sum_reg <= payload_sum_reg + {15'd0, pair_reg};
        end

        // Add the header terms and close the IPv4 checksum
        if (build_state_reg != BUILD_SETUP && term_step_reg != TERM_DONE) begin
            header_sum_reg <= header_sum_reg + {4'd0, header_term};
        end
        if (term_step_reg == TERM_TCP_SUM) begin
            ip_partial_reg <= {1'b0, ip_sum_reg} + {1'b0, ip_length_reg};
        end
        if (term_step_reg == TERM_LENGTH) begin
            ip_csum_reg <= ~(ip_partial_reg[15:0] +{15'd0, ip_partial_reg[16]});
        end

        // Fold the TCP checksum
        if (build_state_reg == BUILD_READ) begin
            case (sum_step_reg)
                SUM_WAIT:  total_reg <= payload_sum_reg + {12'd0, header_sum_reg};
                SUM_FOLD:  fold_reg <= {1'b0, total_reg[15:0]} + {1'b0, total_reg[31:16]};
                SUM_CARRY: tcp_csum_reg <= ~(fold_reg[15:0] +{15'd0, fold_reg[16]});
                default:   ;
            endcase
        end

        if (m_hdr_rd_en && m_hdr_rd_grant) begin
            capture_word_reg <= hdr_word_reg;
        end
    end

    // Write payload and header words, the checksum word last
    wire [31:0] close_word = {
        tcp_csum_reg[7:0], tcp_csum_reg[15:8], window_reg[7:0], window_reg[15:8]
    };
    wire stage_wr_en = frame_valid_reg;
    wire header_wr_en = capture_valid_reg || build_done;
    wire [3:0] header_wr_word = capture_valid_reg ? capture_word_reg : BEAT_TCP_CSUM;
    wire [31:0] header_wr_data = capture_valid_reg ? header_word : close_word;

    // Drop a frame of a session that resets while its first beat is still unseen
    wire send_drop = send_active_reg && !out_valid_reg && slot_hit[send_slot_reg];

    // Cut an offered frame like an aborted order
    // The beat held in the output register stays, and the next beat loaded carries tlast and tuser.
    wire out_last = out_data_reg[QUEUE_LAST];
    wire cut_hit = send_active_reg && out_valid_reg && !out_last && !cut_done_reg &&
        slot_hit[send_slot_reg];
    wire cut = (cut_hit || cut_pending_reg) && m_rtx_tready;

    // Fetch from a full slot while the queue has room
    wire [2:0] queued = {2'b00, out_valid_reg} + {1'b0, spare_count_reg} + {2'b00, fetch_pending_reg};
    wire fetch = send_active_reg && !send_reads_done_reg && queued <= 3'd2 && !send_drop &&
        !cut_done_reg;
    wire pop = out_valid_reg && m_rtx_tready;
    wire pop_last = pop && out_last;
    wire pop_first = pop && out_data_reg[QUEUE_FIRST];
    wire send_start = !send_active_reg && slot_full_reg[send_slot_reg];
    wire send_skip = send_start && (slot_cancel_reg[send_slot_reg] || slot_hit[send_slot_reg]);
    wire send_last_fetch = send_beat_reg == slot_last_beat_reg[send_slot_reg];

    // Register slot and sender state
    always @(posedge clk) begin
        if (rst) begin
            slot_full_reg <= 2'b00;
            slot_cancel_reg <= 2'b00;
            send_active_reg <= 1'b0;
            send_slot_reg <= 1'b0;
            send_reads_done_reg <= 1'b0;
            fetch_pending_reg <= 1'b0;
            sent_valid_reg <= 1'b0;
            sent_fast_reg <= 1'b0;
            cut_pending_reg <= 1'b0;
            cut_done_reg <= 1'b0;
        end else begin
            // Cancel a waiting frame of a session that resets
            if (slot_full_reg[0] && slot_hit[0] && !(send_active_reg && !send_slot_reg)) begin
                slot_cancel_reg[0] <= 1'b1;
            end
            if (slot_full_reg[1] && slot_hit[1] && !(send_active_reg && send_slot_reg)) begin
                slot_cancel_reg[1] <= 1'b1;
            end

            // Fill a slot
            if (build_done) begin
                slot_full_reg[build_slot_reg]   <= 1'b1;
                slot_cancel_reg[build_slot_reg] <= 1'b0;
            end

            // Start or skip the next slot
            if (send_skip) begin
                slot_full_reg[send_slot_reg] <= 1'b0;
                send_slot_reg <= !send_slot_reg;
            end else if (send_start) begin
                send_active_reg <= 1'b1;
                send_reads_done_reg <= 1'b0;
            end

            // Fetch beats
            fetch_pending_reg <= fetch;
            if (fetch && send_last_fetch) begin
                send_reads_done_reg <= 1'b1;
            end

            // Free the slot with its last beat or when dropped
            if (pop_last || send_drop) begin
                slot_full_reg[send_slot_reg] <= 1'b0;
                send_active_reg <= 1'b0;
                send_slot_reg <= !send_slot_reg;
            end

            // Track a cut from the reset to the transfer of its last beat
            cut_pending_reg <= (cut_hit || cut_pending_reg) && !cut;
            if (cut) begin
                cut_done_reg <= 1'b1;
            end else if (pop_last) begin
                cut_done_reg <= 1'b0;
            end

            sent_valid_reg <= pop_first;
            sent_fast_reg  <= pop_first && slot_fast_reg[send_slot_reg];
        end
    end

    always @(posedge clk) begin
        if (send_start) begin
            send_beat_reg <= {BEAT_WIDTH{1'b0}};
        end else if (fetch) begin
            send_beat_reg <= send_beat_reg + 1'b1;
        end
        if (fetch) begin
            fetch_header_reg <= send_beat_reg < FIRST_PAYLOAD_BEAT;
            fetch_first_reg  <= send_beat_reg == {BEAT_WIDTH{1'b0}};
            fetch_last_reg   <= send_last_fetch;
            fetch_keep_reg   <= send_last_fetch ? slot_last_keep_reg[send_slot_reg] : KEEP_ALL;
        end
        if (build_done) begin
            slot_session_reg[build_slot_reg] <= build_session_reg;
            slot_fast_reg[build_slot_reg] <= fast_reg;
            slot_ack_reg[build_slot_reg] <= ack_reg;
            slot_last_beat_reg[build_slot_reg] <= last_beat_reg;
            slot_last_keep_reg[build_slot_reg] <= last_keep_reg;
        end
        if (pop_first) begin
            sent_session_reg   <= slot_session_reg[send_slot_reg];
            ack_sent_value_reg <= slot_ack_reg[send_slot_reg];
        end
    end

    // Queue fetched beats behind the output register
    wire [31:0] fetched_data = fetch_header_reg ? header_rd_data : stage_rd_data;
    wire [QUEUE_WIDTH-1:0] fetched = {
        fetch_first_reg, fetch_last_reg, fetch_keep_reg, fetched_data
    };
    wire load = !out_valid_reg || m_rtx_tready;
    wire from_spare = load && spare_count_reg != 2'd0 && !cut_done_reg;
    wire bypass = load && spare_count_reg == 2'd0 && fetch_pending_reg && !send_drop &&
        !cut_done_reg;
    wire to_spare = fetch_pending_reg && !bypass && !send_drop && !cut_done_reg;

    // Form the cut beat
    // It carries the next beat of the frame, or any data when none is queued yet.
    wire [QUEUE_LAST-1:0] spare_beat = spare_reg[spare_head_reg][QUEUE_LAST-1:0];
    wire [QUEUE_LAST-1:0] next_beat = spare_count_reg != 2'd0 ? spare_beat : fetched[QUEUE_LAST-1:0];
    wire [QUEUE_WIDTH-1:0] cut_beat = {1'b0, 1'b1, next_beat};

    // Load the output register and the spares
    always @(posedge clk) begin
        if (rst) begin
            out_valid_reg   <= 1'b0;
            out_user_reg    <= 1'b0;
            spare_head_reg  <= 1'b0;
            spare_count_reg <= 2'd0;
        end else begin
            if (load) begin
                out_valid_reg <= from_spare || bypass || cut;
                out_user_reg  <= cut;
            end
            if (from_spare) begin
                spare_head_reg <= !spare_head_reg;
            end

            // Flush the rest of a cut frame
            if (cut) begin
                spare_count_reg <= 2'd0;
            end else begin
                spare_count_reg <= spare_count_reg + {1'b0, to_spare} - {1'b0, from_spare};
            end
        end
    end

    always @(posedge clk) begin
        if (cut) begin
            out_data_reg <= cut_beat;
        end else if (from_spare) begin
            out_data_reg <= spare_reg[spare_head_reg];
        end else if (bypass) begin
            out_data_reg <= fetched;
        end
        if (to_spare) begin
            spare_reg[spare_head_reg^spare_count_reg[0]] <= fetched;
        end
    end

    // Stage payload and header words
    coa_ram_1r1w #(
        .WIDTH     (32),
        .DEPTH     (STAGE_DEPTH),
        .ADDR_WIDTH(STAGE_ADDR_WIDTH)
    ) u_stage (
        .clk    (clk),
        .wr_en  (stage_wr_en),
        .wr_addr({frame_beat_reg, build_slot_reg}),
        .wr_data(frame_data_reg),
        .rd_en  (fetch),
        .rd_addr({send_beat_reg, send_slot_reg}),
        .rd_data(stage_rd_data)
    );

    coa_ram_1r1w #(
        .WIDTH     (32),
        .DEPTH     (HEADER_DEPTH),
        .ADDR_WIDTH(HEADER_ADDR_WIDTH)
    ) u_header (
        .clk    (clk),
        .wr_en  (header_wr_en),
        .wr_addr({header_wr_word, build_slot_reg}),
        .wr_data(header_wr_data),
        .rd_en  (fetch),
        .rd_addr({send_beat_reg[3:0], send_slot_reg}),
        .rd_data(header_rd_data)
    );

    assign m_rtx_tdata = out_data_reg[31:0];
    assign m_rtx_tkeep = out_data_reg[QUEUE_KEEP+:4];
    assign m_rtx_tvalid = out_valid_reg;
    assign m_rtx_tlast = out_data_reg[QUEUE_LAST];
    assign m_rtx_tuser = out_user_reg;
    assign sent_valid = sent_valid_reg;
    assign sent_session = sent_session_reg;
    assign sent_fast = sent_fast_reg;
    assign ack_sent_valid = sent_valid_reg;
    assign ack_sent_session = sent_session_reg;
    assign ack_sent_value = ack_sent_value_reg;
    assign offer_valid = send_active_reg;
    assign offer_session = slot_session_reg[send_slot_reg];

endmodule

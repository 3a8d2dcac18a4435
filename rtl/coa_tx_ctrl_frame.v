// Control frame builder

module coa_tx_ctrl_frame #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    // Picked request
    input wire                     pick_valid,
    input wire [SESSION_WIDTH-1:0] pick_session,
    input wire [              2:0] pick_kind,
    input wire [             31:0] pick_rst_seq,

    // Builder status and frame start
    output wire                     idle,
    output wire                     frame_ready,
    input  wire                     frame_start,
    output wire [SESSION_WIDTH-1:0] frame_session,
    output wire                     busy_next,
    output wire                     line_busy_next,
    output wire [SESSION_WIDTH-1:0] line_session_next,
    output wire                     requeue_syn,
    output wire [SESSION_WIDTH-1:0] requeue_session,
    input  wire                     order_checked,
    input  wire                     reset_valid,
    input  wire [SESSION_WIDTH-1:0] reset_session,

    // Frame stream
    output wire [31:0] m_ctrl_tdata,
    output wire [ 3:0] m_ctrl_tkeep,
    output wire        m_ctrl_tvalid,
    input  wire        m_ctrl_tready,
    output wire        m_ctrl_tlast,
    output wire        m_ctrl_tuser,

    // Acknowledgment sent
    output reg                     ack_sent_valid,
    output reg [SESSION_WIDTH-1:0] ack_sent_session,
    output reg [             31:0] ack_sent_value,

    // Session table
    output wire [SESSION_WIDTH-1:0] st_rd_session,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire [             31:0] st_rcv_nxt,
    input  wire [             10:0] st_loc_mss,
    input  wire [              3:0] st_rcv_scale,
    input  wire                     st_ws_ok,
    input  wire [             15:0] st_rcv_wnd,
    input  wire [             15:0] st_syn_wnd,
    input  wire [             15:0] st_ip_sum,
    input  wire [             15:0] st_tcp_sum,
    input  wire                     nxt_wr_valid,
    input  wire [SESSION_WIDTH-1:0] nxt_wr_session,
    input  wire [             31:0] nxt_wr_value,

    // Header template
    output wire                     m_hdr_rd_en,
    output wire [SESSION_WIDTH+3:0] m_hdr_rd_addr,
    input  wire                     m_hdr_rd_grant,
    input  wire [             31:0] m_hdr_rd_data
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;

    // Frame kinds: the request codes and an RST without ACK
    localparam [2:0] KIND_ACK = REQUEST_ACK;
    localparam [2:0] KIND_SYN = REQUEST_SYN;
    localparam [2:0] KIND_FIN = REQUEST_FIN;
    localparam [2:0] KIND_RST = REQUEST_RST;
    localparam [2:0] KIND_PROBE = REQUEST_PROBE;
    localparam [2:0] KIND_RST_SEQ = 3'd6;

    // Builder states
    localparam [1:0] BUILD_IDLE = 2'd0;
    localparam [1:0] BUILD_READ = 2'd1;
    localparam [1:0] BUILD_READY = 2'd2;

    // Frame shapes
    localparam [3:0] LAST_WORD = HEADER_WORDS - 1;
    localparam [3:0] LAST_BEAT = HEADER_WORDS - 1;
    localparam [3:0] SYN_LAST_BEAT = 4'd15;
    localparam [3:0] BEAT_SYN_MSS = 4'd14;
    localparam [3:0] BEAT_LENGTH = BEAT_IP_LENGTH;
    localparam [3:0] BEAT_IP_SUM = BEAT_IP_CHECKSUM;
    localparam [3:0] BEAT_SEQ = BEAT_SEQ_HIGH;
    localparam [3:0] BEAT_SEQ_ACK = BEAT_SEQ_LOW;
    localparam [3:0] BEAT_ACK_FLAGS = BEAT_ACK_LOW;
    localparam [3:0] BEAT_WINDOW_SUM = BEAT_TCP_CSUM;
    localparam [3:0] BEAT_OPTIONS = BEAT_PAYLOAD;
    localparam [15:0] IP_LENGTH = 16'd40;
    localparam [15:0] SYN_IP_LENGTH = 16'd48;
    localparam [15:0] TCP_LENGTH = 16'd20;
    localparam [15:0] SYN_TCP_LENGTH = 16'd28;
    localparam [7:0] OFFSET_BYTE = 8'h50;
    localparam [7:0] SYN_OFFSET_BYTE = 8'h70;
    localparam [3:0] KEEP_ALL = 4'b1111;
    localparam [3:0] KEEP_TAIL = 4'b0011;

    // SYN options
    localparam [15:0] OPTION_MSS = 16'h0204;
    localparam [15:0] OPTION_NOP_SCALE = 16'h0103;
    localparam [7:0] OPTION_SCALE_LENGTH = 8'h03;
    localparam [7:0] OPTION_MSS_KIND = 8'h02;
    localparam [7:0] OPTION_MSS_LENGTH = 8'h04;
    localparam [7:0] OPTION_NOP = 8'h01;
    localparam [7:0] OPTION_SCALE_KIND = 8'h03;

    // Checksum steps
    localparam [3:0] STEP_TCP_SUM = 4'd0;
    localparam [3:0] STEP_TCP_LENGTH = 4'd1;
    localparam [3:0] STEP_FLAGS = 4'd2;
    localparam [3:0] STEP_OPTION_0 = 4'd3;
    localparam [3:0] STEP_OPTION_1 = 4'd4;
    localparam [3:0] STEP_OPTION_2 = 4'd5;
    localparam [3:0] STEP_OPTION_3 = 4'd6;
    localparam [3:0] STEP_BUILT = 4'd7;
    localparam [3:0] STEP_WINDOW = 4'd8;
    localparam [3:0] STEP_SEQ_HIGH = 4'd9;
    localparam [3:0] STEP_SEQ_LOW = 4'd10;
    localparam [3:0] STEP_ACK_HIGH = 4'd11;
    localparam [3:0] STEP_ACK_LOW = 4'd12;
    localparam [3:0] STEP_FOLD = 4'd13;
    localparam [3:0] STEP_CARRY = 4'd14;
    localparam [3:0] STEP_DONE = 4'd15;
    localparam SUM_W = 20;

    // Map a frame kind to its TCP flags
    function [7:0] kind_flags;
        input [2:0] kind;
        begin
            case (kind)
                KIND_SYN: kind_flags = TCP_SYN;
                KIND_FIN: kind_flags = TCP_FIN | TCP_ACK;
                KIND_RST: kind_flags = TCP_RST | TCP_ACK;
                KIND_RST_SEQ: kind_flags = TCP_RST;
                default: kind_flags = TCP_ACK;
            endcase
        end
    endfunction

    // Builder
    reg [1:0] build_state_reg;
    reg [1:0] build_state_next;
    reg [SW-1:0] build_session_reg;
    reg [SW-1:0] build_session_next;
    reg [2:0] build_kind_reg;
    reg [2:0] build_kind_next;
    reg build_cancel_reg;
    reg build_cancel_next;
    reg [31:0] build_rst_seq_reg;
    reg [31:0] build_rst_seq_next;
    reg picked_reg;
    reg [3:0] build_step_reg;
    reg [3:0] build_step_next;
    reg [SUM_W-1:0] build_sum_reg;
    reg [SUM_W-1:0] build_sum_next;
    reg [15:0] build_ip_csum_reg;
    reg [15:0] build_ip_csum_next;
    reg [ENTRY_MSS_W-1:0] build_mss_reg;
    reg [ENTRY_MSS_W-1:0] build_mss_next;
    reg [ENTRY_SCALE_W-1:0] build_scale_reg;
    reg [ENTRY_SCALE_W-1:0] build_scale_next;
    reg read_active_reg;
    reg read_active_next;
    reg [3:0] read_word_reg;
    reg [3:0] read_word_next;
    reg capture_valid_reg;
    reg capture_valid_next;
    reg [3:0] capture_word_reg;
    reg [3:0] capture_word_next;
    reg words_done_reg;
    reg words_done_next;
    reg [31:0] buffer_reg[0:HEADER_WORDS-1];

    // Frame fields
    reg [15:0] ip_csum_reg;
    reg [15:0] ip_csum_next;
    reg [ENTRY_MSS_W-1:0] syn_mss_reg;
    reg [ENTRY_MSS_W-1:0] syn_mss_next;
    reg [ENTRY_SCALE_W-1:0] syn_scale_reg;
    reg [ENTRY_SCALE_W-1:0] syn_scale_next;
    reg [31:0] seq_raw_reg;
    reg [31:0] seq_raw_next;
    reg [31:0] seq_reg;
    reg [31:0] seq_next;
    reg [31:0] ack_reg;
    reg [31:0] ack_next;
    reg [15:0] window_reg;
    reg [15:0] window_next;
    reg [SUM_W-1:0] sum_reg;
    reg [SUM_W-1:0] sum_next;
    reg [15:0] tcp_csum_reg;
    reg [15:0] tcp_csum_next;

    // Sender and output register
    reg send_active_reg;
    reg send_active_next;
    reg [2:0] send_kind_reg;
    reg [2:0] send_kind_next;
    reg send_cancel_reg;
    reg send_cancel_next;
    reg [3:0] send_step_reg;
    reg [3:0] send_step_next;
    reg [SW-1:0] send_session_reg;
    reg [SW-1:0] send_session_next;
    reg out_valid_reg;
    reg out_valid_next;
    reg [31:0] out_data_reg;
    reg [31:0] out_data_next;
    reg [3:0] out_keep_reg;
    reg [3:0] out_keep_next;
    reg out_last_reg;
    reg out_last_next;
    reg out_user_reg;
    reg out_user_next;
    reg [3:0] load_index_reg;
    reg [3:0] load_index_next;

    // Read a header word only after the sender has loaded it
    // The next frame shares one staging buffer with the frame being sent.
    wire read_allowed = !send_active_reg || read_word_reg < load_index_reg;

    assign idle = build_state_reg == BUILD_IDLE;
    assign frame_session = build_session_reg;
    assign busy_next = build_state_next != BUILD_IDLE;
    assign line_busy_next = out_valid_next;
    assign line_session_next = send_session_next;
    assign requeue_session = send_session_reg;
    assign st_rd_session = build_session_reg;
    assign m_hdr_rd_en = read_active_reg && read_allowed;
    assign m_hdr_rd_addr = {build_session_reg, read_word_reg};
    assign m_ctrl_tdata = out_data_reg;
    assign m_ctrl_tkeep = out_keep_reg;
    assign m_ctrl_tvalid = out_valid_reg;
    assign m_ctrl_tlast = out_last_reg;
    assign m_ctrl_tuser = out_user_reg;

    // Drop a frame that has not started on a session reset, except an RST
    wire build_is_rst = build_kind_reg == KIND_RST || build_kind_reg == KIND_RST_SEQ;
    wire build_drop = build_cancel_reg && !build_is_rst;
    wire reset_hits_build = reset_valid && reset_session == build_session_reg;
    wire reset_hits_send = reset_valid && reset_session == send_session_reg;
    assign frame_ready = build_state_reg == BUILD_READY && !build_drop;

    // Step the beats and cut a SYN when a checked order waits
    // A trigger before its check does not cut the SYN, because refused retries would otherwise
    // cut every SYN. The later cut still ends the SYN within the bound of a capped frame.
    wire send_syn = send_kind_reg == KIND_SYN;
    wire [3:0] frame_last_beat = send_syn ? SYN_LAST_BEAT : LAST_BEAT;
    wire [3:0] beat_index = load_index_reg;
    wire beat_advance = send_active_reg && out_valid_reg && m_ctrl_tready;
    wire beat_cut = beat_advance && send_syn && order_checked && beat_index != SYN_LAST_BEAT;
    wire beat_final = beat_advance && (beat_index == frame_last_beat || beat_cut);
    assign requeue_syn = beat_cut && !send_cancel_reg && !reset_hits_send;

    // Substitute the per-frame fields into the template words
    wire [ 3:0] word_index = beat_index > LAST_WORD ? LAST_WORD : beat_index;
    wire [31:0] template_word = buffer_reg[word_index];
    wire [15:0] send_ip_length = send_syn ? SYN_IP_LENGTH : IP_LENGTH;
    wire [ 7:0] send_offset = send_syn ? SYN_OFFSET_BYTE : OFFSET_BYTE;
    wire [ 7:0] send_flags = kind_flags(send_kind_reg);
    reg  [31:0] beat_data;
    always @(*) begin
        case (beat_index)
            BEAT_LENGTH: beat_data = {16'h0000, send_ip_length[7:0], send_ip_length[15:8]};
            BEAT_IP_SUM: begin
                beat_data = {template_word[31:16], ip_csum_reg[7:0], ip_csum_reg[15:8]};
            end
            BEAT_SEQ: beat_data = {seq_reg[23:16], seq_reg[31:24], template_word[15:0]};
            BEAT_SEQ_ACK: beat_data = {ack_reg[23:16], ack_reg[31:24], seq_reg[7:0], seq_reg[15:8]};
            BEAT_ACK_FLAGS: beat_data = {send_flags, send_offset, ack_reg[7:0], ack_reg[15:8]};
            BEAT_WINDOW_SUM: begin
                beat_data = {
                    tcp_csum_reg[7:0], tcp_csum_reg[15:8], window_reg[7:0], window_reg[15:8]
                };
            end
            BEAT_OPTIONS: begin
                if (send_syn) begin
                    beat_data = {OPTION_MSS_LENGTH, OPTION_MSS_KIND, template_word[15:0]};
                end else begin
                    beat_data = template_word;
                end
            end
            BEAT_SYN_MSS: begin
                beat_data = {
                    OPTION_SCALE_KIND,
                    OPTION_NOP,
                    syn_mss_reg[7:0],
                    {(16 - ENTRY_MSS_W) {1'b0}},
                    syn_mss_reg[ENTRY_MSS_W-1:8]
                };
            end
            SYN_LAST_BEAT: begin
                beat_data = {
                    16'h0000, {(8 - ENTRY_SCALE_W) {1'b0}}, syn_scale_reg, OPTION_SCALE_LENGTH
                };
            end
            default: beat_data = template_word;
        endcase
    end

    // Select the constant checksum terms, added while the header is read
    wire build_syn = build_kind_reg == KIND_SYN;
    wire [15:0] build_ip_length = build_syn ? SYN_IP_LENGTH : IP_LENGTH;
    wire [7:0] build_offset = build_syn ? SYN_OFFSET_BYTE : OFFSET_BYTE;
    wire build_stepping = build_state_reg == BUILD_READ && build_step_reg != STEP_BUILT;
    reg [15:0] build_term;
    always @(*) begin
        case (build_step_reg)
            STEP_TCP_SUM: build_term = st_tcp_sum;
            STEP_TCP_LENGTH: build_term = build_syn ? SYN_TCP_LENGTH : TCP_LENGTH;
            STEP_FLAGS: build_term = {build_offset, kind_flags(build_kind_reg)};
            STEP_OPTION_0: build_term = build_syn ? OPTION_MSS : 16'h0000;
            STEP_OPTION_1: begin
                build_term = build_syn ? {{(16 - ENTRY_MSS_W) {1'b0}}, build_mss_reg} : 16'h0000;
            end
            STEP_OPTION_2: build_term = build_syn ? OPTION_NOP_SCALE : 16'h0000;
            STEP_OPTION_3: begin
                if (build_syn) begin
                    build_term = {
                        OPTION_SCALE_LENGTH, {(8 - ENTRY_SCALE_W) {1'b0}}, build_scale_reg
                    };
                end else begin
                    build_term = 16'h0000;
                end
            end
            default: build_term = 16'h0000;
        endcase
    end

    // Classify the kind being sent
    wire send_steps_back = send_kind_reg == KIND_FIN || send_kind_reg == KIND_PROBE;
    wire send_acknowledges = send_kind_reg != KIND_SYN && send_kind_reg != KIND_RST_SEQ;

    // Select the per-frame checksum terms, added after the start
    wire send_stepping = send_active_reg && send_step_reg != STEP_DONE;
    reg [15:0] send_term;
    always @(*) begin
        case (send_step_reg)
            STEP_WINDOW: send_term = window_reg;
            STEP_SEQ_HIGH: send_term = seq_reg[31:16];
            STEP_SEQ_LOW: send_term = seq_reg[15:0];
            STEP_ACK_HIGH: send_term = ack_reg[31:16];
            STEP_ACK_LOW: send_term = ack_reg[15:0];
            default: send_term = 16'h0000;
        endcase
    end

    // Read the header, sum the checksum and take the fields
    always @(*) begin
        build_state_next = build_state_reg;
        build_session_next = build_session_reg;
        build_kind_next = build_kind_reg;
        build_cancel_next = build_cancel_reg;
        build_rst_seq_next = build_rst_seq_reg;
        build_step_next = build_step_reg;
        build_sum_next = build_sum_reg;
        build_ip_csum_next = build_ip_csum_reg;
        build_mss_next = build_mss_reg;
        build_scale_next = build_scale_reg;
        read_active_next = read_active_reg;
        read_word_next = read_word_reg;
        capture_valid_next = 1'b0;
        capture_word_next = capture_word_reg;
        words_done_next = words_done_reg;
        ip_csum_next = ip_csum_reg;
        syn_mss_next = syn_mss_reg;
        syn_scale_next = syn_scale_reg;
        seq_raw_next = seq_raw_reg;
        seq_next = seq_reg;
        ack_next = ack_reg;
        window_next = window_reg;
        sum_next = sum_reg;
        tcp_csum_next = tcp_csum_reg;
        send_step_next = send_step_reg;

        // Start a build
        if (pick_valid) begin
            build_state_next = BUILD_READ;
            build_session_next = pick_session;
            build_kind_next = pick_kind;
            build_cancel_next = reset_valid && reset_session == pick_session;
            build_step_next = STEP_TCP_SUM;
            read_active_next = 1'b1;
            read_word_next = 4'd0;
            words_done_next = 1'b0;
        end else if (build_state_reg != BUILD_IDLE && reset_hits_build) begin
            build_cancel_next = 1'b1;
        end

        // Read header words, holding each request until granted
        if (read_active_reg && read_allowed && m_hdr_rd_grant) begin
            capture_valid_next = 1'b1;
            capture_word_next  = read_word_reg;
            if (read_word_reg == LAST_WORD) begin
                read_active_next = 1'b0;
            end else begin
                read_word_next = read_word_reg + 1'b1;
            end
        end
        if (capture_valid_reg && capture_word_reg == LAST_WORD) begin
            words_done_next = 1'b1;
        end

        // Take the RST sequence number in the cycle after the pick
        if (picked_reg) begin
            build_rst_seq_next = pick_rst_seq;
        end

        // Take the constant fields and add the constant terms
        if (build_stepping) begin
            if (build_step_reg == STEP_TCP_SUM) begin
                build_mss_next = st_loc_mss;
                build_scale_next = st_rcv_scale;
                build_ip_csum_next = st_ip_sum;
                build_sum_next = {{(SUM_W - 16) {1'b0}}, build_term};
            end else begin
                build_sum_next = build_sum_reg + {{(SUM_W - 16) {1'b0}}, build_term};
            end
            build_step_next = build_step_reg + 1'b1;
        end

        // Add the total length to the IPv4 sum and invert
        if (build_stepping && build_step_reg == STEP_TCP_LENGTH) begin
            build_ip_csum_next = ~(build_ip_csum_reg + build_ip_length
                + {15'd0, build_ip_csum_reg > ~build_ip_length});
        end

        // Complete once every word and constant term is in
        if (build_state_reg == BUILD_READ && words_done_reg && build_step_reg == STEP_BUILT) begin
            build_state_next = BUILD_READY;
        end

        // Drop a cancelled frame that has not started
        if (build_state_reg == BUILD_READY && build_drop) begin
            build_state_next = BUILD_IDLE;
        end

        // Write sequence, acknowledgment and window as the frame starts
        if (frame_start) begin
            build_state_next = BUILD_IDLE;
            send_step_next = STEP_WINDOW;
            sum_next = build_sum_reg;
            ip_csum_next = build_ip_csum_reg;
            syn_mss_next = build_mss_reg;
            syn_scale_next = build_scale_reg;
            case (build_kind_reg)
                KIND_SYN: seq_raw_next = st_snd_una;
                KIND_RST_SEQ: seq_raw_next = build_rst_seq_reg;
                default: begin
                    if (nxt_wr_valid && nxt_wr_session == build_session_reg) begin
                        seq_raw_next = nxt_wr_value;
                    end else begin
                        seq_raw_next = st_snd_nxt;
                    end
                end
            endcase
            if (build_kind_reg == KIND_SYN || build_kind_reg == KIND_RST_SEQ) begin
                ack_next = 32'd0;
            end else begin
                ack_next = st_rcv_nxt;
            end
            if (build_kind_reg != KIND_SYN && st_ws_ok) begin
                window_next = st_rcv_wnd;
            end else begin
                window_next = st_syn_wnd;
            end
        end

        // Step the FIN back over its own sequence number, and a probe below the window
        if (send_stepping && send_step_reg == STEP_WINDOW) begin
            seq_next = send_steps_back ? seq_raw_reg - 1'b1 : seq_raw_reg;
        end

        // Add the per-frame terms and fold
        if (send_stepping) begin
            case (send_step_reg)
                STEP_FOLD: begin
                    sum_next = {
                        {(SUM_W - 17) {1'b0}}, {1'b0, sum_reg[15:0]} + {13'd0, sum_reg[19:16]}
                    };
                end
                STEP_CARRY: tcp_csum_next = ~(sum_reg[15:0] +{15'd0, sum_reg[16]});
                default: sum_next = sum_reg + {{(SUM_W - 16) {1'b0}}, send_term};
            endcase
            send_step_next = send_step_reg + 1'b1;
        end
    end

    // Load the output register
    always @(*) begin
        send_active_next = send_active_reg;
        send_kind_next = send_kind_reg;
        send_cancel_next = send_cancel_reg || reset_hits_send;
        send_session_next = send_session_reg;
        out_valid_next = out_valid_reg;
        out_data_next = out_data_reg;
        out_keep_next = out_keep_reg;
        out_last_next = out_last_reg;
        out_user_next = out_user_reg;
        load_index_next = load_index_reg;

        // Hand the built frame to the sender
        if (frame_start) begin
            send_active_next = 1'b1;
            send_kind_next = build_kind_reg;
            send_cancel_next = build_cancel_reg || reset_hits_build;
            send_session_next = build_session_reg;
        end

        // Retire the last beat
        if (out_valid_reg && m_ctrl_tready && out_last_reg) begin
            out_valid_next = 1'b0;
        end

        // Load the first beat from the buffer
        // This keeps the start decision off the field substitution path.
        if (frame_start) begin
            out_valid_next  = 1'b1;
            out_data_next   = buffer_reg[0];
            out_keep_next   = KEEP_ALL;
            out_last_next   = 1'b0;
            out_user_next   = 1'b0;
            load_index_next = 4'd1;
        end

        // Load the next beat
        if (beat_advance) begin
            out_valid_next  = 1'b1;
            out_data_next   = beat_data;
            out_keep_next   = beat_index == frame_last_beat ? KEEP_TAIL : KEEP_ALL;
            out_last_next   = beat_final;
            out_user_next   = beat_cut;
            load_index_next = beat_index + 1'b1;
        end
        if (beat_final) begin
            send_active_next = 1'b0;
        end
    end

    // Report the acknowledgment once the first beat is taken
    wire first_beat_sent = beat_advance && beat_index == 4'd1;
    always @(posedge clk) begin
        if (rst) begin
            ack_sent_valid <= 1'b0;
        end else begin
            ack_sent_valid <= first_beat_sent && send_acknowledges;
        end
    end

    always @(posedge clk) begin
        ack_sent_session <= send_session_reg;
        ack_sent_value   <= ack_reg;
    end

    // Register control state
    always @(posedge clk) begin
        if (rst) begin
            build_state_reg <= BUILD_IDLE;
            picked_reg <= 1'b0;
            build_session_reg <= {SW{1'b0}};
            build_kind_reg <= KIND_ACK;
            build_cancel_reg <= 1'b0;
            build_step_reg <= STEP_TCP_SUM;
            read_active_reg <= 1'b0;
            read_word_reg <= 4'd0;
            capture_valid_reg <= 1'b0;
            capture_word_reg <= 4'd0;
            words_done_reg <= 1'b0;
            send_active_reg <= 1'b0;
            send_kind_reg <= KIND_ACK;
            send_cancel_reg <= 1'b0;
            send_step_reg <= STEP_DONE;
            send_session_reg <= {SW{1'b0}};
            out_valid_reg <= 1'b0;
            out_last_reg <= 1'b0;
            out_user_reg <= 1'b0;
            load_index_reg <= 4'd0;
        end else begin
            build_state_reg <= build_state_next;
            picked_reg <= pick_valid;
            build_session_reg <= build_session_next;
            build_kind_reg <= build_kind_next;
            build_cancel_reg <= build_cancel_next;
            build_step_reg <= build_step_next;
            read_active_reg <= read_active_next;
            read_word_reg <= read_word_next;
            capture_valid_reg <= capture_valid_next;
            capture_word_reg <= capture_word_next;
            words_done_reg <= words_done_next;
            send_active_reg <= send_active_next;
            send_kind_reg <= send_kind_next;
            send_cancel_reg <= send_cancel_next;
            send_step_reg <= send_step_next;
            send_session_reg <= send_session_next;
            out_valid_reg <= out_valid_next;
            out_last_reg <= out_last_next;
            out_user_reg <= out_user_next;
            load_index_reg <= load_index_next;
        end
    end

    // Register frame data
    always @(posedge clk) begin
        build_rst_seq_reg <= build_rst_seq_next;
        build_sum_reg <= build_sum_next;
        build_ip_csum_reg <= build_ip_csum_next;
        build_mss_reg <= build_mss_next;
        build_scale_reg <= build_scale_next;
        ip_csum_reg <= ip_csum_next;
        syn_mss_reg <= syn_mss_next;
        syn_scale_reg <= syn_scale_next;
        seq_raw_reg <= seq_raw_next;
        seq_reg <= seq_next;
        ack_reg <= ack_next;
        window_reg <= window_next;
        sum_reg <= sum_next;
        tcp_csum_reg <= tcp_csum_next;
        out_data_reg <= out_data_next;
        out_keep_reg <= out_keep_next;
        if (capture_valid_reg) begin
            buffer_reg[capture_word_reg] <= m_hdr_rd_data;
        end
    end

endmodule

// Receive header checks

module coa_rx_header (
    input wire clk,
    input wire rst,

    // Accepted receive beats
    input wire        s_beat_valid,
    input wire [31:0] s_beat_data,
    input wire [ 3:0] s_beat_keep,
    input wire        s_beat_last,
    input wire        s_beat_user,

    // Configuration
    input wire [47:0] cfg_local_mac,
    input wire [31:0] cfg_local_ip,

    // Lookup key, valid from the lookup strobe
    output wire        lookup_valid,
    output wire [31:0] remote_ip,
    output wire [15:0] remote_port,
    output wire [15:0] local_port,

    // Segment fields
    output wire [10:0] total_len,
    output wire [ 3:0] data_offset,
    output wire [31:0] seg_seq,
    output wire [31:0] seg_ack,
    output wire [ 7:0] seg_flags,
    output wire [15:0] seg_wnd,
    output wire        opt_mss_seen,
    output wire [15:0] opt_mss,
    output wire        opt_ws_seen,
    output wire [ 7:0] opt_ws,

    // Frame end with its first failed check
    output wire       frame_start,
    output wire [3:0] frame_reason
);

    `include "coa_defs.vh"

    localparam [8:0] BEAT_MAX = 9'd511;
    localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
    localparam [7:0] VERSION_IHL = 8'h45;
    localparam [7:0] PROTOCOL_TCP = 8'h06;
    localparam [15:0] FRAGMENT_MASK = 16'h3fff;
    localparam [15:0] TOTAL_MIN = 16'd40;
    localparam [15:0] TOTAL_MAX = 16'd1500;
    localparam [11:0] ETH_HEADER = 12'd14;
    localparam [10:0] TCP_OFFSET = 11'd34;
    localparam [10:0] OPTIONS_START = 11'd54;
    localparam END_DELAY = 4;
    localparam REASON_DELAY = 3;

    // Header beats
    localparam [8:0] BEAT_MAC_HIGH = 9'd0;
    localparam [8:0] BEAT_MAC_LOW = 9'd1;
    localparam [8:0] BEAT_ETHERTYPE = 9'd3;
    localparam [8:0] BEAT_LENGTH = BEAT_IP_LENGTH;
    localparam [8:0] BEAT_FRAGMENT = 9'd5;
    localparam [8:0] BEAT_IP_SUM = BEAT_IP_CHECKSUM;
    localparam [8:0] BEAT_SOURCE_IP_LOW = 9'd7;
    localparam [8:0] BEAT_DEST_IP_LOW = 9'd8;
    localparam [8:0] BEAT_SEQ = BEAT_SEQ_HIGH;
    localparam [8:0] BEAT_SEQ_ACK = BEAT_SEQ_LOW;
    localparam [8:0] BEAT_ACK = BEAT_ACK_LOW;
    localparam [8:0] BEAT_WINDOW = BEAT_TCP_CSUM;

    // TCP option kinds and lengths
    localparam [7:0] OPTION_END = 8'd0;
    localparam [7:0] OPTION_NOP = 8'd1;
    localparam [7:0] OPTION_MSS = 8'd2;
    localparam [7:0] OPTION_SCALE = 8'd3;
    localparam [7:0] MSS_LENGTH = 8'd4;
    localparam [7:0] SCALE_LENGTH = 8'd3;

    // Option walk modes
    localparam [1:0] OPT_KIND = 2'd0;
    localparam [1:0] OPT_LENGTH = 2'd1;
    localparam [1:0] OPT_BODY = 2'd2;
    localparam [1:0] OPT_DONE = 2'd3;

    wire beat = s_beat_valid;
    wire beat_last = beat && s_beat_last;
    wire [7:0] byte0 = s_beat_data[7:0];
    wire [7:0] byte1 = s_beat_data[15:8];
    wire [7:0] byte2 = s_beat_data[23:16];
    wire [7:0] byte3 = s_beat_data[31:24];
    wire [15:0] word_low = {byte0, byte1};
    wire [15:0] word_high = {byte2, byte3};

    wire [2:0] keep_count = {2'd0, s_beat_keep[0]} + {2'd0, s_beat_keep[1]} +
        {2'd0, s_beat_keep[2]} + {2'd0, s_beat_keep[3]};

    // Count beats within the frame
    reg [8:0] beat_index_reg;

    always @(posedge clk) begin
        if (rst) begin
            beat_index_reg <= 9'd0;
        end else if (beat) begin
            if (s_beat_last) begin
                beat_index_reg <= 9'd0;
            end else if (beat_index_reg != BEAT_MAX) begin
                beat_index_reg <= beat_index_reg + 9'd1;
            end
        end
    end

    wire        at_beat_0 = beat && beat_index_reg == BEAT_MAC_HIGH;
    wire        at_beat_1 = beat && beat_index_reg == BEAT_MAC_LOW;
    wire        at_beat_3 = beat && beat_index_reg == BEAT_ETHERTYPE;
    wire        at_beat_4 = beat && beat_index_reg == BEAT_LENGTH;
    wire        at_beat_5 = beat && beat_index_reg == BEAT_FRAGMENT;
    wire        at_beat_6 = beat && beat_index_reg == BEAT_IP_SUM;
    wire        at_beat_7 = beat && beat_index_reg == BEAT_SOURCE_IP_LOW;
    wire        at_beat_8 = beat && beat_index_reg == BEAT_DEST_IP_LOW;
    wire        at_beat_9 = beat && beat_index_reg == BEAT_SEQ;
    wire        at_beat_10 = beat && beat_index_reg == BEAT_SEQ_ACK;
    wire        at_beat_11 = beat && beat_index_reg == BEAT_ACK;
    wire        at_beat_12 = beat && beat_index_reg == BEAT_WINDOW;

    // Header fields
    reg  [15:0] total_len_reg;
    reg  [31:0] remote_ip_reg;
    reg  [15:0] dest_ip_high_reg;
    reg  [15:0] remote_port_reg;
    reg  [15:0] local_port_reg;
    reg  [31:0] seq_reg;
    reg  [31:0] ack_reg;
    reg  [ 3:0] data_offset_reg;
    reg  [ 7:0] flags_reg;
    reg  [15:0] window_reg;
    reg  [11:0] frame_bytes_reg;
    reg         mac_error_reg;

    always @(posedge clk) begin
        if (at_beat_0) begin
            total_len_reg <= 16'd0;
        end
        if (at_beat_4) begin
            total_len_reg <= word_low;
        end
        if (at_beat_6) begin
            remote_ip_reg[31:16] <= word_high;
        end
        if (at_beat_7) begin
            remote_ip_reg[15:0] <= word_low;
            dest_ip_high_reg    <= word_high;
        end
        if (at_beat_8) begin
            remote_port_reg <= word_high;
        end
        if (at_beat_9) begin
            local_port_reg <= word_low;
            seq_reg[31:16] <= word_high;
        end
        if (at_beat_10) begin
            seq_reg[15:0]  <= word_low;
            ack_reg[31:16] <= word_high;
        end
        if (at_beat_11) begin
            ack_reg[15:0]   <= word_low;
            data_offset_reg <= byte2[7:4];
            flags_reg       <= byte3;
        end
        if (at_beat_12) begin
            window_reg <= word_low;
        end
        if (beat_last) begin
            frame_bytes_reg <= {1'b0, beat_index_reg, 2'b00} + {9'd0, keep_count};
            mac_error_reg   <= s_beat_user;
        end
    end

    // Header checks, failed until their field arrives
    reg mac_high_ok_reg;
    reg mac_ok_reg;
    reg ethertype_ok_reg;
    reg version_ok_reg;
    reg ip_header_ok_reg;
    reg dest_ip_ok_reg;

    always @(posedge clk) begin
        if (at_beat_0) begin
            mac_high_ok_reg  <= s_beat_data == {cfg_local_mac[23:16], cfg_local_mac[31:24],
                cfg_local_mac[39:32], cfg_local_mac[47:40]};
            mac_ok_reg <= 1'b0;
            ethertype_ok_reg <= 1'b0;
            version_ok_reg <= 1'b0;
            ip_header_ok_reg <= 1'b0;
            dest_ip_ok_reg <= 1'b0;
        end
        if (at_beat_1) begin
            mac_ok_reg <= mac_high_ok_reg && word_low == cfg_local_mac[15:0];
        end
        if (at_beat_3) begin
            ethertype_ok_reg <= word_low == ETHERTYPE_IPV4;
            version_ok_reg   <= byte2 == VERSION_IHL;
        end
        if (at_beat_5) begin
            ip_header_ok_reg <= version_ok_reg && (word_low & FRAGMENT_MASK) == 16'd0 &&
                byte3 == PROTOCOL_TCP;
        end
        if (at_beat_8) begin
            dest_ip_ok_reg <= {dest_ip_high_reg, word_low} == cfg_local_ip;
        end
    end

    // Mask the checksum words to the IPv4 total length
    // From beat 5 on, the count holds the IPv4 bytes left, so it starts at the length less 6.
    reg signed [12:0] remain_reg;

    always @(posedge clk) begin
        if (at_beat_4) begin
            remain_reg <= $signed({1'b0, word_low[11:0]}) - 13'sd6;
        end else if (beat) begin
            remain_reg <= remain_reg - 13'sd4;
        end
    end

    wire        lane_0_in = remain_reg > 13'sd0;
    wire        lane_1_in = remain_reg > 13'sd1;
    wire        lane_2_in = remain_reg > 13'sd2;
    wire        lane_3_in = remain_reg > 13'sd3;
    wire [15:0] tcp_low = {lane_0_in ? byte0 : 8'd0, lane_1_in ? byte1 : 8'd0};
    wire [15:0] tcp_high = {lane_2_in ? byte2 : 8'd0, lane_3_in ? byte3 : 8'd0};

    // Sum the IPv4 header from byte 14 and the TCP segment from the source address at byte 26
    wire        ip_low_in = beat_index_reg >= 9'd4 && beat_index_reg <= 9'd8;
    wire        ip_high_in = beat_index_reg >= 9'd3 && beat_index_reg <= 9'd7;
    wire        tcp_low_in = beat_index_reg >= 9'd7;
    wire        tcp_high_in = beat_index_reg >= 9'd6;

    // Add the pseudo-header protocol and TCP length at beat 5
    // The IPv4 length less 14 is the TCP length (less 20) plus the protocol (6) in one word.
    wire [15:0] pseudo_word = total_len_reg - 16'd14;

    reg         sum_valid_reg;
    reg         sum_first_reg;
    reg         sum_last_reg;
    reg  [16:0] beat_ip_reg;
    reg  [16:0] beat_tcp_reg;

    always @(posedge clk) begin
        if (rst) begin
            sum_valid_reg <= 1'b0;
        end else begin
            sum_valid_reg <= beat;
        end
    end

    always @(posedge clk) begin
        sum_first_reg <= beat_index_reg == 9'd0;
        sum_last_reg <= s_beat_last;
        beat_ip_reg   <= {1'b0, ip_low_in ? word_low : 16'd0} +
            {1'b0, ip_high_in ? word_high : 16'd0};
        if (beat_index_reg == BEAT_FRAGMENT) begin
            beat_tcp_reg <= {1'b0, pseudo_word};
        end else begin
            beat_tcp_reg <= {1'b0, tcp_low_in ? tcp_low : 16'd0} +
                {1'b0, tcp_high_in ? tcp_high : 16'd0};
        end
    end

    // Accumulate per frame
    reg  [19:0] ip_acc_reg;
    reg  [25:0] tcp_acc_reg;
    reg  [19:0] ip_total_reg;
    reg  [25:0] tcp_total_reg;

    wire [19:0] ip_acc_next = (sum_first_reg ? 20'd0 : ip_acc_reg) + {3'd0, beat_ip_reg};
    wire [25:0] tcp_acc_next = (sum_first_reg ? 26'd0 : tcp_acc_reg) + {9'd0, beat_tcp_reg};

    always @(posedge clk) begin
        if (sum_valid_reg) begin
            ip_acc_reg  <= ip_acc_next;
            tcp_acc_reg <= tcp_acc_next;
        end
        if (sum_valid_reg && sum_last_reg) begin
            ip_total_reg  <= ip_acc_next;
            tcp_total_reg <= tcp_acc_next;
        end
    end

    // Fold both sums
    reg [16:0] ip_fold_reg;
    reg [16:0] tcp_fold_reg;
    reg        ip_sum_ok_reg;
    reg        tcp_sum_ok_reg;

    always @(posedge clk) begin
        ip_fold_reg    <= {1'b0, ip_total_reg[15:0]} + {13'd0, ip_total_reg[19:16]};
        tcp_fold_reg   <= {1'b0, tcp_total_reg[15:0]} + {7'd0, tcp_total_reg[25:16]};
        ip_sum_ok_reg  <= ip_fold_reg[15:0] + {15'd0, ip_fold_reg[16]} == 16'hffff;
        tcp_sum_ok_reg <= tcp_fold_reg[15:0] + {15'd0, tcp_fold_reg[16]} == 16'hffff;
    end

    // Walk the TCP options
    reg     [ 1:0] opt_mode_reg;
    reg     [ 7:0] opt_kind_reg;
    reg     [ 7:0] opt_length_reg;
    reg     [ 7:0] opt_index_reg;
    reg            opt_mss_seen_reg;
    reg     [15:0] opt_mss_reg;
    reg            opt_ws_seen_reg;
    reg     [ 7:0] opt_ws_reg;

    reg     [ 1:0] walk_mode;
    reg     [ 7:0] walk_kind;
    reg     [ 7:0] walk_length;
    reg     [ 7:0] walk_index;
    reg            walk_mss_seen;
    reg     [15:0] walk_mss;
    reg            walk_ws_seen;
    reg     [ 7:0] walk_ws;
    reg     [ 7:0] walk_byte;

    wire    [10:0] beat_position = {beat_index_reg, 2'b00};
    wire    [10:0] options_end = TCP_OFFSET + {5'd0, data_offset_reg, 2'b00};

    integer        lane;
    always @* begin
        walk_mode     = opt_mode_reg;
        walk_kind     = opt_kind_reg;
        walk_length   = opt_length_reg;
        walk_index    = opt_index_reg;
        walk_mss_seen = opt_mss_seen_reg;
        walk_mss      = opt_mss_reg;
        walk_ws_seen  = opt_ws_seen_reg;
        walk_ws       = opt_ws_reg;
        for (lane = 0; lane < 4; lane = lane + 1) begin
            walk_byte = s_beat_data[lane*8+:8];
            if (beat_position + lane[10:0] >= OPTIONS_START &&
                beat_position + lane[10:0] < options_end) begin
                case (walk_mode)
                    OPT_KIND: begin
                        if (walk_byte == OPTION_END) begin
                            walk_mode = OPT_DONE;
                        end else if (walk_byte != OPTION_NOP) begin
                            walk_kind = walk_byte;
                            walk_mode = OPT_LENGTH;
                        end
                    end
                    OPT_LENGTH: begin
                        walk_length = walk_byte;
                        walk_index  = 8'd2;
                        if (walk_byte < 8'd2) begin
                            walk_mode = OPT_DONE;
                        end else if (walk_byte == 8'd2) begin
                            walk_mode = OPT_KIND;
                        end else begin
                            walk_mode = OPT_BODY;
                        end
                    end
                    OPT_BODY: begin
                        if (walk_kind == OPTION_MSS && walk_length == MSS_LENGTH) begin
                            if (walk_index == 8'd2) begin
                                walk_mss[15:8] = walk_byte;
                            end else begin
                                walk_mss[7:0] = walk_byte;
                                walk_mss_seen = 1'b1;
                            end
                        end
                        if (walk_kind == OPTION_SCALE && walk_length == SCALE_LENGTH) begin
                            walk_ws      = walk_byte;
                            walk_ws_seen = 1'b1;
                        end
                        if (walk_index + 8'd1 == walk_length) begin
                            walk_mode = OPT_KIND;
                        end
                        walk_index = walk_index + 8'd1;
                    end
                    default: walk_mode = OPT_DONE;
                endcase
            end
        end
    end

    // Clear the walk at reset and at the window beat
    // Every lane muxes in the previous beat's walker registers, and a gate netlist would carry an X
    // through those muxes.
    always @(posedge clk) begin
        if (rst || at_beat_12) begin
            opt_mode_reg     <= OPT_KIND;
            opt_kind_reg     <= 8'd0;
            opt_length_reg   <= 8'd0;
            opt_index_reg    <= 8'd0;
            opt_mss_seen_reg <= 1'b0;
            opt_mss_reg      <= 16'd0;
            opt_ws_seen_reg  <= 1'b0;
            opt_ws_reg       <= 8'd0;
        end else if (beat && beat_index_reg > BEAT_WINDOW) begin
            opt_mode_reg     <= walk_mode;
            opt_kind_reg     <= walk_kind;
            opt_length_reg   <= walk_length;
            opt_index_reg    <= walk_index;
            opt_mss_seen_reg <= walk_mss_seen;
            opt_mss_reg      <= walk_mss;
            opt_ws_seen_reg  <= walk_ws_seen;
            opt_ws_reg       <= walk_ws;
        end
    end

    // Start segment processing 5 cycles after the last beat
    // By then both checksum folds are done, and so are the lookup and payload plan of a 54-byte frame.
    reg [END_DELAY-1:0] end_valid_reg;
    reg [3:0] end_reason_reg[0:REASON_DELAY-1];
    reg end_dest_ip_bad_reg[0:REASON_DELAY-1];
    reg end_length_bad_reg[0:REASON_DELAY-1];
    reg frame_start_reg;
    reg [3:0] frame_reason_reg;
    reg [3:0] early_reason;

    wire [11:0] frame_need = ETH_HEADER + total_len_reg[11:0];
    wire [15:0] header_bytes = {10'd0, data_offset_reg, 2'b00} + 16'd20;
    wire length_bad = total_len_reg < TOTAL_MIN || total_len_reg > TOTAL_MAX ||
        frame_need > frame_bytes_reg || data_offset_reg < 4'd5 || header_bytes > total_len_reg;

    // Fail a frame too short for its Ethernet or IPv4 header before the fields it lacks
    always @* begin
        early_reason = 4'd0;
        if (mac_error_reg) begin
            early_reason = DROP_MAC_ERROR;
        end else if (!mac_ok_reg || frame_bytes_reg < ETH_HEADER) begin
            early_reason = DROP_DEST_MAC;
        end else if (!ethertype_ok_reg) begin
            early_reason = DROP_ETHERTYPE;
        end else if (frame_bytes_reg < {1'b0, TCP_OFFSET}) begin
            early_reason = DROP_LENGTH;
        end else if (!ip_header_ok_reg) begin
            early_reason = DROP_IP_HEADER;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            end_valid_reg   <= {END_DELAY{1'b0}};
            frame_start_reg <= 1'b0;
        end else begin
            end_valid_reg   <= {end_valid_reg[END_DELAY-2:0], beat_last};
            frame_start_reg <= end_valid_reg[END_DELAY-1];
        end
    end

    integer stage;
    always @(posedge clk) begin
        end_reason_reg[0]      <= early_reason;
        end_dest_ip_bad_reg[0] <= !dest_ip_ok_reg;
        end_length_bad_reg[0]  <= length_bad;
        for (stage = 1; stage < REASON_DELAY; stage = stage + 1) begin
            end_reason_reg[stage]      <= end_reason_reg[stage-1];
            end_dest_ip_bad_reg[stage] <= end_dest_ip_bad_reg[stage-1];
            end_length_bad_reg[stage]  <= end_length_bad_reg[stage-1];
        end
    end

    // Report the first failed check
    always @(posedge clk) begin
        if (end_reason_reg[REASON_DELAY-1] != 4'd0) begin
            frame_reason_reg <= end_reason_reg[REASON_DELAY-1];
        end else if (!ip_sum_ok_reg) begin
            frame_reason_reg <= DROP_IP_CHECKSUM;
        end else if (end_dest_ip_bad_reg[REASON_DELAY-1]) begin
            frame_reason_reg <= DROP_DEST_IP;
        end else if (end_length_bad_reg[REASON_DELAY-1]) begin
            frame_reason_reg <= DROP_LENGTH;
        end else if (!tcp_sum_ok_reg) begin
            frame_reason_reg <= DROP_TCP_CHECKSUM;
        end else begin
            frame_reason_reg <= 4'd0;
        end
    end

    assign lookup_valid = at_beat_11;
    assign remote_ip    = remote_ip_reg;
    assign remote_port  = remote_port_reg;
    assign local_port   = local_port_reg;
    assign total_len    = total_len_reg[10:0];
    assign data_offset  = data_offset_reg;
    assign seg_seq      = seq_reg;
    assign seg_ack      = ack_reg;
    assign seg_flags    = flags_reg;
    assign seg_wnd      = window_reg;
    assign opt_mss_seen = opt_mss_seen_reg;
    assign opt_mss      = opt_mss_reg;
    assign opt_ws_seen  = opt_ws_seen_reg;
    assign opt_ws       = opt_ws_reg;
    assign frame_start  = frame_start_reg;
    assign frame_reason = frame_reason_reg;

endmodule

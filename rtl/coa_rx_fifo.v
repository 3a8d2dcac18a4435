// Receive payload FIFO

module coa_rx_fifo #(
    parameter SESSION_WIDTH = 6,
    parameter WRITE_DELAY   = 5
) (
    input wire clk,
    input wire rst,

    // Accepted receive beats
    input wire        s_beat_valid,
    input wire [31:0] s_beat_data,
    input wire        s_beat_last,

    // Payload placement of the current frame
    input wire       plan_valid,
    input wire       plan_enable,
    input wire [8:0] plan_start_beat,
    input wire [1:0] plan_shift,
    input wire [8:0] plan_words,

    // Keep the written payload as one host packet
    input wire                     commit_valid,
    input wire [SESSION_WIDTH-1:0] commit_session,
    input wire [             10:0] commit_bytes,
    input wire [              8:0] commit_words,

    // Space for the next frame
    output wire [10:0] free_words,
    output wire        packet_room,

    // Host stream
    output wire [             31:0] m_axis_host_tdata,
    output wire [              3:0] m_axis_host_tkeep,
    output wire                     m_axis_host_tvalid,
    input  wire                     m_axis_host_tready,
    output wire                     m_axis_host_tlast,
    output wire [SESSION_WIDTH-1:0] m_axis_host_tdest
);

    localparam ADDR_WIDTH = 10;
    localparam PTR_WIDTH = ADDR_WIDTH + 1;
    localparam WORDS = 1 << ADDR_WIDTH;
    localparam [PTR_WIDTH-1:0] CAPACITY = WORDS;
    localparam BYTES_WIDTH = 11;
    localparam PACKET_ADDR_WIDTH = 5;
    localparam PACKETS = 1 << PACKET_ADDR_WIDTH;
    localparam [PACKET_ADDR_WIDTH:0] PACKET_LIMIT = PACKETS;
    localparam PACKET_WIDTH = SESSION_WIDTH + BYTES_WIDTH;
    localparam OUT_DEPTH = 3;
    localparam [2:0] OUT_LIMIT = OUT_DEPTH;
    localparam [8:0] BEAT_MAX = 9'd511;

    // Delay line
    reg [WRITE_DELAY-1:0] delay_valid_reg;
    reg [WRITE_DELAY-1:0] delay_last_reg;
    reg [31:0] delay_data_reg[0:WRITE_DELAY-1];

    wire delayed_valid = delay_valid_reg[WRITE_DELAY-1];
    wire delayed_last = delay_last_reg[WRITE_DELAY-1];
    wire [31:0] delayed_data = delay_data_reg[WRITE_DELAY-1];

    // Write side
    reg [8:0] beat_index_reg;
    reg [31:0] prev_reg;
    reg flush_reg;
    reg active_reg;
    reg [8:0] start_beat_reg;
    reg [1:0] shift_reg;
    reg [8:0] words_total_reg;
    reg [8:0] words_done_reg;
    reg [PTR_WIDTH-1:0] commit_ptr_reg;

    // Packet queue
    reg [PACKET_WIDTH-1:0] packet_mem[0:PACKETS-1];
    reg [PACKET_ADDR_WIDTH-1:0] packet_wr_reg;
    reg [PACKET_ADDR_WIDTH-1:0] packet_rd_reg;
    reg [PACKET_ADDR_WIDTH:0] packet_count_reg;

    // Read side
    reg read_active_reg;
    reg [8:0] read_words_reg;
    reg [1:0] read_tail_reg;
    reg [SESSION_WIDTH-1:0] read_dest_reg;
    reg [PTR_WIDTH-1:0] rd_ptr_reg;
    reg [PTR_WIDTH-1:0] free_ptr_reg;
    reg inflight_reg;
    reg inflight_last_reg;
    reg [3:0] inflight_keep_reg;
    reg [SESSION_WIDTH-1:0] inflight_dest_reg;
    reg [10:0] free_words_reg;
    reg [PACKET_ADDR_WIDTH:0] held_count_reg;
    reg packet_room_reg;

    // Output buffer
    reg [31:0] out_data_reg[0:OUT_DEPTH-1];
    reg [3:0] out_keep_reg[0:OUT_DEPTH-1];
    reg out_last_reg[0:OUT_DEPTH-1];
    reg [SESSION_WIDTH-1:0] out_dest_reg[0:OUT_DEPTH-1];
    reg [1:0] out_count_reg;

    wire [31:0] rd_data;

    integer i;

    // Delay the beats until the placement is known
    always @(posedge clk) begin
        if (rst) begin
            delay_valid_reg <= {WRITE_DELAY{1'b0}};
            delay_last_reg  <= {WRITE_DELAY{1'b0}};
        end else begin
            delay_valid_reg <= {delay_valid_reg[WRITE_DELAY-2:0], s_beat_valid};
            delay_last_reg  <= {delay_last_reg[WRITE_DELAY-2:0], s_beat_valid && s_beat_last};
        end
    end

    always @(posedge clk) begin
        delay_data_reg[0] <= s_beat_data;
        for (i = 1; i < WRITE_DELAY; i = i + 1) begin
            delay_data_reg[i] <= delay_data_reg[i-1];
        end
    end

    // Realign the payload to lane 0
    wire [63:0] pair = {delayed_data, prev_reg};
    wire [31:0] wr_word = pair[{1'b0, shift_reg, 3'b000}+:32];
    wire words_left = words_done_reg < words_total_reg;
    wire beat_emit = delayed_valid && active_reg && beat_index_reg > start_beat_reg && words_left;
    wire flush_emit = flush_reg && active_reg && words_left;
    wire wr_en = beat_emit || flush_emit;
    wire [ADDR_WIDTH-1:0] wr_addr = commit_ptr_reg[ADDR_WIDTH-1:0] +
        {{(ADDR_WIDTH - 9) {1'b0}}, words_done_reg};

    always @(posedge clk) begin
        if (delayed_valid) begin
            prev_reg <= delayed_data;
        end
    end

    // Track the delayed frame
    always @(posedge clk) begin
        if (rst) begin
            beat_index_reg <= 9'd0;
            flush_reg      <= 1'b0;
        end else begin
            flush_reg <= delayed_valid && delayed_last;
            if (delayed_valid) begin
                if (delayed_last) begin
                    beat_index_reg <= 9'd0;
                end else if (beat_index_reg != BEAT_MAX) begin
                    beat_index_reg <= beat_index_reg + 9'd1;
                end
            end
        end
    end

    // Take the placement and count written words
    always @(posedge clk) begin
        if (rst) begin
            active_reg      <= 1'b0;
            start_beat_reg  <= 9'd0;
            shift_reg       <= 2'd0;
            words_total_reg <= 9'd0;
            words_done_reg  <= 9'd0;
        end else if (plan_valid) begin
            active_reg      <= plan_enable;
            start_beat_reg  <= plan_start_beat;
            shift_reg       <= plan_shift;
            words_total_reg <= plan_words;
            words_done_reg  <= 9'd0;
        end else begin
            if (wr_en) begin
                words_done_reg <= words_done_reg + 9'd1;
            end
            if (flush_reg) begin
                active_reg <= 1'b0;
            end
        end
    end

    // Payload memory
    wire rd_en;

    coa_ram_1r1w #(
        .WIDTH     (32),
        .DEPTH     (WORDS),
        .ADDR_WIDTH(ADDR_WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_word),
        .rd_en  (rd_en),
        .rd_addr(rd_ptr_reg[ADDR_WIDTH-1:0]),
        .rd_data(rd_data)
    );

    // Queue committed packets
    wire packet_pop;
    wire [PACKET_WIDTH-1:0] packet_head = packet_mem[packet_rd_reg];

    always @(posedge clk) begin
        if (commit_valid) begin
            packet_mem[packet_wr_reg] <= {commit_session, commit_bytes};
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            commit_ptr_reg   <= {PTR_WIDTH{1'b0}};
            packet_wr_reg    <= {PACKET_ADDR_WIDTH{1'b0}};
            packet_rd_reg    <= {PACKET_ADDR_WIDTH{1'b0}};
            packet_count_reg <= {(PACKET_ADDR_WIDTH + 1) {1'b0}};
        end else begin
            if (commit_valid) begin
                commit_ptr_reg <= commit_ptr_reg + {2'd0, commit_words};
                packet_wr_reg  <= packet_wr_reg + 1'b1;
            end
            if (packet_pop) begin
                packet_rd_reg <= packet_rd_reg + 1'b1;
            end
            if (commit_valid && !packet_pop) begin
                packet_count_reg <= packet_count_reg + 1'b1;
            end else if (packet_pop && !commit_valid) begin
                packet_count_reg <= packet_count_reg - 1'b1;
            end
        end
    end

    // Issue reads while the output buffer has room
    wire [2:0] out_claim = {1'b0, out_count_reg} + {2'd0, inflight_reg};
    wire issue = read_active_reg && out_claim < OUT_LIMIT;
    wire issue_last = issue && read_words_reg == 9'd1;
    wire packet_ready = packet_count_reg != 0;
    assign packet_pop = packet_ready && (!read_active_reg || issue_last);
    assign rd_en = issue;

    wire [10:0] head_bytes = packet_head[BYTES_WIDTH-1:0];
    wire [ 8:0] head_words = head_bytes[10:2] + {8'd0, head_bytes[1:0] != 2'd0};

    always @(posedge clk) begin
        if (rst) begin
            read_active_reg <= 1'b0;
            read_words_reg  <= 9'd0;
            read_tail_reg   <= 2'd0;
            read_dest_reg   <= {SESSION_WIDTH{1'b0}};
            rd_ptr_reg      <= {PTR_WIDTH{1'b0}};
        end else begin
            if (issue) begin
                rd_ptr_reg    <= rd_ptr_reg + 1'b1;
                read_words_reg <= read_words_reg - 9'd1;
            end
            if (packet_pop) begin
                read_active_reg <= 1'b1;
                read_words_reg  <= head_words;
                read_tail_reg   <= head_bytes[1:0];
                read_dest_reg   <= packet_head[PACKET_WIDTH-1:BYTES_WIDTH];
            end else if (issue_last) begin
                read_active_reg <= 1'b0;
            end
        end
    end

    // Tag the read in flight
    reg [3:0] issue_keep;
    always @* begin
        issue_keep = 4'b1111;
        if (issue_last) begin
            case (read_tail_reg)
                2'd1: issue_keep = 4'b0001;
                2'd2: issue_keep = 4'b0011;
                2'd3: issue_keep = 4'b0111;
                default: issue_keep = 4'b1111;
            endcase
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            inflight_reg <= 1'b0;
        end else begin
            inflight_reg <= issue;
        end
    end

    always @(posedge clk) begin
        if (issue) begin
            inflight_last_reg <= issue_last;
            inflight_keep_reg <= issue_keep;
            inflight_dest_reg <= read_dest_reg;
        end
    end

    // Output buffer, entry 0 drives the host stream
    wire out_pop = m_axis_host_tvalid && m_axis_host_tready;
    wire [1:0] out_slot = out_count_reg - {1'b0, out_pop};

    integer j;
    always @(posedge clk) begin
        for (j = 0; j < OUT_DEPTH; j = j + 1) begin
            if (inflight_reg && out_slot == j[1:0]) begin
                out_data_reg[j] <= rd_data;
                out_keep_reg[j] <= inflight_keep_reg;
                out_last_reg[j] <= inflight_last_reg;
                out_dest_reg[j] <= inflight_dest_reg;
            end else if (out_pop && j < OUT_DEPTH - 1) begin
                out_data_reg[j] <= out_data_reg[j+1];
                out_keep_reg[j] <= out_keep_reg[j+1];
                out_last_reg[j] <= out_last_reg[j+1];
                out_dest_reg[j] <= out_dest_reg[j+1];
            end
        end

        // Clear the last flags, because entry 0 drives tlast while the buffer is empty
        if (rst) begin
            for (j = 0; j < OUT_DEPTH; j = j + 1) begin
                out_last_reg[j] <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            out_count_reg <= 2'd0;
        end else begin
            out_count_reg <= out_slot + {1'b0, inflight_reg};
        end
    end

    // Free a word once the host takes it
    // Words waiting in the output buffer still count, so the payload held never exceeds 4 KiB.
    wire [PTR_WIDTH-1:0] used_words = commit_ptr_reg - free_ptr_reg;
    wire packet_done = out_pop && m_axis_host_tlast;

    // Count a packet as held until its last beat leaves
    // The packet being read has left the queue already, so the queue count alone would admit 33.
    always @(posedge clk) begin
        if (rst) begin
            held_count_reg <= {(PACKET_ADDR_WIDTH + 1) {1'b0}};
        end else if (commit_valid && !packet_done) begin
            held_count_reg <= held_count_reg + 1'b1;
        end else if (packet_done && !commit_valid) begin
            held_count_reg <= held_count_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            free_ptr_reg    <= {PTR_WIDTH{1'b0}};
            free_words_reg  <= 11'd0;
            packet_room_reg <= 1'b0;
        end else begin
            if (out_pop) begin
                free_ptr_reg <= free_ptr_reg + 1'b1;
            end
            free_words_reg  <= CAPACITY - used_words;
            packet_room_reg <= held_count_reg < PACKET_LIMIT;
        end
    end

    assign free_words         = free_words_reg;
    assign packet_room        = packet_room_reg;
    assign m_axis_host_tdata  = out_data_reg[0];
    assign m_axis_host_tkeep  = out_keep_reg[0];
    assign m_axis_host_tvalid = out_count_reg != 2'd0;
    assign m_axis_host_tlast  = out_last_reg[0];
    assign m_axis_host_tdest  = out_dest_reg[0];

endmodule

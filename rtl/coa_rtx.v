// Retransmit rings

module coa_rtx #(
    parameter SESSION_WIDTH = 6,
    parameter RING_WIDTH    = 13
) (
    input wire clk,
    input wire rst,

    // Ring tap from launch
    input wire                     tap_valid,
    input wire [SESSION_WIDTH-1:0] tap_session,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ring index bits address the ring
    input wire [             31:0] tap_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [             31:0] tap_data,
    input wire [              3:0] tap_keep,
    input wire                     tap_first,
    input wire                     tap_last,
    input wire                     tap_commit,

    // Host ring reads
    input  wire                                s_host_valid,
    output wire                                s_host_ready,
    input  wire [SESSION_WIDTH+RING_WIDTH-3:0] s_host_addr,
    output wire                                s_host_rsp_valid,
    output wire [                        31:0] s_host_rsp_data,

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
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [              3:0] state_wr_state,
    input wire [             10:0] cfg_bg_cap,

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

    // Requests and reports
    output wire                     req_valid,
    output wire [SESSION_WIDTH-1:0] req_session,
    output wire [              2:0] req_type,
    output wire                     sent_valid,
    output wire [SESSION_WIDTH-1:0] sent_session,
    output wire                     fast_valid,
    output wire [SESSION_WIDTH-1:0] fast_session,
    output wire                     ack_sent_valid,
    output wire [SESSION_WIDTH-1:0] ack_sent_session,
    output wire [             31:0] ack_sent_value,
    output wire                     offer_valid,
    output wire [SESSION_WIDTH-1:0] offer_session
);

    `include "coa_defs.vh"

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam WORD_WIDTH = RING_WIDTH - 2;
    localparam ADDR_WIDTH = SESSION_WIDTH + WORD_WIDTH;
    localparam DEPTH = 1 << ADDR_WIDTH;
    localparam TAIL_WIDTH = 24;

    // Saved low lanes of every session's partly filled last word
    reg [TAIL_WIDTH-1:0] tail_mem[0:SESSIONS-1];

    // Tap stage
    reg tap_valid_reg;
    reg [SESSION_WIDTH-1:0] tap_session_reg;
    reg [1:0] tap_lane_reg;
    reg [WORD_WIDTH-1:0] tap_word_reg;
    reg [31:0] tap_data_reg;
    reg [3:0] tap_keep_reg;
    reg tap_first_reg;
    reg tap_last_reg;
    reg tap_commit_reg;
    reg [TAIL_WIDTH-1:0] tail_reg;

    // Order alignment state
    reg [SESSION_WIDTH-1:0] order_session_reg;
    reg [1:0] rotate_reg;
    reg [1:0] start_lane_reg;
    reg [WORD_WIDTH-1:0] word_reg;
    reg [31:0] carry_data_reg;
    reg [3:0] carry_keep_reg;
    reg merge_reg;
    reg flush_reg;
    reg flush_commit_reg;

    // Ring write stage
    reg write_valid_reg;
    reg [ADDR_WIDTH-1:0] write_addr_reg;
    reg [31:0] write_data_reg;

    // Host read stages
    reg ready_reg;
    reg read_reg;
    reg rsp_valid_reg;
    reg [31:0] rsp_data_reg;

    // Builder ring reads
    wire builder_rd_en;
    wire [ADDR_WIDTH-1:0] builder_rd_addr;
    wire builder_rd_grant;

    // Builder jobs
    wire job_ready;
    wire job_valid;
    wire [SESSION_WIDTH-1:0] job_session;
    wire [31:0] job_start;
    wire [10:0] job_length;
    wire [31:0] job_ack;
    wire [15:0] job_window;
    wire [15:0] job_ip_sum;
    wire [15:0] job_tcp_sum;
    wire job_fast;
    wire job_discard;
    wire job_end_valid;
    wire job_end_built;
    wire [1:0] held_valid;
    wire [SESSION_WIDTH-1:0] held_session_0;
    wire [SESSION_WIDTH-1:0] held_session_1;

    wire [31:0] ram_rdata;

    // Segments resent by fast retransmit
    wire sent_fast;
    wire fin_fast_valid;
    wire [SESSION_WIDTH-1:0] fin_fast_session;
    reg fast_valid_reg;
    reg [SESSION_WIDTH-1:0] fast_session_reg;
    reg fast_held_reg;
    reg [SESSION_WIDTH-1:0] fast_held_session_reg;

    // Register the tap
    always @(posedge clk) begin
        if (rst) begin
            tap_valid_reg <= 1'b0;
        end else begin
            tap_valid_reg <= tap_valid;
        end
    end

    // Address the first beat by its lane 0, which holds the byte two before the order
    wire [WORD_WIDTH-1:0] borrow = {{(WORD_WIDTH - 1) {1'b0}}, !tap_seq[1]};
    wire [WORD_WIDTH-1:0] beat_word = tap_seq[RING_WIDTH-1:2] - borrow;

    // Hold the beat and look up the session's saved tail
    always @(posedge clk) begin
        if (tap_valid) begin
            tap_session_reg <= tap_session;
            tap_lane_reg    <= tap_seq[1:0];
            tap_word_reg    <= beat_word;
            tap_data_reg    <= tap_data;
            tap_keep_reg    <= tap_keep;
            tap_first_reg   <= tap_first;
            tap_last_reg    <= tap_last;
            tap_commit_reg  <= tap_commit;
        end
        if (tap_valid && tap_first) begin
            tail_reg <= tail_mem[tap_session];
        end
    end

    // Pick a tapped beat, or the bytes carried past the last beat of an order
    wire beat_valid = tap_valid_reg || flush_reg;
    wire first = tap_valid_reg && tap_first_reg;
    wire last = tap_valid_reg && tap_last_reg;
    wire [31:0] beat_data = tap_valid_reg ? tap_data_reg : 32'd0;
    wire [3:0] beat_keep = tap_valid_reg ? tap_keep_reg : 4'd0;

    // Beat 13 carries message byte 0 in lane 2, so lanes move up by the start lane plus 2
    wire [1:0] rotate = first ? tap_lane_reg + 2'd2 : rotate_reg;
    wire [1:0] start_lane = first ? tap_lane_reg : start_lane_reg;
    wire [SESSION_WIDTH-1:0] session = first ? tap_session_reg : order_session_reg;
    wire [WORD_WIDTH-1:0] word = first ? tap_word_reg : word_reg;
    wire [3:0] carry_keep = first ? 4'd0 : carry_keep_reg;
    wire merge = first || merge_reg;

    // Rotate the beat to ring lanes
    reg [31:0] rotated_data;
    reg [3:0] rotated_keep;
    always @(*) begin
        case (rotate)
            2'd0: begin
                rotated_data = beat_data;
                rotated_keep = beat_keep;
            end
            2'd1: begin
                rotated_data = {beat_data[23:0], beat_data[31:24]};
                rotated_keep = {beat_keep[2:0], beat_keep[3]};
            end
            2'd2: begin
                rotated_data = {beat_data[15:0], beat_data[31:16]};
                rotated_keep = {beat_keep[1:0], beat_keep[3:2]};
            end
            default: begin
                rotated_data = {beat_data[7:0], beat_data[31:8]};
                rotated_keep = {beat_keep[0], beat_keep[3:1]};
            end
        endcase
    end

    // Split lanes between this word and the next
    reg [3:0] high_lanes;
    always @(*) begin
        case (rotate)
            2'd0: high_lanes = 4'b1111;
            2'd1: high_lanes = 4'b1110;
            2'd2: high_lanes = 4'b1100;
            default: high_lanes = 4'b1000;
        endcase
    end

    // Keep lanes below the order's start from the saved tail
    reg [3:0] tail_lanes;
    always @(*) begin
        case (start_lane)
            2'd0: tail_lanes = 4'b0000;
            2'd1: tail_lanes = 4'b0001;
            2'd2: tail_lanes = 4'b0011;
            default: tail_lanes = 4'b0111;
        endcase
    end

    // Assemble the ring word
    wire [3:0] word_keep = (rotated_keep & high_lanes) | (carry_keep & ~high_lanes);
    wire [3:0] next_keep = rotated_keep & ~high_lanes;
    wire [3:0] merge_lanes = merge ? tail_lanes : 4'd0;
    wire [31:0] tail_word = {{(32 - TAIL_WIDTH) {1'b0}}, tail_reg};

    reg [31:0] word_data;
    integer lane;
    always @(*) begin
        for (lane = 0; lane < 4; lane = lane + 1) begin
            if (merge_lanes[lane]) begin
                word_data[lane*8+:8] = tail_word[lane*8+:8];
            end else if (high_lanes[lane]) begin
                word_data[lane*8+:8] = rotated_data[lane*8+:8];
            end else begin
                word_data[lane*8+:8] = carry_data_reg[lane*8+:8];
            end
        end
    end

    // Write the word, and flush or save what is left
    wire write = beat_valid && (|word_keep);
    wire flush_next = last && (|next_keep);
    wire save_tail = (last && tap_commit_reg && !(|next_keep)) || (flush_reg && flush_commit_reg);

    // Track the order across beats
    always @(posedge clk) begin
        if (rst) begin
            merge_reg <= 1'b0;
            flush_reg <= 1'b0;
        end else begin
            if (beat_valid) begin
                merge_reg <= merge && !write;
            end
            flush_reg <= flush_next;
        end
    end

    always @(posedge clk) begin
        if (beat_valid) begin
            order_session_reg <= session;
            rotate_reg        <= rotate;
            start_lane_reg    <= start_lane;
            word_reg          <= word + 1'b1;
            carry_data_reg    <= rotated_data;
            carry_keep_reg    <= next_keep;
        end
        if (last) begin
            flush_commit_reg <= tap_commit_reg;
        end
    end

    // Save the committed order's last word for the next order of the session
    always @(posedge clk) begin
        if (save_tail) begin
            tail_mem[session] <= word_data[TAIL_WIDTH-1:0];
        end
    end

    // Register the ring write
    always @(posedge clk) begin
        if (rst) begin
            write_valid_reg <= 1'b0;
        end else begin
            write_valid_reg <= write;
        end
    end

    always @(posedge clk) begin
        if (write) begin
            write_addr_reg <= {session, word};
            write_data_reg <= word_data;
        end
    end

    // Serve host reads in cycles without a ring write
    wire host_read = s_host_valid && s_host_ready;

    assign s_host_ready = ready_reg && !write_valid_reg && !rst;

    always @(posedge clk) begin
        if (rst) begin
            ready_reg     <= 1'b0;
            read_reg      <= 1'b0;
            rsp_valid_reg <= 1'b0;
        end else begin
            ready_reg     <= 1'b1;
            read_reg      <= host_read;
            rsp_valid_reg <= read_reg;
        end
    end

    always @(posedge clk) begin
        if (read_reg) begin
            rsp_data_reg <= ram_rdata;
        end
    end

    assign s_host_rsp_valid = rsp_valid_reg;
    assign s_host_rsp_data  = rsp_data_reg;

    // Give the builder the cycles left by tap writes and host reads
    wire builder_read = builder_rd_en && builder_rd_grant;

    assign builder_rd_grant = !write_valid_reg && !host_read && !rst;

    reg [ADDR_WIDTH-1:0] ram_addr;
    always @(*) begin
        if (write_valid_reg) begin
            ram_addr = write_addr_reg;
        end else if (host_read) begin
            ram_addr = s_host_addr;
        end else begin
            ram_addr = builder_rd_addr;
        end
    end

    coa_ram_sp #(
        .WIDTH     (32),
        .DEPTH     (DEPTH),
        .ADDR_WIDTH(ADDR_WIDTH)
    ) u_ring (
        .clk  (clk),
        .en   (write_valid_reg || host_read || builder_read),
        .we   (write_valid_reg),
        .addr (ram_addr),
        .wdata(write_data_reg),
        .rdata(ram_rdata)
    );

    // Treat a state write to CLOSED as a session reset
    wire close_valid = state_wr_valid && state_wr_state == STATE_CLOSED;

    // Plan the resends
    coa_rtx_sched #(
        .SESSION_WIDTH(SESSION_WIDTH)
    ) u_sched (
        .clk             (clk),
        .rst             (rst),
        .st_rd_session   (st_rd_session),
        .st_state        (st_state),
        .st_snd_una      (st_snd_una),
        .st_snd_nxt      (st_snd_nxt),
        .st_snd_wnd      (st_snd_wnd),
        .st_fin_sent     (st_fin_sent),
        .st_eff_mss      (st_eff_mss),
        .st_rcv_nxt      (st_rcv_nxt),
        .st_rcv_wnd      (st_rcv_wnd),
        .st_syn_wnd      (st_syn_wnd),
        .st_ws_ok        (st_ws_ok),
        .st_ip_sum       (st_ip_sum),
        .st_tcp_sum      (st_tcp_sum),
        .rto_valid       (rto_valid),
        .rto_session     (rto_session),
        .seg_valid       (seg_valid),
        .seg_session     (seg_session),
        .seg_una_en      (seg_una_en),
        .seg_una         (seg_una),
        .seg_dup_third   (seg_dup_third),
        .init_valid      (init_valid),
        .init_session    (init_session),
        .init_isn        (init_isn),
        .reset_valid     (reset_valid),
        .reset_session   (reset_session),
        .close_valid     (close_valid),
        .close_session   (state_wr_session),
        .cfg_bg_cap      (cfg_bg_cap),
        .req_valid       (req_valid),
        .req_session     (req_session),
        .req_type        (req_type),
        .fin_fast_valid  (fin_fast_valid),
        .fin_fast_session(fin_fast_session),
        .m_job_ready     (job_ready),
        .m_job_valid     (job_valid),
        .m_job_session   (job_session),
        .m_job_start     (job_start),
        .m_job_length    (job_length),
        .m_job_ack       (job_ack),
        .m_job_window    (job_window),
        .m_job_ip_sum    (job_ip_sum),
        .m_job_tcp_sum   (job_tcp_sum),
        .m_job_fast      (job_fast),
        .m_job_discard   (job_discard),
        .m_job_end_valid (job_end_valid),
        .m_job_end_built (job_end_built),
        .held_valid      (held_valid),
        .held_session_0  (held_session_0),
        .held_session_1  (held_session_1)
    );

    // Build and send the resent frames
    coa_rtx_builder #(
        .SESSION_WIDTH(SESSION_WIDTH),
        .RING_WIDTH   (RING_WIDTH)
    ) u_builder (
        .clk             (clk),
        .rst             (rst),
        .s_job_ready     (job_ready),
        .s_job_valid     (job_valid),
        .s_job_session   (job_session),
        .s_job_start     (job_start),
        .s_job_length    (job_length),
        .s_job_ack       (job_ack),
        .s_job_window    (job_window),
        .s_job_ip_sum    (job_ip_sum),
        .s_job_tcp_sum   (job_tcp_sum),
        .s_job_fast      (job_fast),
        .s_job_discard   (job_discard),
        .s_job_end_valid (job_end_valid),
        .s_job_end_built (job_end_built),
        .held_valid      (held_valid),
        .held_session_0  (held_session_0),
        .held_session_1  (held_session_1),
        .init_valid      (init_valid),
        .init_session    (init_session),
        .reset_valid     (reset_valid),
        .reset_session   (reset_session),
        .close_valid     (close_valid),
        .close_session   (state_wr_session),
        .m_ring_rd_en    (builder_rd_en),
        .m_ring_rd_addr  (builder_rd_addr),
        .m_ring_rd_grant (builder_rd_grant),
        .m_ring_rd_data  (ram_rdata),
        .m_hdr_rd_en     (m_hdr_rd_en),
        .m_hdr_rd_addr   (m_hdr_rd_addr),
        .m_hdr_rd_grant  (m_hdr_rd_grant),
        .m_hdr_rd_data   (m_hdr_rd_data),
        .m_rtx_tdata     (m_rtx_tdata),
        .m_rtx_tkeep     (m_rtx_tkeep),
        .m_rtx_tvalid    (m_rtx_tvalid),
        .m_rtx_tready    (m_rtx_tready),
        .m_rtx_tlast     (m_rtx_tlast),
        .m_rtx_tuser     (m_rtx_tuser),
        .sent_valid      (sent_valid),
        .sent_session    (sent_session),
        .sent_fast       (sent_fast),
        .ack_sent_valid  (ack_sent_valid),
        .ack_sent_session(ack_sent_session),
        .ack_sent_value  (ack_sent_value),
        .offer_valid     (offer_valid),
        .offer_session   (offer_session)
    );

    // Report one fast retransmit per cycle
    // A resent data segment and a FIN request can meet in one cycle, and then the FIN waits a
    // cycle. Data segments are at least 15 cycles apart and FIN requests 4, so one held report
    // is enough.
    always @(posedge clk) begin
        if (rst) begin
            fast_valid_reg <= 1'b0;
            fast_held_reg  <= 1'b0;
        end else begin
            fast_valid_reg <= sent_fast || fin_fast_valid || fast_held_reg;
            fast_held_reg  <= sent_fast && fin_fast_valid;
        end
    end

    always @(posedge clk) begin
        if (sent_fast) begin
            fast_session_reg <= sent_session;
        end else if (fin_fast_valid) begin
            fast_session_reg <= fin_fast_session;
        end else begin
            fast_session_reg <= fast_held_session_reg;
        end
        if (fin_fast_valid) begin
            fast_held_session_reg <= fin_fast_session;
        end
    end

    assign fast_valid   = fast_valid_reg;
    assign fast_session = fast_session_reg;

endmodule

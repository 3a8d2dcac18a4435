// Template and descriptor store

`include "coa_widths.vh"

module coa_template_store #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5
) (
    input wire clk,
    input wire rst,

    // Launch reads
    input  wire                                    desc_rd_en,
    input  wire [SESSION_WIDTH+TEMPLATE_WIDTH-1:0] desc_rd_addr,
    output wire [             `COA_DESC_WIDTH-1:0] desc_rd_data,
    output wire                                    desc_rd_valid,
    input  wire                                    hdr_rd_en,
    input  wire [               SESSION_WIDTH+3:0] hdr_rd_addr,
    output wire [                            31:0] hdr_rd_data,
    input  wire                                    msg_rd_en,
    input  wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] msg_rd_addr,
    output wire [                            31:0] msg_rd_data,

    // Orders in flight and the held template
    input  wire [                                 1:0] use_valid,
    input  wire [2*(SESSION_WIDTH+TEMPLATE_WIDTH)-1:0] use_addr,
    output wire                                        hold_valid,
    output wire [    SESSION_WIDTH+TEMPLATE_WIDTH-1:0] hold_addr,

    // Arbiter and retransmit header reads
    input  wire                     s_arb_rd_en,
    input  wire [SESSION_WIDTH+3:0] s_arb_rd_addr,
    output wire                     s_arb_rd_grant,
    output wire [             31:0] s_arb_rd_data,
    input  wire                     s_rtx_hdr_rd_en,
    input  wire [SESSION_WIDTH+3:0] s_rtx_hdr_rd_addr,
    output wire                     s_rtx_hdr_rd_grant,
    output wire [             31:0] s_rtx_hdr_rd_data,

    // Control header writes
    input  wire                     s_hdr_wr_valid,
    output wire                     s_hdr_wr_ready,
    input  wire [SESSION_WIDTH+3:0] s_hdr_wr_addr,
    input  wire [             31:0] s_hdr_wr_data,

    // Host access
    input  wire                                    s_host_valid,
    output wire                                    s_host_ready,
    input  wire                                    s_host_write,
    input  wire                                    s_host_desc,
    input  wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] s_host_addr,
    input  wire [                            31:0] s_host_wdata,
    output wire                                    s_host_rsp_valid,
    output wire [                            31:0] s_host_rsp_data,
    output wire                                    s_host_rsp_error
);

    `include "coa_defs.vh"

    localparam SLOT_W = SESSION_WIDTH + TEMPLATE_WIDTH;
    localparam SLOTS = 1 << SLOT_W;
    localparam HDR_ADDR_W = SESSION_WIDTH + 4;
    localparam HDR_DEPTH = 1 << HDR_ADDR_W;
    localparam WORD_W = 6;
    localparam MSG_ADDR_W = SLOT_W + WORD_W;
    localparam MSG_DEPTH = 1 << MSG_ADDR_W;
    localparam USERS = 2;

    // Descriptor limits
    localparam [9:0] MAX_LENGTH = 10'd256;
    localparam [9:0] PAD_LOW = HEADER_BYTES;
    localparam [9:0] PAD_SLACK = HEADER_BYTES - 2;

    // DESC and DESC_STATUS register layout
    localparam REG_LENGTH_LSB = 0;
    localparam REG_PAD_MODE = 9;
    localparam REG_PAD_LSB = 16;
    localparam REG_VALID = 31;

    // Sum accumulator and fold widths
    localparam ACC_W = 24;
    localparam PAIR_W = 17;

    // Sum engine states
    localparam [2:0] SUM_IDLE = 3'd0;
    localparam [2:0] SUM_READ = 3'd1;
    localparam [2:0] SUM_DRAIN = 3'd2;
    localparam [2:0] SUM_FOLD = 3'd3;
    localparam [2:0] SUM_CARRY = 3'd4;
    localparam [2:0] SUM_STORE = 3'd5;

    // Host read kinds
    localparam [1:0] REPLY_WORD = 2'd0;
    localparam [1:0] REPLY_DESC = 2'd1;
    localparam [1:0] REPLY_STATUS = 2'd2;

    // Ready from the second cycle after reset
    reg live_reg;

    always @(posedge clk) begin
        if (rst) begin
            live_reg <= 1'b0;
        end else begin
            live_reg <= 1'b1;
        end
    end

    // Host read slot
    reg read_pending_reg;
    reg read_desc_reg;
    reg [MSG_ADDR_W-1:0] read_addr_reg;
    reg read_reply_reg;
    reg [1:0] read_kind_reg;
    reg read_valid_bit_reg;

    // Host write slot
    reg write_pending_reg;
    reg write_desc_reg;
    reg [MSG_ADDR_W-1:0] write_addr_reg;
    reg [31:0] write_data_reg;
    reg write_done_reg;

    // Host response
    reg host_rsp_valid_reg;
    reg [31:0] host_rsp_data_reg;

    // Header write slot
    reg hdr_wr_pending_reg;
    reg [HDR_ADDR_W-1:0] hdr_wr_addr_reg;
    reg [31:0] hdr_wr_data_reg;

    // Valid bits
    reg [SLOTS-1:0] valid_reg;
    reg desc_rd_valid_reg;

    // Sum engine
    reg [2:0] sum_state_reg;
    reg [SLOT_W-1:0] sum_slot_reg;
    reg [DESC_LENGTH_W-1:0] sum_length_reg;
    reg sum_pad_mode_reg;
    reg [DESC_PAD_W-1:0] sum_pad_reg;
    reg [WORD_W-1:0] sum_word_reg;
    reg [WORD_W-1:0] sum_last_reg;
    reg sum_fetch_reg;
    reg [3:0] sum_fetch_mask_reg;
    reg sum_data_valid_reg;
    reg [31:0] sum_data_reg;
    reg sum_pair_valid_reg;
    reg [PAIR_W-1:0] sum_pair_reg;
    reg [ACC_W-1:0] sum_acc_reg;
    reg [PAIR_W-1:0] sum_fold_reg;
    reg [DESC_SUM_W-1:0] sum_result_reg;

    wire [DESC_WIDTH-1:0] desc_ram_rdata;
    wire [31:0] hdr_ram_rdata;
    wire [31:0] msg_ram_rdata;

    // Decode the host requests
    wire [SLOT_W-1:0] read_slot = read_addr_reg[MSG_ADDR_W-1:WORD_W];
    wire read_status = read_addr_reg[0];
    wire [SLOT_W-1:0] write_slot = write_addr_reg[MSG_ADDR_W-1:WORD_W];
    wire write_status = write_addr_reg[0];

    // A DESC_STATUS write is answered like any other and changes nothing
    wire write_desc_field = write_desc_reg && !write_status;

    // Find in-flight orders and a trigger on the write slot
    reg [USERS-1:0] use_match;
    integer u;

    always @(*) begin
        for (u = 0; u < USERS; u = u + 1) begin
            use_match[u] = use_valid[u] && (use_addr[u*SLOT_W+:SLOT_W] == write_slot);
        end
    end

    wire trigger_match = desc_rd_en && (desc_rd_addr == write_slot);
    wire use_hit = trigger_match || |use_match;

    // Hold the template while a write waits for it
    // Launch refuses a trigger that sees the hold in its cycle 1, so the write then waits only for
    // the orders already in flight and for a handshake in its own cycle.
    reg hold_valid_reg;
    reg [USERS-1:0] wait_mask_reg;
    wire write_changes = !write_desc_reg || !write_status;
    wire order_block = write_changes &&
        (hold_valid_reg ? trigger_match || |(wait_mask_reg & use_match) : use_hit);
    wire hold_start = write_pending_reg && !hold_valid_reg && write_changes && use_hit;

    assign hold_valid = hold_valid_reg;
    assign hold_addr  = write_slot;

    // Hold writes behind orders, and DESC writes while a sum runs
    wire sum_busy = sum_state_reg != SUM_IDLE;
    wire write_hold = order_block || (write_desc_field && sum_busy);

    // Grant the memories: launch, then host reads, host writes and the sum engine
    wire read_go_msg = read_pending_reg && !read_desc_reg && !msg_rd_en;
    wire read_go_desc = read_pending_reg && read_desc_reg && !desc_rd_en;
    wire read_go = read_go_msg || read_go_desc;
    wire write_go_msg = write_pending_reg && !write_desc_reg && !write_hold && !msg_rd_en
        && !read_go_msg;
    wire write_go_desc = write_pending_reg && write_desc_reg && !write_hold && !desc_rd_en
        && !read_go_desc;
    wire write_go = write_go_msg || write_go_desc;
    wire desc_write_go = write_go_desc && !write_status;
    wire sum_read_go = (sum_state_reg == SUM_READ) && !msg_rd_en && !read_go_msg && !write_go_msg;
    wire sum_store_go = (sum_state_reg == SUM_STORE) && !desc_rd_en && !read_go_desc
        && !write_go_desc;
    wire hdr_wr_go = hdr_wr_pending_reg && !hdr_rd_en;

    // Gate every ready and grant with rst so nothing is taken at the first reset edge
    wire hdr_free = live_reg && !rst && !hdr_rd_en && !hdr_wr_pending_reg;
    assign s_arb_rd_grant     = hdr_free && s_arb_rd_en;
    assign s_rtx_hdr_rd_grant = hdr_free && s_rtx_hdr_rd_en && !s_arb_rd_en;

    // Check the descriptor being written
    wire [DESC_LENGTH_W-1:0] new_length = write_data_reg[REG_LENGTH_LSB+:DESC_LENGTH_W];
    wire new_pad_mode = write_data_reg[REG_PAD_MODE];
    wire [DESC_PAD_W-1:0] new_pad = write_data_reg[REG_PAD_LSB+:DESC_PAD_W];
    wire length_ok = (new_length != 0) && ({1'b0, new_length} <= MAX_LENGTH);
    wire pad_ok = !new_pad[0] && ({1'b0, new_pad} >= PAD_LOW)
        && ({1'b0, new_pad} <= {1'b0, new_length} + PAD_SLACK);
    wire desc_ok = length_ok && (!new_pad_mode || pad_ok);
    wire new_whole_words = new_length[1:0] == 2'd0;
    wire [WORD_W-1:0] new_word_count = new_length[WORD_W+1:2];
    wire [WORD_W-1:0] new_last_word = new_whole_words ? new_word_count - 1'b1 : new_word_count;
    wire sum_start = desc_write_go && desc_ok;

    // Cancel the sum on a write to its template
    wire sum_cancel = sum_busy && write_go_msg && (write_slot == sum_slot_reg);

    // Descriptor memory
    wire desc_ram_en = desc_rd_en || read_go_desc || desc_write_go || sum_store_go;
    wire desc_ram_we = desc_write_go || sum_store_go;
    wire [SLOT_W-1:0] desc_ram_addr = desc_rd_en ? desc_rd_addr
        : read_go_desc ? read_slot : desc_write_go ? write_slot : sum_slot_reg;
    wire [DESC_WIDTH-1:0] host_desc_wdata = {{DESC_SUM_W{1'b0}}, new_pad, new_pad_mode, new_length};
    wire [DESC_WIDTH-1:0] sum_desc_wdata = {
        sum_result_reg, sum_pad_reg, sum_pad_mode_reg, sum_length_reg
    };
    wire [DESC_WIDTH-1:0] desc_ram_wdata = desc_write_go ? host_desc_wdata : sum_desc_wdata;

    coa_ram_sp #(
        .WIDTH     (DESC_WIDTH),
        .DEPTH     (SLOTS),
        .ADDR_WIDTH(SLOT_W)
    ) u_desc_ram (
        .clk  (clk),
        .en   (desc_ram_en),
        .we   (desc_ram_we),
        .addr (desc_ram_addr),
        .wdata(desc_ram_wdata),
        .rdata(desc_ram_rdata)
    );

    // Header memory
    wire hdr_ram_en = hdr_rd_en || s_arb_rd_grant || s_rtx_hdr_rd_grant || hdr_wr_go;
    wire [HDR_ADDR_W-1:0] hdr_ram_addr = hdr_rd_en ? hdr_rd_addr
        : hdr_wr_pending_reg ? hdr_wr_addr_reg : s_arb_rd_en ? s_arb_rd_addr : s_rtx_hdr_rd_addr;

    coa_ram_sp #(
        .WIDTH     (32),
        .DEPTH     (HDR_DEPTH),
        .ADDR_WIDTH(HDR_ADDR_W)
    ) u_hdr_ram (
        .clk  (clk),
        .en   (hdr_ram_en),
        .we   (hdr_wr_go),
        .addr (hdr_ram_addr),
        .wdata(hdr_wr_data_reg),
        .rdata(hdr_ram_rdata)
    );

    // Message memory
    wire msg_ram_en = msg_rd_en || read_go_msg || write_go_msg || sum_read_go;
    wire [MSG_ADDR_W-1:0] host_msg_addr = read_go_msg ? read_addr_reg : write_addr_reg;
    wire [MSG_ADDR_W-1:0] msg_ram_addr = msg_rd_en ? msg_rd_addr
        : (read_go_msg || write_go_msg) ? host_msg_addr : {sum_slot_reg, sum_word_reg};

    coa_ram_sp #(
        .WIDTH     (32),
        .DEPTH     (MSG_DEPTH),
        .ADDR_WIDTH(MSG_ADDR_W)
    ) u_msg_ram (
        .clk  (clk),
        .en   (msg_ram_en),
        .we   (write_go_msg),
        .addr (msg_ram_addr),
        .wdata(write_data_reg),
        .rdata(msg_ram_rdata)
    );

    assign desc_rd_data = desc_ram_rdata;
    assign desc_rd_valid = desc_rd_valid_reg;
    assign hdr_rd_data = hdr_ram_rdata;
    assign s_arb_rd_data = hdr_ram_rdata;
    assign s_rtx_hdr_rd_data = hdr_ram_rdata;
    assign msg_rd_data = msg_ram_rdata;

    // Take one read and one write at a time
    wire read_busy = read_pending_reg || read_reply_reg;
    wire write_busy = write_pending_reg || write_done_reg;
    wire read_taken = s_host_valid && s_host_ready && !s_host_write;
    wire write_taken = s_host_valid && s_host_ready && s_host_write;

    assign s_host_ready = live_reg && !rst && (s_host_write ? !write_busy : !read_busy);
    assign s_host_rsp_valid = host_rsp_valid_reg;
    assign s_host_rsp_data = host_rsp_data_reg;
    assign s_host_rsp_error = 1'b0;

    // Answer a write only when no read is outstanding, so that a response given while
    // both are outstanding is always the read's
    wire write_answer = write_done_reg && !read_busy && !read_taken;

    always @(posedge clk) begin
        if (read_taken) begin
            read_desc_reg <= s_host_desc;
            read_addr_reg <= s_host_addr;
        end

        if (write_taken) begin
            write_desc_reg <= s_host_desc;
            write_addr_reg <= s_host_addr;
            write_data_reg <= s_host_wdata;
        end

        if (read_go) begin
            read_valid_bit_reg <= valid_reg[read_slot];
            if (!read_desc_reg) begin
                read_kind_reg <= REPLY_WORD;
            end else if (read_status) begin
                read_kind_reg <= REPLY_STATUS;
            end else begin
                read_kind_reg <= REPLY_DESC;
            end
        end

        // Format the response from the memory read
        if (read_reply_reg) begin
            case (read_kind_reg)
                REPLY_WORD: host_rsp_data_reg <= msg_ram_rdata;
                REPLY_DESC: begin
                    host_rsp_data_reg <= 32'd0;
                    host_rsp_data_reg[REG_LENGTH_LSB+:DESC_LENGTH_W] <=
                        desc_ram_rdata[DESC_LENGTH_LSB+:DESC_LENGTH_W];
                    host_rsp_data_reg[REG_PAD_MODE] <= desc_ram_rdata[DESC_PAD_MODE];
                    host_rsp_data_reg[REG_PAD_LSB+:DESC_PAD_W] <=
                        desc_ram_rdata[DESC_PAD_LSB+:DESC_PAD_W];
                end
                default: begin
                    host_rsp_data_reg <= 32'd0;
                    host_rsp_data_reg[DESC_SUM_W-1:0] <= desc_ram_rdata[DESC_SUM_LSB+:DESC_SUM_W];
                    host_rsp_data_reg[REG_VALID] <= read_valid_bit_reg;
                end
            endcase
        end else if (write_answer) begin
            host_rsp_data_reg <= 32'd0;
        end

        if (rst) begin
            read_pending_reg <= 1'b0;
            read_reply_reg <= 1'b0;
            write_pending_reg <= 1'b0;
            write_done_reg <= 1'b0;
            host_rsp_valid_reg <= 1'b0;
        end else begin
            if (read_taken) begin
                read_pending_reg <= 1'b1;
            end else if (read_go) begin
                read_pending_reg <= 1'b0;
            end

            if (write_taken) begin
                write_pending_reg <= 1'b1;
            end else if (write_go) begin
                write_pending_reg <= 1'b0;
            end

            if (write_go) begin
                write_done_reg <= 1'b1;
            end else if (write_answer) begin
                write_done_reg <= 1'b0;
            end

            read_reply_reg <= read_go;
            host_rsp_valid_reg <= read_reply_reg || write_answer;
        end
    end

    // Raise the hold and note the orders it waits for
    always @(posedge clk) begin
        if (rst) begin
            hold_valid_reg <= 1'b0;
            wait_mask_reg  <= {USERS{1'b0}};
        end else begin
            if (hold_start) begin
                hold_valid_reg <= 1'b1;
            end else if (write_go) begin
                hold_valid_reg <= 1'b0;
            end

            wait_mask_reg <= (hold_start ? {USERS{1'b1}} : wait_mask_reg) & use_match;
        end
    end

    // Take control header writes
    assign s_hdr_wr_ready = live_reg && !rst && !hdr_wr_pending_reg;

    always @(posedge clk) begin
        if (s_hdr_wr_valid && s_hdr_wr_ready) begin
            hdr_wr_addr_reg <= s_hdr_wr_addr;
            hdr_wr_data_reg <= s_hdr_wr_data;
        end

        if (rst) begin
            hdr_wr_pending_reg <= 1'b0;
        end else if (s_hdr_wr_valid && s_hdr_wr_ready) begin
            hdr_wr_pending_reg <= 1'b1;
        end else if (hdr_wr_go) begin
            hdr_wr_pending_reg <= 1'b0;
        end
    end

    // Update the valid bits
    wire valid_clear = write_go_msg || desc_write_go;
    wire valid_set = sum_store_go;
    reg [SLOTS-1:0] valid_next;
    integer s;

    // Set first, so a template write in the store cycle clears the bit
    always @(*) begin
        valid_next = valid_reg;
        for (s = 0; s < SLOTS; s = s + 1) begin
            if (valid_set && (sum_slot_reg == s[SLOT_W-1:0])) begin
                valid_next[s] = 1'b1;
            end
            if (valid_clear && (write_slot == s[SLOT_W-1:0])) begin
                valid_next[s] = 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            valid_reg <= {SLOTS{1'b0}};
            desc_rd_valid_reg <= 1'b0;
        end else begin
            valid_reg <= valid_next;
            if (desc_rd_en) begin
                desc_rd_valid_reg <= valid_reg[desc_rd_addr];
            end
        end
    end

    // Mask the bytes past the length in the last word
    wire sum_last_word = sum_word_reg == sum_last_reg;
    wire [1:0] sum_tail = sum_length_reg[1:0];
    reg [3:0] sum_mask;
    integer b;

    always @(*) begin
        for (b = 0; b < 4; b = b + 1) begin
            sum_mask[b] = !sum_last_word || (sum_tail == 2'd0) || (b < sum_tail);
        end
    end

    // Pair the bytes into checksum words
    wire [15:0] sum_high_word = {sum_data_reg[7:0], sum_data_reg[15:8]};
    wire [15:0] sum_low_word = {sum_data_reg[23:16], sum_data_reg[31:24]};
    wire [31:0] sum_byte_mask = {
        {8{sum_fetch_mask_reg[3]}},
        {8{sum_fetch_mask_reg[2]}},
        {8{sum_fetch_mask_reg[1]}},
        {8{sum_fetch_mask_reg[0]}}
    };

    // Run the sum engine
    always @(posedge clk) begin
        if (sum_start) begin
            sum_slot_reg <= write_slot;
            sum_length_reg <= new_length;
            sum_pad_mode_reg <= new_pad_mode;
            sum_pad_reg <= new_pad;
            sum_last_reg <= new_last_word;
        end

        if (sum_read_go) begin
            sum_fetch_mask_reg <= sum_mask;
        end

        if (sum_fetch_reg) begin
            sum_data_reg <= msg_ram_rdata & sum_byte_mask;
        end

        if (sum_data_valid_reg) begin
            sum_pair_reg <= {1'b0, sum_high_word} + {1'b0, sum_low_word};
        end

        if (sum_start) begin
            sum_acc_reg <= {ACC_W{1'b0}};
        end else if (sum_pair_valid_reg) begin
            sum_acc_reg <= sum_acc_reg + {{(ACC_W - PAIR_W) {1'b0}}, sum_pair_reg};
        end

        if (sum_state_reg == SUM_FOLD) begin
            sum_fold_reg <= {1'b0, sum_acc_reg[15:0]} + {9'd0, sum_acc_reg[ACC_W-1:16]};
        end

        if (sum_state_reg == SUM_CARRY) begin
            sum_result_reg <= sum_fold_reg[15:0] + {15'd0, sum_fold_reg[16]};
        end

        if (rst || sum_cancel) begin
            sum_state_reg <= SUM_IDLE;
            sum_word_reg <= {WORD_W{1'b0}};
            sum_fetch_reg <= 1'b0;
            sum_data_valid_reg <= 1'b0;
            sum_pair_valid_reg <= 1'b0;
        end else begin
            sum_fetch_reg <= sum_read_go;
            sum_data_valid_reg <= sum_fetch_reg;
            sum_pair_valid_reg <= sum_data_valid_reg;

            case (sum_state_reg)
                SUM_IDLE: begin
                    sum_word_reg <= {WORD_W{1'b0}};
                    if (sum_start) begin
                        sum_state_reg <= SUM_READ;
                    end
                end
                SUM_READ: begin
                    if (sum_read_go) begin
                        sum_word_reg <= sum_word_reg + 1'b1;
                        if (sum_last_word) begin
                            sum_state_reg <= SUM_DRAIN;
                        end
                    end
                end
                SUM_DRAIN: begin
                    if (!sum_fetch_reg && !sum_data_valid_reg && !sum_pair_valid_reg) begin
                        sum_state_reg <= SUM_FOLD;
                    end
                end
                SUM_FOLD:  sum_state_reg <= SUM_CARRY;
                SUM_CARRY: sum_state_reg <= SUM_STORE;
                SUM_STORE: begin
                    if (sum_store_go) begin
                        sum_state_reg <= SUM_IDLE;
                    end
                end
                default:   sum_state_reg <= SUM_IDLE;
            endcase
        end
    end

endmodule

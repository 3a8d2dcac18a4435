// Coari-TOE launch word reader

module coa_launch_reader #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire [                             1:0] slot_alloc,
    input  wire [                             1:0] slot_valid,
    input  wire [                             1:0] slot_loaded,
    input  wire [                             1:0] slot_flush,
    input  wire [                             1:0] slot_cut,
    input  wire [                             1:0] slot_refuse,
    input  wire [                             1:0] slot_ending,
    input  wire                                    head,
    input  wire [             2*SESSION_WIDTH-1:0] slot_session,
    input  wire [            2*TEMPLATE_WIDTH-1:0] slot_template,
    input  wire [                            15:0] slot_last_beat,
    input  wire                                    load_slot,
    input  wire                                    pop,
    output wire                                    hdr_rd_en,
    output wire [               SESSION_WIDTH+3:0] hdr_rd_addr,
    input  wire [                            31:0] hdr_rd_data,
    output wire                                    msg_rd_en,
    output wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] msg_rd_addr,
    input  wire [                            31:0] msg_rd_data,
    output wire                                    word_valid,
    output wire [                            31:0] word_data,
    output wire                                    word_slot,
    output reg                                     overflow
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam TW = TEMPLATE_WIDTH;
    localparam BEAT_W = 8;
    localparam DEPTH = 2;
    localparam [5:0] PAYLOAD_WORD_BASE = BEAT_PAYLOAD;

    reg [1:0] done_reg;
    reg slot_reg;
    reg [BEAT_W-1:0] beat_reg;
    reg pending_reg;
    reg pending_slot_reg;
    reg pending_header_reg;
    reg [31:0] data_reg[0:DEPTH-1];
    reg [DEPTH-1:0] tag_reg;
    reg [1:0] count_reg;
    reg [31:0] data_next[0:DEPTH-1];
    reg [DEPTH-1:0] tag_next;
    reg [1:0] count_next;
    reg first_valid_reg;
    reg first_slot_reg;
    reg [31:0] first_data_reg;
    reg first_pending_reg;
    reg first_pending_slot_reg;
    integer w;

    // Judge whether a slot still wants its words
    function wanted;
        input tag;
        input [1:0] valid;
        input [1:0] loaded;
        input [1:0] flush;
        begin
            wanted = valid[tag] && !loaded[tag] && !flush[tag];
        end
    endfunction

    // Issue reads for the current slot
    // Reads run at most two words ahead of the loader, counting the one in flight, so the buffer
    // never overflows and the enable depends on registers only.
    wire [SW-1:0] session = slot_reg ? slot_session[SW+:SW] : slot_session[0+:SW];
    wire [TW-1:0] template = slot_reg ? slot_template[TW+:TW] : slot_template[0+:TW];
    wire [BEAT_W-1:0] last_beat = slot_reg ? slot_last_beat[BEAT_W+:BEAT_W] : slot_last_beat[0+:BEAT_W];
    wire read_ok = slot_valid[slot_reg] && !done_reg[slot_reg] && !slot_loaded[slot_reg];
    wire read_go = read_ok && ({1'b0, count_reg} + {2'b00, pending_reg} < DEPTH);
    wire read_header = beat_reg < BEAT_PAYLOAD;
    wire read_last = !read_header && beat_reg == last_beat;
    wire [5:0] read_word = beat_reg[5:0] - PAYLOAD_WORD_BASE;
    wire read_header_go = read_go && read_header;

    // Read the next slot's first word ahead
    // The next order's first word is read into a register of its own while the header memory is
    // free, so that the order can follow a cut frame in the next cycle. A frame whose next beat
    // is its last, because it is cut or its session is reset in this cycle, gives up its header
    // read to that word. Only the address then depends on the session reset. The word counts as
    // read only while its slot still wants it, because a slot refused or cut in this cycle drops
    // the word and the order allocated to that slot next must start at its first word.
    wire next_slot = ~slot_reg;
    wire [SW-1:0] next_session = slot_reg ? slot_session[0+:SW] : slot_session[SW+:SW];
    wire first_free = !first_valid_reg && !first_pending_reg;
    wire first_wanted = first_free && slot_valid[next_slot] && !done_reg[next_slot] &&
        !slot_loaded[next_slot];
    wire held = (pending_reg && pending_slot_reg == slot_reg) ||
        (count_reg != 2'd0 && tag_reg[0] == slot_reg) || (count_reg == 2'd2 && tag_reg[1] == slot_reg);
    wire ending = slot_ending[slot_reg] && held;
    wire first_go = first_wanted && (!read_header_go || ending);
    wire main_go = read_go && !(read_header_go && first_go);
    wire first_read = (first_valid_reg && first_slot_reg == next_slot) ||
        (first_pending_reg && first_pending_slot_reg == next_slot) || first_go;
    wire first_taken = first_read && wanted(next_slot, slot_valid, slot_loaded, slot_flush);
    wire [BEAT_W-1:0] next_beat = first_taken ? 8'd1 : 8'd0;

    assign hdr_rd_en   = read_header_go || first_wanted;
    assign hdr_rd_addr = first_go ? {next_session, 4'd0} : {session, beat_reg[3:0]};
    assign msg_rd_en   = read_go && !read_header;
    assign msg_rd_addr = {session, template, read_word};

    // Offer the loader's word, its first word from the register
    wire first_here = first_valid_reg && first_slot_reg == load_slot;
    wire first_arriving = first_pending_reg && first_pending_slot_reg == load_slot;
    wire use_first = first_here || first_arriving;
    wire [31:0] incoming = pending_header_reg ? hdr_rd_data : msg_rd_data;
    wire pop_first = pop && use_first;
    wire pop_word = pop && !use_first;
    assign word_valid = use_first || (count_reg != 2'd0) || pending_reg;
    assign word_data = first_here ? first_data_reg : first_arriving ? hdr_rd_data :
        (count_reg != 2'd0) ? data_reg[0] : incoming;
    assign word_slot = use_first ? load_slot : (count_reg != 2'd0) ? tag_reg[0] : pending_slot_reg;

    // Drop words of refused, cut or finished slots
    wire keep_first = count_reg != 2'd0 && !pop_word && wanted(
        tag_reg[0], slot_valid, slot_loaded, slot_flush
    );
    wire keep_second = count_reg == 2'd2 && wanted(tag_reg[1], slot_valid, slot_loaded, slot_flush);
    wire keep_incoming = pending_reg && !(pop_word && count_reg == 2'd0) && wanted(
        pending_slot_reg, slot_valid, slot_loaded, slot_flush
    );
    wire first_slot = first_valid_reg ? first_slot_reg : first_pending_slot_reg;
    wire keep_word = (first_valid_reg || first_pending_reg) && !pop_first && wanted(
        first_slot, slot_valid, slot_loaded, slot_flush
    );

    // Keep the wanted words in order
    // Both memories answer in one cycle only when the first word and a message word were read.
    always @* begin
        if (keep_first) begin
            data_next[0] = data_reg[0];
            tag_next[0]  = tag_reg[0];
        end else if (keep_second) begin
            data_next[0] = data_reg[1];
            tag_next[0]  = tag_reg[1];
        end else begin
            data_next[0] = incoming;
            tag_next[0]  = pending_slot_reg;
        end
        if (keep_first && keep_second) begin
            data_next[1] = data_reg[1];
            tag_next[1]  = tag_reg[1];
        end else begin
            data_next[1] = incoming;
            tag_next[1]  = pending_slot_reg;
        end
        count_next = {1'b0, keep_first} + {1'b0, keep_second} + {1'b0, keep_incoming};
        overflow = (keep_first && keep_second && keep_incoming) ||
            (first_pending_reg && pending_reg && pending_header_reg);
    end

    always @(posedge clk) begin
        for (w = 0; w < DEPTH; w = w + 1) begin
            data_reg[w] <= data_next[w];
        end
        tag_reg <= tag_next;
        if (rst) begin
            count_reg <= 2'd0;
        end else begin
            count_reg <= count_next;
        end
    end

    // Hold the first word until the loader takes it
    always @(posedge clk) begin
        if (rst) begin
            first_valid_reg   <= 1'b0;
            first_pending_reg <= 1'b0;
        end else begin
            first_valid_reg   <= keep_word;
            first_pending_reg <= first_go;
        end
        if (first_pending_reg) begin
            first_data_reg <= hdr_rd_data;
            first_slot_reg <= first_pending_slot_reg;
        end
        first_pending_slot_reg <= next_slot;
    end

    // Advance to the next slot after its last word
    // A slot whose first word is already read starts at its second word.
    always @(posedge clk) begin
        if (rst) begin
            slot_reg    <= 1'b0;
            beat_reg    <= {BEAT_W{1'b0}};
            pending_reg <= 1'b0;
        end else begin
            pending_reg <= main_go;
            if (slot_cut[slot_reg]) begin
                slot_reg <= next_slot;
                beat_reg <= next_beat;
            end else if (slot_refuse[slot_reg]) begin
                slot_reg <= (slot_reg == head) ? next_slot : slot_reg;
                beat_reg <= (slot_reg == head) ? next_beat : {BEAT_W{1'b0}};
            end else if (main_go && read_last) begin
                slot_reg <= next_slot;
                beat_reg <= next_beat;
            end else if (slot_alloc[slot_reg]) begin
                beat_reg <= {BEAT_W{1'b0}};
            end else if (main_go) begin
                beat_reg <= beat_reg + 1'b1;
            end
        end
        pending_slot_reg   <= slot_reg;
        pending_header_reg <= read_header;
    end

    // Mark slots whose words are all read
    always @(posedge clk) begin
        if (rst) begin
            done_reg <= 2'b00;
        end else begin
            done_reg <= (done_reg & ~slot_alloc) | slot_cut |
                ((main_go && read_last) ? (2'b01 << slot_reg) : 2'b00);
        end
    end

endmodule

// Risk descriptor and limit tables

module coa_risk_tables #(
    parameter SESSION_WIDTH    = 6,
    parameter TEMPLATE_WIDTH   = 5,
    parameter INSTRUMENT_WIDTH = 8
) (
    input wire clk,
    input wire rst,

    // Trigger, observed
    input wire                      s_trig_valid,
    input wire                      s_trig_ready,
    input wire [ SESSION_WIDTH-1:0] s_trig_session,
    input wire [TEMPLATE_WIDTH-1:0] s_trig_template,

    // Descriptor in cycle 1
    output wire                        desc_valid,
    output wire [                 8:0] desc_price_offset,
    output wire [                 8:0] desc_quantity_offset,
    output wire [INSTRUMENT_WIDTH-1:0] desc_instrument,
    output wire                        desc_side,
    output wire                        desc_big_endian,
    output wire                        desc_price_constant,
    output wire                        desc_quantity_constant,
    output wire [                31:0] desc_price_word,
    output wire [                31:0] desc_quantity_word,

    // Order context in cycle 2
    output wire                        ctx_valid,
    output wire [INSTRUMENT_WIDTH-1:0] ctx_instrument,
    output wire                        ctx_side,
    output wire                        ctx_instrument_enable,
    output wire [                31:0] ctx_max_quantity,
    output wire [                31:0] ctx_price_low,
    output wire [                31:0] ctx_price_high,
    output wire [                63:0] ctx_max_notional,
    output wire [                31:0] ctx_position_limit,
    output wire [                62:0] ctx_credit,

    // Host access
    input  wire        s_host_valid,
    output wire        s_host_ready,
    input  wire        s_host_write,
    input  wire [ 1:0] s_host_select,
    input  wire [10:0] s_host_index,
    input  wire [ 2:0] s_host_word,
    input  wire [63:0] s_host_wdata,
    output wire        m_host_done,
    output wire [63:0] m_host_rdata
);

    `include "coa_risk_defs.vh"

    localparam DESC_WIDTH = SESSION_WIDTH + TEMPLATE_WIDTH;
    localparam DESCRIPTORS = 1 << DESC_WIDTH;
    localparam INSTRUMENTS = 1 << INSTRUMENT_WIDTH;
    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam CONTROL_WIDTH = 30;
    localparam CREDIT_WIDTH = 63;
    localparam LIMIT_WORDS = 7;

    // Limit RAMs, one per word
    localparam MAX_QUANTITY = 0;
    localparam PRICE_LOW = 1;
    localparam PRICE_HIGH = 2;
    localparam NOTIONAL_LOW = 3;
    localparam NOTIONAL_HIGH = 4;
    localparam BUY_LIMIT = 5;
    localparam SELL_LIMIT = 6;

    // Trigger lookup: descriptor in cycle 0, limits and credit in cycle 1
    wire trig_handshake = s_trig_valid && s_trig_ready;
    reg lookup_reg;
    reg [SESSION_WIDTH-1:0] lookup_session_reg;

    always @(posedge clk) begin
        if (rst) begin
            lookup_reg <= 1'b0;
        end else begin
            lookup_reg <= trig_handshake;
        end
        if (trig_handshake) begin
            lookup_session_reg <= s_trig_session;
        end
    end

    // Host request, served in its handshake cycle when its memory is free
    reg host_busy_reg;
    reg host_waiting_reg;
    reg host_write_reg;
    reg [1:0] host_select_reg;
    reg [10:0] host_index_reg;
    reg [2:0] host_word_reg;
    reg [63:0] host_wdata_reg;

    wire host_handshake = s_host_valid && s_host_ready;
    wire request_valid = host_waiting_reg || host_handshake;
    wire request_write = host_waiting_reg ? host_write_reg : s_host_write;
    wire [1:0] request_select = host_waiting_reg ? host_select_reg : s_host_select;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low bits of the index address an entry
    wire [10:0] request_index = host_waiting_reg ? host_index_reg : s_host_index;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2:0] request_word = host_waiting_reg ? host_word_reg : s_host_word;
    wire [63:0] request_wdata = host_waiting_reg ? host_wdata_reg : s_host_wdata;

    wire [DESC_WIDTH-1:0] request_descriptor = request_index[DESC_WIDTH-1:0];
    wire [INSTRUMENT_WIDTH-1:0] request_instrument = request_index[INSTRUMENT_WIDTH-1:0];
    wire [SESSION_WIDTH-1:0] request_session = request_index[SESSION_WIDTH-1:0];

    // Decode the word
    wire select_descriptor = request_select == HOST_TABLE_DESCRIPTOR;
    wire select_instrument = request_select == HOST_TABLE_INSTRUMENT;
    wire select_session = request_select == HOST_TABLE_SESSION;
    wire word_control = select_descriptor && (request_word == HOST_DESC_CONTROL);
    wire word_price = select_descriptor && (request_word == HOST_DESC_PRICE_WORD);
    wire word_quantity = select_descriptor && (request_word == HOST_DESC_QUANTITY_WORD);
    wire word_enable = select_instrument && (request_word == HOST_INSTR_ENABLE);
    wire word_credit = select_session && (request_word == HOST_SESSION_CREDIT);
    reg [LIMIT_WORDS-1:0] word_limit;

    always @(*) begin
        word_limit = {LIMIT_WORDS{1'b0}};
        if (select_instrument) begin
            case (request_word)
                HOST_INSTR_MAX_QUANTITY: word_limit[MAX_QUANTITY] = 1'b1;
                HOST_INSTR_PRICE_LOW: word_limit[PRICE_LOW] = 1'b1;
                HOST_INSTR_PRICE_HIGH: word_limit[PRICE_HIGH] = 1'b1;
                HOST_INSTR_MAX_NOTIONAL: begin
                    word_limit[NOTIONAL_LOW]  = 1'b1;
                    word_limit[NOTIONAL_HIGH] = 1'b1;
                end
                HOST_INSTR_BUY_LIMIT: word_limit[BUY_LIMIT] = 1'b1;
                HOST_INSTR_SELL_LIMIT: word_limit[SELL_LIMIT] = 1'b1;
                default: word_limit = {LIMIT_WORDS{1'b0}};
            endcase
        end
    end

    wire word_descriptor = word_control || word_price || word_quantity;
    wire word_lookup = (word_limit != {LIMIT_WORDS{1'b0}}) || word_enable || word_credit;

    // The trigger owns the descriptor memory in cycle 0 and the others in cycle 1
    wire take_descriptor = request_valid && word_descriptor && !trig_handshake;
    wire take_lookup = request_valid && word_lookup && !lookup_reg;
    wire take_other = request_valid && !word_descriptor && !word_lookup;
    wire host_served = take_descriptor || take_lookup || take_other;
    wire host_store = request_write && (take_descriptor || take_lookup);
    wire host_fetch = !request_write && (take_descriptor || take_lookup);

    assign s_host_ready = !host_busy_reg && !rst;

    // Descriptor memories
    wire [DESC_WIDTH-1:0] desc_address = trig_handshake ? {s_trig_session, s_trig_template} :
        request_descriptor;
    wire [CONTROL_WIDTH-1:0] control_rdata;

    coa_ram_sp #(
        .WIDTH     (CONTROL_WIDTH),
        .DEPTH     (DESCRIPTORS),
        .ADDR_WIDTH(DESC_WIDTH)
    ) u_control_ram (
        .clk  (clk),
        .en   (trig_handshake || (take_descriptor && word_control)),
        .we   (!trig_handshake && host_store),
        .addr (desc_address),
        .wdata(request_wdata[CONTROL_WIDTH-1:0]),
        .rdata(control_rdata)
    );

    coa_ram_sp #(
        .WIDTH     (32),
        .DEPTH     (DESCRIPTORS),
        .ADDR_WIDTH(DESC_WIDTH)
    ) u_price_ram (
        .clk  (clk),
        .en   (trig_handshake || (take_descriptor && word_price)),
        .we   (!trig_handshake && host_store),
        .addr (desc_address),
        .wdata(request_wdata[31:0]),
        .rdata(desc_price_word)
    );

    coa_ram_sp #(
        .WIDTH     (32),
        .DEPTH     (DESCRIPTORS),
        .ADDR_WIDTH(DESC_WIDTH)
    ) u_quantity_ram (
        .clk  (clk),
        .en   (trig_handshake || (take_descriptor && word_quantity)),
        .we   (!trig_handshake && host_store),
        .addr (desc_address),
        .wdata(request_wdata[31:0]),
        .rdata(desc_quantity_word)
    );

    // Descriptor valid bits
    reg [DESCRIPTORS-1:0] desc_valid_bits_reg;
    reg desc_valid_reg;
    reg host_valid_bit_reg;

    always @(posedge clk) begin
        if (rst) begin
            desc_valid_bits_reg <= {DESCRIPTORS{1'b0}};
        end else if (take_descriptor && word_control && request_write) begin
            desc_valid_bits_reg[request_descriptor] <= request_wdata[DESC_VALID_BIT];
        end
    end

    always @(posedge clk) begin
        if (trig_handshake) begin
            desc_valid_reg <= desc_valid_bits_reg[desc_address];
        end
        host_valid_bit_reg <= desc_valid_bits_reg[request_descriptor];
    end

    // Split the control word
    assign desc_valid = desc_valid_reg;
    assign desc_price_offset = control_rdata[DESC_PRICE_OFFSET_LSB+:OFFSET_WIDTH];
    assign desc_quantity_offset = control_rdata[DESC_QUANTITY_OFFSET_LSB+:OFFSET_WIDTH];
    assign desc_instrument = control_rdata[DESC_INSTRUMENT_LSB+:INSTRUMENT_WIDTH];
    assign desc_side = control_rdata[DESC_SIDE_BIT];
    assign desc_big_endian = control_rdata[DESC_BIG_ENDIAN_BIT];
    assign desc_price_constant = control_rdata[DESC_PRICE_CONSTANT_BIT];
    assign desc_quantity_constant = control_rdata[DESC_QUANTITY_CONSTANT_BIT];

    // Instrument limit memories
    wire [INSTRUMENT_WIDTH-1:0] limit_address = lookup_reg ? desc_instrument : request_instrument;
    wire [31:0] limit_rdata[0:LIMIT_WORDS-1];
    wire [31:0] limit_wdata[0:LIMIT_WORDS-1];

    assign limit_wdata[MAX_QUANTITY] = request_wdata[31:0];
    assign limit_wdata[PRICE_LOW] = request_wdata[31:0];
    assign limit_wdata[PRICE_HIGH] = request_wdata[31:0];
    assign limit_wdata[NOTIONAL_LOW] = request_wdata[31:0];
    assign limit_wdata[NOTIONAL_HIGH] = request_wdata[63:32];
    assign limit_wdata[BUY_LIMIT] = request_wdata[31:0];
    assign limit_wdata[SELL_LIMIT] = request_wdata[31:0];

    genvar w;
    generate
        for (w = 0; w < LIMIT_WORDS; w = w + 1) begin : g_limit
            coa_ram_sp #(
                .WIDTH     (32),
                .DEPTH     (INSTRUMENTS),
                .ADDR_WIDTH(INSTRUMENT_WIDTH)
            ) u_limit_ram (
                .clk  (clk),
                .en   (lookup_reg || (take_lookup && word_limit[w])),
                .we   (!lookup_reg && host_store),
                .addr (limit_address),
                .wdata(limit_wdata[w]),
                .rdata(limit_rdata[w])
            );
        end
    endgenerate

    // Instrument enable bits
    reg [INSTRUMENTS-1:0] instrument_enable_bits_reg;
    reg host_enable_bit_reg;

    always @(posedge clk) begin
        if (rst) begin
            instrument_enable_bits_reg <= {INSTRUMENTS{1'b0}};
        end else if (take_lookup && word_enable && request_write) begin
            instrument_enable_bits_reg[request_instrument] <= request_wdata[0];
        end
    end

    always @(posedge clk) begin
        host_enable_bit_reg <= instrument_enable_bits_reg[request_instrument];
    end

    // Session credits
    wire [CREDIT_WIDTH-1:0] credit_rdata;

    coa_ram_sp #(
        .WIDTH     (CREDIT_WIDTH),
        .DEPTH     (SESSIONS),
        .ADDR_WIDTH(SESSION_WIDTH)
    ) u_credit_ram (
        .clk  (clk),
        .en   (lookup_reg || (take_lookup && word_credit)),
        .we   (!lookup_reg && host_store),
        .addr (lookup_reg ? lookup_session_reg : request_session),
        .wdata(request_wdata[CREDIT_WIDTH-1:0]),
        .rdata(credit_rdata)
    );

    // Keep the order's copy of the descriptor
    reg ctx_valid_reg;
    reg [INSTRUMENT_WIDTH-1:0] ctx_instrument_reg;
    reg ctx_side_reg;
    reg ctx_instrument_enable_reg;

    always @(posedge clk) begin
        if (lookup_reg) begin
            ctx_valid_reg <= desc_valid_reg;
            ctx_instrument_reg <= desc_instrument;
            ctx_side_reg <= desc_side;
            ctx_instrument_enable_reg <= instrument_enable_bits_reg[desc_instrument];
        end
    end

    assign ctx_valid = ctx_valid_reg;
    assign ctx_instrument = ctx_instrument_reg;
    assign ctx_side = ctx_side_reg;
    assign ctx_instrument_enable = ctx_instrument_enable_reg;
    assign ctx_max_quantity = limit_rdata[MAX_QUANTITY];
    assign ctx_price_low = limit_rdata[PRICE_LOW];
    assign ctx_price_high = limit_rdata[PRICE_HIGH];
    assign ctx_max_notional = {limit_rdata[NOTIONAL_HIGH], limit_rdata[NOTIONAL_LOW]};
    assign ctx_position_limit = ctx_side_reg ? limit_rdata[SELL_LIMIT] : limit_rdata[BUY_LIMIT];
    assign ctx_credit = credit_rdata;

    // Answer the host, reading the memory output one cycle after the access
    reg host_done_reg;
    reg fetch_reg;
    reg [1:0] fetch_select_reg;
    reg [2:0] fetch_word_reg;
    reg [63:0] host_rdata_reg;
    reg [63:0] fetch_rdata;

    always @(*) begin
        fetch_rdata = 64'd0;
        case (fetch_select_reg)
            HOST_TABLE_DESCRIPTOR: begin
                case (fetch_word_reg)
                    HOST_DESC_CONTROL: begin
                        fetch_rdata[CONTROL_WIDTH-1:0] = control_rdata;
                        fetch_rdata[DESC_VALID_BIT] = host_valid_bit_reg;
                    end
                    HOST_DESC_PRICE_WORD: fetch_rdata[31:0] = desc_price_word;
                    HOST_DESC_QUANTITY_WORD: fetch_rdata[31:0] = desc_quantity_word;
                    default: fetch_rdata = 64'd0;
                endcase
            end
            HOST_TABLE_INSTRUMENT: begin
                case (fetch_word_reg)
                    HOST_INSTR_ENABLE: fetch_rdata[0] = host_enable_bit_reg;
                    HOST_INSTR_MAX_QUANTITY: fetch_rdata[31:0] = limit_rdata[MAX_QUANTITY];
                    HOST_INSTR_PRICE_LOW: fetch_rdata[31:0] = limit_rdata[PRICE_LOW];
                    HOST_INSTR_PRICE_HIGH: fetch_rdata[31:0] = limit_rdata[PRICE_HIGH];
                    HOST_INSTR_MAX_NOTIONAL:
                    fetch_rdata = {limit_rdata[NOTIONAL_HIGH], limit_rdata[NOTIONAL_LOW]};
                    HOST_INSTR_BUY_LIMIT: fetch_rdata[31:0] = limit_rdata[BUY_LIMIT];
                    HOST_INSTR_SELL_LIMIT: fetch_rdata[31:0] = limit_rdata[SELL_LIMIT];
                    default: fetch_rdata = 64'd0;
                endcase
            end
            HOST_TABLE_SESSION: begin
                if (fetch_word_reg == HOST_SESSION_CREDIT) begin
                    fetch_rdata[CREDIT_WIDTH-1:0] = credit_rdata;
                end
            end
            default: fetch_rdata = 64'd0;
        endcase
    end

    always @(posedge clk) begin
        if (host_handshake) begin
            host_write_reg  <= s_host_write;
            host_select_reg <= s_host_select;
            host_index_reg  <= s_host_index;
            host_word_reg   <= s_host_word;
            host_wdata_reg  <= s_host_wdata;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            host_busy_reg <= 1'b0;
            host_waiting_reg <= 1'b0;
            host_done_reg <= 1'b0;
            fetch_reg <= 1'b0;
        end else begin
            host_done_reg <= host_store || take_other || fetch_reg;
            fetch_reg <= host_fetch;
            if (host_handshake) begin
                host_busy_reg <= 1'b1;
            end else if (host_done_reg) begin
                host_busy_reg <= 1'b0;
            end
            host_waiting_reg <= request_valid && !host_served;
        end
        fetch_select_reg <= request_select;
        fetch_word_reg   <= request_word;
    end

    always @(posedge clk) begin
        if (fetch_reg) begin
            host_rdata_reg <= fetch_rdata;
        end else if (host_store || take_other) begin
            host_rdata_reg <= 64'd0;
        end
    end

    assign m_host_done  = host_done_reg;
    assign m_host_rdata = host_rdata_reg;

endmodule

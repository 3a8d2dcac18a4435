// Risk gate control registers

module coa_risk_regs #(
    parameter SESSION_WIDTH    = 6,
    parameter TEMPLATE_WIDTH   = 5,
    parameter INSTRUMENT_WIDTH = 8
) (
    input wire clk,
    input wire rst,

    // Configuration port
    input  wire [19:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [19:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // Configuration
    output wire                            cfg_enabled,
    output wire                            cfg_kill,
    output wire [(1 << SESSION_WIDTH)-1:0] cfg_session_kill,
    output wire [                    15:0] cfg_tick_increment,
    output wire [                    15:0] cfg_tick_modulus,

    // Drain, store clear and trigger handshakes
    input wire draining,
    input wire clearing,
    input wire s_trig_valid,
    input wire s_trig_ready,

    // Counted verdicts, results and events
    input wire       s_verdict_valid,
    input wire [3:0] s_verdict_code,
    input wire       s_result_valid,
    input wire [3:0] s_result_code,
    input wire       order_start,
    input wire       event_decision_drop,
    input wire       event_result_drop,
    input wire       event_mismatch,
    input wire       event_engine_reset,
    input wire       event_undo,

    // Table access
    output wire        m_tables_valid,
    input  wire        m_tables_ready,
    output wire        m_tables_write,
    output wire [ 1:0] m_tables_select,
    output wire [10:0] m_tables_index,
    output wire [ 2:0] m_tables_word,
    output wire [63:0] m_tables_wdata,
    input  wire        s_tables_done,
    input  wire [63:0] s_tables_rdata,

    // Exposure store access
    output wire        m_exposure_valid,
    input  wire        m_exposure_ready,
    output wire        m_exposure_write,
    output wire [ 1:0] m_exposure_select,
    output wire [10:0] m_exposure_index,
    output wire [ 2:0] m_exposure_word,
    output wire [63:0] m_exposure_wdata,
    input  wire        s_exposure_done,
    input  wire [63:0] s_exposure_rdata,

    // Rate limiter access
    output wire        m_rate_valid,
    input  wire        m_rate_ready,
    output wire        m_rate_write,
    output wire [ 1:0] m_rate_select,
    output wire [10:0] m_rate_index,
    output wire [ 2:0] m_rate_word,
    output wire [63:0] m_rate_wdata,
    input  wire        s_rate_done,
    input  wire [63:0] s_rate_rdata,

    output wire irq
);

    `include "coa_risk_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam TW = TEMPLATE_WIDTH;
    localparam IW = INSTRUMENT_WIDTH;
    localparam SESSIONS = 1 << SW;
    localparam TEMPLATES = 1 << TW;
    localparam INSTRUMENTS = 1 << IW;

    // Register addresses in the global page
    localparam [8:0] ADDR_ID = 9'h000;
    localparam [8:0] ADDR_BUILD = 9'h004;
    localparam [8:0] ADDR_CONTROL = 9'h010;
    localparam [8:0] ADDR_STATUS = 9'h014;
    localparam [8:0] ADDR_SETTLE_TIME = 9'h018;
    localparam [8:0] ADDR_TICK_INCREMENT = 9'h01C;
    localparam [8:0] ADDR_TICK_MODULUS = 9'h020;
    localparam [8:0] ADDR_EVENTS = 9'h024;
    localparam [8:0] ADDR_IRQ_ENABLE = 9'h028;
    localparam [8:0] ADDR_COUNTER_CLEAR = 9'h02C;
    localparam [8:0] ADDR_SESSION_KILL_LO = 9'h030;
    localparam [8:0] ADDR_SESSION_KILL_HI = 9'h034;
    localparam [8:0] ADDR_ADJUST_TARGET = 9'h040;
    localparam [8:0] ADDR_ADJUST_DELTA_LO = 9'h044;
    localparam [8:0] ADDR_ADJUST_DELTA_HI = 9'h048;
    localparam [8:0] ADDR_ADJUST_COMMAND = 9'h04C;

    // Words of an instrument and of a session
    localparam [2:0] INSTR_NOTIONAL_LO = 3'd4;
    localparam [2:0] INSTR_NOTIONAL_HI = 3'd5;
    localparam [2:0] SESSION_CREDIT_LO = 3'd0;
    localparam [2:0] SESSION_CREDIT_HI = 3'd1;
    localparam [2:0] SESSION_RATE = 3'd2;
    localparam [2:0] SESSION_BURST = 3'd3;
    localparam [2:0] SESSION_TOKENS = 3'd4;
    localparam [2:0] SESSION_USED_LO = 3'd5;
    localparam [2:0] SESSION_USED_HI = 3'd6;

    // Register values and fields
    localparam [31:0] ID_VALUE = 32'h434F5247;
    localparam [31:0] BUILD_VALUE = INSTRUMENTS * 65536 + TEMPLATES * 256 + SESSIONS;
    localparam SETTLE_WIDTH = 24;
    localparam [SETTLE_WIDTH-1:0] SETTLE_TIME_RESET = 24'd1024;
    localparam [15:0] TICK_INCREMENT_RESET = 16'd64;
    localparam [15:0] TICK_MODULUS_RESET = 16'd20625;
    localparam [31:0] INSTRUMENT_FIELD = ((32'd1 << IW) - 32'd1) << DESC_INSTRUMENT_LSB;
    localparam [31:0] DESC_CONTROL_MASK = 32'hBC03_FFFF | INSTRUMENT_FIELD;
    localparam [31:0] CREDIT_HI_MASK = 32'h7FFF_FFFF;
    localparam [31:0] HALF_MASK = 32'h0000_FFFF;
    localparam [31:0] TOKENS_MASK = (32'd1 << TOKEN_WIDTH) - 32'd1;

    // Event bits
    localparam EVENT_RESULT_DROP = 0;
    localparam EVENT_DECISION_DROP = 1;
    localparam EVENT_MISMATCH = 2;
    localparam EVENT_REJECT = 3;
    localparam EVENT_ENGINE_RESET = 4;
    localparam EVENT_BITS = 5;

    localparam [1:0] RESP_OKAY = 2'b00;
    localparam [1:0] RESP_SLVERR = 2'b10;

    // Units behind the request ports
    localparam [1:0] UNIT_NONE = 2'd0;
    localparam [1:0] UNIT_TABLES = 2'd1;
    localparam [1:0] UNIT_EXPOSURE = 2'd2;
    localparam [1:0] UNIT_RATE = 2'd3;

    // Configuration port states
    localparam [2:0] AXI_IDLE = 3'd0;
    localparam [2:0] AXI_WRITE = 3'd1;
    localparam [2:0] AXI_READ = 3'd2;
    localparam [2:0] AXI_UNIT = 3'd3;
    localparam [2:0] AXI_WRITE_RESPONSE = 3'd4;
    localparam [2:0] AXI_READ_RESPONSE = 3'd5;

    // Configuration port
    reg [2:0] axi_state_reg;
    reg [2:0] axi_state_next;
    reg [19:0] axi_addr_reg;
    reg [19:0] axi_addr_next;
    reg [31:0] axi_wdata_reg;
    reg [31:0] axi_wdata_next;
    reg axi_strobe_full_reg;
    reg axi_strobe_full_next;
    reg axi_write_reg;
    reg axi_write_next;
    reg awready_reg;
    reg awready_next;
    reg wready_reg;
    reg wready_next;
    reg arready_reg;
    reg arready_next;
    reg bvalid_reg;
    reg bvalid_next;
    reg [1:0] bresp_reg;
    reg [1:0] bresp_next;
    reg rvalid_reg;
    reg rvalid_next;
    reg [31:0] rdata_reg;
    reg [31:0] rdata_next;
    reg [1:0] rresp_reg;
    reg [1:0] rresp_next;

    // Unit request and its answer
    reg [1:0] unit_reg;
    reg [1:0] unit_next;
    reg request_valid_reg;
    reg request_valid_next;
    reg [1:0] request_select_reg;
    reg [1:0] request_select_next;
    reg [HOST_INDEX_WIDTH-1:0] request_index_reg;
    reg [HOST_INDEX_WIDTH-1:0] request_index_next;
    reg [2:0] request_word_reg;
    reg [2:0] request_word_next;
    reg [63:0] request_wdata_reg;
    reg [63:0] request_wdata_next;
    reg answer_high_reg;
    reg answer_high_next;
    reg answer_capture_reg;
    reg answer_capture_next;
    reg [31:0] answer_mask_reg;
    reg [31:0] answer_mask_next;

    // High word captured by a low word read
    reg capture_valid_reg;
    reg capture_valid_next;
    reg [17:0] capture_addr_reg;
    reg [17:0] capture_addr_next;
    reg [31:0] capture_data_reg;
    reg [31:0] capture_data_next;

    // Registers
    reg enable_reg;
    reg kill_reg;
    reg settled_reg;
    reg [SETTLE_WIDTH-1:0] quiet_count_reg;
    reg [SETTLE_WIDTH-1:0] settle_time_reg;
    reg [15:0] tick_increment_reg;
    reg [15:0] tick_modulus_reg;
    reg [EVENT_BITS-1:0] events_reg;
    reg [EVENT_BITS-1:0] irq_enable_reg;
    reg irq_reg;
    reg [SESSIONS-1:0] session_kill_reg;
    reg adjust_used_reg;
    reg [8:0] adjust_index_reg;
    reg [63:0] adjust_delta_reg;
    reg [31:0] notional_low_reg;
    reg [31:0] credit_low_reg;

    // Decode the captured address
    wire [8:0] global_offset = {axi_addr_reg[8:2], 2'b00};
    wire region_global = axi_addr_reg[19:9] == 11'd0;
    wire region_desc = axi_addr_reg[19:15] == 5'b00010;
    wire region_instr = axi_addr_reg[19:13] == 7'b0010000;
    wire region_session = axi_addr_reg[19:11] == 9'b001100000;
    wire region_exposure = axi_addr_reg[19:12] == 8'b01000000;
    wire region_counter = region_global && axi_addr_reg[8:7] == 2'b10;
    wire [5:0] desc_session = axi_addr_reg[14:9];
    wire [4:0] desc_template = axi_addr_reg[8:4];
    wire [1:0] desc_word = axi_addr_reg[3:2];
    wire [7:0] instr_index = axi_addr_reg[12:5];
    wire [2:0] instr_word = axi_addr_reg[4:2];
    wire [5:0] session_index = axi_addr_reg[10:5];
    wire [2:0] session_word = axi_addr_reg[4:2];
    wire [7:0] exposure_instrument = axi_addr_reg[11:4];
    wire exposure_side = axi_addr_reg[3];
    wire exposure_high = axi_addr_reg[2];

    wire desc_exists = {26'd0, desc_session} < SESSIONS && {27'd0, desc_template} < TEMPLATES;
    wire instr_exists = {24'd0, instr_index} < INSTRUMENTS;
    wire session_exists = {26'd0, session_index} < SESSIONS;
    wire exposure_exists = {24'd0, exposure_instrument} < INSTRUMENTS;

    // Check the data of the writes that name an instrument or a session
    wire [7:0] write_instrument = axi_wdata_reg[DESC_INSTRUMENT_LSB+:8];
    wire write_instrument_exists = {24'd0, write_instrument} < INSTRUMENTS;
    wire [8:0] write_target_index = axi_wdata_reg[8:0];
    wire write_target_exists = axi_wdata_reg[31] ? {23'd0, write_target_index} < SESSIONS :
        {23'd0, write_target_index} < 2 * INSTRUMENTS;

    wire [HOST_INDEX_WIDTH-1:0] desc_host_index = ({5'd0, desc_session} << TW) |
        {6'd0, desc_template};
    wire [HOST_INDEX_WIDTH-1:0] instr_host_index = {3'd0, instr_index};
    wire [HOST_INDEX_WIDTH-1:0] session_host_index = {5'd0, session_index};
    wire [HOST_INDEX_WIDTH-1:0] exposure_host_index = {2'd0, exposure_instrument, exposure_side};

    // Session kill bits as two words
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SESSIONS+63:0] session_kill_pad = {64'd0, session_kill_reg};
    wire [63:0] kill_write_low = {session_kill_pad[63:32], axi_wdata_reg};
    wire [63:0] kill_write_high = {axi_wdata_reg, session_kill_pad[31:0]};
    /* verilator lint_on UNUSEDSIGNAL */

    // Map the captured access onto a local register or a unit request
    reg decode_missing;
    reg [1:0] decode_unit;
    reg [1:0] decode_select;
    reg [HOST_INDEX_WIDTH-1:0] decode_index;
    reg [2:0] decode_word;
    reg [63:0] decode_wdata;
    reg decode_high;
    reg decode_capture;
    reg [31:0] decode_mask;

    always @* begin
        decode_missing = 1'b0;
        decode_unit = UNIT_NONE;
        decode_select = 2'd0;
        decode_index = {HOST_INDEX_WIDTH{1'b0}};
        decode_word = 3'd0;
        decode_wdata = {32'd0, axi_wdata_reg};
        decode_high = 1'b0;
        decode_capture = 1'b0;
        decode_mask = 32'hFFFF_FFFF;

        if (region_global) begin
            if (global_offset == ADDR_ADJUST_TARGET) begin
                decode_missing = axi_write_reg && !write_target_exists;
            end
            if (global_offset == ADDR_ADJUST_COMMAND && axi_write_reg) begin
                decode_unit   = UNIT_EXPOSURE;
                decode_select = adjust_used_reg ? HOST_STORE_USED : HOST_STORE_EXPOSURE;
                decode_index  = {2'd0, adjust_index_reg};
                decode_word   = HOST_STORE_ADJUST;
                decode_wdata  = adjust_delta_reg;
            end
        end

        if (region_desc) begin
            decode_missing = !desc_exists ||
                (axi_write_reg && desc_word == 2'd0 && !write_instrument_exists);
            decode_select = HOST_TABLE_DESCRIPTOR;
            decode_index = desc_host_index;
            decode_word = {1'b0, desc_word};
            if (desc_word != 2'd3) begin
                decode_unit = UNIT_TABLES;
            end
            if (desc_word == 2'd0) begin
                decode_mask = DESC_CONTROL_MASK;
            end
        end

        if (region_instr) begin
            decode_missing = !instr_exists;
            decode_unit = UNIT_TABLES;
            decode_select = HOST_TABLE_INSTRUMENT;
            decode_index = instr_host_index;
            decode_word = instr_word;
            if (instr_word == HOST_INSTR_ENABLE) begin
                decode_mask = 32'd1;
            end
            if (instr_word == INSTR_NOTIONAL_LO) begin
                decode_capture = 1'b1;
                decode_unit = axi_write_reg ? UNIT_NONE : UNIT_TABLES;
            end
            if (instr_word == INSTR_NOTIONAL_HI) begin
                decode_high  = 1'b1;
                decode_word  = HOST_INSTR_MAX_NOTIONAL;
                decode_wdata = {axi_wdata_reg, notional_low_reg};
            end
        end

        if (region_session) begin
            decode_missing = !session_exists;
            decode_index   = session_host_index;
            case (session_word)
                SESSION_CREDIT_LO: begin
                    decode_unit = axi_write_reg ? UNIT_NONE : UNIT_TABLES;
                    decode_select = HOST_TABLE_SESSION;
                    decode_word = HOST_SESSION_CREDIT;
                    decode_capture = 1'b1;
                end
                SESSION_CREDIT_HI: begin
                    decode_unit   = UNIT_TABLES;
                    decode_select = HOST_TABLE_SESSION;
                    decode_word   = HOST_SESSION_CREDIT;
                    decode_wdata  = {1'b0, axi_wdata_reg[30:0], credit_low_reg};
                    decode_high   = 1'b1;
                    decode_mask   = CREDIT_HI_MASK;
                end
                SESSION_RATE: begin
                    decode_unit   = UNIT_RATE;
                    decode_select = HOST_RATE_SESSION;
                    decode_word   = HOST_RATE_RATE;
                    decode_wdata  = {48'd0, axi_wdata_reg[15:0]};
                    decode_mask   = HALF_MASK;
                end
                SESSION_BURST: begin
                    decode_unit   = UNIT_RATE;
                    decode_select = HOST_RATE_SESSION;
                    decode_word   = HOST_RATE_BURST;
                    decode_wdata  = {48'd0, axi_wdata_reg[15:0]};
                    decode_mask   = HALF_MASK;
                end
                SESSION_TOKENS: begin
                    decode_unit   = axi_write_reg ? UNIT_NONE : UNIT_RATE;
                    decode_select = HOST_RATE_SESSION;
                    decode_word   = HOST_RATE_TOKENS;
                    decode_mask   = TOKENS_MASK;
                end
                SESSION_USED_LO: begin
                    decode_unit = axi_write_reg ? UNIT_NONE : UNIT_EXPOSURE;
                    decode_select = HOST_STORE_USED;
                    decode_word = HOST_STORE_READ;
                    decode_capture = 1'b1;
                end
                SESSION_USED_HI: begin
                    decode_unit   = axi_write_reg ? UNIT_NONE : UNIT_EXPOSURE;
                    decode_select = HOST_STORE_USED;
                    decode_word   = HOST_STORE_READ;
                    decode_high   = 1'b1;
                end
                default: begin
                    decode_unit = UNIT_NONE;
                end
            endcase
        end

        if (region_exposure) begin
            decode_missing = !exposure_exists;
            decode_unit = axi_write_reg ? UNIT_NONE : UNIT_EXPOSURE;
            decode_select = HOST_STORE_EXPOSURE;
            decode_index = exposure_host_index;
            decode_word = HOST_STORE_READ;
            decode_capture = !exposure_high;
            decode_high = exposure_high;
        end

        // Mask the unused bits of every table word on the way in
        if (!region_global && !decode_high) begin
            decode_wdata[31:0] = axi_wdata_reg & decode_mask;
        end
    end

    wire capture_hit = capture_valid_reg && capture_addr_reg == axi_addr_reg[19:2];

    // Counters
    reg counter_clear;
    wire [31:0] counter_rdata;

    coa_risk_regs_counters u_counters (
        .clk          (clk),
        .rst          (rst),
        .clear        (counter_clear),
        .verdict_valid(s_verdict_valid),
        .verdict_code (s_verdict_code),
        .result_valid (s_result_valid),
        .result_code  (s_result_code),
        .decision_drop(event_decision_drop),
        .result_drop  (event_result_drop),
        .undo         (event_undo),
        .trigger      (order_start),
        .read_slot    (axi_addr_reg[6:2]),
        .read_data    (counter_rdata)
    );

    // Read the global page
    reg [31:0] global_rdata;

    always @* begin
        global_rdata = 32'd0;
        case (global_offset)
            ADDR_ID: global_rdata = ID_VALUE;
            ADDR_BUILD: global_rdata = BUILD_VALUE;
            ADDR_CONTROL: global_rdata = {30'd0, kill_reg, enable_reg};
            ADDR_STATUS: begin
                global_rdata = {28'd0, clearing, enable_reg && settled_reg, settled_reg, draining};
            end
            ADDR_SETTLE_TIME: global_rdata = {{(32 - SETTLE_WIDTH) {1'b0}}, settle_time_reg};
            ADDR_TICK_INCREMENT: global_rdata = {16'd0, tick_increment_reg};
            ADDR_TICK_MODULUS: global_rdata = {16'd0, tick_modulus_reg};
            ADDR_EVENTS: global_rdata = {{(32 - EVENT_BITS) {1'b0}}, events_reg};
            ADDR_IRQ_ENABLE: global_rdata = {{(32 - EVENT_BITS) {1'b0}}, irq_enable_reg};
            ADDR_SESSION_KILL_LO: global_rdata = session_kill_pad[31:0];
            ADDR_SESSION_KILL_HI: global_rdata = session_kill_pad[63:32];
            ADDR_ADJUST_TARGET: global_rdata = {adjust_used_reg, 22'd0, adjust_index_reg};
            ADDR_ADJUST_DELTA_LO: global_rdata = adjust_delta_reg[31:0];
            ADDR_ADJUST_DELTA_HI: global_rdata = adjust_delta_reg[63:32];
            default: global_rdata = region_counter ? counter_rdata : 32'd0;
        endcase
    end

    // Answer of the unit that holds the request
    reg unit_done;
    reg unit_ready;
    reg [63:0] unit_rdata;

    always @* begin
        case (unit_reg)
            UNIT_TABLES: begin
                unit_done  = s_tables_done;
                unit_ready = m_tables_ready;
                unit_rdata = s_tables_rdata;
            end
            UNIT_EXPOSURE: begin
                unit_done  = s_exposure_done;
                unit_ready = m_exposure_ready;
                unit_rdata = s_exposure_rdata;
            end
            UNIT_RATE: begin
                unit_done  = s_rate_done;
                unit_ready = m_rate_ready;
                unit_rdata = s_rate_rdata;
            end
            default: begin
                unit_done  = 1'b0;
                unit_ready = 1'b0;
                unit_rdata = 64'd0;
            end
        endcase
    end

    // Configuration port
    reg local_write;

    always @* begin
        axi_state_next = axi_state_reg;
        axi_addr_next = axi_addr_reg;
        axi_wdata_next = axi_wdata_reg;
        axi_strobe_full_next = axi_strobe_full_reg;
        axi_write_next = axi_write_reg;
        awready_next = 1'b0;
        wready_next = 1'b0;
        arready_next = 1'b0;
        bvalid_next = bvalid_reg;
        bresp_next = bresp_reg;
        rvalid_next = rvalid_reg;
        rdata_next = rdata_reg;
        rresp_next = rresp_reg;
        unit_next = unit_reg;
        request_valid_next = request_valid_reg;
        request_select_next = request_select_reg;
        request_index_next = request_index_reg;
        request_word_next = request_word_reg;
        request_wdata_next = request_wdata_reg;
        answer_high_next = answer_high_reg;
        answer_capture_next = answer_capture_reg;
        answer_mask_next = answer_mask_reg;
        capture_valid_next = capture_valid_reg;
        capture_addr_next = capture_addr_reg;
        capture_data_next = capture_data_reg;
        local_write = 1'b0;

        case (axi_state_reg)
            AXI_IDLE: begin
                // Take the payload while the valids are up and raise the readies a cycle later
                if (s_axil_awvalid && s_axil_wvalid) begin
                    axi_addr_next = s_axil_awaddr;
                    axi_wdata_next = s_axil_wdata;
                    axi_strobe_full_next = &s_axil_wstrb;
                    axi_write_next = 1'b1;
                    awready_next = 1'b1;
                    wready_next = 1'b1;
                    axi_state_next = AXI_WRITE;
                end else if (s_axil_arvalid) begin
                    axi_addr_next = s_axil_araddr;
                    axi_strobe_full_next = 1'b1;
                    axi_write_next = 1'b0;
                    arready_next = 1'b1;
                    axi_state_next = AXI_READ;
                end
            end
            AXI_WRITE, AXI_READ: begin
                bresp_next = RESP_OKAY;
                rresp_next = RESP_OKAY;
                rdata_next = 32'd0;
                unit_next = decode_unit;
                request_select_next = decode_select;
                request_index_next = decode_index;
                request_word_next = decode_word;
                request_wdata_next = decode_wdata;
                answer_high_next = decode_high;
                answer_capture_next = decode_capture && !axi_write_reg;
                answer_mask_next = decode_mask;
                if (!axi_strobe_full_reg || decode_missing) begin
                    bresp_next = RESP_SLVERR;
                    rresp_next = RESP_SLVERR;
                    bvalid_next = axi_write_reg;
                    rvalid_next = !axi_write_reg;
                    axi_state_next = axi_write_reg ? AXI_WRITE_RESPONSE : AXI_READ_RESPONSE;
                end else if (!axi_write_reg && decode_high && capture_hit) begin
                    rdata_next = capture_data_reg & decode_mask;
                    capture_valid_next = 1'b0;
                    rvalid_next = 1'b1;
                    axi_state_next = AXI_READ_RESPONSE;
                end else if (decode_unit != UNIT_NONE) begin
                    request_valid_next = 1'b1;
                    axi_state_next = AXI_UNIT;
                end else if (axi_write_reg) begin
                    local_write = 1'b1;
                    bvalid_next = 1'b1;
                    axi_state_next = AXI_WRITE_RESPONSE;
                end else begin
                    rdata_next = region_global ? global_rdata : 32'd0;
                    rvalid_next = 1'b1;
                    axi_state_next = AXI_READ_RESPONSE;
                end
            end
            AXI_UNIT: begin
                if (unit_ready) begin
                    request_valid_next = 1'b0;
                end
                if (unit_done) begin
                    request_valid_next = 1'b0;
                    rdata_next = (answer_high_reg ? unit_rdata[63:32] : unit_rdata[31:0]) &
                        answer_mask_reg;
                    if (answer_capture_reg) begin
                        capture_valid_next = 1'b1;
                        capture_addr_next  = axi_addr_reg[19:2] + 18'd1;
                        capture_data_next  = unit_rdata[63:32];
                    end
                    bvalid_next = axi_write_reg;
                    rvalid_next = !axi_write_reg;
                    axi_state_next = axi_write_reg ? AXI_WRITE_RESPONSE : AXI_READ_RESPONSE;
                end
            end
            AXI_WRITE_RESPONSE: begin
                if (s_axil_bready) begin
                    bvalid_next = 1'b0;
                    axi_state_next = AXI_IDLE;
                end
            end
            AXI_READ_RESPONSE: begin
                if (s_axil_rready) begin
                    rvalid_next = 1'b0;
                    axi_state_next = AXI_IDLE;
                end
            end
            default: begin
                axi_state_next = AXI_IDLE;
            end
        endcase
    end

    // Local register writes in the write handshake cycle
    wire global_write = local_write && region_global;
    wire write_control = global_write && global_offset == ADDR_CONTROL;
    wire write_events = global_write && global_offset == ADDR_EVENTS;

    always @* begin
        counter_clear = global_write && global_offset == ADDR_COUNTER_CLEAR && axi_wdata_reg[0];
    end

    // Count quiet cycles after the drain and the store clear
    wire trigger_handshake = s_trig_valid && s_trig_ready;
    wire settle_ready = !draining && !clearing;
    wire quiet = settle_ready && !trigger_handshake;
    wire [SETTLE_WIDTH:0] quiet_count_step = {1'b0, quiet_count_reg} + {{SETTLE_WIDTH{1'b0}}, 1'b1};
    wire quiet_reaches = quiet_count_step >= {1'b0, settle_time_reg};
    wire settled_next = settled_reg ||
        (settle_ready && (quiet ? quiet_reaches : settle_time_reg == {SETTLE_WIDTH{1'b0}}));

    // Collect the events of this cycle
    wire reject = s_verdict_valid && s_verdict_code >= VERDICT_DISABLED &&
        s_verdict_code <= VERDICT_CREDIT;
    reg [EVENT_BITS-1:0] event_pulses;

    always @* begin
        event_pulses = {EVENT_BITS{1'b0}};
        event_pulses[EVENT_RESULT_DROP] = event_result_drop;
        event_pulses[EVENT_DECISION_DROP] = event_decision_drop;
        event_pulses[EVENT_MISMATCH] = event_mismatch;
        event_pulses[EVENT_REJECT] = reject;
        event_pulses[EVENT_ENGINE_RESET] = event_engine_reset;
    end

    wire [EVENT_BITS-1:0] events_clear = write_events ? axi_wdata_reg[EVENT_BITS-1:0] :
        {EVENT_BITS{1'b0}};

    // Control registers with reset
    always @(posedge clk) begin
        axi_state_reg <= axi_state_next;
        awready_reg <= awready_next;
        wready_reg <= wready_next;
        arready_reg <= arready_next;
        bvalid_reg <= bvalid_next;
        rvalid_reg <= rvalid_next;
        request_valid_reg <= request_valid_next;
        unit_reg <= unit_next;
        capture_valid_reg <= capture_valid_next;
        settled_reg <= settled_next;
        events_reg <= (events_reg & ~events_clear) | event_pulses;
        irq_reg <= |(events_reg & irq_enable_reg);

        if (quiet && !(&quiet_count_reg)) begin
            quiet_count_reg <= quiet_count_step[SETTLE_WIDTH-1:0];
        end else if (!quiet) begin
            quiet_count_reg <= {SETTLE_WIDTH{1'b0}};
        end

        if (write_control) begin
            enable_reg <= axi_wdata_reg[0];
            kill_reg   <= axi_wdata_reg[1];
        end
        if (global_write && global_offset == ADDR_SETTLE_TIME) begin
            settle_time_reg <= axi_wdata_reg[SETTLE_WIDTH-1:0];
        end
        if (global_write && global_offset == ADDR_TICK_INCREMENT) begin
            tick_increment_reg <= axi_wdata_reg[15:0];
        end
        if (global_write && global_offset == ADDR_TICK_MODULUS) begin
            tick_modulus_reg <= axi_wdata_reg[15:0];
        end
        if (global_write && global_offset == ADDR_IRQ_ENABLE) begin
            irq_enable_reg <= axi_wdata_reg[EVENT_BITS-1:0];
        end
        if (global_write && global_offset == ADDR_SESSION_KILL_LO) begin
            session_kill_reg <= kill_write_low[SESSIONS-1:0];
        end
        if (global_write && global_offset == ADDR_SESSION_KILL_HI) begin
            session_kill_reg <= kill_write_high[SESSIONS-1:0];
        end
        if (global_write && global_offset == ADDR_ADJUST_TARGET) begin
            adjust_used_reg  <= axi_wdata_reg[31];
            adjust_index_reg <= axi_wdata_reg[8:0];
        end
        if (global_write && global_offset == ADDR_ADJUST_DELTA_LO) begin
            adjust_delta_reg[31:0] <= axi_wdata_reg;
        end
        if (global_write && global_offset == ADDR_ADJUST_DELTA_HI) begin
            adjust_delta_reg[63:32] <= axi_wdata_reg;
        end
        if (local_write && region_instr && instr_word == INSTR_NOTIONAL_LO) begin
            notional_low_reg <= axi_wdata_reg;
        end
        if (local_write && region_session && session_word == SESSION_CREDIT_LO) begin
            credit_low_reg <= axi_wdata_reg;
        end

        if (rst) begin
            axi_state_reg <= AXI_IDLE;
            awready_reg <= 1'b0;
            wready_reg <= 1'b0;
            arready_reg <= 1'b0;
            bvalid_reg <= 1'b0;
            rvalid_reg <= 1'b0;
            request_valid_reg <= 1'b0;
            unit_reg <= UNIT_NONE;
            capture_valid_reg <= 1'b0;
            settled_reg <= 1'b0;
            quiet_count_reg <= {SETTLE_WIDTH{1'b0}};
            events_reg <= {EVENT_BITS{1'b0}};
            irq_reg <= 1'b0;
            enable_reg <= 1'b0;
            kill_reg <= 1'b0;
            settle_time_reg <= SETTLE_TIME_RESET;
            tick_increment_reg <= TICK_INCREMENT_RESET;
            tick_modulus_reg <= TICK_MODULUS_RESET;
            irq_enable_reg <= {EVENT_BITS{1'b0}};
            session_kill_reg <= {SESSIONS{1'b0}};
            adjust_used_reg <= 1'b0;
            adjust_index_reg <= 9'd0;
            adjust_delta_reg <= 64'd0;
            notional_low_reg <= 32'd0;
            credit_low_reg <= 32'd0;
        end
    end

    // Datapath registers
    always @(posedge clk) begin
        axi_addr_reg <= axi_addr_next;
        axi_wdata_reg <= axi_wdata_next;
        axi_strobe_full_reg <= axi_strobe_full_next;
        axi_write_reg <= axi_write_next;
        bresp_reg <= bresp_next;
        rdata_reg <= rdata_next;
        rresp_reg <= rresp_next;
        request_select_reg <= request_select_next;
        request_index_reg <= request_index_next;
        request_word_reg <= request_word_next;
        request_wdata_reg <= request_wdata_next;
        answer_high_reg <= answer_high_next;
        answer_capture_reg <= answer_capture_next;
        answer_mask_reg <= answer_mask_next;
        capture_addr_reg <= capture_addr_next;
        capture_data_reg <= capture_data_next;

        // Reset the registers that drive outputs, to avoid X after reset
        if (rst) begin
            axi_addr_reg <= 20'd0;
            axi_write_reg <= 1'b0;
            bresp_reg <= RESP_OKAY;
            rdata_reg <= 32'd0;
            rresp_reg <= RESP_OKAY;
        end
    end

    // Hold every ready low in a reset cycle, before the ready registers clear
    assign s_axil_awready = awready_reg && !rst;
    assign s_axil_wready = wready_reg && !rst;
    assign s_axil_bresp = bresp_reg;
    assign s_axil_bvalid = bvalid_reg;
    assign s_axil_arready = arready_reg && !rst;
    assign s_axil_rdata = rdata_reg;
    assign s_axil_rresp = rresp_reg;
    assign s_axil_rvalid = rvalid_reg;

    assign cfg_enabled = enable_reg && settled_reg;
    assign cfg_kill = kill_reg;
    assign cfg_session_kill = session_kill_reg;
    assign cfg_tick_increment = tick_increment_reg;
    assign cfg_tick_modulus = tick_modulus_reg;

    // One request payload serves the three units
    assign m_tables_valid = request_valid_reg && unit_reg == UNIT_TABLES;
    assign m_tables_write = axi_write_reg;
    assign m_tables_select = request_select_reg;
    assign m_tables_index = request_index_reg;
    assign m_tables_word = request_word_reg;
    assign m_tables_wdata = request_wdata_reg;

    assign m_exposure_valid = request_valid_reg && unit_reg == UNIT_EXPOSURE;
    assign m_exposure_write = axi_write_reg;
    assign m_exposure_select = request_select_reg;
    assign m_exposure_index = request_index_reg;
    assign m_exposure_word = request_word_reg;
    assign m_exposure_wdata = request_wdata_reg;

    assign m_rate_valid = request_valid_reg && unit_reg == UNIT_RATE;
    assign m_rate_write = axi_write_reg;
    assign m_rate_select = request_select_reg;
    assign m_rate_index = request_index_reg;
    assign m_rate_word = request_word_reg;
    assign m_rate_wdata = request_wdata_reg;

    assign irq = irq_reg;

endmodule

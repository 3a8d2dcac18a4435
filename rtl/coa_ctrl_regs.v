// Coari-TOE control registers

`include "coa_widths.vh"

module coa_ctrl_regs #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5,
    parameter RING_WIDTH     = 13
) (
    input wire clk,
    input wire rst,

    // Configuration port
    input  wire [20:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [20:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // Global configuration
    output wire [47:0] cfg_local_mac,
    output wire [31:0] cfg_local_ip,
    output wire [10:0] cfg_bg_cap,
    output wire [15:0] cfg_tick_increment,
    output wire [15:0] cfg_tick_modulus,
    output wire [19:0] cfg_rto_min,
    output wire [19:0] cfg_rto_max,
    output wire [19:0] cfg_rto_initial,
    output wire [ 7:0] cfg_retry_limit,
    output wire [15:0] cfg_delack_time,
    output wire [31:0] cfg_keepalive_idle,
    output wire [31:0] cfg_keepalive_interval,
    output wire [ 7:0] cfg_keepalive_count,
    output wire [31:0] cfg_time_wait,
    input  wire [31:0] time_now,
    output wire [ 5:0] error_enable,
    output wire [ 4:0] event_enable,

    // Open parameters
    output wire [47:0] open_remote_mac,
    output wire [31:0] open_remote_ip,
    output wire [15:0] open_remote_port,
    output wire [15:0] open_local_port,
    output wire [10:0] open_mss,
    output wire [29:0] open_window,
    output wire [ 3:0] open_scale,
    output wire [31:0] open_isn,

    // Commands
    output wire       command_start,
    output wire [3:0] command_code,
    output wire [5:0] command_session,
    input  wire       busy,
    input  wire [3:0] command_result,

    // Session status through the table port
    output wire                        status_request,
    output wire [   SESSION_WIDTH-1:0] status_session,
    input  wire                        status_take,
    input  wire [                 3:0] present_state,
    input  wire                        present_closing,
    input  wire [`COA_ENTRY_WIDTH-1:0] st_rd_entry,

    // Counters, error status and session events
    output wire        counter_valid,
    output wire        counter_write,
    output wire [20:2] counter_addr,
    output wire [ 5:0] counter_wdata,
    input  wire        counter_done,
    input  wire [31:0] counter_rdata,

    // Template store host access
    output wire                                    tpl_valid,
    input  wire                                    tpl_ready,
    output wire                                    tpl_write,
    output wire                                    tpl_desc,
    output wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] tpl_addr,
    output wire [                            31:0] tpl_wdata,
    input  wire                                    tpl_rsp_valid,
    input  wire [                            31:0] tpl_rsp_data,
    input  wire                                    tpl_rsp_error,

    // Ring host access
    output wire                                ring_valid,
    input  wire                                ring_ready,
    output wire [SESSION_WIDTH+RING_WIDTH-3:0] ring_addr,
    input  wire                                ring_rsp_valid,
    input  wire [                        31:0] ring_rsp_data
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam TW = TEMPLATE_WIDTH;
    localparam SESSIONS = 1 << SW;
    localparam TEMPLATES = 1 << TW;
    localparam RING_WORDS = 1 << (RING_WIDTH - 2);

    // Register addresses in the global page
    localparam [8:0] ADDR_ID = 9'h000;
    localparam [8:0] ADDR_BUILD = 9'h004;
    localparam [8:0] ADDR_LOCAL_MAC_LO = 9'h010;
    localparam [8:0] ADDR_LOCAL_MAC_HI = 9'h014;
    localparam [8:0] ADDR_LOCAL_IP = 9'h018;
    localparam [8:0] ADDR_BG_CAP = 9'h020;
    localparam [8:0] ADDR_TICK_INCREMENT = 9'h024;
    localparam [8:0] ADDR_TICK_MODULUS = 9'h028;
    localparam [8:0] ADDR_RTO_MIN = 9'h02C;
    localparam [8:0] ADDR_RTO_MAX = 9'h030;
    localparam [8:0] ADDR_RTO_INITIAL = 9'h034;
    localparam [8:0] ADDR_RETRY_LIMIT = 9'h038;
    localparam [8:0] ADDR_DELACK_TIME = 9'h03C;
    localparam [8:0] ADDR_KEEPALIVE_IDLE = 9'h040;
    localparam [8:0] ADDR_KEEPALIVE_INTERVAL = 9'h044;
    localparam [8:0] ADDR_KEEPALIVE_COUNT = 9'h048;
    localparam [8:0] ADDR_TIME_WAIT_TIME = 9'h04C;
    localparam [8:0] ADDR_TIME_NOW = 9'h050;
    localparam [8:0] ADDR_ERROR_STATUS = 9'h080;
    localparam [8:0] ADDR_ERROR_ENABLE = 9'h084;
    localparam [8:0] ADDR_EVENT_ENABLE = 9'h088;
    localparam [8:0] ADDR_IRQ_STATUS = 9'h08C;
    localparam [8:0] ADDR_EVENT_SESSIONS_LO = 9'h090;
    localparam [8:0] ADDR_EVENT_SESSIONS_HI = 9'h094;
    localparam [8:0] ADDR_FIELD_DROPS = 9'h0C0;
    localparam [8:0] ADDR_DROP_COUNT_LAST = 9'h0F4;
    localparam [8:0] ADDR_OPEN_REMOTE_MAC_LO = 9'h100;
    localparam [8:0] ADDR_OPEN_REMOTE_MAC_HI = 9'h104;
    localparam [8:0] ADDR_OPEN_REMOTE_IP = 9'h108;
    localparam [8:0] ADDR_OPEN_PORTS = 9'h10C;
    localparam [8:0] ADDR_OPEN_MSS = 9'h110;
    localparam [8:0] ADDR_OPEN_RCV_WINDOW = 9'h114;
    localparam [8:0] ADDR_OPEN_RCV_SCALE = 9'h118;
    localparam [8:0] ADDR_OPEN_ISN = 9'h11C;
    localparam [8:0] ADDR_COMMAND = 9'h140;
    localparam [8:0] ADDR_COMMAND_STATUS = 9'h144;

    // Session status window offsets
    localparam [3:0] STATUS_STATE = 4'd0;
    localparam [3:0] STATUS_SND_UNA = 4'd1;
    localparam [3:0] STATUS_SND_NXT = 4'd2;
    localparam [3:0] STATUS_SND_WND = 4'd3;
    localparam [3:0] STATUS_RCV_NXT = 4'd4;
    localparam [3:0] STATUS_PEER = 4'd5;
    localparam [3:0] STATUS_CREDIT = 4'd6;
    localparam [3:0] STATUS_EVENTS = 4'd7;
    localparam [3:0] STATUS_LAST_ERROR = 4'd8;

    localparam [31:0] ID_VALUE = 32'h434F4131;
    localparam [10:0] BG_CAP_MIN = 11'd64;
    localparam [10:0] BG_CAP_MAX = 11'd1518;
    localparam [19:0] RTO_LIMIT_MIN = 20'd50;
    localparam [19:0] RTO_LIMIT_MAX = 20'd1000000;

    // Timer register reset values
    localparam [15:0] TICK_INCREMENT_RESET = 16'd64;
    localparam [15:0] TICK_MODULUS_RESET = 16'd20625;
    localparam [19:0] RTO_MIN_RESET = 20'd1000;
    localparam [19:0] RTO_MAX_RESET = 20'd1000000;
    localparam [19:0] RTO_INITIAL_RESET = 20'd1000000;
    localparam [7:0] RETRY_LIMIT_RESET = 8'd8;
    localparam [15:0] DELACK_TIME_RESET = 16'd200;
    localparam [31:0] KEEPALIVE_INTERVAL_RESET = 32'd1000000;
    localparam [7:0] KEEPALIVE_COUNT_RESET = 8'd5;
    localparam [31:0] TIME_WAIT_RESET = 32'd1000000;

    localparam [1:0] RESP_OKAY = 2'b00;
    localparam [1:0] RESP_SLVERR = 2'b10;

    // Configuration port states
    localparam [3:0] AXI_IDLE = 4'd0;
    localparam [3:0] AXI_WRITE = 4'd1;
    localparam [3:0] AXI_READ = 4'd2;
    localparam [3:0] AXI_EXECUTE = 4'd3;
    localparam [3:0] AXI_TPL_REQUEST = 4'd4;
    localparam [3:0] AXI_TPL_WAIT = 4'd5;
    localparam [3:0] AXI_RING_REQUEST = 4'd6;
    localparam [3:0] AXI_RING_WAIT = 4'd7;
    localparam [3:0] AXI_STATUS_REQUEST = 4'd8;
    localparam [3:0] AXI_STATUS_FIELD = 4'd9;
    localparam [3:0] AXI_STATUS_DATA = 4'd10;
    localparam [3:0] AXI_WRITE_RESPONSE = 4'd11;
    localparam [3:0] AXI_READ_RESPONSE = 4'd12;
    localparam [3:0] AXI_COUNTER_WAIT = 4'd13;

    // Configuration registers
    reg [47:0] local_mac_reg;
    reg [31:0] local_ip_reg;
    reg [10:0] bg_cap_reg;
    reg [15:0] tick_increment_reg;
    reg [15:0] tick_modulus_reg;
    reg [19:0] rto_min_reg;
    reg [19:0] rto_max_reg;
    reg [19:0] rto_initial_reg;
    reg [7:0] retry_limit_reg;
    reg [15:0] delack_time_reg;
    reg [31:0] keepalive_idle_reg;
    reg [31:0] keepalive_interval_reg;
    reg [7:0] keepalive_count_reg;
    reg [31:0] time_wait_reg;
    reg [5:0] error_enable_reg;
    reg [4:0] event_enable_reg;
    reg [47:0] open_remote_mac_reg;
    reg [31:0] open_remote_ip_reg;
    reg [15:0] open_remote_port_reg;
    reg [15:0] open_local_port_reg;
    reg [10:0] open_mss_reg;
    reg [29:0] open_window_reg;
    reg [3:0] open_scale_reg;
    reg [31:0] open_isn_reg;

    // Configuration port
    reg [3:0] axi_state_reg;
    reg [3:0] axi_state_next;
    reg [20:0] axi_addr_reg;
    reg [20:0] axi_addr_next;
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
    reg [31:0] rdata_reg;
    reg [31:0] rdata_next;
    reg rvalid_next;
    reg [1:0] rresp_reg;
    reg [1:0] rresp_next;
    reg tpl_valid_reg;
    reg tpl_valid_next;
    reg ring_valid_reg;
    reg ring_valid_next;
    reg counter_valid_reg;
    reg counter_valid_next;
    reg [31:0] status_field_reg;
    reg [31:0] status_una_reg;
    reg config_write;
    reg command_write;

    // Decode the captured address
    wire [8:0] global_offset = {axi_addr_reg[8:2], 2'b00};
    wire region_global = axi_addr_reg[20:9] == 12'd0;
    wire region_status = axi_addr_reg[20:12] == 9'h010;
    wire region_desc = axi_addr_reg[20:14] == 7'h10;
    wire region_template = axi_addr_reg[20:19] == 2'b10;
    wire region_ring = axi_addr_reg[20:19] == 2'b11;
    wire region_counter = axi_addr_reg[20:12] == 9'h020;
    wire [5:0] status_index = axi_addr_reg[11:6];
    wire [3:0] status_offset = axi_addr_reg[5:2];
    wire [5:0] desc_session = axi_addr_reg[13:8];
    wire [4:0] desc_template = axi_addr_reg[7:3];
    wire desc_status = axi_addr_reg[2];
    wire [5:0] window_session = axi_addr_reg[18:13];
    wire [4:0] template_index = axi_addr_reg[12:8];
    wire [5:0] template_word = axi_addr_reg[7:2];
    wire [10:0] ring_word = axi_addr_reg[12:2];

    wire status_exists = {26'd0, status_index} < SESSIONS;
    wire desc_exists = {26'd0, desc_session} < SESSIONS && {27'd0, desc_template} < TEMPLATES;
    wire window_exists = {26'd0, window_session} < SESSIONS;
    wire template_exists = window_exists && {27'd0, template_index} < TEMPLATES;
    wire ring_in_range = {21'd0, ring_word} < RING_WORDS;

    wire missing_index = ((region_status || region_counter) && !status_exists) ||
        (region_desc && !desc_exists) ||
        (region_template && !template_exists) ||
        (region_ring && !window_exists);

    // Addresses that the counters answer
    wire global_counter_owned = global_offset == ADDR_ERROR_STATUS ||
        global_offset == ADDR_IRQ_STATUS || global_offset == ADDR_EVENT_SESSIONS_LO ||
        global_offset == ADDR_EVENT_SESSIONS_HI ||
        (global_offset >= ADDR_FIELD_DROPS && global_offset <= ADDR_DROP_COUNT_LAST);
    wire counter_owned = (region_global && global_counter_owned) || region_counter ||
        (region_status && (status_offset == STATUS_EVENTS || status_offset == STATUS_LAST_ERROR));
    wire status_from_table = region_status && status_offset <= STATUS_CREDIT;

    // Global page read data
    reg [31:0] global_rdata;

    always @* begin
        case (global_offset)
            ADDR_ID: global_rdata = ID_VALUE;
            ADDR_BUILD: global_rdata = {8'd0, RING_WIDTH[7:0], TEMPLATES[7:0], SESSIONS[7:0]};
            ADDR_LOCAL_MAC_LO: global_rdata = local_mac_reg[31:0];
            ADDR_LOCAL_MAC_HI: global_rdata = {16'd0, local_mac_reg[47:32]};
            ADDR_LOCAL_IP: global_rdata = local_ip_reg;
            ADDR_BG_CAP: global_rdata = {21'd0, bg_cap_reg};
            ADDR_TICK_INCREMENT: global_rdata = {16'd0, tick_increment_reg};
            ADDR_TICK_MODULUS: global_rdata = {16'd0, tick_modulus_reg};
            ADDR_RTO_MIN: global_rdata = {12'd0, rto_min_reg};
            ADDR_RTO_MAX: global_rdata = {12'd0, rto_max_reg};
            ADDR_RTO_INITIAL: global_rdata = {12'd0, rto_initial_reg};
            ADDR_RETRY_LIMIT: global_rdata = {24'd0, retry_limit_reg};
            ADDR_DELACK_TIME: global_rdata = {16'd0, delack_time_reg};
            ADDR_KEEPALIVE_IDLE: global_rdata = keepalive_idle_reg;
            ADDR_KEEPALIVE_INTERVAL: global_rdata = keepalive_interval_reg;
            ADDR_KEEPALIVE_COUNT: global_rdata = {24'd0, keepalive_count_reg};
            ADDR_TIME_WAIT_TIME: global_rdata = time_wait_reg;
            ADDR_TIME_NOW: global_rdata = time_now;
            ADDR_ERROR_ENABLE: global_rdata = {26'd0, error_enable_reg};
            ADDR_EVENT_ENABLE: global_rdata = {27'd0, event_enable_reg};
            ADDR_OPEN_REMOTE_MAC_LO: global_rdata = open_remote_mac_reg[31:0];
            ADDR_OPEN_REMOTE_MAC_HI: global_rdata = {16'd0, open_remote_mac_reg[47:32]};
            ADDR_OPEN_REMOTE_IP: global_rdata = open_remote_ip_reg;
            ADDR_OPEN_PORTS: global_rdata = {open_remote_port_reg, open_local_port_reg};
            ADDR_OPEN_MSS: global_rdata = {21'd0, open_mss_reg};
            ADDR_OPEN_RCV_WINDOW: global_rdata = {2'd0, open_window_reg};
            ADDR_OPEN_RCV_SCALE: global_rdata = {28'd0, open_scale_reg};
            ADDR_OPEN_ISN: global_rdata = open_isn_reg;
            ADDR_COMMAND_STATUS: global_rdata = {20'd0, command_result, 7'd0, busy};
            default: global_rdata = 32'd0;
        endcase
    end

    // Configuration port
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
        tpl_valid_next = tpl_valid_reg;
        ring_valid_next = ring_valid_reg;
        counter_valid_next = counter_valid_reg;
        config_write = 1'b0;
        command_write = 1'b0;

        case (axi_state_reg)
            AXI_IDLE: begin
                // Raise ready one cycle after valid, so ready is registered
                if (s_axil_awvalid && s_axil_wvalid) begin
                    awready_next = 1'b1;
                    wready_next = 1'b1;
                    axi_state_next = AXI_WRITE;
                end else if (s_axil_arvalid) begin
                    arready_next   = 1'b1;
                    axi_state_next = AXI_READ;
                end
            end
            AXI_WRITE: begin
                axi_addr_next = s_axil_awaddr;
                axi_wdata_next = s_axil_wdata;
                axi_strobe_full_next = &s_axil_wstrb;
                axi_write_next = 1'b1;
                axi_state_next = AXI_EXECUTE;
            end
            AXI_READ: begin
                axi_addr_next = s_axil_araddr;
                axi_strobe_full_next = 1'b1;
                axi_write_next = 1'b0;
                axi_state_next = AXI_EXECUTE;
            end
            AXI_EXECUTE: begin
                bresp_next = RESP_OKAY;
                rresp_next = RESP_OKAY;
                rdata_next = 32'd0;
                if (axi_write_reg) begin
                    if (!axi_strobe_full_reg || missing_index) begin
                        bresp_next = RESP_SLVERR;
                        bvalid_next = 1'b1;
                        axi_state_next = AXI_WRITE_RESPONSE;
                    end else if (region_global && global_offset == ADDR_COMMAND) begin
                        // Hold the command until the previous one is done
                        if (!busy) begin
                            command_write = 1'b1;
                            bvalid_next = 1'b1;
                            axi_state_next = AXI_WRITE_RESPONSE;
                        end
                    end else if (counter_owned) begin
                        counter_valid_next = 1'b1;
                        axi_state_next = AXI_COUNTER_WAIT;
                    end else if ((region_desc && !desc_status) || region_template) begin
                        tpl_valid_next = 1'b1;
                        axi_state_next = AXI_TPL_REQUEST;
                    end else begin
                        config_write = region_global;
                        bvalid_next = 1'b1;
                        axi_state_next = AXI_WRITE_RESPONSE;
                    end
                end else begin
                    if (missing_index) begin
                        rresp_next = RESP_SLVERR;
                        rvalid_next = 1'b1;
                        axi_state_next = AXI_READ_RESPONSE;
                    end else if (counter_owned) begin
                        counter_valid_next = 1'b1;
                        axi_state_next = AXI_COUNTER_WAIT;
                    end else if (status_from_table) begin
                        axi_state_next = AXI_STATUS_REQUEST;
                    end else if (region_desc || region_template) begin
                        tpl_valid_next = 1'b1;
                        axi_state_next = AXI_TPL_REQUEST;
                    end else if (region_ring && ring_in_range) begin
                        ring_valid_next = 1'b1;
                        axi_state_next  = AXI_RING_REQUEST;
                    end else begin
                        rdata_next = region_global ? global_rdata : 32'd0;
                        rvalid_next = 1'b1;
                        axi_state_next = AXI_READ_RESPONSE;
                    end
                end
            end
            AXI_COUNTER_WAIT: begin
                if (counter_done) begin
                    counter_valid_next = 1'b0;
                    rdata_next = counter_rdata;
                    bvalid_next = axi_write_reg;
                    rvalid_next = !axi_write_reg;
                    axi_state_next = axi_write_reg ? AXI_WRITE_RESPONSE : AXI_READ_RESPONSE;
                end
            end
            AXI_TPL_REQUEST: begin
                if (tpl_ready) begin
                    tpl_valid_next = 1'b0;
                    axi_state_next = AXI_TPL_WAIT;
                end
            end
            AXI_TPL_WAIT: begin
                if (tpl_rsp_valid) begin
                    bresp_next = tpl_rsp_error ? RESP_SLVERR : RESP_OKAY;
                    rresp_next = tpl_rsp_error ? RESP_SLVERR : RESP_OKAY;
                    rdata_next = tpl_rsp_data;
                    bvalid_next = axi_write_reg;
                    rvalid_next = !axi_write_reg;
                    axi_state_next = axi_write_reg ? AXI_WRITE_RESPONSE : AXI_READ_RESPONSE;
                end
            end
            AXI_RING_REQUEST: begin
                if (ring_ready) begin
                    ring_valid_next = 1'b0;
                    axi_state_next  = AXI_RING_WAIT;
                end
            end
            AXI_RING_WAIT: begin
                if (ring_rsp_valid) begin
                    rdata_next = ring_rsp_data;
                    rvalid_next = 1'b1;
                    axi_state_next = AXI_READ_RESPONSE;
                end
            end
            AXI_STATUS_REQUEST: begin
                if (status_take) begin
                    axi_state_next = AXI_STATUS_FIELD;
                end
            end
            AXI_STATUS_FIELD: begin
                axi_state_next = AXI_STATUS_DATA;
            end
            AXI_STATUS_DATA: begin
                if (status_offset == STATUS_SND_WND) begin
                    rdata_next = status_field_reg - status_una_reg;
                end else begin
                    rdata_next = status_field_reg;
                end
                rvalid_next = 1'b1;
                axi_state_next = AXI_READ_RESPONSE;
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

    // Select a status field from the table entry
    reg [31:0] status_field;

    always @* begin
        case (status_offset)
            STATUS_STATE: status_field = {27'd0, present_closing, present_state};
            STATUS_SND_UNA: status_field = st_rd_entry[ENTRY_SND_UNA+:32];
            STATUS_SND_NXT: status_field = st_rd_entry[ENTRY_SND_NXT+:32];
            STATUS_SND_WND: status_field = st_rd_entry[ENTRY_RE+:32];
            STATUS_RCV_NXT: status_field = st_rd_entry[ENTRY_RCV_NXT+:32];
            STATUS_PEER: begin
                status_field = {
                    11'd0,
                    st_rd_entry[ENTRY_WS_OK],
                    st_rd_entry[ENTRY_PEER_SCALE+:ENTRY_SCALE_W],
                    5'd0,
                    st_rd_entry[ENTRY_EFF_MSS+:ENTRY_MSS_W]
                };
            end
            STATUS_CREDIT: status_field = {18'd0, st_rd_entry[ENTRY_CREDIT+:ENTRY_CREDIT_W]};
            default: status_field = 32'd0;
        endcase
    end

    // Control registers with reset
    always @(posedge clk) begin
        axi_state_reg <= axi_state_next;
        awready_reg <= awready_next;
        wready_reg <= wready_next;
        arready_reg <= arready_next;
        bvalid_reg <= bvalid_next;
        rvalid_reg <= rvalid_next;
        tpl_valid_reg <= tpl_valid_next;
        ring_valid_reg <= ring_valid_next;
        counter_valid_reg <= counter_valid_next;

        if (rst) begin
            axi_state_reg <= AXI_IDLE;
            awready_reg <= 1'b0;
            wready_reg <= 1'b0;
            arready_reg <= 1'b0;
            bvalid_reg <= 1'b0;
            rvalid_reg <= 1'b0;
            tpl_valid_reg <= 1'b0;
            ring_valid_reg <= 1'b0;
            counter_valid_reg <= 1'b0;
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

        // Capture the status fields
        if (axi_state_reg == AXI_STATUS_FIELD) begin
            status_field_reg <= status_field;
            status_una_reg   <= st_rd_entry[ENTRY_SND_UNA+:32];
        end

        // Reset the registers behind control outputs, so they leave reset known
        if (rst) begin
            axi_addr_reg <= 21'd0;
            axi_write_reg <= 1'b0;
            bresp_reg <= RESP_OKAY;
            rdata_reg <= 32'd0;
            rresp_reg <= RESP_OKAY;
        end
    end

    // Clamp a written RTO to its limits
    wire [19:0] rto_written = axi_wdata_reg[19:0] < RTO_LIMIT_MIN ? RTO_LIMIT_MIN :
        axi_wdata_reg[19:0] > RTO_LIMIT_MAX ? RTO_LIMIT_MAX : axi_wdata_reg[19:0];

    // Configuration registers
    always @(posedge clk) begin
        if (config_write) begin
            case (global_offset)
                ADDR_LOCAL_MAC_LO: local_mac_reg[31:0] <= axi_wdata_reg;
                ADDR_LOCAL_MAC_HI: local_mac_reg[47:32] <= axi_wdata_reg[15:0];
                ADDR_LOCAL_IP: local_ip_reg <= axi_wdata_reg;
                ADDR_BG_CAP: begin
                    if (axi_wdata_reg[10:0] < BG_CAP_MIN) begin
                        bg_cap_reg <= BG_CAP_MIN;
                    end else if (axi_wdata_reg[10:0] > BG_CAP_MAX) begin
                        bg_cap_reg <= BG_CAP_MAX;
                    end else begin
                        bg_cap_reg <= axi_wdata_reg[10:0];
                    end
                end
                ADDR_TICK_INCREMENT: tick_increment_reg <= axi_wdata_reg[15:0];
                ADDR_TICK_MODULUS: tick_modulus_reg <= axi_wdata_reg[15:0];
                ADDR_RTO_MIN: rto_min_reg <= rto_written;
                ADDR_RTO_MAX: rto_max_reg <= rto_written;
                ADDR_RTO_INITIAL: rto_initial_reg <= rto_written;
                ADDR_RETRY_LIMIT: retry_limit_reg <= axi_wdata_reg[7:0];
                ADDR_DELACK_TIME: delack_time_reg <= axi_wdata_reg[15:0];
                ADDR_KEEPALIVE_IDLE: keepalive_idle_reg <= axi_wdata_reg;
                ADDR_KEEPALIVE_INTERVAL: keepalive_interval_reg <= axi_wdata_reg;
                ADDR_KEEPALIVE_COUNT: keepalive_count_reg <= axi_wdata_reg[7:0];
                ADDR_TIME_WAIT_TIME: time_wait_reg <= axi_wdata_reg;
                ADDR_ERROR_ENABLE: error_enable_reg <= axi_wdata_reg[5:0];
                ADDR_EVENT_ENABLE: event_enable_reg <= axi_wdata_reg[4:0];
                ADDR_OPEN_REMOTE_MAC_LO: open_remote_mac_reg[31:0] <= axi_wdata_reg;
                ADDR_OPEN_REMOTE_MAC_HI: open_remote_mac_reg[47:32] <= axi_wdata_reg[15:0];
                ADDR_OPEN_REMOTE_IP: open_remote_ip_reg <= axi_wdata_reg;
                ADDR_OPEN_PORTS: begin
                    open_remote_port_reg <= axi_wdata_reg[31:16];
                    open_local_port_reg  <= axi_wdata_reg[15:0];
                end
                ADDR_OPEN_MSS: open_mss_reg <= axi_wdata_reg[10:0];
                ADDR_OPEN_RCV_WINDOW: open_window_reg <= axi_wdata_reg[29:0];
                ADDR_OPEN_RCV_SCALE: open_scale_reg <= axi_wdata_reg[3:0];
                ADDR_OPEN_ISN: open_isn_reg <= axi_wdata_reg;
                default: begin
                end
            endcase
        end

        if (rst) begin
            local_mac_reg <= 48'd0;
            local_ip_reg <= 32'd0;
            bg_cap_reg <= BG_CAP_MAX;
            tick_increment_reg <= TICK_INCREMENT_RESET;
            tick_modulus_reg <= TICK_MODULUS_RESET;
            rto_min_reg <= RTO_MIN_RESET;
            rto_max_reg <= RTO_MAX_RESET;
            rto_initial_reg <= RTO_INITIAL_RESET;
            retry_limit_reg <= RETRY_LIMIT_RESET;
            delack_time_reg <= DELACK_TIME_RESET;
            keepalive_idle_reg <= 32'd0;
            keepalive_interval_reg <= KEEPALIVE_INTERVAL_RESET;
            keepalive_count_reg <= KEEPALIVE_COUNT_RESET;
            time_wait_reg <= TIME_WAIT_RESET;
            error_enable_reg <= 6'd0;
            event_enable_reg <= 5'd0;
            open_remote_mac_reg <= 48'd0;
            open_remote_ip_reg <= 32'd0;
            open_remote_port_reg <= 16'd0;
            open_local_port_reg <= 16'd0;
            open_mss_reg <= 11'd0;
            open_window_reg <= 30'd0;
            open_scale_reg <= 4'd0;
            open_isn_reg <= 32'd0;
        end
    end

    // Configuration port outputs
    // Hold every ready low in a reset cycle, before the ready registers clear
    assign s_axil_awready = awready_reg && !rst;
    assign s_axil_wready = wready_reg && !rst;
    assign s_axil_bresp = bresp_reg;
    assign s_axil_bvalid = bvalid_reg;
    assign s_axil_arready = arready_reg && !rst;
    assign s_axil_rdata = rdata_reg;
    assign s_axil_rresp = rresp_reg;
    assign s_axil_rvalid = rvalid_reg;

    assign cfg_local_mac = local_mac_reg;
    assign cfg_local_ip = local_ip_reg;
    assign cfg_bg_cap = bg_cap_reg;
    assign cfg_tick_increment = tick_increment_reg;
    assign cfg_tick_modulus = tick_modulus_reg;
    assign cfg_rto_min = rto_min_reg;
    assign cfg_rto_max = rto_max_reg;
    assign cfg_rto_initial = rto_initial_reg;
    assign cfg_retry_limit = retry_limit_reg;
    assign cfg_delack_time = delack_time_reg;
    assign cfg_keepalive_idle = keepalive_idle_reg;
    assign cfg_keepalive_interval = keepalive_interval_reg;
    assign cfg_keepalive_count = keepalive_count_reg;
    assign cfg_time_wait = time_wait_reg;
    assign error_enable = error_enable_reg;
    assign event_enable = event_enable_reg;

    assign open_remote_mac = open_remote_mac_reg;
    assign open_remote_ip = open_remote_ip_reg;
    assign open_remote_port = open_remote_port_reg;
    assign open_local_port = open_local_port_reg;
    assign open_mss = open_mss_reg;
    assign open_window = open_window_reg;
    assign open_scale = open_scale_reg;
    assign open_isn = open_isn_reg;

    assign command_start = command_write;
    assign command_code = axi_wdata_reg[31:28];
    assign command_session = axi_wdata_reg[5:0];

    assign status_request = axi_state_reg == AXI_STATUS_REQUEST;
    assign status_session = status_index[SW-1:0];

    assign counter_valid = counter_valid_reg;
    assign counter_write = axi_write_reg;
    assign counter_addr = axi_addr_reg[20:2];
    assign counter_wdata = axi_wdata_reg[5:0];

    // Template store and ring addresses
    assign tpl_valid = tpl_valid_reg;
    assign tpl_write = axi_write_reg;
    assign tpl_desc = region_desc;
    assign tpl_addr = region_desc ?
        {desc_session[SW-1:0], desc_template[TW-1:0], 5'd0, desc_status} :
        {window_session[SW-1:0], template_index[TW-1:0], template_word};
    assign tpl_wdata = axi_wdata_reg;

    assign ring_valid = ring_valid_reg;
    assign ring_addr = {window_session[SW-1:0], ring_word[RING_WIDTH-3:0]};

endmodule

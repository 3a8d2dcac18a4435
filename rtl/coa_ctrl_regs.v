// Coari-TOE control registers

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
    output wire                     m_status_request,
    output wire [SESSION_WIDTH-1:0] m_status_session,
    input  wire                     m_status_take,
    input  wire [              3:0] present_state,
    input  wire                     present_closing,
    input  wire [             31:0] st_snd_una,
    input  wire [             31:0] st_snd_nxt,
    input  wire [             31:0] st_re,
    input  wire [             31:0] st_rcv_nxt,
    input  wire                     st_ws_ok,
    input  wire [              3:0] st_peer_scale,
    input  wire [             10:0] st_eff_mss,
    input  wire [             13:0] st_credit,

    // Counters, error status and session events
    output wire        m_counter_valid,
    output wire        m_counter_write,
    output wire [20:2] m_counter_addr,
    output wire [ 5:0] m_counter_wdata,
    input  wire        m_counter_done,
    input  wire [31:0] m_counter_rdata,

    // Template store host access
    output wire                                    m_tpl_valid,
    input  wire                                    m_tpl_ready,
    output wire                                    m_tpl_write,
    output wire                                    m_tpl_desc,
    output wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] m_tpl_addr,
    output wire [                            31:0] m_tpl_wdata,
    input  wire                                    m_tpl_rsp_valid,
    input  wire [                            31:0] m_tpl_rsp_data,
    input  wire                                    m_tpl_rsp_error,

    // Ring host access
    output wire                                m_ring_valid,
    input  wire                                m_ring_ready,
    output wire [SESSION_WIDTH+RING_WIDTH-3:0] m_ring_addr,
    input  wire                                m_ring_rsp_valid,
    input  wire [                        31:0] m_ring_rsp_data
);

    `include "coa_defs.vh"

    localparam SW = SESSION_WIDTH;
    localparam TW = TEMPLATE_WIDTH;
    localparam SESSIONS = 1 << SW;
    localparam TEMPLATES = 1 << TW;
    localparam RING_WORDS = 1 << (RING_WIDTH - 2);

    // Register addresses in the global page
    localparam [8:0] ADDR_ERROR_STATUS = 9'h080;
    localparam [8:0] ADDR_IRQ_STATUS = 9'h08C;
    localparam [8:0] ADDR_EVENT_SESSIONS_LO = 9'h090;
    localparam [8:0] ADDR_EVENT_SESSIONS_HI = 9'h094;
    localparam [8:0] ADDR_FIELD_DROPS = 9'h0C0;
    localparam [8:0] ADDR_DROP_COUNT_LAST = 9'h0F4;
    localparam [8:0] ADDR_COMMAND = 9'h140;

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

    // Configuration and open registers
    wire [31:0] global_rdata;

    coa_ctrl_config #(
        .SESSION_WIDTH (SESSION_WIDTH),
        .TEMPLATE_WIDTH(TEMPLATE_WIDTH),
        .RING_WIDTH    (RING_WIDTH)
    ) u_config (
        .clk                   (clk),
        .rst                   (rst),
        .config_write          (config_write),
        .global_offset         (global_offset),
        .write_data            (axi_wdata_reg),
        .command_result        (command_result),
        .busy                  (busy),
        .global_rdata          (global_rdata),
        .cfg_local_mac         (cfg_local_mac),
        .cfg_local_ip          (cfg_local_ip),
        .cfg_bg_cap            (cfg_bg_cap),
        .cfg_tick_increment    (cfg_tick_increment),
        .cfg_tick_modulus      (cfg_tick_modulus),
        .cfg_rto_min           (cfg_rto_min),
        .cfg_rto_max           (cfg_rto_max),
        .cfg_rto_initial       (cfg_rto_initial),
        .cfg_retry_limit       (cfg_retry_limit),
        .cfg_delack_time       (cfg_delack_time),
        .cfg_keepalive_idle    (cfg_keepalive_idle),
        .cfg_keepalive_interval(cfg_keepalive_interval),
        .cfg_keepalive_count   (cfg_keepalive_count),
        .cfg_time_wait         (cfg_time_wait),
        .time_now              (time_now),
        .error_enable          (error_enable),
        .event_enable          (event_enable),
        .open_remote_mac       (open_remote_mac),
        .open_remote_ip        (open_remote_ip),
        .open_remote_port      (open_remote_port),
        .open_local_port       (open_local_port),
        .open_mss              (open_mss),
        .open_window           (open_window),
        .open_scale            (open_scale),
        .open_isn              (open_isn)
    );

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
                // Accept a write ahead of a read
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
                        // Hold a command while the previous one runs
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
                if (m_counter_done) begin
                    counter_valid_next = 1'b0;
                    rdata_next = m_counter_rdata;
                    bvalid_next = axi_write_reg;
                    rvalid_next = !axi_write_reg;
                    axi_state_next = axi_write_reg ? AXI_WRITE_RESPONSE : AXI_READ_RESPONSE;
                end
            end
            AXI_TPL_REQUEST: begin
                if (m_tpl_ready) begin
                    tpl_valid_next = 1'b0;
                    axi_state_next = AXI_TPL_WAIT;
                end
            end
            AXI_TPL_WAIT: begin
                if (m_tpl_rsp_valid) begin
                    bresp_next = m_tpl_rsp_error ? RESP_SLVERR : RESP_OKAY;
                    rresp_next = m_tpl_rsp_error ? RESP_SLVERR : RESP_OKAY;
                    rdata_next = m_tpl_rsp_data;
                    bvalid_next = axi_write_reg;
                    rvalid_next = !axi_write_reg;
                    axi_state_next = axi_write_reg ? AXI_WRITE_RESPONSE : AXI_READ_RESPONSE;
                end
            end
            AXI_RING_REQUEST: begin
                if (m_ring_ready) begin
                    ring_valid_next = 1'b0;
                    axi_state_next  = AXI_RING_WAIT;
                end
            end
            AXI_RING_WAIT: begin
                if (m_ring_rsp_valid) begin
                    rdata_next = m_ring_rsp_data;
                    rvalid_next = 1'b1;
                    axi_state_next = AXI_READ_RESPONSE;
                end
            end
            AXI_STATUS_REQUEST: begin
                if (m_status_take) begin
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
            STATUS_SND_UNA: status_field = st_snd_una;
            STATUS_SND_NXT: status_field = st_snd_nxt;
            STATUS_SND_WND: status_field = st_re;
            STATUS_RCV_NXT: status_field = st_rcv_nxt;
            STATUS_PEER: begin
                status_field = {11'd0, st_ws_ok, st_peer_scale, 5'd0, st_eff_mss};
            end
            STATUS_CREDIT: status_field = {18'd0, st_credit};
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
            status_una_reg   <= st_snd_una;
        end

        // Reset the registers that drive outputs, to avoid X after reset
        if (rst) begin
            axi_addr_reg <= 21'd0;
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

    assign command_start = command_write;
    assign command_code = axi_wdata_reg[31:28];
    assign command_session = axi_wdata_reg[5:0];

    assign m_status_request = axi_state_reg == AXI_STATUS_REQUEST;
    assign m_status_session = status_index[SW-1:0];

    assign m_counter_valid = counter_valid_reg;
    assign m_counter_write = axi_write_reg;
    assign m_counter_addr = axi_addr_reg[20:2];
    assign m_counter_wdata = axi_wdata_reg[5:0];

    // Template store and ring addresses
    assign m_tpl_valid = tpl_valid_reg;
    assign m_tpl_write = axi_write_reg;
    assign m_tpl_desc = region_desc;
    assign m_tpl_addr = region_desc ?
        {desc_session[SW-1:0], desc_template[TW-1:0], 5'd0, desc_status} :
        {window_session[SW-1:0], template_index[TW-1:0], template_word};
    assign m_tpl_wdata = axi_wdata_reg;

    assign m_ring_valid = ring_valid_reg;
    assign m_ring_addr = {window_session[SW-1:0], ring_word[RING_WIDTH-3:0]};

endmodule

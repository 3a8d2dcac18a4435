// Coari-TOE configuration registers

module coa_ctrl_config #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5,
    parameter RING_WIDTH     = 13
) (
    input wire clk,
    input wire rst,

    // Register access
    input  wire        config_write,
    input  wire [ 8:0] global_offset,
    input  wire [31:0] write_data,
    input  wire [ 3:0] command_result,
    input  wire        busy,
    output reg  [31:0] global_rdata,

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
    output wire [31:0] open_isn
);

    localparam SW = SESSION_WIDTH;
    localparam TW = TEMPLATE_WIDTH;
    localparam SESSIONS = 1 << SW;
    localparam TEMPLATES = 1 << TW;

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
    localparam [8:0] ADDR_ERROR_ENABLE = 9'h084;
    localparam [8:0] ADDR_EVENT_ENABLE = 9'h088;
    localparam [8:0] ADDR_OPEN_REMOTE_MAC_LO = 9'h100;
    localparam [8:0] ADDR_OPEN_REMOTE_MAC_HI = 9'h104;
    localparam [8:0] ADDR_OPEN_REMOTE_IP = 9'h108;
    localparam [8:0] ADDR_OPEN_PORTS = 9'h10C;
    localparam [8:0] ADDR_OPEN_MSS = 9'h110;
    localparam [8:0] ADDR_OPEN_RCV_WINDOW = 9'h114;
    localparam [8:0] ADDR_OPEN_RCV_SCALE = 9'h118;
    localparam [8:0] ADDR_OPEN_ISN = 9'h11C;
    localparam [8:0] ADDR_COMMAND_STATUS = 9'h144;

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

    // Configuration registers
    reg [47:0] local_mac_reg;
    reg [31:0] local_ip_reg;
    reg [10:0] bg_cap_reg;
    reg [15:0] tick_increment_reg;
    reg [15:0] tick_modulus_reg;
    reg [19:0] rto_min_reg;
    reg [19:0] rto_max_reg;
    reg [19:0] rto_initial_reg;
    reg [ 7:0] retry_limit_reg;
    reg [15:0] delack_time_reg;
    reg [31:0] keepalive_idle_reg;
    reg [31:0] keepalive_interval_reg;
    reg [ 7:0] keepalive_count_reg;
    reg [31:0] time_wait_reg;
    reg [ 5:0] error_enable_reg;
    reg [ 4:0] event_enable_reg;
    reg [47:0] open_remote_mac_reg;
    reg [31:0] open_remote_ip_reg;
    reg [15:0] open_remote_port_reg;
    reg [15:0] open_local_port_reg;
    reg [10:0] open_mss_reg;
    reg [29:0] open_window_reg;
    reg [ 3:0] open_scale_reg;
    reg [31:0] open_isn_reg;

    // Global page read data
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

    // Clamp a written RTO to its limits
    wire [19:0] rto_written = write_data[19:0] < RTO_LIMIT_MIN ? RTO_LIMIT_MIN :
        write_data[19:0] > RTO_LIMIT_MAX ? RTO_LIMIT_MAX : write_data[19:0];

    // Configuration registers
    always @(posedge clk) begin
        if (config_write) begin
            case (global_offset)
                ADDR_LOCAL_MAC_LO: local_mac_reg[31:0] <= write_data;
                ADDR_LOCAL_MAC_HI: local_mac_reg[47:32] <= write_data[15:0];
                ADDR_LOCAL_IP: local_ip_reg <= write_data;
                ADDR_BG_CAP: begin
                    if (write_data[10:0] < BG_CAP_MIN) begin
                        bg_cap_reg <= BG_CAP_MIN;
                    end else if (write_data[10:0] > BG_CAP_MAX) begin
                        bg_cap_reg <= BG_CAP_MAX;
                    end else begin
                        bg_cap_reg <= write_data[10:0];
                    end
                end
                ADDR_TICK_INCREMENT: tick_increment_reg <= write_data[15:0];
                ADDR_TICK_MODULUS: tick_modulus_reg <= write_data[15:0];
                ADDR_RTO_MIN: rto_min_reg <= rto_written;
                ADDR_RTO_MAX: rto_max_reg <= rto_written;
                ADDR_RTO_INITIAL: rto_initial_reg <= rto_written;
                ADDR_RETRY_LIMIT: retry_limit_reg <= write_data[7:0];
                ADDR_DELACK_TIME: delack_time_reg <= write_data[15:0];
                ADDR_KEEPALIVE_IDLE: keepalive_idle_reg <= {1'b0, write_data[30:0]};
                ADDR_KEEPALIVE_INTERVAL: keepalive_interval_reg <= {1'b0, write_data[30:0]};
                ADDR_KEEPALIVE_COUNT: keepalive_count_reg <= write_data[7:0];
                ADDR_TIME_WAIT_TIME: time_wait_reg <= {1'b0, write_data[30:0]};
                ADDR_ERROR_ENABLE: error_enable_reg <= write_data[5:0];
                ADDR_EVENT_ENABLE: event_enable_reg <= write_data[4:0];
                ADDR_OPEN_REMOTE_MAC_LO: open_remote_mac_reg[31:0] <= write_data;
                ADDR_OPEN_REMOTE_MAC_HI: open_remote_mac_reg[47:32] <= write_data[15:0];
                ADDR_OPEN_REMOTE_IP: open_remote_ip_reg <= write_data;
                ADDR_OPEN_PORTS: begin
                    open_remote_port_reg <= write_data[31:16];
                    open_local_port_reg  <= write_data[15:0];
                end
                ADDR_OPEN_MSS: open_mss_reg <= write_data[10:0];
                ADDR_OPEN_RCV_WINDOW: open_window_reg <= write_data[29:0];
                ADDR_OPEN_RCV_SCALE: open_scale_reg <= write_data[3:0];
                ADDR_OPEN_ISN: open_isn_reg <= write_data;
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

endmodule

// Coari-TOE open header and sums

module coa_ctrl_open (
    input wire clk,

    // Open parameters
    input wire [47:0] local_mac,
    input wire [31:0] local_ip,
    input wire [47:0] open_remote_mac,
    input wire [31:0] open_remote_ip,
    input wire [15:0] open_remote_port,
    input wire [15:0] open_local_port,
    input wire [29:0] open_window,
    input wire [ 3:0] open_scale,

    // Steps of the open sequence
    input wire       sum_active,
    input wire [3:0] step,
    input wire [3:0] header_index,

    output reg  [31:0] header_word,
    output wire [15:0] ip_sum,
    output wire [15:0] tcp_sum,
    output wire [15:0] rcv_wnd,
    output wire [15:0] syn_wnd
);

    // Constant header fields, lane 0 first on the wire
    localparam [31:0] WORD_ETHERTYPE_VERSION = 32'h00450008;
    localparam [31:0] WORD_FLAGS_TTL_PROTOCOL = 32'h06400040;
    localparam [15:0] IP_VERSION_TOS = 16'h4500;
    localparam [15:0] IP_DONT_FRAGMENT = 16'h4000;
    localparam [15:0] IP_TTL_PROTOCOL = 16'h4006;
    localparam [15:0] TCP_PROTOCOL = 16'h0006;

    localparam [3:0] SUM_LAST_ADD = 4'd6;

    reg [18:0] ip_sum_reg;
    reg [18:0] tcp_sum_reg;
    reg [29:0] window_shift_reg;
    reg [15:0] rcv_wnd_reg;
    reg [15:0] syn_wnd_reg;

    // Header template word in frame layout
    always @* begin
        case (header_index)
            4'd0: begin
                header_word = {
                    open_remote_mac[23:16],
                    open_remote_mac[31:24],
                    open_remote_mac[39:32],
                    open_remote_mac[47:40]
                };
            end
            4'd1: begin
                header_word = {
                    local_mac[39:32], local_mac[47:40], open_remote_mac[7:0], open_remote_mac[15:8]
                };
            end
            4'd2:
            header_word = {local_mac[7:0], local_mac[15:8], local_mac[23:16], local_mac[31:24]};
            4'd3: header_word = WORD_ETHERTYPE_VERSION;
            4'd5: header_word = WORD_FLAGS_TTL_PROTOCOL;
            4'd6: header_word = {local_ip[23:16], local_ip[31:24], 16'd0};
            4'd7: begin
                header_word = {
                    open_remote_ip[23:16], open_remote_ip[31:24], local_ip[7:0], local_ip[15:8]
                };
            end
            4'd8: begin
                header_word = {
                    open_local_port[7:0],
                    open_local_port[15:8],
                    open_remote_ip[7:0],
                    open_remote_ip[15:8]
                };
            end
            4'd9: header_word = {16'd0, open_remote_port[7:0], open_remote_port[15:8]};
            default: header_word = 32'd0;
        endcase
    end

    // Checksum terms, one per sum step
    reg [15:0] ip_term;
    reg [15:0] tcp_term;

    always @* begin
        case (step)
            4'd0: ip_term = IP_VERSION_TOS;
            4'd1: ip_term = IP_DONT_FRAGMENT;
            4'd2: ip_term = IP_TTL_PROTOCOL;
            4'd3: ip_term = local_ip[31:16];
            4'd4: ip_term = local_ip[15:0];
            4'd5: ip_term = open_remote_ip[31:16];
            default: ip_term = open_remote_ip[15:0];
        endcase
        case (step)
            4'd0: tcp_term = local_ip[31:16];
            4'd1: tcp_term = local_ip[15:0];
            4'd2: tcp_term = open_remote_ip[31:16];
            4'd3: tcp_term = open_remote_ip[15:0];
            4'd4: tcp_term = TCP_PROTOCOL;
            4'd5: tcp_term = open_local_port;
            default: tcp_term = open_remote_port;
        endcase
    end

    always @(posedge clk) begin
        // Accumulate the constant sums, then fold the carries
        if (sum_active) begin
            if (step <= SUM_LAST_ADD) begin
                ip_sum_reg  <= ip_sum_reg + {3'd0, ip_term};
                tcp_sum_reg <= tcp_sum_reg + {3'd0, tcp_term};
            end else begin
                ip_sum_reg  <= {3'd0, ip_sum_reg[15:0]} + {16'd0, ip_sum_reg[18:16]};
                tcp_sum_reg <= {3'd0, tcp_sum_reg[15:0]} + {16'd0, tcp_sum_reg[18:16]};
            end
        end else begin
            ip_sum_reg  <= 19'd0;
            tcp_sum_reg <= 19'd0;
        end

        // Scale and clamp the receive window
        window_shift_reg <= open_window >> open_scale;
        rcv_wnd_reg <= |window_shift_reg[29:16] ? 16'hFFFF : window_shift_reg[15:0];
        syn_wnd_reg <= |open_window[29:16] ? 16'hFFFF : open_window[15:0];
    end

    assign ip_sum  = ip_sum_reg[15:0];
    assign tcp_sum = tcp_sum_reg[15:0];
    assign rcv_wnd = rcv_wnd_reg;
    assign syn_wnd = syn_wnd_reg;

endmodule

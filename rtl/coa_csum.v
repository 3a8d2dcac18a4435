// Coari-TOE order checksums

module coa_csum (
    input  wire        clk,
    input  wire [ 8:0] length,
    input  wire [31:0] seq,
    input  wire [31:0] ack,
    input  wire [15:0] window,
    input  wire [15:0] ip_sum,
    input  wire [15:0] tcp_sum,
    input  wire [15:0] template_sum,
    input  wire        pad_mode,
    input  wire [15:0] field_add_sum,
    input  wire        field_add_carry,
    input  wire [15:0] field_sub_sum,
    input  wire        field_sub_carry,
    output reg  [15:0] ip_checksum,
    output reg  [15:0] tcp_checksum,
    output reg  [15:0] pad_word
);

    `include "coa_defs.vh"

    localparam [15:0] IP_HEADER_BYTES = 16'd20;
    localparam [15:0] TCP_HEADER_BYTES = 16'd20;
    localparam [3:0] DATA_OFFSET_WORDS = 4'd5;
    localparam [15:0] OFFSET_FLAGS = {DATA_OFFSET_WORDS, 4'd0, TCP_ACK | TCP_PSH};

    reg [16:0] ip_partial_reg;
    reg [17:0] tcp_length_window_reg;
    reg [17:0] tcp_seq_reg;
    reg [17:0] tcp_ack_reg;
    reg [19:0] header_sum_reg;
    reg [20:0] total_reg;
    reg [17:0] pad_total_reg;

    wire [15:0] total_length = IP_HEADER_BYTES + TCP_HEADER_BYTES + {7'd0, length};
    wire [15:0] tcp_length = TCP_HEADER_BYTES + {7'd0, length};
    wire [17:0] field_sum = {2'b00, field_add_sum} + {2'b00, field_sub_sum} +
        {17'd0, field_add_carry} + {17'd0, field_sub_carry};

    function [15:0] fold;
        input [20:0] value;
        reg [16:0] partial;
        begin
            partial = {1'b0, value[15:0]} + {12'd0, value[20:16]};
            fold = partial[15:0] + {15'd0, partial[16]};
        end
    endfunction

    // Add header terms in pairs
    always @(posedge clk) begin
        ip_partial_reg        <= {1'b0, ip_sum} + {1'b0, total_length};
        tcp_length_window_reg <= {2'b00, tcp_sum} + {2'b00, tcp_length} + {2'b00, window};
        tcp_seq_reg           <= {2'b00, seq[31:16]} + {2'b00, seq[15:0]} + {2'b00, ack[31:16]};
        tcp_ack_reg           <= {2'b00, ack[15:0]} + {2'b00, OFFSET_FLAGS} + {2'b00, template_sum};
    end

    // Combine header terms
    always @(posedge clk) begin
        ip_checksum <= ~(ip_partial_reg[15:0] +{15'd0, ip_partial_reg[16]});
        header_sum_reg <= {2'b00, tcp_length_window_reg} + {2'b00, tcp_seq_reg} + {2'b00, tcp_ack_reg};
    end

    // Add the late-field sum
    always @(posedge clk) begin
        total_reg     <= {1'b0, header_sum_reg} + (pad_mode ? 21'd0 : {3'd0, field_sum});
        pad_total_reg <= field_sum;
    end

    // Fold and invert
    always @(posedge clk) begin
        tcp_checksum <= ~fold(total_reg);
        pad_word     <= ~fold({3'd0, pad_total_reg});
    end

endmodule

// Coari-TOE order checksums and beat merge

module coa_launch_beat #(
    parameter LENGTH_W = 9
) (
    input wire clk,
    input wire rst,

    // Both order slots
    input wire [2*LENGTH_W-1:0] slot_length_in,
    input wire [63:0] slot_seq_in,
    input wire [63:0] slot_ack_in,
    input wire [31:0] slot_window_in,
    input wire [31:0] slot_ip_sum_in,
    input wire [31:0] slot_tcp_sum_in,
    input wire [31:0] slot_template_sum_in,
    input wire [1:0] slot_pad_mode_in,
    input wire [17:0] slot_pad_in,
    input wire [7:0] slot_last_keep_in,

    // Late fields
    input  wire [ 1:0] free,
    input  wire [ 8:0] field_offset,
    input  wire [31:0] field_data,
    input  wire [ 1:0] field_offer,
    input  wire [ 1:0] field_write,
    output wire [ 1:0] overlap,
    output wire [ 1:0] full,

    // Loaded beat
    input  wire        load_slot,
    input  wire [ 7:0] load_beat,
    input  wire [15:0] load_carry,
    input  wire [31:0] src_data,
    input  wire        natural_last,
    output reg  [31:0] beat_data
);

    `include "coa_defs.vh"

    localparam [15:0] IP_HEADERS = 16'd40;
    localparam [7:0] DATA_OFFSET = 8'h50;
    localparam [7:0] ORDER_FLAGS = TCP_ACK | TCP_PSH;

    // Split the slot fields
    wire [LENGTH_W-1:0] slot_length[0:1];
    wire [31:0] slot_seq[0:1];
    wire [31:0] slot_ack[0:1];
    wire [15:0] slot_window[0:1];
    wire [15:0] slot_ip_sum[0:1];
    wire [15:0] slot_tcp_sum[0:1];
    wire [15:0] slot_template_sum[0:1];
    wire slot_pad_mode[0:1];
    wire [8:0] slot_pad[0:1];
    wire [3:0] slot_last_keep[0:1];

    genvar s;
    generate
        for (s = 0; s < 2; s = s + 1) begin : g_split
            assign slot_length[s] = slot_length_in[s*LENGTH_W+:LENGTH_W];
            assign slot_seq[s] = slot_seq_in[s*32+:32];
            assign slot_ack[s] = slot_ack_in[s*32+:32];
            assign slot_window[s] = slot_window_in[s*16+:16];
            assign slot_ip_sum[s] = slot_ip_sum_in[s*16+:16];
            assign slot_tcp_sum[s] = slot_tcp_sum_in[s*16+:16];
            assign slot_template_sum[s] = slot_template_sum_in[s*16+:16];
            assign slot_pad_mode[s] = slot_pad_mode_in[s];
            assign slot_pad[s] = slot_pad_in[s*9+:9];
            assign slot_last_keep[s] = slot_last_keep_in[s*4+:4];
        end
    endgenerate

    // Keep checksums and late fields per slot
    wire [15:0] ip_checksum [0:1];
    wire [15:0] tcp_checksum[0:1];
    wire [15:0] pad_word    [0:1];
    wire [31:0] field_merge [0:1];
    wire [15:0] add_sum     [0:1];
    wire [15:0] sub_sum     [0:1];
    wire [ 1:0] add_carry;
    wire [ 1:0] sub_carry;

    genvar g;
    generate
        for (g = 0; g < 2; g = g + 1) begin : g_slot
            coa_launch_fields u_fields (
                .clk         (clk),
                .rst         (rst),
                .clear       (free[g]),
                .field_offset(field_offset),
                .field_data  (field_data),
                .field_offer (field_offer[g]),
                .field_write (field_write[g]),
                .overlap     (overlap[g]),
                .full        (full[g]),
                .merge_beat  (load_beat),
                .merge_data  (field_merge[g]),
                .add_sum     (add_sum[g]),
                .add_carry   (add_carry[g]),
                .sub_sum     (sub_sum[g]),
                .sub_carry   (sub_carry[g])
            );

            coa_csum u_csum (
                .clk            (clk),
                .length         (slot_length[g]),
                .seq            (slot_seq[g]),
                .ack            (slot_ack[g]),
                .window         (slot_window[g]),
                .ip_sum         (slot_ip_sum[g]),
                .tcp_sum        (slot_tcp_sum[g]),
                .template_sum   (slot_template_sum[g]),
                .pad_mode       (slot_pad_mode[g]),
                .field_add_sum  (add_sum[g]),
                .field_add_carry(add_carry[g]),
                .field_sub_sum  (sub_sum[g]),
                .field_sub_carry(sub_carry[g]),
                .ip_checksum    (ip_checksum[g]),
                .tcp_checksum   (tcp_checksum[g]),
                .pad_word       (pad_word[g])
            );
        end
    endgenerate

    // Build the loaded beat
    function [15:0] net16;
        input [15:0] value;
        begin
            net16 = {value[7:0], value[15:8]};
        end
    endfunction

    wire    [15:0] total_length = IP_HEADERS + {7'd0, slot_length[load_slot]};
    wire    [31:0] load_seq = slot_seq[load_slot];
    wire    [31:0] load_ack = slot_ack[load_slot];
    wire    [ 8:1] load_pad = slot_pad[load_slot][8:1];
    reg     [31:0] beat_fields;
    reg     [31:0] beat_mask;
    integer        lane;

    always @* begin
        case (load_beat)
            BEAT_IP_LENGTH: beat_fields = {16'd0, net16(total_length)};
            BEAT_IP_CHECKSUM: beat_fields = {16'd0, net16(ip_checksum[load_slot])};
            BEAT_SEQ_HIGH: beat_fields = {net16(load_seq[31:16]), 16'd0};
            BEAT_SEQ_LOW: beat_fields = {net16(load_ack[31:16]), net16(load_seq[15:0])};
            BEAT_ACK_LOW: beat_fields = {ORDER_FLAGS, DATA_OFFSET, net16(load_ack[15:0])};
            BEAT_TCP_CSUM:
            beat_fields = {net16(tcp_checksum[load_slot]), net16(slot_window[load_slot])};
            default: beat_fields = 32'd0;
        endcase

        if (load_beat < BEAT_PAYLOAD) begin
            beat_data = src_data | beat_fields;
        end else begin
            beat_data = {src_data[15:0], load_carry} | field_merge[load_slot];
        end

        // Fill the pad word
        if (slot_pad_mode[load_slot] && load_beat == {1'b0, load_pad[8:2]}) begin
            if (load_pad[1]) beat_data[31:16] = beat_data[31:16] | net16(pad_word[load_slot]);
            else beat_data[15:0] = beat_data[15:0] | net16(pad_word[load_slot]);
        end

        // Clear bytes past the message
        for (lane = 0; lane < 4; lane = lane + 1) begin
            beat_mask[8*lane+:8] = (natural_last && !slot_last_keep[load_slot][lane]) ? 8'h00 : 8'hFF;
        end
        beat_data = beat_data & beat_mask;
    end

endmodule

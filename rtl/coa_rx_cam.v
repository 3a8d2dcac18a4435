// Receive session lookup

module coa_rx_cam #(
    parameter SESSION_WIDTH = 6
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     wr_valid,
    input  wire [SESSION_WIDTH-1:0] wr_session,
    input  wire                     wr_enable,
    input  wire [             31:0] wr_remote_ip,
    input  wire [             15:0] wr_remote_port,
    input  wire [             15:0] wr_local_port,
    input  wire                     lookup_valid,
    input  wire [             31:0] lookup_remote_ip,
    input  wire [             15:0] lookup_remote_port,
    input  wire [             15:0] lookup_local_port,
    output wire                     result_valid,
    output wire                     result_hit,
    output wire [SESSION_WIDTH-1:0] result_session
);

    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam KEY_WIDTH = 64;

    reg [KEY_WIDTH-1:0] key_mem[0:SESSIONS-1];
    reg [SESSIONS-1:0] enable_reg;
    reg [SESSIONS-1:0] match_reg;
    reg match_valid_reg;
    reg result_valid_reg;
    reg result_hit_reg;
    reg [SESSION_WIDTH-1:0] result_session_reg;
    reg [SESSION_WIDTH-1:0] encode;

    wire [KEY_WIDTH-1:0] lookup_key = {lookup_remote_ip, lookup_remote_port, lookup_local_port};

    // Load or disable one key
    always @(posedge clk) begin
        if (wr_valid) begin
            key_mem[wr_session] <= {wr_remote_ip, wr_remote_port, wr_local_port};
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            enable_reg <= {SESSIONS{1'b0}};
        end else if (wr_valid) begin
            enable_reg[wr_session] <= wr_enable;
        end
    end

    // Compare every key
    integer i;
    integer k;
    always @(posedge clk) begin
        for (k = 0; k < SESSIONS; k = k + 1) begin
            match_reg[k] <= enable_reg[k] && key_mem[k] == lookup_key;
        end
    end

    // Encode the matching session
    always @* begin
        encode = {SESSION_WIDTH{1'b0}};
        for (i = SESSIONS - 1; i >= 0; i = i - 1) begin
            if (match_reg[i]) begin
                encode = i[SESSION_WIDTH-1:0];
            end
        end
    end

    always @(posedge clk) begin
        result_hit_reg     <= |match_reg;
        result_session_reg <= encode;
    end

    always @(posedge clk) begin
        if (rst) begin
            match_valid_reg  <= 1'b0;
            result_valid_reg <= 1'b0;
        end else begin
            match_valid_reg  <= lookup_valid;
            result_valid_reg <= match_valid_reg;
        end
    end

    assign result_valid   = result_valid_reg;
    assign result_hit     = result_hit_reg;
    assign result_session = result_session_reg;

endmodule

// Receive FIFO checker

module coa_rx_fifo_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire                     clk,
    input wire                     rst,
    input wire                     commit_valid,
    input wire [SESSION_WIDTH-1:0] commit_session,
    input wire [             10:0] commit_bytes,
    input wire [              8:0] commit_words,
    input wire [              3:0] m_axis_host_tkeep,
    input wire                     m_axis_host_tvalid,
    input wire                     m_axis_host_tready,
    input wire                     m_axis_host_tlast,
    input wire [SESSION_WIDTH-1:0] m_axis_host_tdest
);

    // Formal proof properties

    // Keep every committed packet, oldest first, until its last beat leaves
    localparam INDEX_W = 6;
    reg [SESSION_WIDTH-1:0] session_reg[0:(1<<INDEX_W)-1];
    reg [10:0] bytes_reg[0:(1<<INDEX_W)-1];
    reg [INDEX_W-1:0] committed_reg;
    reg [INDEX_W-1:0] delivered_reg;
    reg [8:0] beats_reg;
    wire pop = m_axis_host_tvalid && m_axis_host_tready;

    always @(posedge clk) begin
        if (rst) begin
            committed_reg <= '0;
            delivered_reg <= '0;
            beats_reg <= 9'd0;
        end else begin
            if (commit_valid) begin
                session_reg[committed_reg] <= commit_session;
                bytes_reg[committed_reg] <= commit_bytes;
                committed_reg <= committed_reg + 1'b1;
            end
            if (pop) begin
                beats_reg <= m_axis_host_tlast ? 9'd0 : beats_reg + 9'd1;
                if (m_axis_host_tlast) delivered_reg <= delivered_reg + 1'b1;
            end
        end
    end

    wire [10:0] head_bytes = bytes_reg[delivered_reg];
    wire [8:0] head_words = head_bytes[10:2] + {8'd0, head_bytes[1:0] != 2'd0};
    wire head_last = beats_reg == head_words - 9'd1;
    wire [3:0] tail_keep = head_bytes[1:0] == 2'd1 ? 4'b0001 : head_bytes[1:0] == 2'd2 ? 4'b0011 :
        head_bytes[1:0] == 2'd3 ? 4'b0111 : 4'b1111;

    // Count the words of a commit from its bytes
    commit_words_match :
    assert property (@(posedge clk) disable iff (rst)
        commit_valid |-> commit_words == commit_bytes[10:2] + {8'd0, commit_bytes[1:0] != 2'd0});

    // Give out beats only for committed packets, in order, each whole and tagged with its session
    beat_committed :
    assert property (@(posedge clk) disable iff (rst) pop |-> committed_reg != delivered_reg);
    beat_dest :
    assert property (@(posedge clk) disable iff (rst) pop |-> m_axis_host_tdest == session_reg[delivered_reg]);
    beat_last :
    assert property (@(posedge clk) disable iff (rst) pop |-> m_axis_host_tlast == head_last);
    beat_keep :
    assert property (@(posedge clk) disable iff (rst)
        pop |-> m_axis_host_tkeep == (m_axis_host_tlast ? tail_keep : 4'b1111));

    // End of formal proof properties

endmodule

bind coa_rx_fifo coa_rx_fifo_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) u_checker (
    .clk               (clk),
    .rst               (rst),
    .commit_valid      (commit_valid),
    .commit_session    (commit_session),
    .commit_bytes      (commit_bytes),
    .commit_words      (commit_words),
    .m_axis_host_tkeep (m_axis_host_tkeep),
    .m_axis_host_tvalid(m_axis_host_tvalid),
    .m_axis_host_tready(m_axis_host_tready),
    .m_axis_host_tlast (m_axis_host_tlast),
    .m_axis_host_tdest (m_axis_host_tdest)
);

// Receive segment rules checker

module coa_rx_segment_decide_checker (
    input wire clk,
    input wire rst,
    input wire test_valid_reg,
    input wire decide_una_en,
    input wire decide_wnd_en,
    input wire decide_rcv_en,
    input wire decide_opt_en,
    input wire decide_event,
    input wire decide_req,
    input wire [3:0] decide_drop,
    input wire decide_commit,
    input wire decide_ack_delay,
    input wire decide_check_syn,
    input wire decide_check_ack
);

    // Payload is kept only with a RCV.NXT advance and no drop
    assert property (@(posedge clk) disable iff (rst)
        test_valid_reg && decide_commit |-> decide_rcv_en && decide_drop == 4'd0)
    else $error("coa_rx_segment_decide: payload kept without a RCV.NXT advance");

    // A delayed ACK replaces the immediate one
    assert property (@(posedge clk) disable iff (rst)
        test_valid_reg && decide_ack_delay |-> decide_rcv_en && !decide_req)
    else $error("coa_rx_segment_decide: delayed ACK with an immediate request");

    // Options are taken from the SYN-ACK only, with its acknowledgment and window
    assert property (@(posedge clk) disable iff (rst)
        test_valid_reg && decide_opt_en |-> decide_una_en && decide_wnd_en && decide_event &&
            decide_check_syn)
    else $error("coa_rx_segment_decide: options taken outside the SYN-ACK");

    // One SND.NXT check per segment
    assert property (@(posedge clk) disable iff (rst) !(decide_check_syn && decide_check_ack))
    else $error("coa_rx_segment_decide: both SND.NXT checks asked for");

endmodule

bind coa_rx_segment_decide coa_rx_segment_decide_checker u_coa_rx_segment_decide_checker (
    .clk             (clk),
    .rst             (rst),
    .test_valid_reg  (test_valid_reg),
    .decide_una_en   (decide_una_en),
    .decide_wnd_en   (decide_wnd_en),
    .decide_rcv_en   (decide_rcv_en),
    .decide_opt_en   (decide_opt_en),
    .decide_event    (decide_event),
    .decide_req      (decide_req),
    .decide_drop     (decide_drop),
    .decide_commit   (decide_commit),
    .decide_ack_delay(decide_ack_delay),
    .decide_check_syn(decide_check_syn),
    .decide_check_ack(decide_check_ack)
);

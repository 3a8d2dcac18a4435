// Coari-TOE port checker

module coa_toe_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    input wire [31:0] m_axis_tx_tdata,
    input wire [ 3:0] m_axis_tx_tkeep,
    input wire        m_axis_tx_tvalid,
    input wire        m_axis_tx_tready,
    input wire        m_axis_tx_tlast,
    input wire        m_axis_tx_tuser,

    input wire s_axis_rx_tready,

    input wire s_trig_ready,

    input wire       m_result_valid,
    input wire [3:0] m_result_code,

    input wire [             31:0] m_axis_host_tdata,
    input wire [              3:0] m_axis_host_tkeep,
    input wire                     m_axis_host_tvalid,
    input wire                     m_axis_host_tready,
    input wire                     m_axis_host_tlast,
    input wire [SESSION_WIDTH-1:0] m_axis_host_tdest,

    input wire [20:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [20:0] s_axil_araddr,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready
);

    localparam COUNT_W = 4;
    localparam BEAT_W = 9;
    localparam FLAGS_BEAT = 11;
    localparam CONTROL_LAST_BEAT = 13;
    localparam SYN_LAST_BEAT = 15;
    localparam [7:0] FLAG_SYN = 8'h02;
    localparam [7:0] FLAG_PSH = 8'h08;

    // Frame and request tracking
    reg tx_in_frame_reg;
    reg host_in_frame_reg;
    reg [SESSION_WIDTH-1:0] host_dest_reg;
    reg [COUNT_W-1:0] aw_open_reg;
    reg [COUNT_W-1:0] w_open_reg;
    reg [COUNT_W-1:0] ar_open_reg;
    reg [BEAT_W-1:0] tx_index_reg;
    reg [7:0] tx_flags_reg;

    wire tx_beat = m_axis_tx_tvalid && m_axis_tx_tready;
    wire tx_flags_known = tx_index_reg > FLAGS_BEAT;
    wire tx_data_or_syn = (tx_flags_reg & (FLAG_PSH | FLAG_SYN)) != 8'h00;
    wire host_beat = m_axis_host_tvalid && m_axis_host_tready;
    wire aw_take = s_axil_awvalid && s_axil_awready;
    wire w_take = s_axil_wvalid && s_axil_wready;
    wire ar_take = s_axil_arvalid && s_axil_arready;
    wire b_take = s_axil_bvalid && s_axil_bready;
    wire r_take = s_axil_rvalid && s_axil_rready;

    // Held payloads
    wire [37:0] tx_payload = {m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, m_axis_tx_tuser};
    wire [SESSION_WIDTH+36:0] host_payload = {
        m_axis_host_tdata, m_axis_host_tkeep, m_axis_host_tlast, m_axis_host_tdest
    };
    wire [35:0] w_payload = {s_axil_wdata, s_axil_wstrb};
    wire [33:0] r_payload = {s_axil_rdata, s_axil_rresp};

    always @(posedge clk) begin
        if (rst) begin
            tx_in_frame_reg   <= 1'b0;
            host_in_frame_reg <= 1'b0;
            host_dest_reg     <= {SESSION_WIDTH{1'b0}};
            aw_open_reg       <= {COUNT_W{1'b0}};
            w_open_reg        <= {COUNT_W{1'b0}};
            ar_open_reg       <= {COUNT_W{1'b0}};
            tx_index_reg      <= {BEAT_W{1'b0}};
            tx_flags_reg      <= 8'h00;
        end else begin
            if (tx_beat) begin
                tx_in_frame_reg <= !m_axis_tx_tlast;
                tx_index_reg    <= m_axis_tx_tlast ? {BEAT_W{1'b0}} : tx_index_reg + 1'b1;
            end
            if (tx_beat && tx_index_reg == FLAGS_BEAT) begin
                tx_flags_reg <= m_axis_tx_tdata[31:24];
            end
            if (host_beat) begin
                host_in_frame_reg <= !m_axis_host_tlast;
                host_dest_reg     <= m_axis_host_tdest;
            end
            aw_open_reg <= aw_open_reg + {{(COUNT_W - 1) {1'b0}}, aw_take}
                - {{(COUNT_W - 1) {1'b0}}, b_take};
            w_open_reg <= w_open_reg + {{(COUNT_W - 1) {1'b0}}, w_take}
                - {{(COUNT_W - 1) {1'b0}}, b_take};
            ar_open_reg <= ar_open_reg + {{(COUNT_W - 1) {1'b0}}, ar_take}
                - {{(COUNT_W - 1) {1'b0}}, r_take};
        end
    end

    // Transmit stream
    tx_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid && $stable(tx_payload))
    else $error("m_axis_tx beat changed or dropped while held by tready");

    tx_no_gap :
    assert property (@(posedge clk) disable iff (rst) tx_in_frame_reg |-> m_axis_tx_tvalid)
    else $error("m_axis_tx tvalid dropped inside a frame");

    tx_user_last :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && m_axis_tx_tuser |-> m_axis_tx_tlast)
    else $error("m_axis_tx tuser without tlast");

    tx_keep_full :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && !m_axis_tx_tlast |-> m_axis_tx_tkeep == 4'b1111)
    else $error("m_axis_tx partial tkeep before the last beat");

    tx_keep_contiguous :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid |-> m_axis_tx_tkeep == 4'b0001 || m_axis_tx_tkeep == 4'b0011
        || m_axis_tx_tkeep == 4'b0111 || m_axis_tx_tkeep == 4'b1111)
    else $error("m_axis_tx tkeep not contiguous from lane 0");

    // Only orders and SYNs are cut, because every other frame is built complete before it starts
    tx_user_order_or_syn :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && m_axis_tx_tuser && tx_flags_known |-> tx_data_or_syn)
    else $error("m_axis_tx frame with flags %02x cut with tuser", tx_flags_reg);

    // Control frames are 54 bytes and the SYN 62
    tx_control_length :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && tx_index_reg == CONTROL_LAST_BEAT && !tx_data_or_syn |->
        m_axis_tx_tlast && m_axis_tx_tkeep == 4'b0011)
    else $error("m_axis_tx control frame with flags %02x is not 54 bytes", tx_flags_reg);

    tx_syn_length :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tx_tvalid && tx_index_reg == SYN_LAST_BEAT && (tx_flags_reg & FLAG_SYN) != 8'h00 |->
        m_axis_tx_tlast && m_axis_tx_tkeep == 4'b0011)
    else $error("m_axis_tx SYN is not 62 bytes");

    // Host stream
    host_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_host_tvalid && !m_axis_host_tready |=> m_axis_host_tvalid && $stable(host_payload))
    else $error("m_axis_host beat changed or dropped while held by tready");

    host_no_gap :
    assert property (@(posedge clk) disable iff (rst) host_in_frame_reg |-> m_axis_host_tvalid)
    else $error("m_axis_host tvalid dropped inside a packet");

    host_dest_stable :
    assert property (@(posedge clk) disable iff (rst)
        host_in_frame_reg && m_axis_host_tvalid |-> m_axis_host_tdest == host_dest_reg)
    else $error("m_axis_host tdest changed inside a packet");

    host_keep_full :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_host_tvalid && !m_axis_host_tlast |-> m_axis_host_tkeep == 4'b1111)
    else $error("m_axis_host partial tkeep before the last beat");

    host_keep_contiguous :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_host_tvalid |-> m_axis_host_tkeep == 4'b0001 || m_axis_host_tkeep == 4'b0011
        || m_axis_host_tkeep == 4'b0111 || m_axis_host_tkeep == 4'b1111)
    else $error("m_axis_host tkeep not contiguous from lane 0");

    // Register port requests held until taken
    axil_aw_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
    else $error("s_axil AW request withdrawn");

    axil_w_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(w_payload))
    else $error("s_axil W request withdrawn");

    axil_ar_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
    else $error("s_axil AR request withdrawn");

    axil_b_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
    else $error("s_axil B response withdrawn or changed");

    axil_r_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(r_payload))
    else $error("s_axil R response withdrawn or changed");

    // Responses only after requests
    axil_b_after_request :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_bvalid |-> aw_open_reg != 0 && w_open_reg != 0)
    else $error("s_axil write response without an accepted address and data");

    axil_r_after_request :
    assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> ar_open_reg != 0)
    else $error("s_axil read response without an accepted address");

    // Results
    result_code_defined :
    assert property (@(posedge clk) disable iff (rst)
        m_result_valid |-> m_result_code != 4'd7 && m_result_code != 4'd15)
    else $error("m_result_code %0d is not defined", m_result_code);

    // Readies in reset and in the first cycle after it
    ready_low_in_reset :
    assert property (@(posedge clk)
        rst |-> !s_trig_ready && !s_axis_rx_tready && !s_axil_awready && !s_axil_wready &&
            !s_axil_arready)
    else $error("a ready is high during reset");

    ready_low_after_reset :
    assert property (@(posedge clk)
        rst ##1 !rst |-> !s_trig_ready && !s_axis_rx_tready && !s_axil_awready &&
            !s_axil_wready && !s_axil_arready)
    else $error("a ready is high in the first cycle after reset");

    rx_ready_after_reset :
    assert property (@(posedge clk) !rst ##1 !rst |-> s_axis_rx_tready)
    else $error("s_axis_rx_tready low outside reset");

    // Outputs quiet once reset has taken effect
    quiet_in_reset :
    assert property (@(posedge clk)
        rst ##1 rst |-> !m_axis_tx_tvalid && !m_axis_host_tvalid && !m_result_valid &&
            !s_axil_bvalid && !s_axil_rvalid)
    else $error("an output is valid in reset");

endmodule

bind coa_toe coa_toe_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) toe_checker (
    .clk               (clk),
    .rst               (rst),
    .m_axis_tx_tdata   (m_axis_tx_tdata),
    .m_axis_tx_tkeep   (m_axis_tx_tkeep),
    .m_axis_tx_tvalid  (m_axis_tx_tvalid),
    .m_axis_tx_tready  (m_axis_tx_tready),
    .m_axis_tx_tlast   (m_axis_tx_tlast),
    .m_axis_tx_tuser   (m_axis_tx_tuser),
    .s_axis_rx_tready  (s_axis_rx_tready),
    .s_trig_ready      (s_trig_ready),
    .m_result_valid    (m_result_valid),
    .m_result_code     (m_result_code),
    .m_axis_host_tdata (m_axis_host_tdata),
    .m_axis_host_tkeep (m_axis_host_tkeep),
    .m_axis_host_tvalid(m_axis_host_tvalid),
    .m_axis_host_tready(m_axis_host_tready),
    .m_axis_host_tlast (m_axis_host_tlast),
    .m_axis_host_tdest (m_axis_host_tdest),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready)
);

// Requests against an open in progress
module coa_toe_open_checker #(
    parameter SESSION_WIDTH = 6
) (
    input wire clk,
    input wire rst,

    input wire                     init_valid,
    input wire [SESSION_WIDTH-1:0] init_session,
    input wire                     state_wr_valid,
    input wire [SESSION_WIDTH-1:0] state_wr_session,
    input wire [(1<<SESSION_WIDTH)-1:0] bg_pending,

    input wire                     rx_req_valid,
    input wire [SESSION_WIDTH-1:0] rx_req_session,
    input wire                     tmr_req_valid,
    input wire [SESSION_WIDTH-1:0] tmr_req_session,
    input wire                     rtx_req_valid,
    input wire [SESSION_WIDTH-1:0] rtx_req_session
);

    localparam SESSIONS = 1 << SESSION_WIDTH;

    // Mark a session from its open's init to its next state write
    // No control frame of the old connection may be pending at the init or requested after it, because
    // it would be built with the new connection's fields.
    reg [SESSIONS-1:0] opening_reg;

    always @(posedge clk) begin
        if (rst) begin
            opening_reg <= {SESSIONS{1'b0}};
        end else begin
            if (state_wr_valid) begin
                opening_reg[state_wr_session] <= 1'b0;
            end
            if (init_valid) begin
                opening_reg[init_session] <= 1'b1;
            end
        end
    end

    assert property (@(posedge clk) disable iff (rst) init_valid |-> !bg_pending[init_session])
    else $error("coa_toe: open initializes a session with a control frame of the old connection pending");

    assert property (@(posedge clk) disable iff (rst) rx_req_valid |-> !opening_reg[rx_req_session])
    else $error("coa_toe: receive request of a session between its open's init and its SYN_SENT write");

    assert property (@(posedge clk) disable iff (rst) tmr_req_valid |-> !opening_reg[tmr_req_session])
    else $error("coa_toe: timer request of a session between its open's init and its SYN_SENT write");

    assert property (@(posedge clk) disable iff (rst) rtx_req_valid |-> !opening_reg[rtx_req_session])
    else $error("coa_toe: retransmit request of a session between its open's init and its SYN_SENT write");

endmodule

bind coa_toe coa_toe_open_checker #(
    .SESSION_WIDTH(SESSION_WIDTH)
) open_checker (
    .clk             (clk),
    .rst             (rst),
    .init_valid      (init_valid),
    .init_session    (init_session),
    .state_wr_valid  (state_wr_valid),
    .state_wr_session(state_wr_session),
    .bg_pending      (bg_pending),
    .rx_req_valid    (rx_req_valid),
    .rx_req_session  (rx_req_session),
    .tmr_req_valid   (tmr_req_valid),
    .tmr_req_session (tmr_req_session),
    .rtx_req_valid   (rtx_req_valid),
    .rtx_req_session (rtx_req_session)
);

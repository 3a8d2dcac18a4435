// Template store checker

module coa_template_store_checker #(
    parameter SESSION_WIDTH  = 6,
    parameter TEMPLATE_WIDTH = 5
) (
    input wire clk,
    input wire rst,

    // Launch reads and the memory ports they drive
    input wire                                    desc_rd_en,
    input wire [SESSION_WIDTH+TEMPLATE_WIDTH-1:0] desc_rd_addr,
    input wire                                    desc_ram_en,
    input wire                                    desc_ram_we,
    input wire [SESSION_WIDTH+TEMPLATE_WIDTH-1:0] desc_ram_addr,
    input wire                                    hdr_rd_en,
    input wire [               SESSION_WIDTH+3:0] hdr_rd_addr,
    input wire                                    hdr_ram_en,
    input wire                                    hdr_wr_go,
    input wire [               SESSION_WIDTH+3:0] hdr_ram_addr,
    input wire                                    msg_rd_en,
    input wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] msg_rd_addr,
    input wire                                    msg_ram_en,
    input wire                                    msg_ram_we,
    input wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] msg_ram_addr,

    // Arbiter reads
    input wire                     s_arb_rd_en,
    input wire [SESSION_WIDTH+3:0] s_arb_rd_addr,
    input wire                     s_arb_rd_grant,
    input wire                     s_rtx_hdr_rd_en,
    input wire [SESSION_WIDTH+3:0] s_rtx_hdr_rd_addr,
    input wire                     s_rtx_hdr_rd_grant,

    // Header writes
    input wire                     s_hdr_wr_valid,
    input wire                     s_hdr_wr_ready,
    input wire [SESSION_WIDTH+3:0] s_hdr_wr_addr,
    input wire [             31:0] s_hdr_wr_data,

    // Host port
    input wire                                    s_host_valid,
    input wire                                    s_host_ready,
    input wire                                    s_host_write,
    input wire                                    s_host_desc,
    input wire [SESSION_WIDTH+TEMPLATE_WIDTH+5:0] s_host_addr,
    input wire [                            31:0] s_host_wdata,
    input wire                                    s_host_rsp_valid,

    // Held writes
    input wire                                    hold_valid,
    input wire [SESSION_WIDTH+TEMPLATE_WIDTH-1:0] hold_addr,
    input wire                                    write_pending,
    input wire                                    write_changes,

    // Internal hazards
    input wire write_go,
    input wire use_hit,
    input wire trigger_match,
    input wire order_block,
    input wire desc_write_go,
    input wire sum_busy
);

    // Note the cycle after reset
    reg reset_seen_reg;

    always @(posedge clk) begin
        reset_seen_reg <= rst;
    end

    // Track the outstanding read and write, a response with both going to the read
    reg  read_out_reg;
    reg  write_out_reg;
    wire read_taken = s_host_valid && s_host_ready && !s_host_write;
    wire write_taken = s_host_valid && s_host_ready && s_host_write;
    wire read_answered = s_host_rsp_valid && read_out_reg;
    wire write_answered = s_host_rsp_valid && !read_out_reg;

    always @(posedge clk) begin
        if (rst) begin
            read_out_reg  <= 1'b0;
            write_out_reg <= 1'b0;
        end else begin
            read_out_reg  <= read_taken || (read_out_reg && !read_answered);
            write_out_reg <= write_taken || (write_out_reg && !write_answered);
        end
    end

    // Launch reads take their memory in the same cycle
    launch_desc_served :
    assert property (@(posedge clk) desc_rd_en |-> desc_ram_en && !desc_ram_we
        && desc_ram_addr == desc_rd_addr);

    launch_hdr_served :
    assert property (@(posedge clk) hdr_rd_en |-> hdr_ram_en && !hdr_wr_go
        && hdr_ram_addr == hdr_rd_addr);

    launch_msg_served :
    assert property (@(posedge clk) msg_rd_en |-> msg_ram_en && !msg_ram_we
        && msg_ram_addr == msg_rd_addr);

    // Arbiter grant loses to launch
    arb_grant_yields :
    assert property (@(posedge clk) s_arb_rd_grant |-> s_arb_rd_en && !hdr_rd_en);

    arb_grant_served :
    assert property (@(posedge clk) s_arb_rd_grant |-> hdr_ram_en && !hdr_wr_go
        && hdr_ram_addr == s_arb_rd_addr);

    // Retransmit grant loses to launch, a header write and the arbiter
    rtx_grant_yields :
    assert property (@(posedge clk) s_rtx_hdr_rd_grant |-> s_rtx_hdr_rd_en && !hdr_rd_en
        && !s_arb_rd_en && !s_arb_rd_grant && !hdr_wr_go);

    rtx_grant_served :
    assert property (@(posedge clk) s_rtx_hdr_rd_grant |-> hdr_ram_en
        && hdr_ram_addr == s_rtx_hdr_rd_addr);

    rtx_grant_when_free :
    assert property (@(posedge clk) disable iff (rst)
        s_rtx_hdr_rd_en && !s_arb_rd_en && !hdr_rd_en && !hdr_wr_go && !reset_seen_reg
        |-> s_rtx_hdr_rd_grant);

    // Requesters hold until granted
    wire [SESSION_WIDTH+TEMPLATE_WIDTH+39:0] host_request = {
        s_host_write, s_host_desc, s_host_addr, s_host_wdata
    };
    wire [SESSION_WIDTH+35:0] hdr_write = {s_hdr_wr_addr, s_hdr_wr_data};
    reg [SESSION_WIDTH+TEMPLATE_WIDTH+39:0] host_request_reg;
    reg [SESSION_WIDTH+35:0] hdr_write_reg;
    reg [SESSION_WIDTH+3:0] arb_rd_addr_reg;
    reg [SESSION_WIDTH+3:0] rtx_hdr_rd_addr_reg;

    always @(posedge clk) begin
        host_request_reg <= host_request;
        hdr_write_reg <= hdr_write;
        arb_rd_addr_reg <= s_arb_rd_addr;
        rtx_hdr_rd_addr_reg <= s_rtx_hdr_rd_addr;
    end

    arb_request_stable :
    assert property (@(posedge clk) disable iff (rst)
        s_arb_rd_en && !s_arb_rd_grant |=> s_arb_rd_en && s_arb_rd_addr == arb_rd_addr_reg);

    rtx_request_stable :
    assert property (@(posedge clk) disable iff (rst)
        s_rtx_hdr_rd_en && !s_rtx_hdr_rd_grant |=> s_rtx_hdr_rd_en
        && s_rtx_hdr_rd_addr == rtx_hdr_rd_addr_reg);

    hdr_wr_stable :
    assert property (@(posedge clk) disable iff (rst)
        s_hdr_wr_valid && !s_hdr_wr_ready |=> s_hdr_wr_valid && hdr_write == hdr_write_reg);

    host_request_stable :
    assert property (@(posedge clk) disable iff (rst)
        s_host_valid && !s_host_ready |=> s_host_valid && host_request == host_request_reg);

    // One response per host request
    host_response_expected :
    assert property (@(posedge clk) disable iff (rst)
        s_host_rsp_valid |-> read_out_reg || write_out_reg);

    host_one_read :
    assert property (@(posedge clk) disable iff (rst)
        read_taken |-> !read_out_reg || read_answered);

    host_one_write :
    assert property (@(posedge clk) disable iff (rst)
        write_taken |-> !write_out_reg || write_answered);

    // Nothing is accepted in reset or in the cycle after
    ready_low_in_reset :
    assert property (@(posedge clk) rst || reset_seen_reg |-> !s_host_ready && !s_hdr_wr_ready
        && !s_arb_rd_grant && !s_rtx_hdr_rd_grant);

    // Writes never meet a handshake, or before the hold an order, on their template
    host_write_not_in_use :
    assert property (@(posedge clk) disable iff (rst) write_go |-> !order_block && !trigger_match);

    host_write_unheld_not_in_use :
    assert property (@(posedge clk) disable iff (rst) write_go && !hold_valid |-> !use_hit);

    // Raise the hold when a write meets an order, and keep it until the write lands
    hold_rises :
    assert property (@(posedge clk) disable iff (rst)
        write_pending && write_changes && use_hit && !write_go |=> hold_valid);

    hold_kept :
    assert property (@(posedge clk) disable iff (rst)
        hold_valid && !write_go |=> hold_valid && hold_addr == $past(
        hold_addr
    ));

    hold_only_while_waiting :
    assert property (@(posedge clk) disable iff (rst) hold_valid |-> write_pending && write_changes);

    hold_drops_after_write :
    assert property (@(posedge clk) disable iff (rst) write_go |=> !hold_valid);

    desc_write_waits_for_sum :
    assert property (@(posedge clk) disable iff (rst) desc_write_go |-> !sum_busy);

endmodule

bind coa_template_store coa_template_store_checker #(
    .SESSION_WIDTH (SESSION_WIDTH),
    .TEMPLATE_WIDTH(TEMPLATE_WIDTH)
) u_checker (
    .clk               (clk),
    .rst               (rst),
    .desc_rd_en        (desc_rd_en),
    .desc_rd_addr      (desc_rd_addr),
    .desc_ram_en       (desc_ram_en),
    .desc_ram_we       (desc_ram_we),
    .desc_ram_addr     (desc_ram_addr),
    .hdr_rd_en         (hdr_rd_en),
    .hdr_rd_addr       (hdr_rd_addr),
    .hdr_ram_en        (hdr_ram_en),
    .hdr_wr_go         (hdr_wr_go),
    .hdr_ram_addr      (hdr_ram_addr),
    .msg_rd_en         (msg_rd_en),
    .msg_rd_addr       (msg_rd_addr),
    .msg_ram_en        (msg_ram_en),
    .msg_ram_we        (write_go_msg),
    .msg_ram_addr      (msg_ram_addr),
    .s_arb_rd_en       (s_arb_rd_en),
    .s_arb_rd_addr     (s_arb_rd_addr),
    .s_arb_rd_grant    (s_arb_rd_grant),
    .s_rtx_hdr_rd_en   (s_rtx_hdr_rd_en),
    .s_rtx_hdr_rd_addr (s_rtx_hdr_rd_addr),
    .s_rtx_hdr_rd_grant(s_rtx_hdr_rd_grant),
    .hold_valid        (hold_valid),
    .hold_addr         (hold_addr),
    .write_pending     (write_pending_reg),
    .write_changes     (write_changes),
    .s_hdr_wr_valid    (s_hdr_wr_valid),
    .s_hdr_wr_ready    (s_hdr_wr_ready),
    .s_hdr_wr_addr     (s_hdr_wr_addr),
    .s_hdr_wr_data     (s_hdr_wr_data),
    .s_host_valid      (s_host_valid),
    .s_host_ready      (s_host_ready),
    .s_host_write      (s_host_write),
    .s_host_desc       (s_host_desc),
    .s_host_addr       (s_host_addr),
    .s_host_wdata      (s_host_wdata),
    .s_host_rsp_valid  (s_host_rsp_valid),
    .write_go          (write_go),
    .use_hit           (use_hit),
    .trigger_match     (trigger_match),
    .order_block       (order_block),
    .desc_write_go     (desc_write_go),
    .sum_busy          (sum_busy)
);

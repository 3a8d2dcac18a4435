// Risk exposure store

module coa_risk_exposure #(
    parameter SESSION_WIDTH    = 6,
    parameter INSTRUMENT_WIDTH = 8
) (
    input wire clk,
    input wire rst,

    // Base read in cycle 1 of an order
    input wire                        base_valid,
    input wire [INSTRUMENT_WIDTH-1:0] base_instrument,
    input wire                        base_side,
    input wire [   SESSION_WIDTH-1:0] base_session,

    // Commit adds
    input wire                        s_commit_add_valid,
    input wire [INSTRUMENT_WIDTH-1:0] s_commit_add_instrument,
    input wire                        s_commit_add_side,
    input wire [   SESSION_WIDTH-1:0] s_commit_add_session,
    input wire [                31:0] s_commit_add_quantity,
    input wire [                63:0] s_commit_add_notional,

    // Undos
    input wire                        s_undo_valid,
    input wire [INSTRUMENT_WIDTH-1:0] s_undo_instrument,
    input wire                        s_undo_side,
    input wire [   SESSION_WIDTH-1:0] s_undo_session,
    input wire [                31:0] s_undo_quantity,
    input wire [                63:0] s_undo_notional,

    // View of the open order
    output wire [63:0] view_exposure,
    output wire [63:0] view_used,

    // Token take and give
    output wire                     m_take_valid,
    output wire [SESSION_WIDTH-1:0] m_take_session,
    output wire                     m_give_valid,
    output wire [SESSION_WIDTH-1:0] m_give_session,

    // Status
    output wire event_undo,
    output wire clearing,

    // Host access
    input  wire        s_host_valid,
    output wire        s_host_ready,
    input  wire        s_host_write,
    input  wire [ 1:0] s_host_select,
    input  wire [10:0] s_host_index,
    input  wire [ 2:0] s_host_word,
    input  wire [63:0] s_host_wdata,
    output wire        m_host_done,
    output wire [63:0] m_host_rdata
);

    `include "coa_risk_defs.vh"

    localparam ENTRY_WIDTH = INSTRUMENT_WIDTH + 1;
    localparam ENTRIES = 1 << ENTRY_WIDTH;
    localparam SESSIONS = 1 << SESSION_WIDTH;
    localparam [ENTRY_WIDTH-1:0] LAST_ENTRY = ENTRIES - 1;
    localparam [ENTRY_WIDTH:0] SESSION_LIMIT = SESSIONS;
    localparam UNDO_DEPTH = 4;
    localparam UNDO_POINTER_WIDTH = 2;
    localparam UNDO_COUNT_WIDTH = 3;
    localparam UNDO_WIDTH = INSTRUMENT_WIDTH + 1 + SESSION_WIDTH + 32 + 64;

    // Add a signed or unsigned operand and clamp to the signed 64-bit range
    function [63:0] saturating_add;
        input [63:0] value;
        input [64:0] operand;
        input subtract;
        reg [65:0] addend;
        reg [32:0] low;
        reg [33:0] high_plain;
        reg [33:0] high_carry;
        reg [65:0] sum;
        begin
            // Select the upper half by the lower carry to keep one 33-bit add deep
            addend = {operand[64], operand} ^ {66{subtract}};
            low = {1'b0, value[31:0]} + {1'b0, addend[31:0]} + {32'd0, subtract};
            high_plain = {{2{value[63]}}, value[63:32]} + addend[65:32];
            high_carry = {{2{value[63]}}, value[63:32]} + addend[65:32] + 34'd1;
            sum = {low[32] ? high_carry : high_plain, low[31:0]};
            if (sum[65:63] == 3'b000 || sum[65:63] == 3'b111) begin
                saturating_add = sum[63:0];
            end else if (sum[65]) begin
                saturating_add = {1'b1, 63'd0};
            end else begin
                saturating_add = {1'b0, {63{1'b1}}};
            end
        end
    endfunction

    // Clear after reset
    reg clear_reg;
    reg [ENTRY_WIDTH-1:0] clear_index_reg;

    always @(posedge clk) begin
        if (rst) begin
            clear_reg <= 1'b1;
            clear_index_reg <= {ENTRY_WIDTH{1'b0}};
        end else if (clear_reg) begin
            clear_index_reg <= clear_index_reg + 1'b1;
            if (clear_index_reg == LAST_ENTRY) begin
                clear_reg <= 1'b0;
            end
        end
    end

    // Host request, served in its handshake cycle when the port is free
    reg host_busy_reg;
    reg host_waiting_reg;
    reg host_write_reg;
    reg [1:0] host_select_reg;
    reg [10:0] host_index_reg;
    reg [2:0] host_word_reg;
    reg [63:0] host_wdata_reg;

    wire host_handshake = s_host_valid && s_host_ready;
    wire request_valid = host_waiting_reg || host_handshake;
    wire request_write = host_waiting_reg ? host_write_reg : s_host_write;
    wire [1:0] request_select = host_waiting_reg ? host_select_reg : s_host_select;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low bits of the index address an entry
    wire [10:0] request_index = host_waiting_reg ? host_index_reg : s_host_index;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2:0] request_word = host_waiting_reg ? host_word_reg : s_host_word;
    wire [63:0] request_wdata = host_waiting_reg ? host_wdata_reg : s_host_wdata;
    wire request_store = (request_select == HOST_STORE_EXPOSURE) || (request_select == HOST_STORE_USED);
    wire request_used = request_select == HOST_STORE_USED;
    wire request_adjust = request_store && request_write && (request_word == HOST_STORE_ADJUST);
    wire request_read = request_store && !request_write;
    wire request_other = !request_adjust && !request_read;

    assign s_host_ready = !host_busy_reg && !rst;

    // Undo queue
    reg [UNDO_WIDTH-1:0] undo_mem[0:UNDO_DEPTH-1];
    reg [UNDO_POINTER_WIDTH-1:0] undo_read_reg;
    reg [UNDO_POINTER_WIDTH-1:0] undo_write_reg;
    reg [UNDO_COUNT_WIDTH-1:0] undo_count_reg;

    wire undo_held = undo_count_reg != {UNDO_COUNT_WIDTH{1'b0}};
    wire [UNDO_WIDTH-1:0] undo_input = {
        s_undo_instrument, s_undo_side, s_undo_session, s_undo_quantity, s_undo_notional
    };
    wire [UNDO_WIDTH-1:0] undo_head = undo_held ? undo_mem[undo_read_reg] : undo_input;
    wire undo_waiting = undo_held || s_undo_valid;
    wire [INSTRUMENT_WIDTH-1:0] undo_instrument = undo_head[UNDO_WIDTH-1-:INSTRUMENT_WIDTH];
    wire undo_side = undo_head[SESSION_WIDTH+96];
    wire [SESSION_WIDTH-1:0] undo_session = undo_head[96+:SESSION_WIDTH];
    wire [31:0] undo_quantity = undo_head[64+:32];
    wire [63:0] undo_notional = undo_head[63:0];

    // Pick the update of this cycle
    wire port_free = !clear_reg && !base_valid;
    wire take_commit = port_free && s_commit_add_valid;
    wire take_undo = port_free && !s_commit_add_valid && undo_waiting;
    wire host_turn = port_free && !s_commit_add_valid && !undo_waiting && request_valid;
    wire take_adjust = host_turn && request_adjust;
    wire take_read = host_turn && request_read;
    wire take_other = request_valid && request_other;
    wire host_served = take_adjust || take_read || take_other;

    wire undo_push = s_undo_valid && (undo_held || !take_undo);
    wire undo_pop = take_undo && undo_held;

    // Keys and operands of the update
    reg read_exposure;
    reg read_used;
    reg write_exposure;
    reg write_used;
    reg [ENTRY_WIDTH-1:0] exposure_key;
    reg [SESSION_WIDTH-1:0] used_key;
    reg [64:0] exposure_operand;
    reg [64:0] used_operand;
    reg operand_subtract;

    always @(*) begin
        read_exposure = 1'b0;
        read_used = 1'b0;
        write_exposure = 1'b0;
        write_used = 1'b0;
        exposure_key = request_index[ENTRY_WIDTH-1:0];
        used_key = request_index[SESSION_WIDTH-1:0];
        exposure_operand = {request_wdata[63], request_wdata};
        used_operand = {request_wdata[63], request_wdata};
        operand_subtract = 1'b0;
        if (base_valid) begin
            read_exposure = 1'b1;
            read_used = 1'b1;
            exposure_key = {base_instrument, base_side};
            used_key = base_session;
            exposure_operand = 65'd0;
            used_operand = 65'd0;
        end else if (take_commit) begin
            read_exposure = 1'b1;
            read_used = 1'b1;
            write_exposure = 1'b1;
            write_used = 1'b1;
            exposure_key = {s_commit_add_instrument, s_commit_add_side};
            used_key = s_commit_add_session;
            exposure_operand = {33'd0, s_commit_add_quantity};
            used_operand = {1'b0, s_commit_add_notional};
        end else if (take_undo) begin
            read_exposure = 1'b1;
            read_used = 1'b1;
            write_exposure = 1'b1;
            write_used = 1'b1;
            exposure_key = {undo_instrument, undo_side};
            used_key = undo_session;
            exposure_operand = {33'd0, undo_quantity};
            used_operand = {1'b0, undo_notional};
            operand_subtract = 1'b1;
        end else if (take_adjust || take_read) begin
            read_exposure = !request_used;
            read_used = request_used;
            write_exposure = take_adjust && !request_used;
            write_used = take_adjust && request_used;
            if (take_read) begin
                exposure_operand = 65'd0;
                used_operand = 65'd0;
            end
        end
    end

    // Read stage: the RAMs fetch the old values
    reg fetch_exposure_reg;
    reg fetch_used_reg;
    reg fetch_base_reg;
    reg fetch_host_reg;
    reg fetch_host_used_reg;
    reg [ENTRY_WIDTH-1:0] fetch_exposure_key_reg;
    reg [SESSION_WIDTH-1:0] fetch_used_key_reg;
    reg [64:0] fetch_exposure_operand_reg;
    reg [64:0] fetch_used_operand_reg;
    reg fetch_subtract_reg;

    // Sum stage results, written to the RAMs in the next cycle
    reg store_exposure_reg;
    reg store_used_reg;
    reg [ENTRY_WIDTH-1:0] store_exposure_key_reg;
    reg [SESSION_WIDTH-1:0] store_used_key_reg;
    reg [63:0] store_exposure_value_reg;
    reg [63:0] store_used_value_reg;

    // Results written in the previous cycle, which a read in flight missed
    reg retire_exposure_reg;
    reg retire_used_reg;
    reg [ENTRY_WIDTH-1:0] retire_exposure_key_reg;
    reg [SESSION_WIDTH-1:0] retire_used_key_reg;
    reg [63:0] retire_exposure_value_reg;
    reg [63:0] retire_used_value_reg;

    // Exposure and used notional RAMs
    wire [63:0] exposure_rdata;
    wire [63:0] used_rdata;
    wire used_clear = clear_reg && ({1'b0, clear_index_reg} < SESSION_LIMIT);

    coa_ram_1r1w #(
        .WIDTH     (64),
        .DEPTH     (ENTRIES),
        .ADDR_WIDTH(ENTRY_WIDTH)
    ) u_exposure_ram (
        .clk    (clk),
        .wr_en  (clear_reg || store_exposure_reg),
        .wr_addr(clear_reg ? clear_index_reg : store_exposure_key_reg),
        .wr_data(clear_reg ? 64'd0 : store_exposure_value_reg),
        .rd_en  (read_exposure),
        .rd_addr(exposure_key),
        .rd_data(exposure_rdata)
    );

    coa_ram_1r1w #(
        .WIDTH     (64),
        .DEPTH     (SESSIONS),
        .ADDR_WIDTH(SESSION_WIDTH)
    ) u_used_ram (
        .clk    (clk),
        .wr_en  (used_clear || store_used_reg),
        .wr_addr(clear_reg ? clear_index_reg[SESSION_WIDTH-1:0] : store_used_key_reg),
        .wr_data(clear_reg ? 64'd0 : store_used_value_reg),
        .rd_en  (read_used),
        .rd_addr(used_key),
        .rd_data(used_rdata)
    );

    // Forward the two results that the RAM read missed
    wire [63:0] exposure_old =
        (store_exposure_reg && store_exposure_key_reg == fetch_exposure_key_reg) ?
        store_exposure_value_reg :
        (retire_exposure_reg && retire_exposure_key_reg == fetch_exposure_key_reg) ?
        retire_exposure_value_reg : exposure_rdata;
    wire [63:0] used_old =
        (store_used_reg && store_used_key_reg == fetch_used_key_reg) ? store_used_value_reg :
        (retire_used_reg && retire_used_key_reg == fetch_used_key_reg) ?
        retire_used_value_reg : used_rdata;

    wire [63:0] exposure_sum = saturating_add(
        exposure_old, fetch_exposure_operand_reg, fetch_subtract_reg
    );
    wire [63:0] used_sum = saturating_add(used_old, fetch_used_operand_reg, fetch_subtract_reg);

    // Advance the pipeline
    always @(posedge clk) begin
        if (rst) begin
            fetch_exposure_reg <= 1'b0;
            fetch_used_reg <= 1'b0;
            fetch_base_reg <= 1'b0;
            fetch_host_reg <= 1'b0;
            store_exposure_reg <= 1'b0;
            store_used_reg <= 1'b0;
            retire_exposure_reg <= 1'b0;
            retire_used_reg <= 1'b0;
        end else begin
            fetch_exposure_reg <= write_exposure;
            fetch_used_reg <= write_used;
            fetch_base_reg <= base_valid;
            fetch_host_reg <= take_read;
            store_exposure_reg <= fetch_exposure_reg;
            store_used_reg <= fetch_used_reg;
            retire_exposure_reg <= store_exposure_reg;
            retire_used_reg <= store_used_reg;
        end
    end

    always @(posedge clk) begin
        fetch_host_used_reg <= request_used;
        fetch_exposure_key_reg <= exposure_key;
        fetch_used_key_reg <= used_key;
        fetch_exposure_operand_reg <= exposure_operand;
        fetch_used_operand_reg <= used_operand;
        fetch_subtract_reg <= operand_subtract;
        store_exposure_key_reg <= fetch_exposure_key_reg;
        store_used_key_reg <= fetch_used_key_reg;
        store_exposure_value_reg <= exposure_sum;
        store_used_value_reg <= used_sum;
        retire_exposure_key_reg <= store_exposure_key_reg;
        retire_used_key_reg <= store_used_key_reg;
        retire_exposure_value_reg <= store_exposure_value_reg;
        retire_used_value_reg <= store_used_value_reg;
    end

    // View of the open order's entries
    reg [ENTRY_WIDTH-1:0] view_exposure_key_reg;
    reg [SESSION_WIDTH-1:0] view_used_key_reg;
    reg [63:0] view_exposure_reg;
    reg [63:0] view_used_reg;

    always @(posedge clk) begin
        if (base_valid) begin
            view_exposure_key_reg <= {base_instrument, base_side};
            view_used_key_reg <= base_session;
        end
    end

    // Load the base read, then every result for the same entries. A result joins the view at the
    // end of its sum stage, so the view holds every update taken two or more cycles earlier.
    always @(posedge clk) begin
        if (rst) begin
            view_exposure_reg <= 64'd0;
            view_used_reg <= 64'd0;
        end else begin
            if (fetch_base_reg ||
                (fetch_exposure_reg && fetch_exposure_key_reg == view_exposure_key_reg)) begin
                view_exposure_reg <= exposure_sum;
            end
            if (fetch_base_reg || (fetch_used_reg && fetch_used_key_reg == view_used_key_reg)) begin
                view_used_reg <= used_sum;
            end
        end
    end

    assign view_exposure = view_exposure_reg;
    assign view_used = view_used_reg;

    // Queue undos that are not taken at once
    always @(posedge clk) begin
        if (undo_push) begin
            undo_mem[undo_write_reg] <= undo_input;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            undo_read_reg  <= {UNDO_POINTER_WIDTH{1'b0}};
            undo_write_reg <= {UNDO_POINTER_WIDTH{1'b0}};
            undo_count_reg <= {UNDO_COUNT_WIDTH{1'b0}};
        end else begin
            if (undo_push) begin
                undo_write_reg <= undo_write_reg + 1'b1;
            end
            if (undo_pop) begin
                undo_read_reg <= undo_read_reg + 1'b1;
            end
            if (undo_push && !undo_pop) begin
                undo_count_reg <= undo_count_reg + 1'b1;
            end else if (undo_pop && !undo_push) begin
                undo_count_reg <= undo_count_reg - 1'b1;
            end
        end
    end

    // Hold a host request until it is served and answered
    reg host_done_reg;
    reg [63:0] host_rdata_reg;

    always @(posedge clk) begin
        if (host_handshake) begin
            host_write_reg  <= s_host_write;
            host_select_reg <= s_host_select;
            host_index_reg  <= s_host_index;
            host_word_reg   <= s_host_word;
            host_wdata_reg  <= s_host_wdata;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            host_busy_reg <= 1'b0;
            host_waiting_reg <= 1'b0;
            host_done_reg <= 1'b0;
        end else begin
            host_done_reg <= take_adjust || take_other || fetch_host_reg;
            if (host_handshake) begin
                host_busy_reg <= 1'b1;
            end else if (host_done_reg) begin
                host_busy_reg <= 1'b0;
            end
            host_waiting_reg <= request_valid && !host_served;
        end
    end

    // Return a read with the results still in flight
    always @(posedge clk) begin
        if (fetch_host_reg) begin
            host_rdata_reg <= fetch_host_used_reg ? used_sum : exposure_sum;
        end else if (take_adjust || take_other) begin
            host_rdata_reg <= 64'd0;
        end
    end

    assign m_host_done = host_done_reg;
    assign m_host_rdata = host_rdata_reg;

    // Token strobes and status
    assign m_take_valid = take_commit;
    assign m_take_session = s_commit_add_session;
    assign m_give_valid = take_undo;
    assign m_give_session = undo_session;
    assign event_undo = take_undo;
    assign clearing = clear_reg;

endmodule

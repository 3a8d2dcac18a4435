// Round-robin session pick

module coa_rtx_pick #(
    parameter INDEX_WIDTH = 6
) (
    input  wire [(1<<INDEX_WIDTH)-1:0] requests,
    input  wire [     INDEX_WIDTH-1:0] pointer,
    output wire                        found,
    output wire [     INDEX_WIDTH-1:0] index
);

    localparam COUNT = 1 << INDEX_WIDTH;
    localparam NODES = 2 * COUNT - 1;

    // Take requests at or above the pointer first
    wire [COUNT-1:0] upper = requests & ({COUNT{1'b1}} << pointer);

    // Find the lowest request of each set
    // A tree of two-way picks is used to make the depth grow with the index width rather than
    // with the session count.
    wire [1:0] tree_found;
    wire [INDEX_WIDTH-1:0] tree_index[0:1];
    genvar t;
    genvar k;
    generate
        for (t = 0; t < 2; t = t + 1) begin : g_tree
            wire [NODES-1:0] node_valid;
            wire [INDEX_WIDTH-1:0] node_index[0:NODES-1];

            for (k = 0; k < COUNT; k = k + 1) begin : g_leaf
                localparam [INDEX_WIDTH-1:0] LEAF = k;
                assign node_valid[COUNT-1+k] = t == 0 ? upper[k] : requests[k];
                assign node_index[COUNT-1+k] = LEAF;
            end

            for (k = 0; k < COUNT - 1; k = k + 1) begin : g_node
                assign node_valid[k] = node_valid[2*k+1] || node_valid[2*k+2];
                assign node_index[k] = node_valid[2*k+1] ? node_index[2*k+1] : node_index[2*k+2];
            end

            assign tree_found[t] = node_valid[0];
            assign tree_index[t] = node_index[0];
        end
    endgenerate

    assign found = tree_found[1];
    assign index = tree_found[0] ? tree_index[0] : tree_index[1];

endmodule

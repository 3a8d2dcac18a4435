// Timer wheel encodings

// Not every including module uses every name here
/* verilator lint_off UNUSEDPARAM */

// Transmit timer uses
localparam [2:0] MODE_NONE = 3'd0;
localparam [2:0] MODE_CHECK = 3'd1;
localparam [2:0] MODE_RTO = 3'd2;
localparam [2:0] MODE_PROBE = 3'd3;
localparam [2:0] MODE_KEEPALIVE = 3'd4;
localparam [2:0] MODE_TIME_WAIT = 3'd5;

// Work items of the expiry pipeline
localparam [1:0] KIND_TX = 2'd0;
localparam [1:0] KIND_ACK = 2'd1;
localparam [1:0] KIND_SEGMENT = 2'd2;

/* verilator lint_on UNUSEDPARAM */

// Launch beat merge checker

module coa_launch_beat_checker (
    input wire       clk,
    input wire       rst,
    input wire [1:0] field_offer,
    input wire [1:0] field_write,
    input wire [1:0] overlap,
    input wire [1:0] full
);

    // A late field goes to one slot, and it is written only where it was offered
    assert property (@(posedge clk) disable iff (rst) $onehot0(field_offer))
    else $error("coa_launch_beat: a late field offered to both slots");
    assert property (@(posedge clk) disable iff (rst) (field_write & ~field_offer) == 2'b00)
    else $error("coa_launch_beat: a late field written to a slot it was not offered to");

    // A field that overlaps another or finds the slot full is never written
    assert property (@(posedge clk) disable iff (rst) (field_write & (overlap | full)) == 2'b00)
    else $error("coa_launch_beat: a late field written over an overlap or into a full slot");

endmodule

bind coa_launch_beat coa_launch_beat_checker u_coa_launch_beat_checker (
    .clk        (clk),
    .rst        (rst),
    .field_offer(field_offer),
    .field_write(field_write),
    .overlap    (overlap),
    .full       (full)
);

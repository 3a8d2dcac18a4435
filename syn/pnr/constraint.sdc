# Clock and port constraints of the engine and the risk gate

set period 3103
create_clock -name clk -period $period [get_ports clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Time ports against the clock at one of the unit's own flops
# The flops that drive and take a unit's ports, in the next unit or in the
# MAC, strategy and host logic, hang on the same clock tree. Without the
# reference pin the propagated clock after CTS makes every port-to-flop path
# look one tree insertion delay short of hold.
set reference [lindex [all_registers -clock_pins] 0]

# Inputs come from flops of the MAC, the strategy, the host logic and, at the gate, the engine
set_input_delay -max [expr {$period * 0.20}] -clock clk -reference_pin $reference $inputs
set_input_delay -min [expr {$period * 0.02}] -clock clk -reference_pin $reference $inputs

# Outputs go to flops behind a short wire
set_output_delay -max [expr {$period * 0.20}] -clock clk -reference_pin $reference $outputs
set_output_delay -min [expr {-$period * 0.02}] -clock clk -reference_pin $reference $outputs

# The trigger session and template address a descriptor SRAM in the handshake cycle, in the engine
# and in the gate alike
set trigger [get_ports -quiet {s_trig_session* s_trig_template*}]
if {[llength $trigger] > 0} {
    set_input_delay -max [expr {$period * 0.50}] -clock clk -reference_pin $reference $trigger
}

# Split the rest of the trigger's cycle between the launch and the template store
# The launch passes the trigger to the store's descriptor address in the same cycle, so its
# outputs and the store's inputs of that bus share one period, 0.45 and 0.55 of it.
set descriptor_out [get_ports -quiet -filter "direction == output" {desc_rd_en desc_rd_addr*}]
if {[llength $descriptor_out] > 0} {
    set_output_delay -max [expr {$period * 0.45}] -clock clk -reference_pin $reference $descriptor_out
}
set descriptor_in [get_ports -quiet -filter "direction == input" {desc_rd_en desc_rd_addr*}]
if {[llength $descriptor_in] > 0} {
    set_input_delay -max [expr {$period * 0.55}] -clock clk -reference_pin $reference $descriptor_in
}

# Split the cycle of the launch's header read address with the template store
# A session reset that cuts the current frame turns the header read to the staged order's first
# word in the same cycle, so the address depends on the launch's reset inputs.
set header_address_out [get_ports -quiet -filter "direction == output" hdr_rd_addr*]
if {[llength $header_address_out] > 0} {
    set_output_delay -max [expr {$period * 0.60}] -clock clk -reference_pin $reference $header_address_out
}
set header_address_in [get_ports -quiet -filter "direction == input" hdr_rd_addr*]
if {[llength $header_address_in] > 0} {
    set_input_delay -max [expr {$period * 0.40}] -clock clk -reference_pin $reference $header_address_in
}

# Split the MAC's tready through the arbiter and the launch to the SND.NXT write
# An order's last transfer writes SND.NXT in the same cycle, so the arbiter's order tready, the
# launch's write and the write's readers share the cycle after the MAC's tready arrives.
set order_tready_out [get_ports -quiet -filter "direction == output" s_order_tready]
if {[llength $order_tready_out] > 0} {
    set_output_delay -max [expr {$period * 0.70}] -clock clk -reference_pin $reference $order_tready_out
}
set order_tready_in [get_ports -quiet -filter "direction == input" m_order_tready]
if {[llength $order_tready_in] > 0} {
    set_input_delay -max [expr {$period * 0.30}] -clock clk -reference_pin $reference $order_tready_in
}
set next_write_out [get_ports -quiet -filter "direction == output" nxt_wr_*]
if {[llength $next_write_out] > 0} {
    set_output_delay -max [expr {$period * 0.60}] -clock clk -reference_pin $reference $next_write_out
}
set next_write_in [get_ports -quiet -filter "direction == input" nxt_wr_*]
if {[llength $next_write_in] > 0} {
    set_input_delay -max [expr {$period * 0.40}] -clock clk -reference_pin $reference $next_write_in
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# Coari-TOE clock and port constraints

set period 3103
create_clock -name clk -period $period [get_ports clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Inputs come from flops of the MAC, the strategy and the host logic
set_input_delay -max [expr {$period * 0.20}] -clock clk $inputs
set_input_delay -min [expr {$period * 0.02}] -clock clk $inputs

# Outputs go to flops behind a short wire
set_output_delay -max [expr {$period * 0.20}] -clock clk $outputs
set_output_delay -min [expr {-$period * 0.02}] -clock clk $outputs

# The trigger session and template address the descriptor SRAM in the handshake cycle
set trigger [get_ports -quiet {s_trig_session* s_trig_template*}]
if {[llength $trigger] > 0} {
    set_input_delay -max [expr {$period * 0.50}] -clock clk $trigger
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

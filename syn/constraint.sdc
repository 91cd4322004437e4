# Jackdaw-DAS timing constraints
set clk_period 1875
set clk_port [get_ports clk_i]
create_clock -name core_clock -period $clk_period $clk_port

# Port budgets. A unit's rst_ni carries the top level's synchronized reset, so it gets the data
# budgets and a unit layout times its release as recovery and removal at every asynchronous set
# and clear pin. Synthesis does not time them, and no run times the path from the synchronizer to
# each unit's rst_ni, so these budgets are what that path must meet. The top level's own rst_ni
# reaches only the synchronizer, whose release is asynchronous by design.
set top_level [expr {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "jd_top"}]
if {$top_level} {
  set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
} else {
  set data_inputs [all_inputs -no_clocks]
}

# Pick a flip-flop clock pin of the unit
set reference_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_pin $pin
    break
  }
}
if {$reference_pin eq ""} {
  error "constraint.sdc: no flip-flop clock pin for the input budgets"
}

# Count both input delays from that clock pin, because the registers that drive the inputs hang on
# the same clock tree. The timer keeps one reference pin for each port and clock edge, so the
# maximum cannot count from the clock port while the minimum counts from the pin. Before clock tree
# synthesis the pin has no latency.
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock -reference_pin $reference_pin \
  $data_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock -reference_pin $reference_pin \
  $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]

# Leave the top level's asynchronous reset input to the synchronizer
if {$top_level} {
  set_false_path -from [get_ports rst_ni]
}

# One file for every top: amb_top (make synth), the layout build's amb_pnr_top and its units
# amb_pnr_hub and amb_pnr_collar (make pnr). A unit without the TAP has no tck.
set has_tap [expr {[llength [get_ports -quiet tck]] > 0}]

# CLOCKS
# The flow reads the core period from the clk_period line for its mapping step.
set clk_period 2222
set tck_period 20000

create_clock -name clk -period $clk_period [get_ports clk]
if {$has_tap} {
  create_clock -name tck -period $tck_period [get_ports tck]

  # Every crossing between the two goes through a synchronizer or a four-phase handshake.
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]
}

# PORT DELAYS
# Delays outside the block, as a share of the period of the clock that launches or captures
set input_max 0.30
set input_min 0.05
set output_max 0.30
set output_min 0.00

set tap_inputs {}
set tap_outputs {}
if {$has_tap} {
  set tap_inputs {tms tdi trst_n}
  set tap_outputs {tdo tdo_en}
}
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $tap_inputs [get_name $port]] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $tap_outputs [get_name $port]] < 0} {
    lappend core_outputs $port
  }
}

set_input_delay -max [expr {$clk_period * $input_max}] -clock clk $core_inputs
set_input_delay -min [expr {$clk_period * $input_min}] -clock clk $core_inputs
set_output_delay -max [expr {$clk_period * $output_max}] -clock clk $core_outputs
set_output_delay -min [expr {$clk_period * $output_min}] -clock clk $core_outputs

if {$has_tap} {
  set_input_delay -max [expr {$tck_period * $input_max}] -clock tck [get_ports $tap_inputs]
  set_input_delay -min [expr {$tck_period * $input_min}] -clock tck [get_ports $tap_inputs]
  set_output_delay -max [expr {$tck_period * $output_max}] -clock tck [get_ports $tap_outputs]
  set_output_delay -min [expr {$tck_period * $output_min}] -clock tck [get_ports $tap_outputs]
}

# EXCEPTIONS
# trst_n resets every TCK flop straight, except the bridge's TCK synchronizer of the core reset and
# its owed record (owed and update_start), which reset from the core reset, and the access
# payload, which has no reset. TMS is held high around the release, so on the first TCK edge the
# controller stays in Test-Logic-Reset. Only the synchronizer stages, the bridge's warm-up chain
# (tap_warm) and its core_live can leave their reset value on that edge, and a release too late
# for it only delays each of them by one edge. Recovery to that edge therefore does not matter.
if {$has_tap} {
  set_false_path -from [get_ports trst_n]
}

# rst_n reaches only the reset pins of the core reset synchronizer, whose later stages load their
# own reset value on the release edge, so only the first stage can go metastable and the chain
# resolves it. Through that synchronizer it resets the core and the bridge's TCK synchronizer of
# the core reset, whose output the bridge's core_live samples as data. A falling rst_n therefore
# reaches the D pin of core_live at any time, as it reaches the first stage of a data
# synchronizer, and that path is false too. The release reaches core_live from a TCK flop and is
# timed. A collar unit has no synchronizer: its rst_n is the hub's synchronized core reset and is
# timed like any input.
if {[llength [get_pins -hierarchical -quiet *u_rst_sync.stage*/D]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# The first flop of each data synchronizer samples an asynchronous signal by design. It is the one
# whose start points all lie outside its own chain, because the stage names depend on the width.
set sync_first {}
foreach pin [get_pins -hierarchical *_sync.stage*/D] {
  set name [get_full_name $pin]
  set chain [string range $name 0 [string first .stage $name]]
  set inside 0
  foreach start [get_fanin -to $pin -startpoints_only -flat] {
    if {[string first $chain [get_full_name $start]] == 0} {
      set inside 1
    }
  }
  if {!$inside} {
    lappend sync_first $pin
  }
}
if {[llength $sync_first] > 0} {
  set_false_path -to $sync_first
} elseif {$has_tap} {
  error "no synchronizer first flops found"
}

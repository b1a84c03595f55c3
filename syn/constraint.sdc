# =============================================================================
# constraint.sdc : core and APB clocks with port delays
# =============================================================================

# ASAP7 time unit is the picosecond. The flow reads the first clk_period below
# as the synthesis target.
set clk_period  1667
set pclk_period 1667

# Port budgets as a fraction of the clock period
set io_max_pct 0.20

# Clock tree and jitter allowance until layout builds the tree. The setup
# share is 10 % of the period, the part of a stage that is not logic or setup.
set setup_uncertainty 167
set hold_uncertainty  30
set clock_slew        40

# Ports are driven by a small buffer and load a few standard inputs (four
# BUFx2 inputs of about 0.5 fF each)
set drive_cell  BUFx2_ASAP7_75t_R
set output_load 2.0

# Clock-to-output of the driving flop at the fast corner, and the hold time
# taken for the receiving flop
set input_min  30
set output_min 0

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

create_clock -name core_clock -period $clk_period [get_ports i_clk]

set apb_inputs  {i_presetn i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot}
set apb_outputs {o_prdata o_pready o_pslverr}

set has_apb [expr {[llength [get_ports -quiet i_pclk]] > 0}]

if {$has_apb} {
  create_clock -name apb_clock -period $pclk_period [get_ports i_pclk]

  # The clocks are asynchronous. A crossing path ends only at a synchronizer
  # input or at a register that samples the pk_cdc_req data word, which its
  # source loads together with the request toggle and the destination reads
  # after the synchronizer, at least STAGES + 1 of its cycles later. Each
  # crossing path is therefore bounded to one destination period, clock
  # latency excluded, which keeps the word settled before it is read and the
  # synchronizer inputs within one cycle of skew. Hold between unrelated
  # edges has no meaning, so it is not checked across the clocks.
  set_max_delay $pclk_period -ignore_clock_latency \
    -from [get_clocks core_clock] -to [get_clocks apb_clock]
  set_max_delay $clk_period -ignore_clock_latency \
    -from [get_clocks apb_clock] -to [get_clocks core_clock]
  set_false_path -hold -from [get_clocks core_clock] -to [get_clocks apb_clock]
  set_false_path -hold -from [get_clocks apb_clock] -to [get_clocks core_clock]
}

set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold  $hold_uncertainty  [all_clocks]
set_clock_transition $clock_slew [all_clocks]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# A bus port may come back bit by bit, so the index is dropped before the
# name is compared with the APB list.
proc core_ports {ports apb_names} {
  set selected {}
  foreach port $ports {
    set name [regsub {\[[0-9]+\]$} [get_name $port] {}]
    if {[lsearch -exact $apb_names $name] < 0} {
      lappend selected $port
    }
  }
  return $selected
}

if {$has_apb} {
  set core_inputs  [core_ports [all_inputs -no_clocks] $apb_inputs]
  set core_outputs [core_ports [all_outputs] $apb_outputs]
} else {
  set core_inputs  [all_inputs -no_clocks]
  set core_outputs [all_outputs]
}

set core_io_max [expr {$clk_period * $io_max_pct}]
set_input_delay  -max $core_io_max -clock core_clock $core_inputs
set_input_delay  -min $input_min   -clock core_clock $core_inputs
set_output_delay -max $core_io_max -clock core_clock $core_outputs
set_output_delay -min $output_min  -clock core_clock $core_outputs

if {$has_apb} {
  set apb_io_max [expr {$pclk_period * $io_max_pct}]
  set_input_delay  -max $apb_io_max -clock apb_clock [get_ports $apb_inputs]
  set_input_delay  -min $input_min  -clock apb_clock [get_ports $apb_inputs]
  set_output_delay -max $apb_io_max -clock apb_clock [get_ports $apb_outputs]
  set_output_delay -min $output_min -clock apb_clock [get_ports $apb_outputs]
}

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell $drive_cell -pin Y [all_inputs -no_clocks]
set_load $output_load [all_outputs]

# =============================================================================
# constraint.sdc : core and APB clocks with port delays
# =============================================================================

# ASAP7 time unit is the picosecond. The flow reads the first clk_period below
# as the synthesis target.
set clk_period  1667
set pclk_period 10000

# Port budgets as a fraction of the clock period
set io_max_pct 0.20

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

  # The APB side reaches the core only through the pk_sync request and
  # acknowledge flops and the pk_cdc_req data word. That word is held stable
  # for the synchronizer latency before the destination samples it, so no
  # path between the clocks needs single-cycle timing.
  set_clock_groups -asynchronous -group core_clock -group apb_clock
}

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

# times in ps and loads in fF, the units of the ASAP7 standard cell libraries
set core_period 1876
set xg_period 6400
set g_period 8000

# Every unit port is a register-to-register connection with a neighbouring unit or an external
# interface. Each side may take 30% of the period, and the earliest change of an input is the
# clock-to-output delay of the driving flip-flop, taken as zero, so hold is checked for the
# fastest case.
set max_share 0.3
set min_delay 0

# clocks: the core units take clk, the port wrappers clk_core, clk_rx and clk_tx
if {[llength [get_ports -quiet clk]] > 0} {
  set core_clock_port [get_ports clk]
} else {
  set core_clock_port [get_ports clk_core]
}
create_clock -name clk_core -period $core_period $core_clock_port
set line_ports {}

if {[llength [get_ports -quiet clk_rx]] > 0} {
  if {[llength [get_ports -quiet xgmii_*]] > 0} {
    set line_period $xg_period
    set rx_ports [get_ports {xgmii_rxd* xgmii_rxc*}]
    set tx_ports [get_ports {xgmii_txd* xgmii_txc*}]
  } else {
    set line_period $g_period
    set rx_ports [get_ports {gmii_rxd* gmii_rx_dv gmii_rx_er}]
    set tx_ports [get_ports {gmii_txd* gmii_tx_en gmii_tx_er}]
  }
  create_clock -name clk_rx -period $line_period [get_ports clk_rx]
  create_clock -name clk_tx -period $line_period [get_ports clk_tx]

  # Data crosses between the three clocks only through the gray-coded FIFOs and the
  # synchronizers, which tolerate any phase, so the crossings are not timed.
  set_clock_groups -asynchronous -name line_clocks -group clk_core -group clk_rx -group clk_tx

  # The line resets enter only reset synchronizers, so they have no timing relation to any clock.
  set line_resets [get_ports {rst_rx_n rst_tx_n}]
  set_input_delay -max -clock clk_core 0 $line_resets
  set_input_delay -min -clock clk_core 0 $line_resets
  set_false_path -from $line_resets

  set line_delay [expr {$max_share * $line_period}]
  set_input_delay -max -clock clk_rx $line_delay $rx_ports
  set_input_delay -min -clock clk_rx $min_delay $rx_ports
  set_output_delay -max -clock clk_tx $line_delay $tx_ports
  set_output_delay -min -clock clk_tx $min_delay $tx_ports

  foreach port [concat $rx_ports $tx_ports $line_resets] {
    lappend line_ports [get_full_name $port]
  }
}

proc core_side {ports} {
  set core {}
  foreach port $ports {
    if {[lsearch -exact $::line_ports [get_full_name $port]] < 0} {
      lappend core $port
    }
  }
  return $core
}
set core_ports [core_side [all_inputs -no_clocks]]
set core_outputs [core_side [all_outputs]]

# core side, the synchronized core reset included, so recovery and removal are timed
set core_delay [expr {$max_share * $core_period}]
set_input_delay -max -clock clk_core $core_delay $core_ports
set_input_delay -min -clock clk_core $min_delay $core_ports
set_output_delay -max -clock clk_core $core_delay $core_outputs
set_output_delay -min -clock clk_core $min_delay $core_outputs

# boundary electrical
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# Extracted timing model of one module, for timing its parent without its
# cells. Only the clock is set, so the model holds the module's own delays.
foreach name {STA_NETLIST STA_TOP STA_LIBS STA_PERIOD STA_MODEL} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts stderr "model.tcl: $name is not set"
    exit 1
  }
}
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
create_clock -name clk -period $::env(STA_PERIOD) [get_ports clk]
write_timing_model -library_name $::env(STA_TOP)_model $::env(STA_MODEL)
exit 0

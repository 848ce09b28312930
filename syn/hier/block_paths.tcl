# Worst setup paths of a parent between its own flops, its ports and the pins of one block model
foreach name {STA_NETLIST STA_TOP STA_BLOCK STA_SDC STA_LIBS} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    puts stderr "block_paths.tcl: $name is not set"
    exit 1
  }
}

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
if { [llength [get_ports -quiet rst_n]] > 0 } {
  set_false_path -from [get_ports rst_n]
}

# Pins of the block instances, and the parent's own flops
set blocks [get_cells -hierarchical -filter "ref_name == $::env(STA_BLOCK)"]
if { [llength $blocks] == 0 } {
  puts stderr "block_paths.tcl: no instance of $::env(STA_BLOCK)"
  exit 1
}
set block_out {}
set block_in {}
foreach block $blocks {
  foreach pin [get_pins -of_objects $block] {
    if { [get_property $pin is_clock] } {
      continue
    }
    if { [get_property $pin direction] == "output" } {
      lappend block_out $pin
    } else {
      lappend block_in $pin
    }
  }
}
set flops {}
foreach register [all_registers] {
  if { [get_property $register ref_name] != $::env(STA_BLOCK) } {
    lappend flops $register
  }
}

proc worst { label args } {
  set paths [find_timing_paths -path_delay max {*}$args]
  if { [llength $paths] == 0 } {
    puts [format "%-40s none" $label]
    return
  }
  set path [lindex $paths 0]
  puts [format "%-40s %8.1f  %s -> %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set inputs [all_inputs -no_clocks]
worst "block clock to parent flop" -from $blocks -to $flops
worst "block clock to block input" -from $blocks -to $block_in
worst "parent flop to block input" -from $flops -to $block_in
worst "input port through a block to a flop" -from $inputs -through $block_out -to $flops
worst "input port through a block to a block" -from $inputs -through $block_out -to $block_in
worst "input port to block input" -from $inputs -to $block_in
worst "block output to output port" -through $block_out -to [all_outputs]

# Elaborate the full design once, give every unique module a plain name and
# write it out for the per-module synthesis runs
yosys -import

foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty -lib $lib
}
read_verilog -defer -sv -DSYNTHESIS -I$::env(SYN_INCDIR) {*}$::env(SYN_RTL)
hierarchy -check -top $::env(SYN_TOP)
yosys proc
opt_clean -purge

# Module names
# The frontend names a parameterized module $paramod\name\P=value, or by a
# hash when the parameter list is long. We keep the base name and add the
# values or the first eight hash digits.
set modules [split [string trim [tee -q -s result.string select -list-mod =A:blackbox %n]] "\n"]
foreach module $modules {
  if { [regexp {^\$paramod\$([0-9a-f]{8})[0-9a-f]*\\(.*)$} $module -> hash base] } {
    set name ${base}_$hash
  } elseif { [regexp {^\$paramod\\([^\\]+)\\(.*)$} $module -> base values] } {
    set suffix ""
    foreach pair [split $values "\\"] {
      regexp {^([A-Za-z0-9_]+)=s?32'([01]+)$} $pair -> param bits
      append suffix "_${param}[expr 0b$bits]"
    }
    set name $base$suffix
  } else {
    continue
  }
  # Renaming a module leaves its instances alone, so they are retyped too
  yosys rename $module $name
  chtype -map $module $name
}

# Module list, largest first
# Multipliers take most of the mapping time, so each one counts as 100 cells
# and the largest modules are started first.
set list [open $::env(SYN_OUT)/modules.txt w]
set modules [split [string trim [tee -q -s result.string select -list-mod =A:blackbox %n]] "\n"]
set costs {}
foreach module $modules {
  set cells [llength [split [tee -q -s result.string select -list =$module/c:*] "\n"]]
  set products [llength [split [tee -q -s result.string select -list =$module/t:\$mul] "\n"]]
  lappend costs [list $module [expr { $cells + 100 * $products }]]
}
foreach entry [lsort -integer -decreasing -index 1 $costs] {
  puts $list [lindex $entry 0]
}
close $list

write_rtlil $::env(SYN_OUT)/elab.il

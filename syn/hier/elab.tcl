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

# Module hierarchy
# One line per module with the modules it instances, for the bottom-up
# timing runs
set hier [open $::env(SYN_OUT)/hierarchy.txt w]
foreach module $modules {
  set children [tee -q -s result.string select -list-mod =$module/c:* %M =A:blackbox %d]
  puts $hier [string trim "$module [join [split [string trim $children] "\n"] " "]"]
}
close $hier

# Written under another name and renamed, so that a module run starting
# meanwhile reads either the old or the new design whole
write_rtlil $::env(SYN_OUT)/elab.il.new
file rename -force $::env(SYN_OUT)/elab.il.new $::env(SYN_OUT)/elab.il

# Module fingerprints
# Each module netlist depends on rtlil/<module>.il, which is rewritten only
# when the module's elaborated text changes. Private names carry a counter
# that runs over the whole design, and source attributes carry line numbers,
# so the names are numbered per module and the attributes dropped first.
# Memory names and function results keep the counter ($81252), which is
# then renumbered in order of appearance.
proc counter_map { text } {
  set numbers [dict create]
  foreach number [regexp -all -inline {\$[0-9]+} $text] {
    if { ![dict exists $numbers $number] } {
      dict set numbers $number "\$#[expr { [dict size $numbers] + 1 }]"
    }
  }

  # Longest first, so that $8125 never replaces the start of $81252
  set entries {}
  dict for {number name} $numbers {
    lappend entries [list [string length $number] $number $name]
  }
  set map {}
  foreach entry [lsort -integer -decreasing -index 0 $entries] {
    lappend map [lindex $entry 1] [lindex $entry 2]
  }
  return $map
}

yosys rename -enumerate =A:blackbox %n
setattr -unset src =A:blackbox %n
setattr -mod -unset src =A:blackbox %n
file mkdir $::env(SYN_OUT)/rtlil
foreach module $modules {
  set path $::env(SYN_OUT)/rtlil/$module.il
  select =$module
  write_rtlil -selected $path.new
  select -clear
  set file [open $path.new]
  set text [regsub -line -all {^(#|autoidx ).*$} [read $file] ""]
  close $file
  set text [string map [counter_map $text] $text]
  file delete $path.new
  set old ""
  if { [file exists $path] } {
    set file [open $path]
    set old [read $file]
    close $file
  }
  if { $text ne $old } {
    set file [open $path w]
    puts -nonewline $file $text
    close $file
  }
}

# yosys -c dv/gate/plain_units.tcl -- <netlist> <top> <folder> <split> <liberty>...
lassign $argv netlist top folder split
set liberty [lrange $argv 4 end]

proc children {module} {
  set found {}
  foreach child [yosys tee -q -s result.string select -list-mod $module/t:* %M] {
    if {$child ne ""} { lappend found $child }
  }
  return $found
}

proc below {module} {
  set found {}
  foreach child [children $module] {
    lappend found $child {*}[below $child]
  }
  return [lsort -unique $found]
}

proc definition {module} {
  return [lindex [split $module "\$"] 0]
}

# Units are the netlist modules under the top, and under each unit whose
# definition is named in split. They are found before the cells are read.
yosys read_verilog $netlist
set units [children $top]
foreach module $units {
  if {[definition $module] in [split $split ", "]} { lappend units {*}[children $module] }
}
set units [lsort -unique $units]
if {[llength $units] == 0} { error "no unit modules under $top in $netlist" }

# a unit comes after every unit inside it
set order {}
foreach module $units { lappend order [list [llength [below $module]] $module] }
set units {}
foreach pair [lsort -integer -index 0 $order] { lappend units [lindex $pair 1] }

foreach lib $liberty { yosys read_liberty -ignore_miss_func $lib }
yosys hierarchy -check -top $top

# The flow names a module after its definition and first instance, and each
# unit is renamed to its definition name for Verilator.
set names {}
foreach module $units {
  set name [definition $module]
  if {$name in $names} { set name ${name}_[llength $names] }
  if {$name ne $module} {
    yosys rename $module $name
    yosys chtype -map $module $name
  }
  lappend names $name
}
yosys setattr -mod -unset keep_hierarchy
foreach name $names { yosys setattr -mod -set keep_hierarchy 1 $name }

# Verilator writes the ports of a library wrapper without escapes, so a port
# named after an interface member (cfg.sof_s1) is renamed in every file
set ports {}
foreach name $names {
  foreach wire [yosys tee -q -s result.string select -list $name/x:*] {
    set port [join [lrange [split $wire /] 1 end] /]
    if {$port ne "" && ![regexp {^[A-Za-z_][A-Za-z0-9_$]*$} $port]} { lappend ports $port }
  }
}
set renames {}
foreach port [lsort -unique $ports] {
  lappend renames "\\$port " "[regsub -all {[^A-Za-z0-9_]} $port _] "
}

# Each unit is flattened into its cells' Liberty functions, written and
# dropped before the next one, because the whole top flattened at once does
# not fit in 7 GB. Redundant wire names are purged, which halves the
# Verilator build. A cell without a function stays a black box, so only
# gates and other units may remain.
file mkdir $folder
foreach name [linsert $names end $top] {
  yosys flatten -noscopeinfo $name
  yosys opt_clean -purge $name
  set others [list $name/t:* $name/t:\$* %d]
  foreach unit $names { lappend others $name/t:$unit %d }
  yosys select -assert-none {*}$others
  yosys select $name
  yosys write_verilog -noattr -selected $folder/$name.v
  yosys select -clear
  if {$name ne $top} { yosys delete $name }
}

# Verilator refuses a line of more than 40,000 tokens, which the port
# connections of a wide unit reach, so long lines are broken at each comma.
foreach file [glob $folder/*.v] {
  set channel [open $file]
  set text [read $channel]
  close $channel

  set present {}
  set plain {}
  foreach {escaped name} $renames {
    if {[string first $escaped $text] >= 0} {
      lappend present $escaped $name
      lappend plain [string trim $name]
    }
  }
  if {[llength $present] > 0} {
    if {[regexp "(?:wire|reg|input|output|inout)(?: \\\[\[^\]\]*\\\])? ([join $plain |]);" $text declaration clash]} {
      error "$clash is already declared in $file"
    }
    set text [string map $present $text]
  }

  set lines {}
  foreach line [split $text "\n"] {
    if {[string length $line] > 10000} { set line [string map {", " ",\n    "} $line] }
    lappend lines $line
  }
  set channel [open $file w]
  puts -nonewline $channel [join $lines "\n"]
  close $channel
}

set list [open $folder/units.txt w]
puts $list [join $names "\n"]
close $list

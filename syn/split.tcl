# Name the modules that are mapped alone

set top $::env(DESIGN_NAME)
set keep $::env(ORB_KEEP_MODULES)

# Name every kept parameter set after its module and a hash of its parameters.
# The names must not change between runs, so that an unchanged module gives
# the same checkpoint.
set parts {}
foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
  regsub {^\$paramod(\$[0-9a-f]+)?\\([^\\]+).*$} $module {\2} base
  if { $module ne $top && [lsearch -exact $keep $base] < 0 } {
    continue
  }
  set name $module
  if { [string match {$paramod*} $module] } {
    set hash [string range [exec printf %s $module | sha1sum] 0 7]
    set name ${base}_$hash
    chtype -map $module $name
    yosys rename $module $name
  }
  lappend parts $name
}

set manifest [open $::env(ORB_PARTS_LIST) w]
puts $manifest [join $parts "\n"]
close $manifest

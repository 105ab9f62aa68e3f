# ARGUMENTS
array set option {-params {} -dont_use {} -threads 1 -stages {}}
foreach {name value} $argv {
  set option($name) $value
}
foreach name {-top -out -sdc -list -libs} {
  if {![info exists option($name)]} {
    error "synth.tcl: $name is required"
  }
}
set top $option(-top)
set out $option(-out)
file mkdir $out

# SOURCE LIST
# Files that have not landed yet are left out with a warning, so a unit that
# needs one fails at the link while the other units still build.
proc read_list {list_file sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set base [file dirname [file normalize $list_file]]
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.*)$} $word -> folders]} {
        foreach folder [split [string trimright $folders +] +] {
          lappend includes [file join $base $folder]
        }
      } elseif {[regexp {^-F$|^-f$} $word]} {
        error "synth.tcl: nested lists are not supported in $list_file"
      } else {
        set path [file join $base $word]
        if {[file exists $path]} {
          lappend sources $path
        } else {
          flow_warning "source $path is missing and left out"
        }
      }
    }
  }
}

set sources {}
set includes {}
read_list $option(-list) sources includes

# PARAMETERS OF THE TOP
# A unit takes only the build parameters that it declares.
proc declared_parameters {sources top} {
  foreach path $sources {
    set channel [open $path r]
    set text [read $channel]
    close $channel
    if {[regexp "(?:^|\\n)\\s*module\\s+$top\\M(.*?)\\)\\s*;" $text -> header]} {
      return [regexp -all -inline {parameter\s+(?:int\s+unsigned\s+|int\s+|logic\s+)?([A-Za-z_][A-Za-z0-9_]*)} $header]
    }
  }
  return {}
}

set declared {}
foreach {match name} [declared_parameters $sources $top] {
  lappend declared $name
}
set parameters {}
foreach pair $option(-params) {
  set name [lindex [split $pair =] 0]
  if {$name in $declared} {
    lappend parameters $pair
  }
}

# LIBRARIES
# The standard cells come first because the first library sets the time unit
# and the macro libraries are in nanoseconds.
set_thread_count $option(-threads)
read_liberty $option(-libs)
if {[llength $option(-dont_use)] > 0} {
  set_dont_use -quiet $option(-dont_use)
}

# DESIGN
set read_options [list -top $top]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach pair $parameters {
  lappend read_options -parameter $pair
}
read_rtl {*}$read_options $sources
set_design_rules -same_polarity
read_sdc -read_dir [file dirname [file normalize $option(-sdc)]] $option(-sdc)

# The stages guide the equivalence checker and leave the netlist unchanged.
if {$option(-stages) ne {}} {
  synthesize -stages $option(-stages)
} else {
  synthesize
}

# REPORTS
set channel [open [file join $out parameters.txt] w]
puts $channel "top $top"
foreach pair $parameters {
  puts $channel "parameter $pair"
}
close $channel

report_results > [file join $out results.rpt]
report_checks -path_count 20 -digits 1 > [file join $out timing.rpt]
# Every endpoint is listed, so a stage can be looked up after the run.
report_checks -path_count 10000000 -format end -digits 1 > [file join $out endpoints.rpt]
report_estimate -path_count 4 > [file join $out estimate.rpt]
report_cell_usage -flat > [file join $out cells.rpt]
report_memories > [file join $out memories.rpt]
write_netlist -flat [file join $out $top.v]

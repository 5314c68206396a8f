# Synthesis of one top from its file lists, driven by SYNTH_* variables

proc env_or_fail {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 1
  }
  return $::env($name)
}

# File lists hold paths, nested -f lists, +incdir+ folders and // comments
proc read_file_list {path files_var includes_var} {
  upvar $files_var files
  upvar $includes_var includes
  set handle [open $path]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      lappend words $word
    }
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      read_file_list [lindex $words $index] files includes
    } elseif {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } else {
      lappend files $word
    }
  }
}

set top [env_or_fail SYNTH_TOP]
set lists [env_or_fail SYNTH_LISTS]
set sdc [env_or_fail SYNTH_SDC]
set out [env_or_fail SYNTH_OUT]
set libs [env_or_fail SYNTH_LIBS]

# Libraries, standard cells first
foreach lib $libs {
  read_liberty $lib
}
if {[info exists ::env(SYNTH_DONT_USE)]} {
  set_dont_use $::env(SYNTH_DONT_USE)
}
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

# Design
set files {}
set includes {}
foreach list $lists {
  read_file_list $list files includes
}
set options {}
foreach dir $includes {
  lappend options -include $dir
}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend options -parameter $parameter
  }
}
read_rtl -top $top -undefined fixed {*}$options {*}$files

# Registers keep their polarity and their source names so that the
# equivalence check can pair them one to one
set_design_rules -same_polarity
set_register_policy keep
link_design $top
read_sdc $sdc
file mkdir $out/out
synthesize -stages $out/out/stages -words $out/out/words.v

report_results
report_cell_usage
report_checks -path_count 5
write_netlist $out/out/net.v

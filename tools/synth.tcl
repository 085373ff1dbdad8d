# ARGUMENTS
set lists {}
set libs {}
set dont_use {}
set stages {}
set reset ""
set stages_dir ""
set threads 1
foreach {key value} $argv {
  switch -- $key {
    -top      { set top $value }
    -sdc      { set sdc $value }
    -out      { set out $value }
    -list     { lappend lists $value }
    -lib      { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -reset    { set reset $value }
    -threads  { set threads $value }
    -stage    { lappend stages $value }
    -stages_dir { set stages_dir $value }
    default   { error "unknown argument $key" }
  }
}
foreach name {top sdc out} {
  if {![info exists $name]} { error "-$name is required" }
}
if {[llength $lists] == 0} { error "no file list given" }

# FILE LISTS
# Option files use the simulator's forms: -f, +incdir+ and +define+.
set sources {}
set includes {}
set defines {}

proc read_file_list {path} {
  global sources includes defines
  if {![file readable $path]} { error "file list $path cannot be read" }
  set channel [open $path]
  set text [read $channel]
  close $channel
  set nested 0
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    foreach word [regexp -all -inline {\S+} $line] {
      if {$nested} {
        read_file_list $word
        set nested 0
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[string match +incdir+* $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} { lappend includes $dir }
        }
      } elseif {[string match +define+* $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} { lappend defines $define }
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        error "$path: option $word is not understood"
      } else {
        lappend sources $word
      }
    }
  }
}

foreach list $lists { read_file_list $list }

# LIBRARIES AND DESIGN
read_liberty $libs
if {[llength $dont_use] > 0} { set_dont_use $dont_use }

set read_options {}
foreach dir $includes { lappend read_options -include $dir }
foreach define $defines { lappend read_options -define $define }
read_rtl -top $top {*}$read_options {*}$sources

set_thread_count $threads
if {$reset ne ""} { set_reset_inputs $reset }
set_design_rules -same_polarity

# BUILD
# The inner stages guide the equivalence check of this netlist and of the
# layouts made from it.
read_sdc $sdc
if {$stages_dir ne ""} {
  synthesize -stages $stages_dir
} else {
  synthesize
}

# REPORTS
file mkdir $out
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 5 > $out/paths.rpt
report_cell_usage > $out/cells.rpt

# STAGES
# A unit that names its pipeline registers STAGE_* gets the worst path into
# each stage, also where the stage sits in a submodule.
proc stage_registers {stage} {
  concat [get_cells -quiet -hierarchical ${stage}_*] [get_cells -quiet -hierarchical *.${stage}_*]
}

set stage_report [open $out/stages.rpt w]
foreach stage $stages {
  puts $stage_report "Stage $stage: [llength [stage_registers $stage]] registers"
}
close $stage_report
foreach stage $stages {
  set registers [stage_registers $stage]
  if {[llength $registers] > 0} {
    report_checks -to $registers -path_count 1 >> $out/stages.rpt
  }
}

write_netlist $out/$top.v

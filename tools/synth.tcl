# gatesyn synthesis of one top; settings come from the environment (tools/tools.mk)

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# file list words, nested -f lists read from the current folder
proc read_file_list {path} {
  set words {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all -line {//.*$} $text {} text
  regsub -all -line {#.*$} $text {} text
  set tokens [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $tokens]} {incr i} {
    set token [lindex $tokens $i]
    if {$token eq "-f"} {
      incr i
      lappend words {*}[read_file_list [lindex $tokens $i]]
    } elseif {[string match +incdir+* $token]} {
      lappend ::include_dirs {*}[lrange [split $token +] 2 end]
    } else {
      lappend words $token
    }
  }
  return $words
}

set top [env_or SYN_TOP lpw_top]
set out_dir [env_or SYN_OUT build/synth]
set parameters [env_or SYN_PARAMETERS ""]
set include_dirs {}
set sources [read_file_list $::env(SYN_FILELIST)]
file mkdir $out_dir

set_thread_count [env_or SYN_THREADS 1]

# standard cells first, they set the units; macros last
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
set_dont_use [env_or SYN_DONT_USE {}]

# registers keep their polarity so that equivalence checks line up
set_design_rules -same_polarity

# share of the period that synthesis builds for, below 1 to keep room for layout
set aim [env_or SYN_AIM ""]
if {$aim ne ""} {
  set_layout_estimate -figures [list aim $aim]
}

set resets [env_or SYN_RESETS {}]
if {$resets ne ""} {
  set_reset_inputs $resets
}

set rtl_options [list -top $top]
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
foreach dir $include_dirs {
  lappend rtl_options -include $dir
}
read_rtl {*}$rtl_options {*}$sources
link_design $top

foreach sdc $::env(SYN_SDC) {
  read_sdc $sdc
}

# inner stages guide the equivalence check of this netlist
set synth_options [list -effort [env_or SYN_EFFORT medium]]
set stages [env_or SYN_STAGES ""]
if {$stages ne ""} {
  lappend synth_options -stages $stages
}
synthesize {*}$synth_options

write_netlist $out_dir/$top.v

# reports, split out of the log by tools/tools.mk
report_results
puts "== paths"
report_checks -path_count 20
puts "== end"
puts "== crossings"
foreach {from to} {pclk clk clk pclk} {
  puts "-- $from to $to"
  report_checks -from [get_clocks $from] -to [get_clocks $to] -group_path_count 5 -format end
}
puts "== end"
puts "== cells"
report_cell_usage -flat
puts "== end"

# worst slack and failing endpoints by top-level instance, ports as one group
set unit_worst [dict create]
set unit_failing [dict create]
set unit_pin [dict create]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set name [get_full_name $pin]
  if {[get_property $pin is_port]} {
    set unit ports
  } elseif {[string first . $name] < 0} {
    set unit $top
  } else {
    set unit [lindex [split $name .] 0]
  }
  if {![dict exists $unit_worst $unit] || $slack < [dict get $unit_worst $unit]} {
    dict set unit_worst $unit $slack
    dict set unit_pin $unit $pin
  }
  dict incr unit_failing $unit [expr {$slack < 0}]
}
set units [open $out_dir/units.txt w]
puts $units [format "%-16s %12s %8s" unit worst_ps failing]
foreach unit [lsort [dict keys $unit_worst]] {
  puts $units [format "%-16s %12.1f %8d" $unit [dict get $unit_worst $unit] [dict get $unit_failing $unit]]
}
close $units
set unit_paths [open $out_dir/unit_paths.rpt w]
close $unit_paths
foreach unit [lsort [dict keys $unit_worst]] {
  if {[dict get $unit_worst $unit] < 0} {
    report_checks -to [dict get $unit_pin $unit] >> $out_dir/unit_paths.rpt
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
foreach parameter $parameters {
  lassign [split $parameter =] name value
  puts $summary "[string tolower $name] $value"
}
puts $summary "period_ps [env_or SYN_PERIOD_PS unknown]"
set wns [worst_slack -max]
if {$wns >= 1e29} {
  puts $summary "worst_setup_slack_ps untimed"
} else {
  puts $summary "worst_setup_slack_ps [format %.1f $wns]"
}
puts $summary "total_negative_slack_ps [format %.1f [total_negative_slack -max]]"
close $summary

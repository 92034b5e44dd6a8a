proc env_or { name default } {
  if { [info exists ::env($name)] && $::env($name) ne "" } {
    return $::env($name)
  }
  return $default
}

proc read_lines { path } {
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

# File lists take +incdir+ and paths relative to the list
proc read_file_list { list_file } {
  set base [file dirname $list_file]
  foreach line [read_lines $list_file] {
    set line [string trim $line]
    if { $line eq "" || [string match "//*" $line] || [string match "#*" $line] } {
      continue
    }
    if { [regexp {^\+incdir\+(.*)$} $line -> dirs] } {
      foreach dir [split [string trimright $dirs +] +] {
        read_rtl -include [file join $base $dir]
      }
    } else {
      read_rtl [file join $base $line]
    }
  }
}

set top      $::env(SYNTH_TOP)
set out_dir  $::env(SYNTH_OUT)
set paths    [env_or SYNTH_PATHS 20]
file mkdir $out_dir

# LIBRARIES
# Standard cells come first because the first library sets the time unit.
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach lef [env_or SYNTH_LEFS {}] {
  read_lef $lef
}
set_dont_use [env_or SYNTH_DONT_USE {}]
if { [env_or SYNTH_TIE_HIGH {}] ne "" } {
  set_tie_cells -high $::env(SYNTH_TIE_HIGH) -low $::env(SYNTH_TIE_LOW) -per_port
}

# DESIGN
set_thread_count [env_or SYNTH_THREADS 2]
set_memory_limit [env_or SYNTH_MEMORY_MAX_BITS 4096]
set_design_rules -same_polarity
read_rtl -top $top
foreach define [env_or SYNTH_DEFINES {}] {
  read_rtl -define $define
}
foreach param [env_or SYNTH_PARAMS {}] {
  read_rtl -parameter $param
}
read_file_list $::env(SYNTH_FILE_LIST)

# Units keep their own module and ports, built in place with the times of
# the whole design, so each one can be proved against its own RTL.
set keep [env_or SYNTH_KEEP {}]
if { $keep ne "" } {
  set_keep_hierarchy -in_place $keep
}
link_design $top
read_sdc $::env(SYNTH_SDC)

# OpenROAD builds longer wires and deeper clock trees than the estimate's
# defaults, which are fitted to another router.
set_layout_estimate -figures {wires 1.5 wire_lag 0.7 latency_buffers 2.6 latency_growth 0.3}

# BUILD
synthesize -stages $out_dir/stages

# REPORTS
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 1000000 -format end > $out_dir/endpoints.rpt
report_checks -path_count $paths > $out_dir/paths.rpt
report_worst_slack -max > $out_dir/slack.rpt

write_netlist -noattr $out_dir/$top.v

# SUMMARY
# The reader in syn/ takes this plain form, so it never parses the reports
# above. Ideal slack times every endpoint with ideal clocks and wires by
# fan-out. The estimate adds wires, the clock tree and port buffers, and
# lists only the latest four paths of each kind.
set summary [open $out_dir/summary.txt w]
foreach line [read_lines $out_dir/results.rpt] {
  if { [regexp {^(cells|registers|area) (\S+)$} $line -> key value] } {
    puts $summary "$key $value"
  }
}
puts $summary "setup_slack [format %.1f [worst_slack -max]]"
set estimate_slack ""
foreach line [read_lines $out_dir/estimate.rpt] {
  if { [regexp {^Path from (\S+) to (\S+): .*, slack (\S+)$} $line -> from to value] } {
    puts $summary "estimate_path $value $from $to"
    if { $estimate_slack eq "" || $value < $estimate_slack } {
      set estimate_slack $value
    }
  }
}
if { $estimate_slack ne "" } {
  puts $summary "estimate_slack $estimate_slack"
}
foreach line [read_lines $out_dir/endpoints.rpt] {
  if { [regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> to value from] } {
    puts $summary "path $value $from $to"
  }
}
close $summary

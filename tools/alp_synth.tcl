# the first library sets the time unit, so the standard cells come before the macros

lassign $argv top file_list sdc out_dir threads
set libs [lrange $argv 5 end]

# expand a file list and the lists it names, paths from the repository root
proc expand_list {name} {
  set files {}
  set channel [open $name r]
  set words [split [read $channel]]
  close $channel
  set pending {}
  foreach word $words {
    if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} {
      continue
    }
    if {$pending eq "-f"} {
      lappend files {*}[expand_list $word]
      set pending {}
    } elseif {$word eq "-f" || $word eq "-F"} {
      set pending -f
    } else {
      lappend files $word
    }
  }
  return $files
}

file mkdir $out_dir
set_thread_count $threads
read_liberty $libs

# same barred cells, tie cells and port buffers as the platform's layout flow
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -per_port -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_design_rules -keep_tap_names

# repeated modules named here are built once and kept, to bound memory on the full cluster
if {[info exists env(ALP_KEEP)] && $env(ALP_KEEP) ne ""} {
  set_keep_hierarchy {*}$env(ALP_KEEP)
}

# parameters of the top module as name=value words, for a unit built as its instance is
set parameters {}
if {[info exists env(ALP_PARAMS)]} {
  foreach word $env(ALP_PARAMS) {
    lappend parameters -parameter $word
  }
}

# modules left as black boxes, for a top level built apart from its units
set boxes {}
if {[info exists env(ALP_BLACKBOX)]} {
  foreach name $env(ALP_BLACKBOX) {
    lappend boxes -blackbox $name
  }
}

read_rtl -top $top -ignore_assertions {*}$parameters {*}$boxes [expand_list $file_list]
set_design_rules -same_polarity
read_sdc $sdc

# the share of the period that synthesis aims at; below 1 it keeps the rest in reserve for
# the spread of the layout estimate between runs
if {[info exists env(ALP_AIM)] && $env(ALP_AIM) ne ""} {
  set_layout_estimate -figures [list aim $env(ALP_AIM)]
}

synthesize -stages $out_dir/stages

report_results > $out_dir/results.txt
report_results
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 200 -format end > $out_dir/ends.txt
report_checks -path_count 12 -no_wires > $out_dir/paths.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/$top.v

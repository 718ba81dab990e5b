# One synthesis run at the slow corner, started by synth_run

# arguments
set options [dict create threads 1 list {} blackbox {}]
foreach {name value} $argv {
  if {$name in {list blackbox}} {
    dict lappend options $name $value
  } else {
    dict set options $name $value
  }
}
foreach name {top out platform sdc} {
  if {![dict exists $options $name]} {
    error "synth.tcl: no $name given"
  }
}
set top [dict get $options top]
set out [dict get $options out]
set platform [dict get $options platform]
file mkdir $out

# Cell libraries go first because the first file read sets the units. The
# macros' Liberty files are in ns and pF, the cells' in ps and fF.
set lib_dir $platform/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]
set macro_lefs {}
foreach lib $macro_libs {
  lappend macro_lefs $platform/lef/[file rootname [file tail $lib]].lef
}

read_liberty {*}$cell_libs
read_liberty {*}$macro_libs
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef {*}$macro_lefs
flow_source $platform/setRC.tcl

# same cells as the layout flow
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# sources from the file lists
proc read_list {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.+?)\+?$} $word -> dir]} {
        foreach folder [split $dir +] {
          read_rtl -include $folder
        }
      } elseif {[regexp {^-G(\w+=.+)$} $word -> assignment]} {
        read_rtl -parameter $assignment
      } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
        error "synth.tcl: $path: unknown word $word"
      } else {
        read_rtl $word
      }
    }
  }
}

read_rtl -top $top -language 1364-2005

# Modules laid out as blocks of their own stay instances, one name for each
# set of parameters, which is the name of the block
foreach module [dict get $options blackbox] {
  read_rtl -blackbox $module -boxes_by_parameters
}
foreach list [dict get $options list] {
  read_list $list
}

set_thread_count [dict get $options threads]
set_reset_inputs rst_n

# Registers hold the value of the RTL, never its complement, so that the
# netlist can be proved equal to the RTL register by register.
set_design_rules -same_polarity
read_sdc [dict get $options sdc]

# The inner stages guide the equivalence checker and leave the netlist as it is
if {[dict exists $options stages]} {
  synthesize -stages [dict get $options stages]
} else {
  synthesize
}

# Reports, cheapest first and one at a time, so that a run that runs out of
# memory in its endpoint reports still leaves its figures and netlist
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 10 > $out/paths.txt
write_netlist $out/netlist.v

# Macro pins apart, because their wide address and enable nets are
# unbuffered until layout and would hide every other endpoint
set macro_cells [dict create]
foreach cell [get_cells -quiet -filter "is_macro == true" *] {
  dict set macro_cells [get_full_name $cell] 1
}
set logic_ends [all_outputs]
set macro_ends {}
foreach pin [all_registers -data_pins] {
  regsub {/[^/]*$} [get_full_name $pin] {} cell
  if {[dict exists $macro_cells $cell]} {
    lappend macro_ends $pin
  } else {
    lappend logic_ends $pin
  }
}
unset macro_cells

# The full chip ran out of memory at 10.2 GB in a report of 400 endpoints
# over all its registers, so a large design gets 50.
set endpoint_paths [expr {[llength $logic_ends] > 200000 ? 50 : 400}]
report_checks -path_count $endpoint_paths -format end -to $logic_ends > $out/logic_endpoints.txt
if {[llength $macro_ends] > 0} {
  report_checks -path_count $endpoint_paths -format end -to $macro_ends > $out/macro_endpoints.txt
} else {
  close [open $out/macro_endpoints.txt w]
}
unset macro_ends

# The latest endpoint of each instance of the top, unrepaired, so that a unit
# below the latest endpoints above still has a figure
set groups [dict create]
foreach pin $logic_ends {
  if {[regexp {^([A-Za-z0-9_]+)[./]} [get_full_name $pin] -> instance]} {
    dict lappend groups $instance $pin
  }
}
unset logic_ends
file mkdir $out/instances
dict for {instance pins} $groups {
  report_checks -path_count 1 -format end -to $pins > $out/instances/$instance.txt
}

# Synthesis and timing of the block on ASAP7.
# Arguments: file list, top, output folder, then parameter=value words.

set file_list [lindex $argv 0]
set top [lindex $argv 1]
set out_dir [lindex $argv 2]
set parameters [lrange $argv 3 end]
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# SYNTH_SDC replaces the constraints, for example by the margin constraints
set sdc_file syn/pls_ldpc_synth.sdc
if {[info exists ::env(SYNTH_SDC)] && $::env(SYNTH_SDC) ne ""} {
  set sdc_file $::env(SYNTH_SDC)
}

# FILE LIST
proc read_list {path files_var includes_var defines_var} {
  upvar $files_var files
  upvar $includes_var includes
  upvar $defines_var defines
  set handle [open $path]
  set words [regexp -all -inline {\S+} [read $handle]]
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_list [lindex $words $index] files includes defines
    } elseif {[string match "+incdir+*" $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } elseif {[string match "+define+*" $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } else {
      lappend files $word
    }
  }
}

set files {}
set includes {}
set defines {PLS_RAM_MACROS}
read_list $file_list files includes defines

# LIBRARIES, slow corner first
foreach lib [list \
    $platform/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $platform/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $platform/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $platform/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $platform/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $platform/fakeregfile_128x64.lib \
    $platform/fakeram7_256x256.lib] {
  read_liberty $lib
}

set options [list -top $top]
foreach include [lsort -unique $includes] { lappend options -include $include }
foreach define [lsort -unique $defines] { lappend options -define $define }
foreach parameter $parameters { lappend options -parameter $parameter }
set thread_count 8
if {[info exists ::env(SYNTH_THREADS)] && $::env(SYNTH_THREADS) ne ""} {
  set thread_count $::env(SYNTH_THREADS)
}
set_thread_count $thread_count
set_design_rules -same_polarity
read_rtl {*}$options {*}$files
link_design $top
read_sdc -read_dir syn $sdc_file
synthesize

file mkdir $out_dir
write_verilog $out_dir/$top.v
report_results
report_worst_slack -max
report_worst_slack -min
report_checks -path_count 10 -format end
report_checks -path_count 3
report_design_area
report_memories

# WORST PATH PER UNIT
# SYNTH_UNITS lists the top's instances as patterns of flattened cell names. A unit that
# matches no cell is a failure, so that a renamed instance is never reported as clean.
set unit_failures 0
if {[info exists ::env(SYNTH_UNITS)]} {
  foreach unit $::env(SYNTH_UNITS) {
    set unit_cells [get_cells -quiet "$unit.*"]
    if {[llength $unit_cells] == 0} {
      puts "FAIL unit $unit matches no cell"
      incr unit_failures
      continue
    }
    puts "unit $unit registers and macros [llength $unit_cells]"
    report_checks -to $unit_cells -path_count 1
  }
}

# MACROS
set macro_cells [get_cells -quiet -filter "is_macro==true" *]
puts "macros [llength $macro_cells]"
set macro_refs [dict create]
foreach cell $macro_cells {
  dict incr macro_refs [get_property $cell ref_name]
}
dict for {ref count} $macro_refs {
  puts "macro $ref $count"
}

# LAYOUT ESTIMATE
report_estimate -path_count 4

if {$unit_failures > 0} {
  error "$unit_failures units matched no cell"
}

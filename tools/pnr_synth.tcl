# Synthesis of the reduced build for the layout, on ASAP7 with the RAM macros.
# Arguments: file list, top, output folder, SDC, then parameter=value words.

set file_list [lindex $argv 0]
set top [lindex $argv 1]
set out_dir [lindex $argv 2]
set sdc_file [lindex $argv 3]
set parameters [lrange $argv 4 end]
set platform $::env(FLOW_HOME)/platforms/asap7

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

# LIBRARIES, slow corner first and the macros last
set macros {fakeregfile_128x64 fakeram7_256x256}
foreach lib [list \
    $platform/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $platform/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $platform/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $platform/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz] {
  read_liberty $lib
}
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $platform/lef/$macro.lef
}

# The platform's barred cells, so that the layout finds none in the netlist
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
set_port_buffer BUFx2_ASAP7_75t_R

set options [list -top $top]
foreach include [lsort -unique $includes] { lappend options -include $include }
foreach define [lsort -unique $defines] { lappend options -define $define }
foreach parameter $parameters { lappend options -parameter $parameter }
set thread_count 4
if {[info exists ::env(SYNTH_THREADS)] && $::env(SYNTH_THREADS) ne ""} {
  set thread_count $::env(SYNTH_THREADS)
}
set_thread_count $thread_count
set_design_rules -same_polarity

# UNITS KEPT APART
# Each unit keeps the ports of its text and is built where it stands, so that the equivalence
# check can take the routed netlist module by module.
if {[info exists ::env(PNR_UNITS)] && [llength $::env(PNR_UNITS)] > 0} {
  set_keep_hierarchy -in_place {*}$::env(PNR_UNITS)
}
read_rtl {*}$options {*}$files
link_design $top
read_sdc $sdc_file
synthesize -stages $out_dir/stages

write_verilog $out_dir/$top.v
report_results
report_worst_slack -max
report_worst_slack -min
report_checks -path_count 5 -format end
report_checks -path_count 1
report_design_area
report_cell_usage
report_memories

# MACROS
set macro_cells [get_cells -quiet -filter "is_macro==true" *]
puts "macros [llength $macro_cells]"
report_estimate -path_count 2

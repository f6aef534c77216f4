# Synthesis of one top at the slow corner of ASAP7

if {[llength $argv] < 3} {
  puts "usage: gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR \[SOURCE ...\]"
  exit 2
}
lassign $argv top file_list out_dir
set extra_sources [lrange $argv 3 end]

# Locate the platform and the constraints
if {[info exists env(PLATFORM_DIR)]} {
  set platform_dir $env(PLATFORM_DIR)
} else {
  set platform_dir $env(FLOW_HOME)/platforms/asap7
}
set lib_dir $platform_dir/lib/NLDM
set sdc_file syn/constraints.sdc
if {[info exists env(SYNTH_SDC)]} {
  set sdc_file $env(SYNTH_SDC)
}
set threads 8
if {[info exists env(SYNTH_THREADS)]} {
  set threads $env(SYNTH_THREADS)
}
file mkdir $out_dir

# Read the slow-corner cells first, since the first library sets the time unit
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_names {
  fakeram7_64x256 fakeram7_256x256 fakeram7_256x32
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
}
puts "synth: reading libraries"
read_liberty $cell_libs
foreach macro $macro_names {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the sources of the file list, with the RAM wrappers mapped to macros
proc read_file_list {path} {
  set sources {}
  set includes {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[string match +incdir+* $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {
            lappend includes $dir
          }
        }
      } elseif {[string match -f $word] || [string match -F $word]} {
        error "nested file lists are not supported in $path"
      } elseif {$word ne ""} {
        lappend sources $word
      }
    }
  }
  close $channel
  return [list $sources $includes]
}

lassign [read_file_list $file_list] sources includes
set rtl_options [list -top $top -define CUR_MACROS]
foreach dir $includes {
  lappend rtl_options -include $dir
}
puts "synth: reading [expr {[llength $sources] + [llength $extra_sources]}] sources for $top"
read_rtl {*}$rtl_options {*}$sources {*}$extra_sources

# Name the reset and keep every register in the polarity of the RTL for equivalence checking
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count $threads

puts "synth: constraints $sdc_file"
read_sdc $sdc_file

# Write the inner stages for the equivalence check when asked
set synth_options {}
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  lappend synth_options -stages $env(SYNTH_STAGES)
}

puts "synth: building $top"
synthesize {*}$synth_options

# Write the netlist and the reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_memories > $out_dir/memories.txt
report_design_area
puts "synth: reports in $out_dir"


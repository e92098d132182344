# gatesyn script: synthesis to ASAP7 at the slow corner, rft_* modules kept

if {[llength $argv] < 4} {
  error "usage: gatesyn synth.tcl OUT_DIR TOP FILE_LIST SDC \[NAME=VALUE ..\]"
}
lassign $argv out_dir top file_list sdc_file
set parameters [lrange $argv 4 end]

if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME is not set, so the ASAP7 platform cannot be found"
}
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef

# slow corner, regular Vt, as the flow's WC corner
set std_libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Macros come last because the first library sets the time unit, and theirs
# is the nanosecond.
set macro_names {}
foreach lib [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
  lappend macro_names [file rootname [file tail $lib]]
}
set macro_libs {}
set macro_lefs {}
foreach name $macro_names {
  lappend macro_libs $lib_dir/$name.lib
  lappend macro_lefs $lef_dir/$name.lef
}

foreach file [concat $std_libs $macro_libs $macro_lefs $file_list $sdc_file] {
  if {![file readable $file]} {
    error "missing input $file"
  }
}

# file list: +incdir+, nested -f/-F and source files, relative to the list
proc read_file_list {list_file sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set base [file dirname [file normalize $list_file]]
  set handle [open $list_file r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes [file join $base $dir]
      }
    } elseif {$word eq "-F" || $word eq "-f"} {
      incr index
      read_file_list [file join $base [lindex $words $index]] sources includes
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "$list_file: option $word is not understood by the synthesis script"
    } else {
      lappend sources [file join $base $word]
    }
  }
}

set sources {}
set includes {}
read_file_list $file_list sources includes
if {[llength $sources] == 0} {
  error "$file_list names no source file"
}

set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}

set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 1}]
read_liberty -dont_use $dont_use {*}$std_libs
read_liberty {*}$macro_libs
read_lef $lef_dir/asap7_tech_1x_201209.lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs
# The layout build keeps every register's polarity and writes the inner
# stages, both of which the equivalence checker needs.
set synth_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  set_design_rules -same_polarity
  lappend synth_options -stages $::env(SYNTH_STAGES)
}

read_rtl {*}$read_options {*}$sources
set_keep_hierarchy rft_*
set_reset_inputs rst_n
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
read_sdc $sdc_file

synthesize {*}$synth_options

file mkdir $out_dir
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 200 > $out_dir/paths.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/netlist.v

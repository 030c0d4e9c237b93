# Part black boxes of a glue run

# The glue netlist must instantiate each part by its plain name, because the
# part's own netlist defines it under that name. A black box that the frontend
# named after its instance path is renamed, and the run stops if a part is
# missing or is not a black box.
set plm_all_modules {}
foreach name [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"] {
  lappend plm_all_modules [string trim $name]
}
set plm_blackboxes {}
foreach name [split [string trim [tee -q -s result.string select -list-mod =A:blackbox]] "\n"] {
  lappend plm_blackboxes [string trim $name]
}

# Read the parameters each part netlist was built with
# A part's own run elaborates it as the top with its default parameters. The
# defaults are read here from a probe that instantiates every part once without
# overrides, through the same frontend, so that they list the same parameters
# as the instances of the glue. The RTL stamp has already refused a part whose
# module or packages changed since its netlist was built.
set plm_probe $::env(RESULTS_DIR)/plm_parameter_probe.sv
set plm_file [open $plm_probe w]
puts $plm_file "module plm_parameter_probe;"
foreach plm_part $::env(PLM_PARTS) {
  puts $plm_file "  $plm_part u_$plm_part ();"
}
puts $plm_file "endmodule"
close $plm_file

design -push
set plm_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top plm_parameter_probe -Wno-unconnected-input-port]
foreach plm_dir $::env(VERILOG_INCLUDE_DIRS) {
  lappend plm_args -I$plm_dir
}
lappend plm_args {*}$::env(VERILOG_DEFINES) {*}$::env(VERILOG_FILES) $plm_probe
foreach plm_lib $::env(ADDITIONAL_LIBS) {
  read_liberty -lib $plm_lib
  lappend plm_args --blackboxed-module [file rootname [file tail $plm_lib]]
}
foreach plm_part $::env(PLM_PARTS) {
  lappend plm_args --blackboxed-module $plm_part
}
lappend plm_args {*}$::env(SYNTH_SLANG_ARGS)
read_slang {*}$plm_args

proc plm_cell_parameters {cell} {
  set select [string map {[ [[] ? [?] * [*]} $cell]
  set text [tee -q -s result.string dump $select]
  if {![regexp {(?n)^\s*cell\s} $text]} {
    error "glue parts: cannot read the parameters of $cell"
  }
  set parameters [dict create]
  foreach line [split $text "\n"] {
    if {[regexp {^\s*parameter\s+\\(\S+)\s+(.*)$} $line -> name value]} {
      dict set parameters $name [string trim $value]
    }
  }
  return $parameters
}

set plm_built [dict create]
foreach plm_part $::env(PLM_PARTS) {
  dict set plm_built $plm_part [plm_cell_parameters plm_parameter_probe/u_$plm_part]
}
design -pop

foreach plm_part $::env(PLM_PARTS) {
  # Find the black boxes of the part
  set plm_copies {}
  foreach name $plm_all_modules {
    if {$name eq $plm_part || [string first "$plm_part\$" $name] == 0} {
      lappend plm_copies $name
    }
  }
  if {[llength $plm_copies] == 0} {
    error "glue parts: no module for part $plm_part"
  }
  foreach name $plm_copies {
    if {[lsearch -exact $plm_blackboxes $name] < 0} {
      error "glue parts: $name is not a black box"
    }
  }

  # Give every instance the plain name
  set plm_copies [lsort -dictionary $plm_copies]
  if {[lsearch -exact $plm_copies $plm_part] < 0} {
    yosys rename [lindex $plm_copies 0] $plm_part
  }
  foreach name $plm_copies {
    if {$name ne $plm_part} {
      chtype -map $name $plm_part
    }
  }

  # Drop the parameters of every instance
  # The part netlist has none, and the timing tools refuse an instance with
  # parameter values. An instance whose values differ from those of the part's
  # own run stops the run, because the netlist would not match it.
  set plm_expected [dict get $plm_built $plm_part]
  foreach plm_cell [split [string trim [tee -q -s result.string select -list t:$plm_part]] "\n"] {
    set plm_cell [string trim $plm_cell]
    if {$plm_cell eq ""} {
      continue
    }
    set plm_select [string map {[ [[] ? [?] * [*]} $plm_cell]
    set plm_actual [plm_cell_parameters $plm_cell]
    set plm_differences {}
    foreach plm_parameter [lsort -unique [concat [dict keys $plm_actual] [dict keys $plm_expected]]] {
      set plm_value [expr {[dict exists $plm_actual $plm_parameter] ?
        [dict get $plm_actual $plm_parameter] : "(none)"}]
      set plm_default [expr {[dict exists $plm_expected $plm_parameter] ?
        [dict get $plm_expected $plm_parameter] : "(none)"}]
      if {$plm_value ne $plm_default} {
        lappend plm_differences "$plm_parameter $plm_value (built with $plm_default)"
      }
    }
    if {[llength $plm_differences] > 0} {
      error "glue parts: $plm_cell differs from the $plm_part netlist in\
        [join $plm_differences {, }]"
    }
    foreach plm_parameter [dict keys $plm_actual] {
      setparam -unset $plm_parameter $plm_select
    }
  }
  puts "glue parts: $plm_part is a black box with [llength $plm_copies] module names,\
    its instance parameters match its own run"
}

hierarchy -check -top $::env(DESIGN_NAME)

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
  # parameter values.
  foreach plm_cell [split [string trim [tee -q -s result.string select -list t:$plm_part]] "\n"] {
    set plm_cell [string trim $plm_cell]
    if {$plm_cell eq ""} {
      continue
    }
    set plm_select [string map {[ [[] ? [?] * [*]} $plm_cell]
    foreach line [split [tee -q -s result.string dump $plm_select] "\n"] {
      if {[regexp {^\s*parameter\s+\\(\S+)} $line -> plm_parameter]} {
        setparam -unset $plm_parameter $plm_select
      }
    }
  }
  puts "glue parts: $plm_part is a black box with [llength $plm_copies] module names"
}

hierarchy -check -top $::env(DESIGN_NAME)

# Shared instance modules

# Slang gives every instance a module of its own, named after its path, so the
# copies of a repeated unit would each be mapped. For every name in
# PLM_SHARED_MODULES, the copies are compared with the first one together with
# their submodules, and replaced by one module of that name. The run stops if
# a copy differs. SYNTH_KEEP_MODULES can then keep the module whole.

# Dump one module with its path and internal names made neutral
# The frontend numbers internal names per module, so they are renumbered by
# first use. Equal texts then mean that the modules differ in those names only.
proc plm_normal_text {name path} {
  set pattern [string map {[ [[] ? [?] * [*]} $name]
  set text [string map [list $path "*"] [tee -q -s result.string dump $pattern]]
  set names [dict create]
  set lines {}
  foreach line [split $text "\n"] {
    set words {}
    foreach word [split $line " "] {
      if {[string index $word 0] eq "\$"} {
        if {![dict exists $names $word]} {
          dict set names $word "\$[dict size $names]"
        }
        set word [dict get $names $word]
      }
      lappend words $word
    }
    lappend lines [join $words " "]
  }
  return [join $lines "\n"]
}

# Dump a copy with every module below it
proc plm_subtree_text {all_modules path} {
  set text ""
  foreach name [lsort $all_modules] {
    set at [string first "\$" $name]
    set own_path [string range $name [expr {$at + 1}] end]
    if {$own_path eq $path || [string first "$path." $own_path] == 0} {
      append text [plm_normal_text $name $path]
    }
  }
  return $text
}

set plm_all_modules {}
foreach name [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
  lappend plm_all_modules [string trim $name]
}

foreach plm_base $::env(PLM_SHARED_MODULES) {
  # Find the copies
  set plm_copies {}
  foreach name $plm_all_modules {
    if {[string first "$plm_base\$" $name] == 0} {
      lappend plm_copies $name
    }
  }
  set plm_copies [lsort -dictionary $plm_copies]
  if {[llength $plm_copies] < 2} {
    error "shared modules: found [llength $plm_copies] copies of $plm_base, expected at least 2"
  }

  # Compare every copy with the first
  set plm_paths {}
  foreach name $plm_copies {
    lappend plm_paths [string range $name [expr {[string length $plm_base] + 1}] end]
  }
  set plm_reference [plm_subtree_text $plm_all_modules [lindex $plm_paths 0]]
  if {[string length $plm_reference] == 0} {
    error "shared modules: the first copy of $plm_base dumped empty"
  }
  foreach path [lrange $plm_paths 1 end] {
    if {[plm_subtree_text $plm_all_modules $path] ne $plm_reference} {
      error "shared modules: $plm_base at $path differs from [lindex $plm_paths 0]"
    }
  }

  # Point every copy at the first and drop the others
  # Renaming a module leaves the type of its instance unchanged, so the first
  # copy is retyped as well.
  yosys rename [lindex $plm_copies 0] $plm_base
  foreach name $plm_copies {
    chtype -map $name $plm_base
  }
  puts "shared modules: [llength $plm_copies] copies of $plm_base are identical and share one module"
}

hierarchy -check -top $::env(DESIGN_NAME)

# Shared instance modules

# Slang gives every instance a module of its own, named after its path, so the
# copies of a repeated unit would each be mapped. For every name in
# PLM_SHARED_MODULES, the copies are compared together with their submodules,
# and equal copies are replaced by one module of that name. The run stops if a
# copy differs, unless the name is also in PLM_SHARED_VARIANTS, which gives each
# further class of equal copies a numbered name. SYNTH_KEEP_MODULES can then
# keep the modules whole.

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

set plm_variant_modules {}
if {[info exists ::env(PLM_SHARED_VARIANTS)]} {
  set plm_variant_modules $::env(PLM_SHARED_VARIANTS)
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

  # Sort the copies into classes of equal text
  # Only a module named in PLM_SHARED_VARIANTS may have more than one class, such
  # as a decoder whose first lane carries a wider tag.
  set plm_texts {}
  set plm_classes {}
  foreach name $plm_copies {
    set path [string range $name [expr {[string length $plm_base] + 1}] end]
    set text [plm_subtree_text $plm_all_modules $path]
    if {[string length $text] == 0} {
      error "shared modules: the copy of $plm_base at $path dumped empty"
    }
    set index [lsearch -exact $plm_texts $text]
    if {$index < 0} {
      if {[llength $plm_texts] > 0 && [lsearch -exact $plm_variant_modules $plm_base] < 0} {
        error "shared modules: $plm_base at $path differs from [lindex $plm_classes 0 0]"
      }
      lappend plm_texts $text
      lappend plm_classes [list $name]
    } else {
      lset plm_classes $index [concat [lindex $plm_classes $index] [list $name]]
    }
  }

  # Point every copy at the first of its class and drop the others
  # Renaming a module leaves the type of its instance unchanged, so the first
  # copy is retyped as well. The first class keeps the plain name and the
  # others are numbered from 1.
  set plm_class_index 0
  foreach plm_class $plm_classes {
    set plm_target [expr {$plm_class_index == 0 ? $plm_base : "${plm_base}_$plm_class_index"}]
    yosys rename [lindex $plm_class 0] $plm_target
    foreach name $plm_class {
      chtype -map $name $plm_target
    }
    puts "shared modules: $plm_target stands for [llength $plm_class] identical copies of $plm_base"
    incr plm_class_index
  }
}

hierarchy -check -top $::env(DESIGN_NAME)

# Flow timing settings

# Keep the platform's own settings
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Time paths through the clear and preset pins
# OpenSTA leaves these arcs off. Every stage sources this hook before it reads the
# constraints, and constraint.sdc holds the exceptions.
set ::sta_preset_clear_arcs_enabled 1


# Flow timing settings

# Keep the platform's own settings
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Time paths through the clear and preset pins
# OpenSTA leaves these arcs off. Every stage sources this hook before it reads the
# constraints, and constraint.sdc holds the exceptions.
set ::sta_preset_clear_arcs_enabled 1

# Let hold repair add more buffers where a unit asks for it
# The flow keeps repair_timing to its default share of buffers, 20 % of the instances, and
# offers no setting for it. A unit with a shallow clock tree and many flop outputs needs more
# hold buffers against the port latency at BC, so its settings name a higher share.
if {[info exists ::env(PLM_MAX_BUFFER_PERCENT)] && [info commands repair_timing] ne "" &&
    [info commands plm_stock_repair_timing] eq ""} {
  rename repair_timing plm_stock_repair_timing
  proc repair_timing {args} {
    plm_stock_repair_timing {*}$args -max_buffer_percent $::env(PLM_MAX_BUFFER_PERCENT)
  }
}

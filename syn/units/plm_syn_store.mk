# Merge the copies of the bank into one module
export SYNTH_CANONICALIZE_TCL = $(PLM_ROOT)/syn/units/plm_shared_modules.tcl
export PLM_SHARED_MODULES = plm_syn_bank
# Keep the merged bank whole so that it is mapped once
export SYNTH_KEEP_MODULES = plm_syn_bank

# Merge the store banks and the decoders into one module each
# The first decoder carries the group facts in a wider tag, so it is a module
# of its own (plm_bch_dec) and the other seven share plm_bch_dec_1.
export SYNTH_CANONICALIZE_TCL = $(PLM_ROOT)/syn/units/plm_shared_modules.tcl
export PLM_SHARED_MODULES = plm_syn_bank plm_bch_dec
export PLM_SHARED_VARIANTS = plm_bch_dec
# Keep the merged modules whole so that each is mapped once
export SYNTH_KEEP_MODULES = plm_syn_bank plm_bch_dec plm_bch_dec_1

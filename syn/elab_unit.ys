# Unit elaboration checks

# Run the checks of the whole design
script syn/elab_checks.ys

# Reject combinational paths from the inputs to the outputs
# The unit is a black box in the whole design, whose loop check relies on this.
delete t:$*dff* t:$ff t:$*dlatch*
select -assert-none i:* %co* o:* %i
design -load flat

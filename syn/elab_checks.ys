# Elaboration checks

# Lower the processes
# proc_prune is left out, because it takes minutes on the flat receive path and only removes
# assignments that a later one in the same process overrides.
proc_clean
proc_rmdead
proc_init
proc_arst
proc_rom
proc_mux
proc_dlatch
proc_dff
proc_memwr
proc_clean

# Reject latches
# The reader turns a variable that an always_comb block leaves unassigned on some path into a
# loop rather than a latch, so the loop check below reports that case.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Reject used nets without a driver, such as an open input port
select -set inputs i:*
setundef -undriven -expose
select -assert-none i:* @inputs %d
design -save flat

# Reject multiply driven nets
# check over the whole flat netlist takes more than ten minutes in its loop search, so every
# cell is first cut to a free driver, which keeps one driver per cell output and no paths.
cutpoint t:*
check -assert
design -load flat

# Reject combinational loops
# The decoders are black boxes here. Their own runs show that no path through them is
# combinational, so a loop cannot pass through one and their cells are removed first.
delete t:plm_bch_dec_*
scc -all_cell_types -select w:* t:* %u t:$*dff* %d t:$ff %d
select -set loops %
select -clear
delete t:* @loops %d
setundef -undriven -zero
check -assert -force-detailed-loop-check
design -load flat

# Elaboration check of the shipped build
# The design is read flat, so that every check also sees paths and nets that cross module
# boundaries.
read_slang --no-proc --unroll-limit=100000 -D SYNTHESIS -f rtl/plm_fec.f --top plm_fec_top
hierarchy -check -top plm_fec_top

# Keep the buffers for the undriven check
# The reader drives a variable that has no driver from an undefined constant through a buffer,
# which no pass below reports, so syn/check_undriven.py looks for such buffers.
select t:$buf
write_rtlil -selected build/elab/buffers.il
select -clear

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
# scc finds every loop between cells, and more, because it treats a cell as one node. The
# cells outside its loops are removed, and check then confirms each loop bit by bit.
scc -all_cell_types -select w:* t:* %u t:$*dff* %d t:$ff %d
select -set loops %
select -clear
delete t:* @loops %d
setundef -undriven -zero
check -assert -force-detailed-loop-check

# Elaboration check of the shipped build
# The design is read flat, so that the loop and driver checks also see paths that cross module
# boundaries. The Verilator lint (UNOPTFLAT) gives a second check of loops.
read_slang --no-proc --unroll-limit=100000 -D SYNTHESIS -f rtl/plm_fec.f --top plm_fec_top
hierarchy -check -top plm_fec_top

# Keep the buffers for the undriven check
# The reader drives a variable that has no driver from an undefined constant through a buffer,
# which check does not report, so syn/check_undriven.py looks for such buffers.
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
opt_clean

# Reject loops, undriven and multiply driven nets, and latches
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat

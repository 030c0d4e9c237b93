# Elaboration check of the shipped build
# The design is checked module by module, because the flattened receive path
# needs more memory than a CI machine has. Loops that cross module boundaries
# are caught by the Verilator lint, which fails on UNOPTFLAT.
read_slang --unroll-limit=100000 -D SYNTHESIS -f rtl/plm_fec.f --top plm_fec_top
hierarchy -check -top plm_fec_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat

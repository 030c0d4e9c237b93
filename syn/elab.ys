# Elaboration check of the shipped build
read_slang --unroll-limit=100000 -D SYNTHESIS -f rtl/plm_fec.f --top plm_fec_top
hierarchy -check -top plm_fec_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat

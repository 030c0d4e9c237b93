# Elaboration read of the shipped build
# The design is read flat, so that every check also sees paths and nets that cross module
# boundaries. The component decoders are left as black boxes and checked on their own, because
# their eight copies took most of the read time.
read_slang --no-proc --unroll-limit=100000 -D SYNTHESIS -f rtl/plm_fec.f --top plm_fec_top --blackboxed-module plm_bch_dec

# Keep the buffers for the undriven check
# The reader drives a variable that has no driver from an undefined constant through a buffer,
# which none of the checks reports, so syn/check_undriven.py looks for such buffers.
select t:$buf
write_rtlil -selected build/elab/buffers.il
select -clear

# Keep the decoder cells for their parameters
select t:plm_bch_dec
write_rtlil -selected build/elab/decoders.il
select -clear

# Save the design for the checks
write_rtlil build/elab/design.il

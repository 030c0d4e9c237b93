+incdir+rtl/common
rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/tx/plm_stair_encoder.sv
dv/unit/stair_encoder/plm_stair_encoder_tb.sv

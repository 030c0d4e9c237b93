+incdir+rtl/common
rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/rx/plm_syndrome_engine.sv
dv/unit/syndrome_engine/plm_syndrome_engine_tb.sv

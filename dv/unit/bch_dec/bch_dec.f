rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/rx/plm_bch_pkg.sv
rtl/rx/plm_bch_tables_pkg.sv
rtl/rx/plm_bch_locator.sv
rtl/rx/plm_bch_roots.sv
rtl/rx/plm_bch_check.sv
rtl/rx/plm_bch_dec.sv
dv/unit/bch_dec/plm_bch_dec_tb.sv

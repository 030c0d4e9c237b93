+incdir+rtl/common
rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/rx/plm_bch_pkg.sv
rtl/rx/plm_bch_tables_pkg.sv
rtl/rx/plm_wm_pkg.sv
rtl/rx/plm_rx_decode_pkg.sv
rtl/common/plm_ram_1r1w.sv
rtl/rx/plm_bch_locator.sv
rtl/rx/plm_bch_roots.sv
rtl/rx/plm_bch_check.sv
rtl/rx/plm_bch_dec.sv
rtl/rx/plm_syn_bank.sv
rtl/rx/plm_syn_store.sv
rtl/rx/plm_sched.sv
rtl/rx/plm_route_fifo.sv
rtl/rx/plm_corr_router.sv
rtl/rx/plm_rx_decode.sv
dv/tb/plm_tb_cover_decode.sv
dv/unit/rx_decode/plm_rx_decode_tb.sv

+incdir+rtl/common
rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/rx/plm_wm_pkg.sv
rtl/rx/plm_rx_decode_pkg.sv
rtl/common/plm_ram_1r1w.sv
rtl/rx/plm_route_fifo.sv
rtl/rx/plm_corr_router.sv
dv/unit/corr_router/plm_corr_router_tb.sv

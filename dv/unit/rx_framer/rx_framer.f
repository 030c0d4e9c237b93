rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/rx/plm_rx_framer_pkg.sv
rtl/common/plm_ram_1r1w.sv
rtl/rx/plm_rx_align.sv
rtl/rx/plm_rx_hunt.sv
rtl/rx/plm_rx_sched.sv
rtl/rx/plm_rx_framer.sv
dv/unit/rx_framer/tb_plm_rx_framer.sv

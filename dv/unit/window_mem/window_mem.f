+incdir+rtl/common
rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/rx/plm_wm_pkg.sv
rtl/rx/plm_rx_decode_pkg.sv
rtl/common/plm_ram_sp.sv
rtl/rx/plm_wm_flip_queue.sv
rtl/rx/plm_wm_bank.sv
rtl/rx/plm_window_mem.sv
dv/unit/window_mem/tb_plm_window_mem.sv

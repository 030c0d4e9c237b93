+incdir+rtl/common
rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/rx/plm_rx_decode_pkg.sv
rtl/common/plm_ram_1r1w.sv
rtl/rx/plm_syn_bank.sv
rtl/rx/plm_syn_store.sv
dv/unit/syn_store/tb_plm_syn_store.sv

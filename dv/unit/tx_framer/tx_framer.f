rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/common/plm_ram_1r1w.sv
rtl/tx/plm_tx_fifo.sv
rtl/tx/plm_tx_packer.sv
rtl/tx/plm_tx_framer.sv
dv/unit/tx_framer/tb_plm_tx_framer.sv

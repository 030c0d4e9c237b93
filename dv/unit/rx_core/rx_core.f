-f rtl/plm_fec.f
dv/unit/rx_core/tb_plm_rx_core.sv

-f rtl/plm_fec.f
+incdir+dv/tb
dv/tb/plm_tb_pkg.sv
dv/tb/plm_tb_clock_reset.sv
dv/tb/plm_tb_trace_writer.sv
dv/tb/plm_tb_apb_master.sv
dv/tb/plm_tb_tx_source.sv
dv/tb/plm_tb_line_monitor.sv
dv/tb/plm_tb_rx_driver.sv
dv/tb/plm_tb_line_channel.sv
dv/tb/plm_tb_rx_monitor.sv
dv/tb/plm_tb_syn_check.sv
dv/tb/plm_tb_cover.sv
dv/tb/plm_tb_cover_decode.sv
dv/tb/tb_top.sv

-f rtl/plm_fec.f
+define+PLM_RAM_SIM_MACROS
rtl/common/sim/plm_macro_sp_model.v
rtl/common/sim/plm_macro_1r1w_model.v
rtl/common/sim/fakeram7_256x256.v
rtl/common/sim/fakeram7_64x256.v
rtl/common/sim/fakeram7_2048x39.v
rtl/common/sim/fakeram7_256x32.v
rtl/common/sim/fakeram7_128x64.v
rtl/common/sim/fakeregfile_128x64.v
rtl/common/sim/fakeregfile_64x64.v
rtl/common/sim/fakeregfile_32x46.v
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
dv/tb/plm_tb_pass_trace.sv
dv/tb/plm_tb_cover.sv
dv/tb/plm_tb_cover_decode.sv
dv/tb/tb_top.sv

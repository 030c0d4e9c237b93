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
dv/unit/rx_core/tb_plm_rx_core.sv

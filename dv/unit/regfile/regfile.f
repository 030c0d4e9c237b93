+incdir+rtl/common
rtl/pkg/plm_pkg.sv
rtl/top/plm_regfile.sv
dv/unit/regfile/tb_plm_regfile.sv

+define+PLM_TB_LOOP_PROBES
-f dv/unit/rx_core/rx_core.f
dv/tb/plm_tb_syn_check.sv

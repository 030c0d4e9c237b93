# Assemble the receive core from its units
PLM_PARTS = plm_rx_framer plm_syndrome_engine plm_rx_ctrl plm_rx_decode plm_window_mem plm_deframer
export PLM_PARTS
include $(PLM_ROOT)/syn/units/plm_assembly.mk

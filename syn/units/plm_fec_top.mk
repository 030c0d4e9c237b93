# Assemble the block from the transmit units and the receive core
PLM_PARTS = plm_regfile plm_tx_framer plm_stair_encoder plm_rx_core
export PLM_PARTS
include $(PLM_ROOT)/syn/units/plm_assembly.mk

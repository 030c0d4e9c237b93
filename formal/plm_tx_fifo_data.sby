# size: DEPTH=4 WIDTH=2

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -D FORMAL -I . plm_pkg.sv plm_ram_1r1w.sv plm_tx_fifo.sv plm_tx_fifo_props.sv --top plm_tx_fifo_props -G DEPTH=4 -G WIDTH=2
prep -top plm_tx_fifo_props
async2sync

[files]
../rtl/common/plm_assert.svh
../rtl/pkg/plm_pkg.sv
../rtl/common/plm_ram_1r1w.sv
../rtl/tx/plm_tx_fifo.sv
plm_tx_fifo_props.sv

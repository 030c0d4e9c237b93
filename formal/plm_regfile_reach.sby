# size: FRAME_WORDS=3 FRAME_COUNT_W=5 SWITCH_MIN=3 SWITCH_MAX=20

[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL -I . plm_pkg.sv plm_gf_pkg.sv plm_ram_1r1w.sv plm_rst_gate.sv plm_tx_fifo.sv plm_tx_packer.sv plm_tx_framer.sv plm_regfile.sv plm_regfile_props.sv --top plm_regfile_props -G FRAME_WORDS=3 -G FRAME_COUNT_W=5 -G SWITCH_MIN=3 -G SWITCH_MAX=20
prep -top plm_regfile_props
async2sync

[files]
../rtl/common/plm_assert.svh
../rtl/pkg/plm_pkg.sv
../rtl/pkg/plm_gf_pkg.sv
../rtl/common/plm_ram_1r1w.sv
../rtl/common/plm_rst_gate.sv
../rtl/tx/plm_tx_fifo.sv
../rtl/tx/plm_tx_packer.sv
../rtl/tx/plm_tx_framer.sv
../rtl/top/plm_regfile.sv
plm_regfile_props.sv

# Store bank updates, FIFO_DEPTH 8, WRITES 2, INFLIGHT 2, ROOM_MARK 4, four keys, two-bit values

[options]
mode bmc
depth 5

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -I . -G FIFO_DEPTH=8 -G WRITES=2 -G INFLIGHT=2 -G ROOM_MARK=4 plm_pkg.sv plm_gf_pkg.sv plm_rx_decode_pkg.sv plm_ram_1r1w.sv plm_syn_bank.sv plm_syn_bank_props.sv --top plm_syn_bank_props
prep -top plm_syn_bank_props
memory_map
opt -fast
async2sync

[files]
../rtl/common/plm_assert.svh
../rtl/common/plm_ram_1r1w.sv
../rtl/pkg/plm_pkg.sv
../rtl/pkg/plm_gf_pkg.sv
../rtl/rx/plm_rx_decode_pkg.sv
../rtl/rx/plm_syn_bank.sv
plm_syn_bank_props.sv

# Flip FIFO order and room, DEPTH 8, FOLD 2, PORTS 2, INFLIGHT 2, ROOM_MARK 4, two-bit entries

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -I . -G DEPTH=8 -G FOLD=2 -G PORTS=2 -G INFLIGHT=2 -G ROOM_MARK=4 -G ENTRY_W=2 plm_pkg.sv plm_gf_pkg.sv plm_wm_pkg.sv plm_rx_decode_pkg.sv plm_wm_flip_queue.sv plm_wm_flip_queue_props.sv --top plm_wm_flip_queue_props
prep -top plm_wm_flip_queue_props
memory_map
opt -fast
async2sync

[files]
../rtl/common/plm_assert.svh
../rtl/pkg/plm_pkg.sv
../rtl/pkg/plm_gf_pkg.sv
../rtl/rx/plm_wm_pkg.sv
../rtl/rx/plm_rx_decode_pkg.sv
../rtl/rx/plm_wm_flip_queue.sv
plm_wm_flip_queue_props.sv

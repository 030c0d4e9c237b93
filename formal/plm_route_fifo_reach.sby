# Router input FIFO reaches full and pops behind a full FIFO, DEPTH 4, WIDTH 3, CREDITS 4, WORDS 68, GROUP_CYCLES 8, ISSUE_TO_RETIRE 2

[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -I . -G WORDS=68 -G GROUP_CYCLES=8 -G ISSUE_TO_RETIRE=2 -G DEADLINE_MARGIN=2 -G CREDITS=4 -G DEPTH=4 -G WIDTH=3 plm_pkg.sv plm_gf_pkg.sv plm_rx_decode_pkg.sv plm_ram_1r1w.sv plm_sched.sv plm_route_fifo.sv plm_route_fifo_props.sv --top plm_route_fifo_props
prep -top plm_route_fifo_props
memory_map
opt -fast
async2sync

[files]
../rtl/common/plm_assert.svh
../rtl/pkg/plm_pkg.sv
../rtl/pkg/plm_gf_pkg.sv
../rtl/rx/plm_rx_decode_pkg.sv
../rtl/common/plm_ram_1r1w.sv
../rtl/rx/plm_sched.sv
../rtl/rx/plm_route_fifo.sv
plm_route_fifo_props.sv

# Scheduler interlocks and pass deadline, WORDS 40, GROUP_CYCLES 2, ISSUE_TO_RETIRE 2, DEADLINE_MARGIN 2, CREDITS 4, ROUTER_STALLS 1

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL -I . -G WORDS=40 -G GROUP_CYCLES=2 -G ISSUE_TO_RETIRE=2 -G DEADLINE_MARGIN=2 -G CREDITS=4 -G ROUTER_STALLS=1 plm_pkg.sv plm_gf_pkg.sv plm_rx_decode_pkg.sv plm_sched.sv plm_sched_props.sv --top plm_sched_props
prep -top plm_sched_props
memory_map
opt -fast
async2sync

[files]
../rtl/common/plm_assert.svh
../rtl/pkg/plm_pkg.sv
../rtl/pkg/plm_gf_pkg.sv
../rtl/rx/plm_rx_decode_pkg.sv
../rtl/rx/plm_sched.sv
plm_sched_props.sv

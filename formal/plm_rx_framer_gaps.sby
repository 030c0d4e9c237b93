# size: FRAME_WORDS=3 GAP_MAX=-1

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL -I . plm_pkg.sv plm_gf_pkg.sv plm_rx_framer_pkg.sv plm_ram_1r1w.sv plm_rx_hunt.sv plm_rx_align.sv plm_rx_sched.sv plm_rx_framer.sv plm_rx_framer_props.sv --blackboxed-module plm_rx_align --top plm_rx_framer_props -G FRAME_WORDS=3 -G GAP_MAX=-1
hierarchy -top plm_rx_framer_props
cutpoint -blackbox
chformal -assert -remove plm_rx_framer_props/* plm_rx_framer_props/u_framer.u_hunt.HoldBetweenSteps %d
prep -top plm_rx_framer_props
async2sync

[files]
../rtl/common/plm_assert.svh
../rtl/pkg/plm_pkg.sv
../rtl/pkg/plm_gf_pkg.sv
../rtl/rx/plm_rx_framer_pkg.sv
../rtl/common/plm_ram_1r1w.sv
../rtl/rx/plm_rx_hunt.sv
../rtl/rx/plm_rx_align.sv
../rtl/rx/plm_rx_sched.sv
../rtl/rx/plm_rx_framer.sv
plm_rx_framer_props.sv

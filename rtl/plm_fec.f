+incdir+rtl/common
rtl/pkg/plm_pkg.sv
rtl/pkg/plm_gf_pkg.sv
rtl/rx/plm_bch_pkg.sv
rtl/rx/plm_bch_tables_pkg.sv
rtl/rx/plm_rx_framer_pkg.sv
rtl/rx/plm_wm_pkg.sv
rtl/rx/plm_rx_core_pkg.sv
rtl/rx/plm_rx_decode_pkg.sv
rtl/common/plm_ram_pkg.sv
rtl/common/plm_ram_sp.sv
rtl/common/plm_ram_1r1w.sv
rtl/common/plm_rst_gate.sv
rtl/tx/plm_tx_fifo.sv
rtl/tx/plm_tx_packer.sv
rtl/tx/plm_tx_framer.sv
rtl/tx/plm_stair_encoder.sv
rtl/rx/plm_rx_hunt.sv
rtl/rx/plm_rx_align.sv
rtl/rx/plm_rx_sched.sv
rtl/rx/plm_rx_framer.sv
rtl/rx/plm_wm_flip_queue.sv
rtl/rx/plm_wm_bank.sv
rtl/rx/plm_window_mem.sv
rtl/rx/plm_rx_ctrl.sv
rtl/rx/plm_dfr_overhead.sv
rtl/rx/plm_dfr_pack.sv
rtl/rx/plm_deframer.sv
rtl/rx/plm_rx_core.sv
rtl/rx/plm_syndrome_engine.sv
rtl/rx/plm_bch_locator.sv
rtl/rx/plm_bch_roots.sv
rtl/rx/plm_bch_check.sv
rtl/rx/plm_bch_dec.sv
rtl/rx/plm_syn_bank.sv
rtl/rx/plm_syn_store.sv
rtl/rx/plm_sched.sv
rtl/rx/plm_route_fifo.sv
rtl/rx/plm_corr_router.sv
rtl/rx/plm_rx_decode.sv
rtl/top/plm_regfile.sv
rtl/top/plm_fec_top.sv

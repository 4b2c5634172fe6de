// ============================================================================
// chain.f : engine, separator and predistorter with the chain bench
// ============================================================================

// Separator, default build
rtl/hds_pkg.sv
rtl/hds_cordic_pkg.sv
rtl/hds_regs_pkg.sv
rtl/hds_cal_pkg.sv
rtl/hds_in.sv
rtl/hds_polar.sv
rtl/hds_arg_add.sv
rtl/hds_arg_delay.sv
rtl/hds_arg_divider.sv
rtl/hds_arg_mult.sv
rtl/hds_arg_root.sv
rtl/hds_arg.sv
rtl/hds_asin_cordic.sv
rtl/hds_asin.sv
rtl/hds_combine_rotator.sv
rtl/hds_combine.sv
rtl/hds_ram_2p.sv
rtl/hds_cal_align.sv
rtl/hds_cal_correlator.sv
rtl/hds_cal_divider.sv
rtl/hds_cal_cordic.sv
rtl/hds_cal_solver.sv
rtl/hds_cal_update.sv
rtl/hds_cal.sv
rtl/hds_regs_bank.sv
rtl/hds_regs_closure.sv
rtl/hds_regs_prep.sv
rtl/hds_regs.sv
rtl/hds_top.sv

// Crest-factor engine, which shares the RAM wrapper above
rtl/hds_cfr_pkg.sv
rtl/hds_cfr_vector.sv
rtl/hds_cfr_rotate.sv
rtl/hds_cfr_detect.sv
rtl/hds_cfr_cpg.sv
rtl/hds_cfr_sum.sv
rtl/hds_cfr_cancel.sv
rtl/hds_cfr_delay.sv
rtl/hds_cfr_stage.sv
rtl/hds_cfr_regs.sv
rtl/hds_cfr_top.sv

// Bound checkers of both blocks
rtl/sva/hds_sva_pkg.sv
rtl/sva/hds_in_checker.sv
rtl/sva/hds_polar_checker.sv
rtl/sva/hds_arg_checker.sv
rtl/sva/hds_asin_checker.sv
rtl/sva/hds_combine_checker.sv
rtl/sva/hds_cal_checker.sv
rtl/sva/hds_regs_checker.sv
dv/formal/hds_in_reference.sv
dv/formal/hds_in_formal_checker.sv
dv/formal/hds_regs_reference.sv
dv/formal/hds_regs_formal_checker.sv
dv/formal/hds_cal_count_reference.sv
dv/formal/hds_cal_count_formal_checker.sv
rtl/sva/hds_cfr_detect_checker.sv
rtl/sva/hds_cfr_cancel_checker.sv
rtl/sva/hds_cfr_stage_checker.sv
rtl/sva/hds_cfr_regs_checker.sv
rtl/sva/hds_cfr_top_checker.sv
dv/formal/hds_cfr_regs_reference.sv
dv/formal/hds_cfr_regs_formal_checker.sv

// Predistorter, which shares the packages, RAM wrapper and rotator above
rtl/hds_dpd_pkg.sv
rtl/hds_dpd_update_pkg.sv
rtl/hds_dpd_apply.sv
rtl/hds_dpd_capture_line.sv
rtl/hds_dpd_capture_dot.sv
rtl/hds_dpd_capture_products.sv
rtl/hds_dpd_capture_sum.sv
rtl/hds_dpd_capture.sv
rtl/hds_dpd_accum.sv
rtl/hds_dpd_update_divider.sv
rtl/hds_dpd_update_float.sv
rtl/hds_dpd_update_pass.sv
rtl/hds_dpd_update.sv
rtl/hds_dpd_regs_bank.sv
rtl/hds_dpd_regs.sv
rtl/hds_dpd_top.sv

// Bound checkers of the predistorter
rtl/sva/hds_dpd_capture_checker.sv
dv/formal/hds_dpd_accum_reference.sv
rtl/sva/hds_dpd_accum_checker.sv
rtl/sva/hds_dpd_apply_checker.sv
rtl/sva/hds_dpd_regs_checker.sv
dv/formal/hds_dpd_regs_reference.sv
dv/formal/hds_dpd_regs_formal_checker.sv
rtl/sva/hds_dpd_update_checker.sv
rtl/sva/hds_dpd_top_checker.sv

// Testbench
+incdir+dv/tb
+incdir+dv/cfr/chain
+incdir+dv/dpd/tb
+incdir+dv/dpd/chain
dv/tb/hds_sys_if.sv
dv/tb/hds_stream_if.sv
dv/tb/hds_strobe_if.sv
dv/tb/hds_apb_if.sv
dv/tb/hds_out_if.sv
dv/cfr/chain/hds_cfr_chain_irq_if.sv
dv/dpd/tb/hds_dpd_in_if.sv
dv/dpd/tb/hds_dpd_out_if.sv
dv/dpd/tb/hds_dpd_fb_if.sv
dv/tb/hds_env_pkg.sv
dv/cfr/chain/hds_cfr_chain_pkg.sv
dv/dpd/tb/hds_dpd_env_pkg.sv
dv/dpd/chain/hds_dpd_chain_pkg.sv
dv/dpd/chain/hds_dpd_chain_tb.sv

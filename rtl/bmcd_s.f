+incdir+rtl/common
+incdir+rtl/post
rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_sp_tile.v
rtl/common/bmcd_ram_rf_tile.v
rtl/common/bmcd_ram_sp.v
rtl/common/bmcd_ram_1r1w.v
rtl/common/bmcd_secded_enc.v
rtl/common/bmcd_secded_dec.v
rtl/common/bmcd_saturate.v
rtl/common/bmcd_round_shift.v
rtl/common/bmcd_counter.v
rtl/common/bmcd_fifo.v
rtl/common/bmcd_give_up_timers.v
rtl/common/bmcd_fifo2.v
rtl/common/bmcd_cordic.v
rtl/common/bmcd_quarter_table.v
rtl/common/bmcd_polar_rebuild.v
rtl/common/bmcd_decision_rotate.v
rtl/common/bmcd_esn0_code.v
rtl/macros/bmcd_fakeram_model.v
rtl/macros/bmcd_fakeregfile_model.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x21.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeram_512x8.v
rtl/macros/fakeram_64x22.v
rtl/macros/fakeram_64x20.v
rtl/macros/fakeram_32x46.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_32x46.v
rtl/in/bmcd_in_counter.v
rtl/in/bmcd_in_power.v
rtl/in/bmcd_in.v
rtl/common/bmcd_regfile_2r1w.v
rtl/pfb/bmcd_pfb_buffer.v
rtl/pfb/bmcd_pfb_branch.v
rtl/pfb/bmcd_pfb_reorder.v
rtl/pfb/bmcd_pfb.v
rtl/fft/bmcd_fft_twiddle.v
rtl/fft/bmcd_fft_delay.v
rtl/fft/bmcd_fft_stage.v
rtl/fft/bmcd_fft_rotator.v
rtl/fft/bmcd_fft.v
rtl/post/bmcd_post_adder_tree.v
rtl/post/bmcd_post_fir.v
rtl/post/bmcd_post_rotator.v
rtl/post/bmcd_post_issue.v
rtl/post/bmcd_post_output.v
rtl/post/bmcd_post_lane.v
rtl/post/bmcd_post_corner_turn.v
rtl/post/bmcd_post_erasure.v
rtl/post/bmcd_post_intake.v
rtl/post/bmcd_post.v
rtl/plan/bmcd_plan_timebase.v
rtl/plan/bmcd_plan_issue.v
rtl/plan/bmcd_plan_enable.v
rtl/plan/bmcd_plan_check.v
rtl/plan/bmcd_plan.v
rtl/csr/bmcd_csr_ecc_ram.v
rtl/csr/bmcd_csr_coef_ram.v
rtl/csr/bmcd_csr_regs_read.v
rtl/csr/bmcd_csr_apb.v
rtl/csr/bmcd_csr_plan_banks.v
rtl/csr/bmcd_csr_phase.v
rtl/csr/bmcd_csr_settings.v
rtl/csr/bmcd_csr_events.v
rtl/csr/bmcd_csr.v
rtl/vv/bmcd_vv_power_table.v
rtl/vv/bmcd_vv_intake.v
rtl/vv/bmcd_vv_context.v
rtl/vv/bmcd_vv_front.v
rtl/vv/bmcd_vv_back.v
rtl/vv/bmcd_vv_lane.v
rtl/vv/bmcd_vv.v
rtl/soft/bmcd_soft_llr.v
rtl/soft/bmcd_soft_pack.v
rtl/soft/bmcd_soft_out.v
rtl/soft/bmcd_soft.v
rtl/top/bmcd_top.v
rtl/tmon/bmcd_tmon_context.v
rtl/tmon/bmcd_tmon_correlator.v
rtl/tmon/bmcd_tmon_result.v
rtl/tmon/bmcd_tmon_job.v
rtl/tmon/bmcd_tmon.v
rtl/rpt/bmcd_rpt_drain.v
rtl/rpt/bmcd_rpt.v

rtl/jmd_pkg.sv
-f rtl/common/jmd_common.f
rtl/jmd_rsqrt_table.sv
rtl/jmd_rsqrt.sv
rtl/jmd_csr_axil.sv
rtl/jmd_csr.sv
rtl/jmd_ctx.sv
rtl/jmd_axi_rd.sv
rtl/jmd_jobq_ctx.sv
rtl/jmd_jobq.sv
rtl/jmd_sqrd_scalar.sv
rtl/jmd_sqrd_lane.sv
rtl/jmd_sqrd_tree.sv
rtl/jmd_sqrd_tag.sv
rtl/jmd_sqrd_matrix.sv
rtl/jmd_sqrd_operand.sv
rtl/jmd_sqrd_accum.sv
rtl/jmd_sqrd_result.sv
rtl/jmd_sqrd_dp.sv
rtl/jmd_sqrd_wb.sv
rtl/jmd_sqrd_ctrl.sv
rtl/jmd_sqrd_load.sv
rtl/jmd_sqrd_job.sv
rtl/jmd_sqrd.sv
rtl/jmd_chst_bank.sv
rtl/jmd_chst_control.sv
rtl/jmd_chst_qh_store.sv
rtl/jmd_chst_row_store.sv
rtl/jmd_chst_soft_store.sv
rtl/jmd_chst.sv
rtl/jmd_sched_share.sv
rtl/jmd_sched_apri.sv
rtl/jmd_sched.sv
rtl/jmd_page_pool.sv
rtl/jmd_ingress_rx.sv
rtl/jmd_ingress_credit.sv
rtl/jmd_ingress.sv
rtl/jmd_apri_rx.sv
rtl/jmd_apri_credit.sv
rtl/jmd_apri_chain.sv
rtl/jmd_apri_write.sv
rtl/jmd_apri_read.sv
rtl/jmd_apri_delay.sv
rtl/jmd_apri.sv
rtl/jmd_rot_operand.sv
rtl/jmd_rot_sum.sv
rtl/jmd_rot.sv
rtl/jmd_merge_cell.sv
rtl/jmd_bitonic_merge.sv
rtl/jmd_lvl_cancel.sv
rtl/jmd_lvl_enumerate.sv
rtl/jmd_lvl_metric.sv
rtl/jmd_lvl.sv
rtl/jmd_bmrg.sv
rtl/jmd_level.sv
rtl/jmd_soft_prior.sv
rtl/jmd_soft_sort.sv
rtl/jmd_soft.sv
rtl/jmd_egress_pack.sv
rtl/jmd_egress_out.sv
rtl/jmd_egress_rsv.sv
rtl/jmd_egress_chain.sv
rtl/jmd_egress_store.sv
rtl/jmd_egress.sv
rtl/jmd_top.sv

+define+ALN_REDUCED
rtl/pkg/aln_pkg.sv
rtl/lib/aln_ram_1r1w.sv
rtl/lib/aln_secded_enc.sv
rtl/lib/aln_secded_dec.sv
rtl/lib/aln_crc32_128.sv
rtl/lib/aln_crc16.sv
rtl/lib/aln_ffs.sv
rtl/lib/aln_fifo.sv
rtl/lib/aln_ffs_rot.sv
rtl/lib/aln_rr_arb.sv
rtl/lib/aln_rst_sync.sv
rtl/top/aln_csr_pkg.sv
rtl/top/aln_csr_sweep.sv
rtl/top/aln_csr_lane.sv
rtl/top/aln_csr_errors.sv
rtl/top/aln_csr_registers.sv
rtl/top/aln_csr_status.sv
rtl/top/aln_csr.sv
rtl/ingress/aln_seg_control.sv
rtl/ingress/aln_seg_slice.sv
rtl/ingress/aln_seg.sv
rtl/ingress/aln_voq_pkg.sv
rtl/ingress/aln_voq_cells.sv
rtl/ingress/aln_voq_lanes.sv
rtl/ingress/aln_voq_dirty.sv
rtl/ingress/aln_voq_decide.sv
rtl/ingress/aln_voq_table.sv
rtl/ingress/aln_voq_sched.sv
rtl/ingress/aln_voq_issue.sv
rtl/ingress/aln_voq_slots.sv
rtl/ingress/aln_voq_window.sv
rtl/ingress/aln_voq_credit.sv
rtl/ingress/aln_voq_report.sv
rtl/ingress/aln_voq_state.sv
rtl/ingress/aln_voq_status.sv
rtl/ingress/aln_voq.sv
rtl/ingress/aln_spray_pkg.sv
rtl/ingress/aln_spray_rank.sv
rtl/ingress/aln_spray_pick.sv
rtl/ingress/aln_spray_choose.sv
rtl/ingress/aln_spray_room.sv
rtl/ingress/aln_spray_intake.sv
rtl/ingress/aln_spray_turn.sv
rtl/ingress/aln_spray_control.sv
rtl/ingress/aln_spray_slice.sv
rtl/ingress/aln_spray.sv
rtl/link/aln_ltx_ring.sv
rtl/link/aln_ltx_retry.sv
rtl/link/aln_ltx_age.sv
rtl/link/aln_ltx_hold.sv
rtl/link/aln_ltx_tx.sv
rtl/link/aln_ltx.sv
rtl/link/aln_lrx_frame.sv
rtl/link/aln_lrx_seq.sv
rtl/link/aln_lrx_fifo.sv
rtl/link/aln_lrx_buf.sv
rtl/link/aln_lrx.sv
rtl/link/aln_lmgr_link.sv
rtl/link/aln_lmgr_rescue.sv
rtl/link/aln_lmgr_damp.sv
rtl/link/aln_lmgr_errors.sv
rtl/link/aln_lmgr.sv
rtl/egress/aln_rob_pkg.sv
rtl/egress/aln_rob_queue.sv
rtl/egress/aln_rob_merge.sv
rtl/egress/aln_rob_ready.sv
rtl/egress/aln_rob_window.sv
rtl/egress/aln_rob_buffer.sv
rtl/egress/aln_rob_release.sv
rtl/egress/aln_rob_control.sv
rtl/egress/aln_rob_timeout.sv
rtl/egress/aln_rob_seen.sv
rtl/egress/aln_rob_hub.sv
rtl/egress/aln_rob.sv
rtl/egress/aln_reasm_pkg.sv
rtl/egress/aln_reasm_control.sv
rtl/egress/aln_reasm_slice.sv
rtl/egress/aln_reasm.sv
rtl/egress/aln_csched_pkg.sv
rtl/egress/aln_csched_cells.sv
rtl/egress/aln_csched_lane.sv
rtl/egress/aln_csched_entry.sv
rtl/egress/aln_csched_flow.sv
rtl/egress/aln_csched_wfq_min.sv
rtl/egress/aln_csched_shaper.sv
rtl/egress/aln_csched_class.sv
rtl/egress/aln_csched_wfq_tags.sv
rtl/egress/aln_csched_grant.sv
rtl/egress/aln_csched_pack.sv
rtl/egress/aln_csched_pool.sv
rtl/egress/aln_csched_audit.sv
rtl/egress/aln_csched_session.sv
rtl/egress/aln_csched_report.sv
rtl/egress/aln_csched.sv
rtl/egress/aln_reach.sv
rtl/top/aln_top.sv

# Top-level tests

ifndef MBO_TESTS_MK
MBO_TESTS_MK := 1

TOP_TESTS += first_release_rw@1 first_release_rw@2 first_release_rw@3 first_release_rw_64k@1
TOP_TESTS += prp2_page@1 dword_offsets@1 db_merge@1 db_overrun@1 db_deleted@1 db_drain_race@1
TOP_TESTS += fetch_wrap_4k@1 fetch_error@1 parser_checks@1 err_burst_slow_fw@1 all_tags@1
TOP_TESTS += admin_data@1 d2h_interleave@1 cpl_after_last_beat@1 data_errors@1 cq_full@1
TOP_TESTS += msix_mask@1 bme_clear@1 shutdown_idle@1 enable_fail@1
TOP_TESTS += regs_reset@1 bar_access_errors@1 fwc_create_errors@1 d2h_bad_data@1 cpl_bad_tag@1
TOP_TESTS += cqe_msix_write_errors@1 rr_fairness@1
TOP_TESTS += fetch_error_decerr@1 data_errors_decerr@1 cqe_msix_write_errors_decerr@1
TOP_TESTS += list_last_slot@1 list_read_errors_h2d@1 list_read_errors_d2h@1 list_bad_entry@1
TOP_TESTS += list_line_errors@1 list_error_order@1 list_report_held@1
TOP_TESTS += list_offsets_4k@1 list_offsets_8k@1 list_offsets_16k@1 list_offsets_64k@1
TOP_TESTS += list_sizes@1 list_stale_prefetch@1 early_cpl_cut@1 early_cpl_cut_pages@1
TOP_TESTS += list_write_bw@1 list_write_bw_group1@1 list_read_bw@1 list_read_bw_offset@1
TOP_TESTS += list_read_bw_interleave@1

TOP_TESTS += arb_wrr_shares@1 arb_urgent@1 arb_burst@1 arb_rr_bound@1 fetch_batch@1
TOP_TESTS += arb_set_traffic@1 parse_admin_fair@1
TOP_TESTS += perf_rand_read@1
TOP_TESTS += coal_threshold@1 coal_time@1 coal_cd_admin@1 coal_mask@1 coal_load@1
TOP_TESTS += msix_merge_mask@1 msix_merge_threshold@1

TOP_TESTS += disable_traffic@1 disable_traffic@2 disable_traffic@3 disable_traffic@4
TOP_TESTS += disable_traffic@5 disable_traffic@6 disable_traffic@7 disable_traffic@8
TOP_TESTS += disable_fetch_race@1 disable_list_leak@1 shutdown_normal@1 shutdown_abrupt@1
TOP_TESTS += shutdown_aer@1 park_race@1 nssr@1 reset_traffic@1 delete_outstanding@1
TOP_TESTS += err_overflow@1 disable_err_tag@1 disable_held_stream@1

TOP_TESTS += cover_pages_8k@1 cover_pages_16k@1 cover_pages_32k@1 cover_pages_64k@1
TOP_TESTS += cover_chain_errors@1 cover_big_queues@1 cover_msix_off@1 cover_event_stopped@1

TOP_TESTS += disable_inflight@1 disable_list_inflight@1 cpl_drain_tail@1
TOP_TESTS += cq_full_isolation@1 err_fifo_full@1 list_group1_stall@1
TOP_TESTS += list_write_bw_interleave@1

TOP_TESTS += bme_clear_queued@1 class_cmd_held@1 class_mbx_held@1 class_list_slots@1
TOP_TESTS += d2h_interleave_32_tags@1 delete_sq_doorbell_race@1
TOP_TESTS_SRIOV += bme_clear_queued@1 class_cmd_held@1 class_mbx_held@1 class_list_slots@1
TOP_TESTS_SRIOV += d2h_interleave_32_tags@1 delete_sq_doorbell_race@1 fn_limit_lowered@1
TOP_TESTS += early_cpl_held_release@1 disable_held_list_release@1 cpl_sq_deleted@1
TOP_TESTS += cpl_cq_recreated@1 delete_sq_claims_in_flight@1 early_cpl_stop_bound@1
TOP_TESTS_SRIOV += early_cpl_held_release@1 disable_held_list_release@1 cpl_sq_deleted@1
TOP_TESTS_SRIOV += cpl_cq_recreated@1 delete_sq_claims_in_flight@1 early_cpl_stop_bound@1
TOP_TESTS += early_cpl_stop_ar_held@1 aw_after_w@1
TOP_TESTS_SRIOV += early_cpl_stop_ar_held@1 aw_after_w@1
TOP_TESTS += class_list_mbx_held@1 class_list_cmd_held@1
TOP_TESTS_SRIOV += class_list_mbx_held@1 class_list_cmd_held@1 disable_list_behind_fn@1
TOP_TESTS_SRIOV += delete_sq_after_disable@1
TOP_TESTS += class_fetch_io_held@1 class_fetch_list_wait@1 class_list_admin_list@1
TOP_TESTS_SRIOV += class_fetch_io_held@1 class_fetch_list_wait@1 class_list_admin_list@1
TOP_TESTS += early_cpl_stop_ar_long@1 early_cpl_stop_ar_serial@1 early_cpl_stop_ar_serial@2 aw_only_with_w@1
TOP_TESTS += d2h_interleave_32_tags_slow_b@1
TOP_TESTS_SRIOV += early_cpl_stop_ar_long@1 early_cpl_stop_ar_serial@1 early_cpl_stop_ar_serial@2 aw_only_with_w@1
TOP_TESTS_SRIOV += d2h_interleave_32_tags_slow_b@1
TOP_TESTS += parse_mbx_disable@1 parse_mixed_disable@1
TOP_TESTS_SRIOV += parse_mbx_disable@1 parse_flr_held@1 parse_mixed_disable@1
TOP_TESTS += fetch_admin_io_held@1
TOP_TESTS_SRIOV += fetch_admin_io_held@1
TOP_TESTS += data_record_held@1
TOP_TESTS_SRIOV += data_record_held@1
TOP_TESTS += disable_queued_write@1 excess_before_cpl@1
TOP_TESTS_SRIOV += disable_queued_write@1 excess_before_cpl@1
TOP_TESTS += fetch_io_outstanding@1
TOP_TESTS_SRIOV += fetch_io_outstanding@1
TOP_TESTS_SRIOV += sriov_admin_wait@1 sriov_admin_wait@3
TOP_TESTS_SRIOV += sriov_admin_wait_flood@1 sriov_admin_wait_flood@3
TOP_TESTS_SRIOV += sriov_admin_held_io@1 sriov_admin_held_io@2
TOP_TESTS += aw_wait_for_w@1 d2h_many_tags_rate@1
TOP_TESTS_SRIOV += aw_wait_for_w@1 d2h_many_tags_rate@1
TOP_TESTS += d2h_evict_stress@1
TOP_TESTS_SRIOV += d2h_evict_stress@1

TOP_TESTS_RANDINIT += first_release_rw@4 reset_traffic@5

TOP_TESTS_SRIOV += fn_first_release@1 fn_first_release@2 fn_regs@1 fn_shares@1 fn_shares_burst@1
TOP_TESTS_SRIOV += fn_limit@1 fn_aer_tags@1
TOP_TESTS_SRIOV += fetched_before_reset@1 flr_traffic@1
TOP_TESTS_SRIOV += cover_fn_all@1 cover_fn_states@1
TOP_TESTS_SRIOV += cq_full_isolation_fn@1 list_report_held@1

TOP_TESTS_KNOBS += read_error_offset@1 list_read_error_h2d@1
TOP_TESTS_KNOBS_SRIOV += read_error_offset@1 list_read_error_h2d@1

endif

function automatic bht_test create_test(string name, bht_env env);
  case (name)
    "smoke": begin
      bht_smoke_test test = new(env);
      return test;
    end
    "geometry": begin
      bht_geometry_test test = new(env);
      return test;
    end
    "random": begin
      bht_random_test test = new(env);
      return test;
    end
    "full_occupancy": begin
      bht_full_occupancy_test test = new(env);
      return test;
    end
    "latency": begin
      bht_latency_test test = new(env);
      return test;
    end
    "efficiency": begin
      bht_efficiency_test test = new(env);
      return test;
    end
    "vertex": begin
      bht_vertex_test test = new(env);
      return test;
    end
    "link_errors": begin
      bht_link_errors_test test = new(env);
      return test;
    end
    "lock": begin
      bht_lock_test test = new(env);
      return test;
    end
    "reset": begin
      bht_reset_test test = new(env);
      return test;
    end
    "config": begin
      bht_config_test test = new(env);
      return test;
    end
    "counters": begin
      bht_counters_test test = new(env);
      return test;
    end
    "apb": begin
      bht_apb_test test = new(env);
      return test;
    end
    "hough_fill": begin
      bht_hough_fill_test test = new(env);
      return test;
    end
    "hough_peaks": begin
      bht_hough_peaks_test test = new(env);
      return test;
    end
    "link_faults": begin
      bht_link_fault_test test = new(env);
      return test;
    end
    "relock": begin
      bht_relock_test test = new(env);
      return test;
    end
    "reset_traffic": begin
      bht_reset_traffic_test test = new(env);
      return test;
    end
    "config_traffic": begin
      bht_config_traffic_test test = new(env);
      return test;
    end
    "saturation": begin
      bht_saturation_test test = new(env);
      return test;
    end
    "plateau": begin
      bht_plateau_test test = new(env);
      return test;
    end
    "dup_sweep": begin
      bht_dup_sweep_test test = new(env);
      return test;
    end
    "dup_truncated": begin
      bht_dup_truncated_test test = new(env);
      return test;
    end
    "dup_overflow": begin
      bht_dup_overflow_test test = new(env);
      return test;
    end
    "dup_counter": begin
      bht_dup_counter_test test = new(env);
      return test;
    end
    "dup_shared_stubs": begin
      bht_dup_shared_test test = new(env);
      return test;
    end
    "dup_quality_first": begin
      bht_dup_quality_first_test test = new(env);
      return test;
    end
    "dup_chain": begin
      bht_dup_chain_test test = new(env);
      return test;
    end
    "vertex_cases": begin
      bht_vertex_cases_test test = new(env);
      return test;
    end
    "vertex_config": begin
      bht_vertex_config_test test = new(env);
      return test;
    end
    "fit_residual_cut": begin
      bht_fit_residual_cut_test test = new(env);
      return test;
    end
    "fit_chi2": begin
      bht_fit_chi2_test test = new(env);
      return test;
    end
    "fit_noise_end": begin
      bht_fit_noise_end_test test = new(env);
      return test;
    end
    "fit_noise_tie": begin
      bht_fit_noise_tie_test test = new(env);
      return test;
    end
    "fit_short_cut": begin
      bht_fit_short_cut_test test = new(env);
      return test;
    end
    "merger_eta_chain": begin
      bht_merger_eta_chain_test test = new(env);
      return test;
    end
    "merger_same_sector": begin
      bht_merger_same_sector_test test = new(env);
      return test;
    end
    "merger_fit_reject": begin
      bht_merger_fit_reject_test test = new(env);
      return test;
    end
    "merger_full_event": begin
      bht_merger_full_event_test test = new(env);
      return test;
    end
    "merger_removal_saturation": begin
      bht_merger_removal_saturation_test test = new(env);
      return test;
    end
    "owner_drop_saturation": begin
      bht_owner_drop_saturation_test test = new(env);
      return test;
    end
    "merger_config_per_event": begin
      bht_merger_config_per_event_test test = new(env);
      return test;
    end
    "merger_wide_margins": begin
      bht_merger_wide_margins_test test = new(env);
      return test;
    end
    "merger_flush": begin
      bht_merger_flush_test test = new(env);
      return test;
    end
    "cover_control": begin
      bht_cover_control_test test = new(env);
      return test;
    end
    "cover_reset": begin
      bht_cover_reset_test test = new(env);
      return test;
    end
    "cover_sectors": begin
      bht_cover_sectors_test test = new(env);
      return test;
    end
    "apb_timing": begin
      bht_apb_timing_test test = new(env);
      return test;
    end
    "apb_errors": begin
      bht_apb_errors_test test = new(env);
      return test;
    end
    "commit_edges": begin
      bht_commit_edges_test test = new(env);
      return test;
    end
    "event_id": begin
      bht_event_id_test test = new(env);
      return test;
    end
    "counter_clear_edges": begin
      bht_counter_clear_test test = new(env);
      return test;
    end
    "truncation_saturation": begin
      bht_truncation_saturation_test test = new(env);
      return test;
    end
    "reset_words": begin
      bht_reset_words_test test = new(env);
      return test;
    end
    "status_precedence": begin
      bht_status_precedence_test test = new(env);
      return test;
    end
    "commit_relock": begin
      bht_commit_relock_test test = new(env);
      return test;
    end
    "reject_saturation": begin
      bht_reject_saturation_test test = new(env);
      return test;
    end
    "bin_count_saturation": begin
      bht_bin_count_test test = new(env);
      return test;
    end
    "event_counter_saturation": begin
      bht_event_counter_saturation_test test = new(env);
      return test;
    end
    "table_upset_single": begin
      bht_table_upset_single_test test = new(env);
      return test;
    end
    "table_upset_double": begin
      bht_table_upset_double_test test = new(env);
      return test;
    end
    "table_scrub_sweep": begin
      bht_scrub_sweep_test test = new(env);
      return test;
    end
    "table_collisions": begin
      bht_table_collisions_test test = new(env);
      return test;
    end
    "table_double_find": begin
      bht_table_double_find_test test = new(env);
      return test;
    end
    "table_read_timing": begin
      bht_table_read_timing_test test = new(env);
      return test;
    end
    "upset_config": begin
      bht_upset_config_test test = new(env);
      return test;
    end
    "upset_control": begin
      bht_upset_control_test test = new(env);
      return test;
    end
    "upset_fifo_pointers": begin
      bht_upset_fifo_pointers_test test = new(env);
      return test;
    end
    "upset_reset_chain": begin
      bht_upset_reset_chain_test test = new(env);
      return test;
    end
    "table_hold_upset": begin
      bht_table_hold_upset_test test = new(env);
      return test;
    end
    "upset_counter": begin
      bht_upset_counter_test test = new(env);
      return test;
    end
    "upset_recover_link": begin
      bht_upset_recover_link_test test = new(env);
      return test;
    end
    "upset_recover_event_id": begin
      bht_upset_recover_event_id_test test = new(env);
      return test;
    end
    "upset_recover_idle": begin
      bht_upset_recover_idle_test test = new(env);
      return test;
    end
    "upset_recover_fifo": begin
      bht_upset_recover_fifo_test test = new(env);
      return test;
    end
    "upset_recover_copies": begin
      bht_upset_recover_copies_test test = new(env);
      return test;
    end
    "upset_recover_data": begin
      bht_upset_recover_data_test test = new(env);
      return test;
    end
    "upset_recover_control": begin
      bht_upset_recover_control_test test = new(env);
      return test;
    end
    "upset_recover_counters": begin
      bht_upset_recover_counters_test test = new(env);
      return test;
    end
    "table_write_reset": begin
      bht_table_write_reset_test test = new(env);
      return test;
    end
    "writeback_reset": begin
      bht_writeback_reset_test test = new(env);
      return test;
    end
    "reset_first_access": begin
      bht_reset_first_access_test test = new(env);
      return test;
    end
    "reset_random": begin
      bht_reset_random_test test = new(env);
      return test;
    end
    "low_word_reset": begin
      bht_low_word_reset_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

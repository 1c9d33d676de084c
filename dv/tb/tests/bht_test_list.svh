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
    default: return null;
  endcase
endfunction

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
    default: return null;
  endcase
endfunction

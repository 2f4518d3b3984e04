// Idle-link latency at x4 and x2 and the time of width changes and repairs

class ikr_tests_lane_time extends ikr_tests_lane_perf;
  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      default: super.dispatch(name, found);
    endcase
  endtask
endclass

// Payload share at x4 and x2

class ikr_tests_lane_perf extends ikr_tests_lanes;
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

// Use case 1 across width changes

class ikr_tests_lane_long extends ikr_tests_lane_time;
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

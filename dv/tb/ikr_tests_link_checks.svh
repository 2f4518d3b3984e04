// Disable flits at the PIPE and partner restarts

// verilator lint_off UNUSEDSIGNAL
class ikr_tests_link_checks extends ikr_tests_bifurcation;
  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // Only this class's tests, because the caller has already offered the name to the others
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL

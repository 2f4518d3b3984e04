// Throughput and latency measurements

class ikr_tests_perf extends ikr_tests_errors;
  function new(ikr_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string name, output bit found);
    super.dispatch(name, found);
  endtask
endclass

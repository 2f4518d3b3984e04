// Error injection, containment and recovery tests

class ikr_tests_errors extends ikr_tests_traffic;
  function new(ikr_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string name, output bit found);
    super.dispatch(name, found);
  endtask
endclass

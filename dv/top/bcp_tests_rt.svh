class bcp_tests_rt;
  bcp_env env;

  function new(bcp_env env);
    this.env = env;
  endfunction

  task run(string name);
    bcp_error($sformatf("unknown test %s", name));
  endtask
endclass

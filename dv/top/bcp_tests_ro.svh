class bcp_tests_ro;
  bcp_env env;

  function new(bcp_env env);
    this.env = env;
  endfunction

  task run(string name);
    bcp_error($sformatf("unknown readout test %s", name));
  endtask
endclass

typedef class bcp_tests_rt;
typedef class bcp_tests_ro;

class bcp_env;
  virtual bcp_dut_if vif;
  bcp_ro_model ro_model;
  bcp_ro_monitor ro_monitor;
  bcp_ro_scoreboard ro_scoreboard;

  function new(virtual bcp_dut_if vif);
    this.vif = vif;
    ro_model = new();
    ro_monitor = new(vif);
    ro_scoreboard = new(ro_model, ro_monitor);
  endfunction

  task run(string name);
    bcp_tests_rt tests_rt;
    bcp_tests_ro tests_ro;
    if (name.substr(0, 2) == "ro_") begin
      tests_ro = new(this);
      tests_ro.run(name);
    end else begin
      tests_rt = new(this);
      tests_rt.run(name);
    end
  endtask
endclass

  // Tests that read the design's internal signals, which a netlist does not keep

  task automatic no_probes(string test);
    fail($sformatf("test %s reads internal signals of the design and cannot run on a netlist", test));
  endtask

  task automatic run_bound();
    no_probes("bound");
  endtask

  task automatic run_preempt();
    no_probes("preempt");
  endtask

  task automatic run_rate_zero();
    no_probes("rate_zero");
  endtask

  task automatic run_qos_random();
    no_probes("qos_random");
  endtask

  task automatic run_crit_behind_bulk();
    no_probes("crit_behind_bulk");
  endtask

  task automatic run_crit_writes();
    no_probes("crit_writes");
  endtask

  task automatic run_crit_back_to_back();
    no_probes("crit_back_to_back");
  endtask

  task automatic run_perf();
    no_probes("perf");
  endtask

  task automatic run_throughput();
    no_probes("throughput");
  endtask

  task automatic run_read_rate();
    no_probes("read_rate");
  endtask

// Empty recovery and performance groups of a build with fewer engines
class fth_top_ras_tests;
  function new(fth_top_tests base);
  endfunction

  task run(string name, output bit found);
    found = 1'b0;
  endtask
endclass

class fth_top_perf_tests;
  function new(fth_top_tests base);
  endfunction

  task start_probes();
  endtask

  function void clear_probes();
  endfunction

  // No engine probe in this build
  function int dispatches_between(longint first, longint last);
    return -1;
  endfunction

  function int cross_slot_dispatches(output string first);
    first = "";
    return -1;
  endfunction

  task run(string name, output bit found);
    found = 1'b0;
  endtask
endclass

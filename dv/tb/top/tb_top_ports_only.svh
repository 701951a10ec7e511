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

  task run(string name, output bit found);
    found = 1'b0;
  endtask
endclass

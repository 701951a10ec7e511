module tb_pe_ptr;

  import fth_pkg::*;
  import fth_pe_pkg::*;

  localparam int unsigned CYCLES = 200_000;

  logic                      clk;
  logic                      rst_n;
  logic                      init;
  logic                      issue;
  logic      [  STAGE_W-1:0] stage;
  logic                      remap;
  path_map_t                 remap_anc;
  logic      [LIST_SIZE-1:0] remap_live;

  always #1 clk = ~clk;

  fth_pe_ptr_env u_env (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_init      (init),
      .i_issue     (issue),
      .i_stage     (stage),
      .i_remap     (remap),
      .i_remap_anc (remap_anc),
      .i_remap_live(remap_live)
  );

  // COVERAGE OF SHARED WRITES
  int movers;
  int allocs;
  int shared_allocs;
  int pair_allocs;
  int full_allocs;
  int reads;
  int writes;

  assign movers = $countones(u_env.u_ptr.u_ptr_check.mover);

  always_ff @(posedge clk) begin
    if (rst_n && issue) begin
      allocs <= allocs + 1;
      if (movers != 0) shared_allocs <= shared_allocs + 1;
      if (u_env.u_ptr.u_ptr_check.paired) pair_allocs <= pair_allocs + 1;
      if (movers == LIST_SIZE - 1) full_allocs <= full_allocs + 1;
    end
    if (rst_n && u_env.rd_check) reads <= reads + 1;
    if (rst_n && u_env.wr_valid_r) writes <= writes + 1;
  end

  // STIMULUS
  // Each survivor names a live path as its node-start path. Neighbouring
  // survivors mostly keep the same ancestor, so that slots are often shared.
  task automatic draw_remap();
    logic [LIST_SIZE-1:0] live;
    int                   live_paths;
    int                   survivors;
    logic [   PATH_W-1:0] anc;
    live       = u_env.live;
    live_paths = $countones(live);
    survivors  = 1 + ($urandom % LIST_SIZE);
    remap_live = LIST_SIZE'((1 << survivors) - 1);
    remap_anc  = '0;
    anc        = PATH_W'($urandom % live_paths);
    for (int r = 0; r < LIST_SIZE; r++) begin
      if ($urandom % 3 == 0) anc = PATH_W'($urandom % live_paths);
      remap_anc[r] = anc;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clk = 1'b0;
    rst_n = 1'b0;
    {init, issue, remap} = '0;
    stage = '0;
    remap_anc = '0;
    remap_live = '0;
    repeat (4) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #0.5;
      rst_n = ($urandom % 20_000 != 0);
      {init, issue, remap} = '0;
      if (!u_env.wr_valid_r && $urandom % 400 == 0) begin
        init = 1'b1;
      end else if (!u_env.wr_valid_r && $urandom % 5 == 0) begin
        remap = 1'b1;
        draw_remap();
      end else if ($urandom % 3 != 0) begin
        issue = 1'b1;
        stage = STAGE_W'(1 + ($urandom % NUM_STAGES));
      end
      @(posedge clk);
    end

    $display("tb_pe_ptr: %0d allocations, %0d with paths that move", allocs, shared_allocs);
    $display("tb_pe_ptr: %0d with two paths on every used slot, %0d with all paths on one slot",
             pair_allocs, full_allocs);
    $display("tb_pe_ptr: %0d checked reads, %0d checked writes", reads, writes);
    if (pair_allocs == 0 || full_allocs == 0 || reads == 0 || writes == 0) begin
      $display("FAIL: shared-slot allocations not reached");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

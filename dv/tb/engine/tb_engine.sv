module tb_engine;

  import fth_pkg::*;
  import tb_engine_pkg::*;

  logic clk;
  tb_engine_if bus (.clk(clk));

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  fth_pe dut (
      .i_clk              (clk),
      .i_rst_n            (bus.rst_n),
      .i_disp_valid       (bus.disp_valid),
      .o_disp_ready       (bus.disp_ready),
      .i_disp             (bus.disp),
      .o_load_req_valid   (bus.load_req_valid),
      .i_load_req_ready   (bus.load_req_ready),
      .o_load_req         (bus.load_req),
      .i_load_valid       (bus.load_valid),
      .i_load_data        (bus.load_data),
      .i_load_last        (bus.load_last),
      .i_load_err         (bus.load_err),
      .o_prog_req_valid   (bus.prog_req_valid),
      .i_prog_req_ready   (bus.prog_req_ready),
      .o_prog_req         (bus.prog_req),
      .i_prog_valid       (bus.prog_valid),
      .i_prog_frame       (bus.prog_frame),
      .i_prog_data        (bus.prog_data),
      .i_prog_err         (bus.prog_err),
      .o_prog_ready       (bus.prog_ready),
      .o_prog_cancel_valid(bus.prog_cancel_valid),
      .o_prog_cancel_frame(bus.prog_cancel_frame),
      .o_res_valid        (bus.res_valid),
      .i_res_ready        (bus.res_ready),
      .o_res              (bus.res),
      .i_flush_valid      (bus.flush_valid),
      .i_flush_slot       (bus.flush_slot),
      .i_restart_valid    (bus.restart_valid),
      .i_restart_frame    (bus.restart_frame),
      .o_restart_busy     (bus.restart_busy),
      .o_frame_busy       (bus.frame_busy),
      .o_frame_info       (bus.frame_info),
      .o_err_corr         (bus.err_corr),
      .o_err_uncorr       (bus.err_uncorr)
  );

  // TEST SEQUENCE
  tb_engine_env   env;
  tb_engine_tests tests;

  initial begin
    string name;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "all";
    bus.rst_n = 1'b0;
    bus.uncorr_allowed = 1'b0;
    bus.stuck = 1'b0;
    bus.backdoor_request = 0;
    bus.backdoor_hits = 0;
    env = new(bus, seed);
    tests = new(env);
    fork
      env.run();
    join_none

    if (name == "all") tests.run_all();
    else tests.run(name);

    $display("tb_engine: %0d passed, %0d failed", tests.total_passed, tests.total_failed);
    if (tests.total_failed != 0)
      $fatal(1, "tb_engine: %0d checks failed with seed %0d", tests.total_failed, seed);
    $finish;
  end

  // FRAME RESULTS
  assign bus.frame_res_valid = dut.res_valid;

  // STUCK ENGINE
  // Stimulus only: the path unit's ready is forced low, so every frame that
  // reaches a split waits for good.
  always @(bus.stuck) begin
    if (bus.stuck) force dut.node_ready = 1'b0;
    else release dut.node_ready;
  end

  // BACKDOOR
  // Flips go through the flip_bit functions of the flop wrappers and macro models.
  for (genvar frame = 0; frame < NUM_FRAMES; frame++) begin : g_backdoor_frame
    for (genvar chunk = 0; chunk < DEC_N_MAX / 8; chunk++) begin : g_channel
      always @(bus.backdoor_request) begin
        if (bus.backdoor_op == BACKDOOR_CHANNEL && bus.backdoor_frame == frame &&
            bus.backdoor_chunk == chunk) begin
          for (int i = 0; i < bus.backdoor_count; i++) begin
            dut.g_frame[frame].u_frame.u_llr.g_channel[chunk].u_chunk.flip_bit(
                '0, 7'(bus.backdoor_bits[i]));
          end
          bus.backdoor_hits++;
        end
      end
    end

    for (genvar slot = 0; slot < LIST_SIZE; slot++) begin : g_slot
      for (genvar stage = 0; stage < fth_pe_pkg::FLOP_STAGES; stage++) begin : g_stage
        localparam int BIT_W = $clog2(((stage < 3) ? 8 << stage : 64) + 1);
        localparam int CHUNKS = (stage < 3) ? 1 : 1 << (stage - 3);

        for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
          always @(bus.backdoor_request) begin
            if (bus.backdoor_op == BACKDOOR_STAGE && bus.backdoor_frame == frame &&
                bus.backdoor_slot == slot && bus.backdoor_stage == stage &&
                bus.backdoor_chunk == chunk) begin
              for (int i = 0; i < bus.backdoor_count; i++) begin
                dut.g_frame[frame].u_frame.u_llr.g_slot[slot].g_stage[stage].g_chunk[chunk].g_used.u_chunk.flip_bit(
                    '0, BIT_W'(bus.backdoor_bits[i]));
              end
              bus.backdoor_hits++;
            end
          end
        end
      end
    end

    // The proof size keeps a bit memory bank in one macro column and runs no
    // memory error test, so it is built without this backdoor.
`ifndef FTH_PROOF_SIZE
    // Bit memory banks, two macro columns each
    for (genvar bank = 0; bank < 2; bank++) begin : g_bits
      logic [255:0] snapshot[2][32];

      function automatic logic [255:0] peek(int column, int addr);
        if (column == 0)
          return dut.g_frame[frame].u_frame.u_bits.g_bank[bank].u_bank.g_macro.g_row[0].g_col[0].u_cell.g_macro.u_macro.peek(
              6'(addr)
          );
        return dut.g_frame[frame].u_frame.u_bits.g_bank[bank].u_bank.g_macro.g_row[0].g_col[1].u_cell.g_macro.u_macro.peek(
            6'(addr)
        );
      endfunction

      always @(bus.backdoor_request) begin
        if (bus.backdoor_op == BACKDOOR_BITS && bus.backdoor_frame == frame &&
            bus.backdoor_bank == bank) begin
          for (int i = 0; i < bus.backdoor_count; i++) begin
            if (bus.backdoor_bits[i] < 256)
              dut.g_frame[frame].u_frame.u_bits.g_bank[bank].u_bank.g_macro.g_row[0].g_col[0].u_cell.g_macro.u_macro.flip_bit(
                  6'(bus.backdoor_addr), 8'(bus.backdoor_bits[i]));
            else
              dut.g_frame[frame].u_frame.u_bits.g_bank[bank].u_bank.g_macro.g_row[0].g_col[1].u_cell.g_macro.u_macro.flip_bit(
                  6'(bus.backdoor_addr), 8'(bus.backdoor_bits[i] - 256));
          end
          bus.backdoor_hits++;
        end
        if (bus.backdoor_op == BACKDOOR_SNAPSHOT) begin
          for (int addr = 0; addr < 32; addr++) begin
            for (int column = 0; column < 2; column++) snapshot[column][addr] = peek(column, addr);
          end
        end
        if (bus.backdoor_op == BACKDOOR_COMPARE) begin
          for (int addr = 0; addr < 32; addr++) begin
            bus.bit_words_written[frame][bank][addr] = peek(0, addr) != snapshot[0][addr] ||
                peek(1, addr) != snapshot[1][addr];
          end
        end
      end
    end
`endif
  end

  // CRC entry buffers. Entries below the pending pop are already read.
  for (genvar frame = 0; frame < NUM_FRAMES; frame++) begin : g_backdoor_crc
    localparam int BIT_W = $clog2(DCI_CRC_LEN + 2);  // value, check flag and parity

    assign bus.crc_first[frame] = int'(dut.u_crc.g_buffer[frame].u_buffer.take);
    assign bus.crc_end[frame] = dut.crc_started[frame] ?
        int'(dut.u_crc.g_buffer[frame].u_buffer.count_r) : 0;

    always @(bus.backdoor_request) begin
      if (bus.backdoor_op == BACKDOOR_CRC && bus.backdoor_frame == frame) begin
        for (int i = 0; i < bus.backdoor_count; i++) begin
          dut.u_crc.g_buffer[frame].u_buffer.flip_bit(6'(bus.backdoor_addr),
                                                      BIT_W'(bus.backdoor_bits[i]));
        end
        bus.backdoor_hits++;
      end
    end
  end

  // Stage 7 and 8 banks, one per slot, shared by both frames
  for (genvar wide = 0; wide < fth_pe_pkg::NUM_WIDE; wide++) begin : g_backdoor_wide
    for (genvar slot = 0; slot < LIST_SIZE; slot++) begin : g_slot
      always @(bus.backdoor_request) begin
        if (bus.backdoor_op == BACKDOOR_WIDE && bus.backdoor_stage == 7 + wide &&
            bus.backdoor_slot == slot) begin
          for (int i = 0; i < bus.backdoor_count; i++) begin
            dut.u_core.u_wide.g_stage[wide].g_bank[slot].u_bank.g_macro.g_row[0].g_col[0].u_cell.g_macro.u_macro.flip_bit(
                6'(bus.backdoor_addr), 8'(bus.backdoor_bits[i]));
          end
          bus.backdoor_hits++;
        end
      end
    end
  end

  // OLDER FRAME WAITS
  // A cycle is charged to the other frame only while both frames are busy.
  // The sequencer states are S_RUN (2), S_LEAF_WAIT (3) and S_FINAL_WAIT (5).
  int wait_cause[NUM_FRAMES];

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_wait_probe
    localparam int OTHER = NUM_FRAMES - 1 - f;
    int state;
    logic leaf_or_final_wait;

    assign state = int'(dut.g_frame[f].u_frame.u_seq.state_r);
    assign leaf_or_final_wait = state == 3 || state == 5;

    always_comb begin
      wait_cause[f] = -1;
      if (dut.beat_valid[f] && !dut.beat_grant[f]) begin
        if (dut.u_core.touches_wide[f] && dut.u_core.wide_lock[OTHER]) wait_cause[f] = WAIT_BEAT_MIX;
        else if (dut.u_core.x_valid_r && dut.beat[f].src != fth_pe_pkg::MEM_WIDE &&
                 int'(dut.u_core.x_beat_r.frame) == OTHER)
          wait_cause[f] = WAIT_BEAT_FLOP;
        else if (dut.beat_grant[OTHER]) wait_cause[f] = WAIT_BEAT_OTHER;
      end else if ((dut.node_req[f] && !dut.node_grant[f]) ||
                   (leaf_or_final_wait && dut.r0_valid[f] && !dut.r0_pop[f])) begin
        wait_cause[f] = WAIT_PATH;
      end else if (dut.u_path.can_issue_nxt == '1 && int'(dut.u_path.issue_pick_nxt) == OTHER) begin
        wait_cause[f] = WAIT_SPLIT_ISSUE;
      end else if (dut.u_path.want_done[f] && int'(dut.u_path.done_pick_frame) == OTHER) begin
        wait_cause[f] = WAIT_LEAF_END;
      end else if (dut.init_want[f] && int'(dut.path_init_frame) == OTHER) begin
        wait_cause[f] = WAIT_PATH_INIT;
      end else if (leaf_or_final_wait && !dut.crc_idle[f] && dut.crc_busy_r &&
                   int'(dut.crc_frame_r) == OTHER) begin
        wait_cause[f] = WAIT_CRC_NODE;
      end else if (leaf_or_final_wait && dut.job_r[f] && !dut.crc_busy_r && dut.crc_want[f] &&
                   int'(dut.entry_frame) == OTHER) begin
        wait_cause[f] = WAIT_CRC_ENTRY;
      end else if (dut.final_req[f] && !dut.final_grant[f]) begin
        wait_cause[f] = WAIT_FINAL;
      end else if (dut.res_valid[f] && !dut.res_grant[f]) begin
        wait_cause[f] = WAIT_RESULT;
      end else if (dut.load_req[f] && !dut.load_grant[f]) begin
        wait_cause[f] = WAIT_LOAD;
      end else if (dut.prog_req[f] && !dut.prog_grant[f]) begin
        wait_cause[f] = WAIT_PROG_REQ;
      end else if (state == 2 && (!dut.g_frame[f].u_frame.u_seq.head_valid ||
                   (dut.g_frame[f].u_frame.u_seq.is_op && !dut.g_frame[f].u_frame.u_seq.next_valid))) begin
        wait_cause[f] = WAIT_SUPPLY;
      end
    end
  end

  always @(posedge clk) begin
    int older;
    older = int'(dut.older_r);
    if (bus.rst_n && dut.busy == '1) begin
      bus.older_busy_cycles++;
      if (wait_cause[older] >= 0) bus.older_waits[wait_cause[older]]++;
      if (dut.u_core.younger_held[1-older] && dut.beat_valid[1-older] && dut.beat_grant == '0)
        bus.younger_idle_held++;
    end
  end

  // A broken rule counts against the running test, so the other tests still run.
  function automatic void rule_broken(string rule);
    env.board.fail($sformatf("%0s broken at cycle %0d", rule, env.cycle));
  endfunction

  // INTERFACE RULES
  default clocking @(posedge clk);
  endclocking
  default disable iff (!bus.rst_n); load_req_held :
  assert property (bus.load_req_valid && !bus.load_req_ready |=> bus.load_req_valid && $stable(
      bus.load_req
  ))
  else rule_broken("load_req_held");
  prog_req_held :
  assert property (bus.prog_req_valid && !bus.prog_req_ready |=> bus.prog_req_valid && $stable(
      bus.prog_req
  ))
  else rule_broken("prog_req_held");
  res_held :
  assert property (bus.res_valid && !bus.res_ready |=> bus.res_valid && $stable(bus.res))
  else rule_broken("res_held");
  no_dispatch_in_restart :
  assert property (bus.restart_busy |-> !bus.disp_ready)
  else rule_broken("no_dispatch_in_restart");
  no_uncorrectable :
  assert property (bus.err_uncorr == '0 || bus.uncorr_allowed)
  else rule_broken("no_uncorrectable");
  outputs_known :
  assert property (!$isunknown(
      {
        bus.disp_ready,
        bus.load_req_valid,
        bus.prog_req_valid,
        bus.prog_ready,
        bus.res_valid,
        bus.frame_busy,
        bus.restart_busy
      }
  ))
  else rule_broken("outputs_known");

endmodule

// Runs the fth_crc_buf netlist on fixed random inputs to compare two sets of cell models.
`timescale 1ns / 1ps
module tb_net_cells;

  localparam int CYCLES = 5000;
  localparam int RESET_CYCLES = 4;
  localparam int IN_W = 1 + 1 + 4 + 128 + 1 + 6;
  localparam int OUT_W = 6 + 1 + 32 + 768 + 32;

  logic             i_clk;
  logic             i_rst_n;
  logic             i_clear;
  logic [      3:0] i_push_valid;
  logic [    127:0] i_push_entry;
  logic             i_pop;
  logic [      5:0] i_pop_count;
  wire  [      5:0] o_count;
  wire              o_pop_pending;
  wire  [     31:0] o_head_check;
  wire  [    767:0] o_head_value;
  wire  [     31:0] o_head_error;
  wire  [OUT_W-1:0] outputs;

  fth_crc_buf dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_push_valid (i_push_valid),
      .i_push_entry (i_push_entry),
      .i_pop        (i_pop),
      .i_pop_count  (i_pop_count),
      .o_count      (o_count),
      .o_pop_pending(o_pop_pending),
      .o_head_check (o_head_check),
      .o_head_value (o_head_value),
      .o_head_error (o_head_error)
  );

  assign outputs = {o_count, o_pop_pending, o_head_check, o_head_value, o_head_error};

  // STIMULUS
  // A xorshift generator gives both simulators the same inputs, which
  // $urandom does not.
  logic [63:0] state;

  function automatic logic [63:0] next_word();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  task automatic drive(input int cycle);
    logic [63:0] word;
    word = next_word();
    i_rst_n = (cycle >= RESET_CYCLES) && (word[9:0] != '0);
    i_clear = word[15:10] == '0;
    i_push_valid = word[19:16];
    i_pop = word[22:20] == '0;
    i_pop_count = {1'b0, word[27:23]};
    i_push_entry = {next_word(), next_word()};
  endtask

  // RUN
  // With NET_RECORD the outputs of every cycle go to the file in binary, X
  // included. Otherwise each output bit that the file has at 0 or 1 must
  // match, and the bits that it has at X are skipped.
  initial begin
    string path;
    string line;
    int fd;
    int status;
    bit record;
    longint known;
    longint errors;

    state = 64'h9e37_79b9_7f4a_7c15;
    known = 0;
    errors = 0;
    i_clk = 1'b0;
    record = $test$plusargs("NET_RECORD");
    if (!$value$plusargs("NET_CELLS_FILE=%s", path)) $fatal(1, "tb_net_cells: no +NET_CELLS_FILE");
    fd = $fopen(path, record ? "w" : "r");
    if (fd == 0) $fatal(1, "tb_net_cells: cannot open %0s", path);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      drive(cycle);
      #1;
      if (record) begin
        $fdisplay(fd, "%b", outputs);
      end else begin
        status = $fgets(line, fd);
        if (status == 0 || line.len() < OUT_W) begin
          $display("tb_net_cells: file ends at cycle %0d", cycle);
          errors++;
          break;
        end
        for (int b = 0; b < OUT_W; b++) begin
          byte want;
          want = line[OUT_W-1-b];
          if (want == "0" || want == "1") begin
            known++;
            if (outputs[b] != (want == "1")) begin
              errors++;
              if (errors <= 20) begin
                $display("tb_net_cells: cycle %0d: output bit %0d is %b, file %c", cycle, b,
                         outputs[b], want);
              end
            end
          end
        end
      end
      #1 i_clk = 1'b1;
      #1 i_clk = 1'b0;
    end

    $fclose(fd);
    if (record) begin
      $display("tb_net_cells: %0d cycles recorded", CYCLES);
    end else begin
      $display("tb_net_cells: %0d known output bits compared in %0d cycles, %0d mismatches", known,
               CYCLES, errors);
      if (errors == 0 && known > longint'(CYCLES) * OUT_W / 2) $display("tb_net_cells: PASS");
      else $display("tb_net_cells: FAIL");
    end
    $finish;
  end

endmodule

// Payload alignment and CRC6 or CRC11 attachment at one 128-bit beat a cycle.
module fth_enc_crc
  import fth_pkg::*;
  import fth_tables_pkg::*;
  import fth_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_beat_valid,
    input logic [ AXI_DATA_W-1:0] i_beat_data,
    input logic                   i_beat_last,
    input logic [ PAY_WORD_W-1:0] i_beat_index,
    input logic                   i_slot,
    input logic [PAY_SHIFT_W-1:0] i_shift,
    input logic                   i_crc11,

    output logic                  o_we,
    output logic [PAY_ADDR_W-1:0] o_waddr,
    output logic [    HALF_W-1:0] o_wdata_even,
    output logic [    HALF_W-1:0] o_wdata_odd,
    output logic                  o_done,
    output logic                  o_busy
);

  localparam int unsigned CRC6_LEN = 6;
  localparam int unsigned CRC11_LEN = 11;

  logic                   beat_valid_r;
  logic [ AXI_DATA_W-1:0] beat_r;
  logic [ AXI_DATA_W-1:0] prev_r;  // previous beat of the job, zero before the first
  logic                   last_r;
  logic [ PAY_WORD_W-1:0] index_r;
  logic                   slot_r;
  logic [PAY_SHIFT_W-1:0] shift_r;
  logic                   crc11_r;
  logic                   aligned_valid_r;
  logic [ AXI_DATA_W-1:0] aligned_r;
  logic                   aligned_last_r;
  logic [ PAY_WORD_W-1:0] aligned_index_r;
  logic                   tail_r;  // CRC word write pending
  logic [   CRC6_LEN-1:0] crc6_r;
  logic [  CRC11_LEN-1:0] crc11_state_r;

  logic [ AXI_DATA_W-1:0] aligned;
  logic [   CRC6_LEN-1:0] crc6_next;
  logic [  CRC11_LEN-1:0] crc11_next;

  // BEAT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      beat_r  <= i_beat_data;
      prev_r  <= (i_beat_index == '0) ? '0 : beat_r;
      last_r  <= i_beat_last;
      index_r <= i_beat_index;
      slot_r  <= i_slot;
      shift_r <= i_shift;
      crc11_r <= i_crc11;
    end
  end

  // ALIGNMENT
  // The payload is moved up by the shift so that a_(A-1) ends a word. The
  // zeros in front leave the CRC unchanged, and the CRC then fills the low
  // bits of the next word.
  assign aligned = AXI_DATA_W'({beat_r, prev_r} >> (8'(AXI_DATA_W) - 8'(shift_r)));

  // CRC
  function automatic logic [CRC6_LEN-1:0] crc6_step(input logic [CRC6_LEN-1:0] state,
                                                    input logic [AXI_DATA_W-1:0] data);
    logic [CRC6_LEN-1:0] next;
    logic                feedback;
    next = state;
    for (int i = 0; i < AXI_DATA_W; i++) begin
      feedback = data[i] ^ next[CRC6_LEN-1];
      next     = {next[CRC6_LEN-2:0], 1'b0} ^ (feedback ? CRC6_POLY : '0);
    end
    return next;
  endfunction

  function automatic logic [CRC11_LEN-1:0] crc11_step(input logic [CRC11_LEN-1:0] state,
                                                      input logic [AXI_DATA_W-1:0] data);
    logic [CRC11_LEN-1:0] next;
    logic                 feedback;
    next = state;
    for (int i = 0; i < AXI_DATA_W; i++) begin
      feedback = data[i] ^ next[CRC11_LEN-1];
      next     = {next[CRC11_LEN-2:0], 1'b0} ^ (feedback ? CRC11_POLY : '0);
    end
    return next;
  endfunction

  // FOLD MATRICES
  // Row j lists the state bits (high columns) and data bits (low columns)
  // whose parity is bit j of the next state. Mapped as written, the serial
  // steps give a chain about 40 cells deep, so each bit is a parity tree over
  // its row instead. The CRC is linear, so the rows come from the steps on
  // single-bit inputs.
  localparam int unsigned CRC6_COLUMNS = CRC6_LEN + AXI_DATA_W;
  localparam int unsigned CRC11_COLUMNS = CRC11_LEN + AXI_DATA_W;

  function automatic logic [CRC6_LEN-1:0][CRC6_COLUMNS-1:0] crc6_matrix();
    logic [CRC6_LEN-1:0][CRC6_COLUMNS-1:0] matrix;
    logic [CRC6_LEN-1:0]                   column;
    matrix = '0;
    for (int s = 0; s < CRC6_LEN; s++) begin
      column = crc6_step(CRC6_LEN'(1) << s, '0);
      for (int j = 0; j < CRC6_LEN; j++) matrix[j][AXI_DATA_W+s] = column[j];
    end
    for (int d = 0; d < AXI_DATA_W; d++) begin
      column = crc6_step('0, AXI_DATA_W'(1) << d);
      for (int j = 0; j < CRC6_LEN; j++) matrix[j][d] = column[j];
    end
    return matrix;
  endfunction

  function automatic logic [CRC11_LEN-1:0][CRC11_COLUMNS-1:0] crc11_matrix();
    logic [CRC11_LEN-1:0][CRC11_COLUMNS-1:0] matrix;
    logic [CRC11_LEN-1:0]                    column;
    matrix = '0;
    for (int s = 0; s < CRC11_LEN; s++) begin
      column = crc11_step(CRC11_LEN'(1) << s, '0);
      for (int j = 0; j < CRC11_LEN; j++) matrix[j][AXI_DATA_W+s] = column[j];
    end
    for (int d = 0; d < AXI_DATA_W; d++) begin
      column = crc11_step('0, AXI_DATA_W'(1) << d);
      for (int j = 0; j < CRC11_LEN; j++) matrix[j][d] = column[j];
    end
    return matrix;
  endfunction

  localparam logic [CRC6_LEN-1:0][CRC6_COLUMNS-1:0] CRC6_MATRIX = crc6_matrix();
  localparam logic [CRC11_LEN-1:0][CRC11_COLUMNS-1:0] CRC11_MATRIX = crc11_matrix();

  // ALIGNED WORD REGISTER
  // The aligned word is registered, and the CRC and the payload write take
  // it a cycle later. Shift and fold in the same cycle failed setup in the
  // flat fth_top netlist.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aligned_valid_r <= 1'b0;
      tail_r          <= 1'b0;
    end else begin
      aligned_valid_r <= beat_valid_r;
      tail_r          <= aligned_valid_r & aligned_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r) begin
      aligned_r       <= aligned;
      aligned_last_r  <= last_r;
      aligned_index_r <= index_r;
    end
  end

  // CRC FOLD
  logic [ CRC6_COLUMNS-1:0] crc6_in;
  logic [CRC11_COLUMNS-1:0] crc11_in;

  assign crc6_in  = {(aligned_index_r == '0) ? '0 : crc6_r, aligned_r};
  assign crc11_in = {(aligned_index_r == '0) ? '0 : crc11_state_r, aligned_r};

  always_comb begin
    for (int j = 0; j < CRC6_LEN; j++) crc6_next[j] = ^(crc6_in & CRC6_MATRIX[j]);
    for (int j = 0; j < CRC11_LEN; j++) crc11_next[j] = ^(crc11_in & CRC11_MATRIX[j]);
  end

  always_ff @(posedge i_clk) begin
    if (aligned_valid_r) begin
      crc6_r        <= crc6_next;
      crc11_state_r <= crc11_next;
    end
  end

  // CRC WORD
  // Parity bit p_m goes to bit m, so the register is reversed.
  logic [AXI_DATA_W-1:0] tail_word;

  always_comb begin
    tail_word = '0;
    if (crc11_r) begin
      for (int m = 0; m < CRC11_LEN; m++) tail_word[m] = crc11_state_r[CRC11_LEN-1-m];
    end else begin
      for (int m = 0; m < CRC6_LEN; m++) tail_word[m] = crc6_r[CRC6_LEN-1-m];
    end
  end

  // BUFFER WRITES
  logic [PAY_ADDR_W-1:0] slot_base;

  assign slot_base    = slot_r ? PAY_ADDR_W'(PAY_SLOT_WORDS) : '0;
  assign o_we         = aligned_valid_r | tail_r;
  assign o_waddr      = slot_base + PAY_ADDR_W'(aligned_index_r) + PAY_ADDR_W'(tail_r);
  assign o_wdata_even = tail_r ? tail_word[HALF_W-1:0] : aligned_r[HALF_W-1:0];
  assign o_wdata_odd  = tail_r ? tail_word[2*HALF_W-1:HALF_W] : aligned_r[2*HALF_W-1:HALF_W];
  assign o_done       = tail_r;
  assign o_busy       = beat_valid_r | aligned_valid_r | tail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_beat_on_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((beat_valid_r || aligned_valid_r) && tail_r))
  else $error("fth_enc_crc: payload beat in the cycle of the CRC write");

  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_we |-> 32'(aligned_index_r) + 32'(tail_r) < PAY_SLOT_WORDS)
  else $error("fth_enc_crc: write beyond the slot");

  a_aligned_follows_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r |=> aligned_valid_r && aligned_index_r == $past(
      index_r
  ) && aligned_last_r == $past(
      last_r
  ))
  else $error("fth_enc_crc: aligned word lost or out of step with its beat");

  a_aligned_from_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aligned_valid_r |-> $past(beat_valid_r))
  else $error("fth_enc_crc: aligned word without a beat");

  // Slot and CRC length are read from the beat register up to the CRC
  // write, so the next job's first beat must not arrive before it.
  a_one_job_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r && aligned_valid_r |-> index_r == aligned_index_r + 1'b1)
  else $error("fth_enc_crc: beats of two jobs in the pipeline");

  a_job_settings_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aligned_valid_r || tail_r |-> $stable(
      slot_r
  ) && $stable(
      crc11_r
  ))
  else $error("fth_enc_crc: slot or CRC length changed within a job");

  a_tail_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r |-> $past(
      aligned_valid_r && aligned_last_r
  ))
  else $error("fth_enc_crc: CRC word written without a last beat");
`endif

endmodule

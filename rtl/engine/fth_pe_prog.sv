// Program prefetch and entry split of one frame: instructions queued, CRC entries forwarded.
module fth_pe_prog
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,  // program requested, stream follows
    input logic i_stop,   // frame ends, drop the rest

    // Program words
    input  logic                   i_word_valid,
    input  logic [PROG_WORD_W-1:0] i_word,
    input  logic                   i_word_err,
    output logic                   o_word_ready,

    // Header
    output logic                   o_header_valid,
    output logic [DCI_CRC_LEN-1:0] o_header_syndrome,

    // CRC entries, lanes in order
    output logic                                   o_crc_want,
    output logic           [PROG_WORD_ENTRIES-1:0] o_crc_valid,
    output fth_crc_entry_t [PROG_WORD_ENTRIES-1:0] o_crc_entry,
    input  logic                                   i_crc_ready,

    // Instructions, two visible at the head
    output logic       [1:0] o_instr_valid,
    output fth_instr_t [1:0] o_instr,
    input  logic       [1:0] i_instr_pop,

    output logic o_streaming,
    output logic o_error
);

  localparam int unsigned WORD_DEPTH = 4;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned LANE_W = $clog2(PROG_WORD_ENTRIES + 1);

  // STREAM STATE
  logic                 streaming_r;  // words still to arrive
  logic                 parsing_r;  // OP_END not yet parsed
  logic                 error_r;
  logic                 end_seen;

  // WORD FIFO
  logic                 word_push;
  logic                 word_full;
  logic                 word_valid;
  logic [PROG_WORD_W:0] word_data;
  logic                 word_pop;

  assign o_word_ready = streaming_r & ~word_full & i_rst_n;
  assign word_push    = i_word_valid & o_word_ready;

  fth_pe_fifo #(
      .WIDTH(PROG_WORD_W + 1),
      .DEPTH(WORD_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_start | i_stop),
      .i_push (word_push),
      .i_data ({i_word_err, i_word}),
      .o_full (word_full),
      .o_valid(word_valid),
      .o_data (word_data),
      .i_pop  (word_pop)
  );

  // ENTRY SPLIT
  fth_instr_t [PROG_WORD_ENTRIES-1:0] entry;
  logic [PROG_WORD_ENTRIES-1:0] in_program;  // at or before OP_END
  logic [PROG_WORD_ENTRIES-1:0] is_instr;
  logic [PROG_WORD_ENTRIES-1:0] is_crc;
  logic [PROG_WORD_ENTRIES-1:0] is_header;
  logic [PROG_WORD_ENTRIES-1:0] is_bad;
  logic [LANE_W-1:0] instr_count;
  logic [LANE_W-1:0] crc_count;
  logic [QUEUE_CNT_W-1:0] queue_count_r;
  logic room;
  logic word_live;  // head word parsed and not in error

  always_comb begin
    logic ended;
    ended       = 1'b0;
    end_seen    = 1'b0;
    instr_count = '0;
    crc_count   = '0;
    for (int e = 0; e < PROG_WORD_ENTRIES; e++) begin
      entry[e]      = fth_instr_t'(word_data[e*PROG_ENTRY_W+:PROG_ENTRY_W]);
      in_program[e] = ~ended;
      is_instr[e]   = 1'b0;
      is_crc[e]     = 1'b0;
      is_header[e]  = 1'b0;
      is_bad[e]     = 1'b0;
      if (!ended) begin
        unique case (entry[e].op)
          OP_F, OP_G, OP_GC, OP_C, OP_R0, OP_REP, OP_R1, OP_SPC: is_instr[e] = 1'b1;
          OP_END: begin
            is_instr[e] = 1'b1;
            ended       = 1'b1;
            end_seen    = 1'b1;
          end
          OP_CRC_PAY, OP_CRC_CHK:                                is_crc[e] = 1'b1;
          OP_HEADER:                                             is_header[e] = 1'b1;
          default:                                               is_bad[e] = 1'b1;
        endcase
      end
      instr_count = instr_count + LANE_W'(is_instr[e]);
      crc_count   = crc_count + LANE_W'(is_crc[e]);
    end
  end

  assign room = (32'(queue_count_r) + 32'(instr_count) <= QUEUE_DEPTH) &
      ((crc_count == '0) | i_crc_ready);
  assign word_live = word_valid & parsing_r & ~error_r;
  assign word_pop = word_live & room;
  assign o_crc_want = word_live & (crc_count != '0);

  // CRC LANES
  // A lane carries its entry only while the head word is live. fth_pe passes
  // the lanes of the frame it names even when that frame sends nothing, and
  // the head of an idle frame must not reach the CRC buffers as data.
  always_comb begin
    int unsigned lane;
    lane        = 0;
    o_crc_valid = '0;
    o_crc_entry = '0;
    for (int e = 0; e < PROG_WORD_ENTRIES; e++) begin
      if (is_crc[e]) begin
        o_crc_valid[lane] = word_pop;
        o_crc_entry[lane] = word_live ? fth_crc_entry_t'(entry[e]) : '0;
        lane++;
      end
    end
  end

  // HEADER
  // The header goes out as soon as its word is at the head, without waiting
  // for the word to pop. A short code can put CRC entries in the header's
  // word, and the CRC unit takes none before the header has started it.
  logic header_sent_r;  // header of the head word already passed on

  always_comb begin
    o_header_valid    = 1'b0;
    o_header_syndrome = '0;
    for (int e = 0; e < PROG_WORD_ENTRIES; e++) begin
      if (is_header[e]) begin
        o_header_valid    = word_live & ~header_sent_r;
        o_header_syndrome = entry[e][DCI_CRC_LEN-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_stop) header_sent_r <= 1'b0;
    else if (word_pop) header_sent_r <= 1'b0;
    else if (o_header_valid) header_sent_r <= 1'b1;
  end

  // INSTRUCTION QUEUE
  fth_instr_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] head_r;
  logic [QUEUE_PTR_W-1:0] tail_r;
  logic [1:0] pop_count;

  assign pop_count = 2'(i_instr_pop[0]) + 2'(i_instr_pop[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_stop) begin
      head_r        <= '0;
      tail_r        <= '0;
      queue_count_r <= '0;
    end else begin
      head_r <= head_r + QUEUE_PTR_W'(pop_count);
      tail_r <= tail_r + (word_pop ? QUEUE_PTR_W'(instr_count) : '0);
      queue_count_r <= queue_count_r + (word_pop ? QUEUE_CNT_W'(instr_count) : '0) -
          QUEUE_CNT_W'(pop_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_pop) begin
      logic [QUEUE_PTR_W-1:0] slot;
      slot = tail_r;
      for (int e = 0; e < PROG_WORD_ENTRIES; e++) begin
        if (is_instr[e]) begin
          queue_r[slot] <= entry[e];
          slot = slot + 1'b1;
        end
      end
    end
  end

  // HEAD COPIES
  // The two head entries are kept in registers, so the sequencer decodes from
  // flops. The pop count, which follows the beat grant, only picks among the
  // four entries that can reach the head.
  logic                         clear;
  logic       [QUEUE_PTR_W-1:0] front_base;
  fth_instr_t [            3:0] ahead;  // entries at front_base to front_base + 3 after this cycle
  fth_instr_t [            1:0] front_r;

  assign clear = !i_rst_n || i_start || i_stop;
  assign front_base = clear ? '0 : head_r;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      logic [QUEUE_PTR_W-1:0] index;
      logic [QUEUE_PTR_W-1:0] slot;
      index = front_base + QUEUE_PTR_W'(j);
      ahead[j] = queue_r[index];
      slot = tail_r;
      for (int e = 0; e < PROG_WORD_ENTRIES; e++) begin
        if (is_instr[e]) begin
          if (word_pop && slot == index) ahead[j] = entry[e];
          slot = slot + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      front_r[0] <= ahead[0];
      front_r[1] <= ahead[1];
    end else begin
      front_r[0] <= ahead[pop_count];
      front_r[1] <= ahead[pop_count+1'b1];
    end
  end

  assign o_instr_valid[0] = (queue_count_r != '0);
  assign o_instr_valid[1] = (queue_count_r > QUEUE_CNT_W'(1));
  assign o_instr = front_r;

  // STREAM CONTROL
  // fth_frz stops after the word that holds OP_END, so the stream ends as
  // that word arrives. A word with an uncorrectable error keeps the stream
  // open, because its OP_END cannot be trusted, and the abort that follows
  // cancels it. A cancel of a stream that has already ended releases nothing.
  logic arriving_end;

  always_comb begin
    arriving_end = 1'b0;
    for (int e = 0; e < PROG_WORD_ENTRIES; e++) begin
      if (i_word[e*PROG_ENTRY_W+PROG_ENTRY_W-4+:4] == OP_END) arriving_end = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      streaming_r <= 1'b0;
      parsing_r   <= 1'b0;
      error_r     <= 1'b0;
    end else if (i_start) begin
      streaming_r <= 1'b1;
      parsing_r   <= 1'b1;
      error_r     <= 1'b0;
    end else begin
      if (word_push && arriving_end && !i_word_err) streaming_r <= 1'b0;
      if (word_pop && end_seen) parsing_r <= 1'b0;
      if (word_valid && parsing_r && (word_data[PROG_WORD_W] || (|(is_bad & in_program)))) begin
        error_r <= 1'b1;
      end
    end
  end

  assign o_streaming = streaming_r;
  assign o_error     = error_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_instr_pop[1] |-> i_instr_pop[0]);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_instr_pop[0] |-> o_instr_valid[0]);

  a_pop_second_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_instr_pop[1] |-> o_instr_valid[1]);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) <= QUEUE_DEPTH);

  a_header_word_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header_sent_r |-> word_valid && parsing_r);

  a_front_matches_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      front_r[0] == queue_r[head_r] && front_r[1] == queue_r[head_r+1'b1]);

  a_word_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_push |-> streaming_r);
`endif

endmodule

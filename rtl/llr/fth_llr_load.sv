// Engine loads that fill punctured and shortened positions and deinterleave into natural order.
module fth_llr_load
  import fth_pkg::*;
  import fth_llr_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES,
    parameter int unsigned WINDOW = 8,
    parameter int unsigned ENTER = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Engine ports
    input  logic          [NUM_ENGINES-1:0] i_req_valid,
    output logic          [NUM_ENGINES-1:0] o_req_ready,
    input  fth_load_req_t [NUM_ENGINES-1:0] i_req,
    output logic          [NUM_ENGINES-1:0] o_valid,
    output fth_llr_beat_t [NUM_ENGINES-1:0] o_data,
    output logic          [NUM_ENGINES-1:0] o_last,
    output logic          [NUM_ENGINES-1:0] o_err,

    // Sub-bank reads
    input  logic          [NUM_BANKS-1:0][SUB_BANKS-1:0]                 i_wr_next,
    output logic          [NUM_BANKS-1:0][SUB_BANKS-1:0]                 o_rd_valid,
    output logic          [NUM_BANKS-1:0][SUB_BANKS-1:0][SUB_ADDR_W-1:0] o_rd_addr,
    input  fth_llr_word_t [NUM_BANKS-1:0][SUB_BANKS-1:0]                 i_rd_data,
    input  logic          [NUM_BANKS-1:0][SUB_BANKS-1:0]                 i_rd_uncorr,
    output logic          [NUM_BANKS-1:0]                                o_bank_busy
);

  localparam int unsigned PORTS = NUM_ENGINES;
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);
  localparam int unsigned TAIL_W = SUBBLOCK_W + 1;
  localparam int unsigned SINCE_W = 7;
  localparam int unsigned LATE_W = SINCE_W + 1;

  typedef enum logic {
    LOAD_IDLE = 1'b0,
    LOAD_RUN  = 1'b1
  } load_state_e;

  // Ports
  load_state_e   [    PORTS-1:0]                                 state_r;
  fth_load_ctx_t [    PORTS-1:0]                                 ctx_r;
  logic          [    PORTS-1:0][SUBBLOCK_W-1:0]                 head_r;
  logic          [    PORTS-1:0][    TAIL_W-1:0]                 tail_r;
  logic          [    PORTS-1:0]                                 issue_r;
  logic          [    PORTS-1:0][    WORD_W-1:0]                 issue_word_r;
  logic          [    PORTS-1:0]                                 got_r;
  logic          [    PORTS-1:0][    WORD_W-1:0]                 got_word_r;
  logic          [   PORT_W-1:0]                                 turn_r;
  logic          [    PORTS-1:0][   SINCE_W-1:0]                 since_r;  // since request
  logic          [    PORTS-1:0][    PORT_W-1:0]                 order_r;  // k-th to choose

  // Sub-bank reads of the next cycle
  logic          [NUM_BANKS-1:0][ SUB_BANKS-1:0]                 rd_valid_r;
  logic          [NUM_BANKS-1:0][ SUB_BANKS-1:0][SUB_ADDR_W-1:0] rd_addr_r;

  // Look-ahead window, chunk s in slot s mod WINDOW
  logic          [    PORTS-1:0][    WINDOW-1:0]                 slot_valid_r;
  logic          [    PORTS-1:0][    WINDOW-1:0]                 slot_read_r;
  logic          [    PORTS-1:0][    WINDOW-1:0]                 slot_full_r;
  logic          [    PORTS-1:0][    WINDOW-1:0][    WORD_W-1:0] slot_word_r;
  fth_llr_word_t [    PORTS-1:0][    WINDOW-1:0]                 slot_data_r;
  logic          [    PORTS-1:0][    WINDOW-1:0]                 slot_err_r;

  // Beat build
  fth_llr_word_t [    PORTS-1:0]                                 build_r;
  logic          [    PORTS-1:0]                                 build_err_r;
  logic          [    PORTS-1:0]                                 out_valid_r;
  fth_llr_beat_t [    PORTS-1:0]                                 out_data_r;
  logic          [    PORTS-1:0]                                 out_last_r;
  logic          [    PORTS-1:0]                                 out_err_r;

  logic          [    PORTS-1:0]                                 accept;
  fth_load_ctx_t [    PORTS-1:0]                                 req_ctx;
  logic          [    PORTS-1:0][    WINDOW-1:0]                 offer;
  logic          [    PORTS-1:0][    WINDOW-1:0][    WORD_W-1:0] offer_word;
  logic          [    PORTS-1:0][    WINDOW-1:0][ SUB_BANKS-1:0] offer_sub;
  logic          [    PORTS-1:0]                                 grant;
  logic          [    PORTS-1:0][    WORD_W-1:0]                 grant_word;
  fth_llr_word_t [    PORTS-1:0]                                 got_data;
  logic          [    PORTS-1:0]                                 got_err;
  logic          [    PORTS-1:0]                                 consume;
  fth_chunk_t    [    PORTS-1:0]                                 head_chunk;
  logic          [    PORTS-1:0][  WINDOW_W-1:0]                 head_slot;
  logic          [    PORTS-1:0]                                 waiting;
  logic          [    PORTS-1:0][    LATE_W-1:0]                 late;
  logic          [    PORTS-1:0][     PORTS-1:0]                 ahead;
  logic          [    PORTS-1:0][    PORT_W-1:0]                 order_nxt;
  logic          [   PORT_W-1:0]                                 turn_nxt;

  if (WINDOW < 2 || (1 << WINDOW_W) != WINDOW || WINDOW > SUBBLOCKS) begin : g_window_check
    $error("fth_llr_load: WINDOW must be a power of two from 2 to %0d", SUBBLOCKS);
  end

  if (ENTER < 1 || ENTER > WINDOW) begin : g_enter_check
    $error("fth_llr_load: ENTER must be from 1 to WINDOW");
  end

  // ACCEPT
  for (genvar j = 0; j < PORTS; j++) begin : g_accept
    assign accept[j] = (state_r[j] == LOAD_IDLE) && i_req_valid[j];
    assign req_ctx[j] = load_ctx(
        i_req[j].bank, i_req[j].cand, i_req[j].n_log, i_req[j].e, i_req[j].mode
    );
  end

  // READ ALLOCATION
  // Reads are chosen a cycle ahead and issued from registers, so no
  // arbitration lies in front of the sub-bank pins. A port reads one word a
  // cycle, that of the oldest chunk of its window whose word is neither in
  // nor on its way and whose sub-bank is free. The staging write of the next
  // cycle holds its sub-bank, and the ports take the rest with the latest
  // load first.
  for (genvar j = 0; j < PORTS; j++) begin : g_offer
    for (genvar age = 0; age < WINDOW; age++) begin : g_age
      logic [WINDOW_W-1:0] slot;
      logic [  WORD_W-1:0] word;

      assign slot = WINDOW_W'(head_r[j]) + WINDOW_W'(age);
      assign word = slot_word_r[j][slot];
      assign offer[j][age] = (state_r[j] == LOAD_RUN) && slot_valid_r[j][slot] &&
          slot_read_r[j][slot] && !slot_full_r[j][slot] &&
          !(issue_r[j] && word == issue_word_r[j]) && !(got_r[j] && word == got_word_r[j]);
      assign offer_word[j][age] = word;
      assign offer_sub[j][age] = SUB_BANKS'(1) << word[SUB_W-1:0];
    end
  end

  always_comb begin
    logic [NUM_BANKS-1:0][SUB_BANKS-1:0] taken;

    taken      = i_wr_next;
    grant      = '0;
    grant_word = '0;
    for (int k = 0; k < PORTS; k++) begin
      logic [   PORT_W-1:0] j;
      logic [SUB_BANKS-1:0] free;
      logic [   WINDOW-1:0] fits;
      logic [   WINDOW-1:0] first;
      logic [SUB_BANKS-1:0] pick;
      logic [   WORD_W-1:0] word;

      j = order_r[k];
      free = ~taken[ctx_r[j].bank];
      for (int age = 0; age < WINDOW; age++) begin
        fits[age] = offer[j][age] && ((offer_sub[j][age] & free) != '0);
      end
      first = fits & (~fits + WINDOW'(1));
      pick  = '0;
      word  = '0;
      for (int age = 0; age < WINDOW; age++) begin
        if (first[age]) begin
          pick |= offer_sub[j][age];
          word |= offer_word[j][age];
        end
      end
      grant[j] = (fits != '0);
      grant_word[j] = word;
      taken[ctx_r[j].bank] |= pick;
    end
  end

  // CHOICE ORDER
  // A load is late by the cycles since its request less the index of its
  // oldest waiting chunk, which is the chunk that a load alone would read in
  // that cycle. The next cycle's order puts the latest load first and equal
  // loads in the order of a turn that rotates every cycle. It is
  // registered, so the lateness it uses is a cycle old.
  for (genvar j = 0; j < PORTS; j++) begin : g_late
    logic [WINDOW_W-1:0] lead;

    always_comb begin
      lead = '0;
      for (int age = WINDOW - 1; age >= 0; age--) begin
        if (offer[j][age]) lead = WINDOW_W'(age);
      end
    end

    assign waiting[j] = (offer[j] != '0);
    assign late[j] = LATE_W'(since_r[j]) + LATE_W'(SUBBLOCKS - 1) -
        LATE_W'(head_r[j]) - LATE_W'(lead);
  end

  assign turn_nxt = PORT_W'(index_after(32'(turn_r), 1, PORTS));

  always_comb begin
    for (int j = 0; j < PORTS; j++) begin
      for (int i = 0; i < PORTS; i++) begin
        logic earlier;
        logic later;
        earlier = index_after(32'(i) + PORTS - 32'(turn_nxt), 0, PORTS) <
            index_after(32'(j) + PORTS - 32'(turn_nxt), 0, PORTS);
        later = waiting[i] && !waiting[j] || waiting[i] == waiting[j] &&
            (late[i] > late[j] || late[i] == late[j] && earlier);
        ahead[j][i] = (i != j) && later;
      end
    end
    order_nxt = '0;
    for (int j = 0; j < PORTS; j++) order_nxt[$countones(ahead[j])] = PORT_W'(j);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r     <= '0;
      rd_valid_r <= '0;
      for (int k = 0; k < PORTS; k++) order_r[k] <= PORT_W'(k);
    end else begin
      turn_r     <= turn_nxt;
      order_r    <= order_nxt;
      rd_valid_r <= '0;
      for (int j = 0; j < PORTS; j++) begin
        if (grant[j]) rd_valid_r[ctx_r[j].bank][grant_word[j][SUB_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < PORTS; j++) begin
      if (grant[j]) begin
        rd_addr_r[ctx_r[j].bank][grant_word[j][SUB_W-1:0]] <= {
          ctx_r[j].cand, grant_word[j][WORD_W-1:SUB_W]
        };
      end
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_addr  = rd_addr_r;

  // PORT STATE
  for (genvar j = 0; j < PORTS; j++) begin : g_port
    logic         [ TAIL_W-1:0] tail_base;
    logic         [ TAIL_W-1:0] head_base;
    logic         [LOG_N_W-1:0] tail_n_log;
    fth_rm_mode_e               tail_mode;
    logic         [  POS_W-1:0] tail_bound;
    fth_chunk_t   [  ENTER-1:0] tail_chunk;
    logic         [  ENTER-1:0] unused_tail;
    logic         [ TAIL_W-1:0] room;

    // Data of the read granted in the previous cycle
    assign got_data[j] = i_rd_data[ctx_r[j].bank][got_word_r[j][SUB_W-1:0]];
    assign got_err[j] = i_rd_uncorr[ctx_r[j].bank][got_word_r[j][SUB_W-1:0]];

    // Consume the head chunk once its word is in
    assign head_slot[j] = WINDOW_W'(head_r[j]);
    assign head_chunk[j] = chunk_info(ctx_r[j].n_log, ctx_r[j].mode, ctx_r[j].bound, head_r[j]);
    assign consume[j] = (state_r[j] == LOAD_RUN) && slot_valid_r[j][head_slot[j]] &&
        slot_full_r[j][head_slot[j]];

    // New chunks enter behind the tail, and a new load starts at chunk 0.
    assign tail_base = accept[j] ? '0 : tail_r[j];
    assign head_base = accept[j] ? '0 : TAIL_W'(head_r[j]) + TAIL_W'(consume[j]);
    assign tail_n_log = accept[j] ? req_ctx[j].n_log : ctx_r[j].n_log;
    assign tail_mode = accept[j] ? req_ctx[j].mode : ctx_r[j].mode;
    assign tail_bound = accept[j] ? req_ctx[j].bound : ctx_r[j].bound;
    assign room = TAIL_W'(WINDOW) - (tail_base - head_base);

    for (genvar e = 0; e < ENTER; e++) begin : g_enter
      assign tail_chunk[e] = chunk_info(
          tail_n_log, tail_mode, tail_bound, SUBBLOCK_W'(tail_base + TAIL_W'(e))
      );
      assign unused_tail[e] = ^{tail_chunk[e].lane, tail_chunk[e].place, tail_chunk[e].mask,
                                tail_chunk[e].beat_end, tail_chunk[e].last};
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[j]      <= LOAD_IDLE;
        since_r[j]      <= '0;
        head_r[j]       <= '0;
        tail_r[j]       <= '0;
        issue_r[j]      <= 1'b0;
        got_r[j]        <= 1'b0;
        slot_valid_r[j] <= '0;
      end else begin
        issue_r[j] <= grant[j];
        got_r[j]   <= issue_r[j];

        if (accept[j]) since_r[j] <= SINCE_W'(1);
        else if (since_r[j] != '1) since_r[j] <= since_r[j] + SINCE_W'(1);

        if (accept[j]) begin
          state_r[j] <= LOAD_RUN;
          head_r[j]  <= '0;
        end else if (consume[j]) begin
          head_r[j] <= head_r[j] + SUBBLOCK_W'(1);
          slot_valid_r[j][head_slot[j]] <= 1'b0;
          if (head_chunk[j].last) state_r[j] <= LOAD_IDLE;
        end

        if (accept[j] || state_r[j] == LOAD_RUN) begin
          tail_r[j] <= tail_base;
          for (int e = 0; e < ENTER; e++) begin
            if (32'(tail_base) + 32'(e) < SUBBLOCKS && 32'(e) < 32'(room)) begin
              slot_valid_r[j][WINDOW_W'(tail_base)+WINDOW_W'(e)] <= 1'b1;
              tail_r[j] <= tail_base + TAIL_W'(e + 1);
            end
          end
        end
      end
    end

    // Slot contents
    always_ff @(posedge i_clk) begin
      if (grant[j]) issue_word_r[j] <= grant_word[j];
      if (issue_r[j]) got_word_r[j] <= issue_word_r[j];

      // A returning word fills every slot that waits for it.
      for (int s = 0; s < WINDOW; s++) begin
        if (got_r[j] && slot_valid_r[j][s] && slot_read_r[j][s] && !slot_full_r[j][s] &&
            slot_word_r[j][s] == got_word_r[j]) begin
          slot_full_r[j][s] <= 1'b1;
          slot_data_r[j][s] <= got_data[j];
          slot_err_r[j][s]  <= got_err[j];
        end
      end

      if (accept[j] || state_r[j] == LOAD_RUN) begin
        for (int e = 0; e < ENTER; e++) begin
          if (32'(tail_base) + 32'(e) < SUBBLOCKS && 32'(e) < 32'(room)) begin
            logic [WINDOW_W-1:0] slot;
            logic                hit;
            slot = WINDOW_W'(tail_base) + WINDOW_W'(e);
            hit = !accept[j] && got_r[j] && tail_chunk[e].kind == CHUNK_READ &&
                tail_chunk[e].word == got_word_r[j];
            slot_read_r[j][slot] <= (tail_chunk[e].kind == CHUNK_READ);
            slot_word_r[j][slot] <= tail_chunk[e].word;
            slot_full_r[j][slot] <= (tail_chunk[e].kind != CHUNK_READ) || hit;
            slot_data_r[j][slot] <= got_data[j];
            slot_err_r[j][slot]  <= got_err[j];
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (accept[j]) ctx_r[j] <= req_ctx[j];
    end

    // BEAT BUILD
    // The word is rotated so that the chunk's lanes land at their place in
    // the beat, and the chunk's lanes are merged into the beat being built.
    fth_llr_word_t merged;
    logic          chunk_err;

    always_comb begin
      logic [LANE_W-1:0] shift;
      shift  = head_chunk[j].lane - head_chunk[j].place;
      merged = build_r[j];
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        if (head_chunk[j].mask[lane]) begin
          unique case (head_chunk[j].kind)
            CHUNK_ZERO: merged[lane] = '0;
            CHUNK_MAX: merged[lane] = LLR_W'(LLR_MAX);
            default: merged[lane] = slot_data_r[j][head_slot[j]][LANE_W'(lane)+shift];
          endcase
        end
      end
      chunk_err = (head_chunk[j].kind == CHUNK_READ) && slot_err_r[j][head_slot[j]];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r[j] <= 1'b0;
        build_err_r[j] <= 1'b0;
      end else begin
        out_valid_r[j] <= consume[j] && head_chunk[j].beat_end;
        if (consume[j])
          build_err_r[j] <= head_chunk[j].beat_end ? 1'b0 : (build_err_r[j] | chunk_err);
      end
    end

    always_ff @(posedge i_clk) begin
      if (consume[j]) begin
        build_r[j] <= merged;
        if (head_chunk[j].beat_end) begin
          out_data_r[j] <= merged;
          out_last_r[j] <= head_chunk[j].last;
          out_err_r[j]  <= build_err_r[j] | chunk_err;
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < PORTS; j++) o_req_ready[j] = (state_r[j] == LOAD_IDLE);
    o_bank_busy = '0;
    for (int j = 0; j < PORTS; j++) begin
      if (state_r[j] != LOAD_IDLE) o_bank_busy[ctx_r[j].bank] = 1'b1;
    end
  end

  // The load needs no K, because the request's mode already follows from it.
  logic [PORTS-1:0] unused_k;

  for (genvar j = 0; j < PORTS; j++) begin : g_unused_k
    assign unused_k[j] = ^i_req[j].k;
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;
  assign o_last  = out_valid_r & out_last_r;
  assign o_err   = out_valid_r & out_err_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [PORTS-1:0][5:0] beats_r;
  logic [PORTS-1:0]      listed;

  always_comb begin
    listed = '0;
    for (int k = 0; k < PORTS; k++) listed[order_r[k]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < PORTS; j++) begin
      if (!i_rst_n || accept[j]) beats_r[j] <= '0;
      else if (o_valid[j]) beats_r[j] <= beats_r[j] + 6'd1;
    end
  end

  a_order_once :
  assert property ($countones(listed) == PORTS)
  else $error("fth_llr_load: choice order does not hold every port once");

  a_write_moves :
  assert property ((i_wr_next & $past(i_wr_next)) == '0)
  else $error("fth_llr_load: staging write held one sub-bank two cycles running");

  a_read_not_written :
  assert property ((o_rd_valid & $past(i_wr_next)) == '0)
  else $error("fth_llr_load: read of a sub-bank that is being written");

  for (genvar j = 0; j < PORTS; j++) begin : g_check
    a_req_held :
    assert property (i_req_valid[j] && !o_req_ready[j] |=> i_req_valid[j] && $stable(i_req[j]))
    else $error("fth_llr_load: engine %0d withdrew or changed its request", j);

    a_req_code :
    assert property (accept[j] |->
      i_req[j].n_log >= LOG_N_W'(SUBBLOCK_LOG) && i_req[j].n_log <= LOG_N_W'(DEC_LOG_N_MAX) &&
      i_req[j].mode != 2'd3)
    else $error("fth_llr_load: engine %0d request with n_log %0d", j, i_req[j].n_log);

    // Punctured and shortened spans must cover whole sub-blocks.
    a_req_aligned :
    assert property (accept[j] && i_req[j].mode != RM_REPEAT |->
      ((32'(req_ctx[j].bound) & ((32'(1) << (32'(i_req[j].n_log) - 5)) - 1)) == 0))
    else $error("fth_llr_load: engine %0d E %0d does not fill whole sub-blocks", j, i_req[j].e);

    a_req_rate :
    assert property (accept[j] |->
      (i_req[j].mode == RM_REPEAT) == (32'(i_req[j].e) >= (32'(1) << i_req[j].n_log)))
    else $error("fth_llr_load: engine %0d mode does not match E and N", j);

    a_beat_count :
    assert property (o_last[j] |-> 32'(beats_r[j]) + 1 == (32'(1) << (32'(ctx_r[j].n_log) - LANE_W)))
    else $error("fth_llr_load: engine %0d load ended after %0d beats", j, beats_r[j] + 1);

    a_idle_quiet :
    assert property (state_r[j] == LOAD_IDLE |-> slot_valid_r[j] == '0 && !grant[j] &&
      !issue_r[j] && !got_r[j])
    else $error("fth_llr_load: engine %0d window busy while idle", j);

    a_window_bound :
    assert property (state_r[j] == LOAD_RUN |->
      tail_r[j] >= TAIL_W'(head_r[j]) && tail_r[j] - TAIL_W'(head_r[j]) <= TAIL_W'(WINDOW))
    else $error("fth_llr_load: engine %0d window out of bounds", j);

    a_load_bound :
    assert property (o_last[j] |-> 32'(since_r[j]) + 1 <= LOAD_BOUND)
    else $error("fth_llr_load: engine %0d load took %0d cycles", j, since_r[j] + 1);

    a_read_issued :
    assert property (grant[j] |=> o_rd_valid[$past(ctx_r[j].bank)][$past(grant_word[j][SUB_W-1:0])])
    else $error("fth_llr_load: engine %0d read lost", j);

    for (genvar i = j + 1; i < PORTS; i++) begin : g_pair
      a_own_sub_bank :
      assert property (!(grant[j] && grant[i] && ctx_r[j].bank == ctx_r[i].bank &&
        grant_word[j][SUB_W-1:0] == grant_word[i][SUB_W-1:0]))
      else $error("fth_llr_load: engines %0d and %0d given one sub-bank", j, i);
    end
  end
`endif

endmodule

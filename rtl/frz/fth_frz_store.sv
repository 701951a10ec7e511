// Program store and the prefetch streams of every engine frame.
module fth_frz_store
  import fth_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES,
    parameter string MACRO = "fakeram7_2048x39",
    parameter int unsigned SLOT_WORDS = 128,
    parameter int unsigned FIFO_DEPTH = 4,
    localparam int unsigned WORD_IDX_W = $clog2(SLOT_WORDS),
    localparam int unsigned STORE_ADDR_W = PROG_SLOT_W + WORD_IDX_W,
    localparam int unsigned STREAMS = NUM_ENGINES * NUM_FRAMES
) (
    input logic i_clk,
    input logic i_rst_n,
    // compile writes
    input logic i_wr_valid,
    output logic o_wr_ready,
    input logic [STORE_ADDR_W-1:0] i_wr_addr,
    input logic [PROG_WORD_W-1:0] i_wr_data,
    // last word index of each slot
    input logic [NUM_PROG_SLOTS-1:0][WORD_IDX_W-1:0] i_slot_last,
    // engine ports
    input logic [NUM_ENGINES-1:0] i_prog_req_valid,
    output logic [NUM_ENGINES-1:0] o_prog_req_ready,
    input fth_prog_req_t [NUM_ENGINES-1:0] i_prog_req,
    output logic [NUM_ENGINES-1:0] o_prog_valid,
    output logic [NUM_ENGINES-1:0][FRAME_W-1:0] o_prog_frame,
    output logic [NUM_ENGINES-1:0][PROG_WORD_W-1:0] o_prog_data,
    output logic [NUM_ENGINES-1:0] o_prog_err,
    input logic [NUM_ENGINES-1:0][NUM_FRAMES-1:0] i_prog_ready,
    input logic [NUM_ENGINES-1:0] i_prog_cancel_valid,
    input logic [NUM_ENGINES-1:0][FRAME_W-1:0] i_prog_cancel_frame,
    // use releases and errors
    output logic o_end_valid,  // a stream read its last word
    output logic [PROG_SLOT_W-1:0] o_end_slot,
    output logic [NUM_ENGINES-1:0] o_cancel_release,
    output logic [NUM_ENGINES-1:0][PROG_SLOT_W-1:0] o_cancel_slot,
    output logic o_read_uncorr,  // slot to invalidate
    output logic [PROG_SLOT_W-1:0] o_read_slot,
    output logic o_err_corr,
    output logic o_err_uncorr,
    output logic [STREAMS-1:0] o_stream_active,
    output logic [STREAMS-1:0][PROG_SLOT_W-1:0] o_stream_slot
);

  localparam int unsigned STREAM_W = $clog2(STREAMS);
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_CNT_W = FIFO_PTR_W + 1;
  localparam int unsigned FIFO_W = PROG_WORD_W + 1;

  // STREAM STATE
  logic [STREAMS-1:0]                  active_r;
  logic [STREAMS-1:0][PROG_SLOT_W-1:0] slot_r;
  logic [STREAMS-1:0][ WORD_IDX_W-1:0] index_r;
  logic [STREAMS-1:0][ WORD_IDX_W-1:0] last_r;
  logic [STREAMS-1:0][ FIFO_CNT_W-1:0] count_r;
  logic [STREAMS-1:0]                  inflight;
  logic [STREAMS-1:0]                  idle;
  logic [STREAMS-1:0]                  accept;
  logic [STREAMS-1:0]                  cancel;
  logic [STREAMS-1:0]                  eligible;

  // REQUESTS AND CANCELS
  always_comb begin
    accept = '0;
    cancel = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      o_prog_req_ready[e] = i_rst_n && idle[e*NUM_FRAMES+int'(i_prog_req[e].frame)];
      if (i_prog_req_valid[e] && o_prog_req_ready[e]) begin
        accept[e*NUM_FRAMES+int'(i_prog_req[e].frame)] = 1'b1;
      end
      if (i_prog_cancel_valid[e]) cancel[e*NUM_FRAMES+int'(i_prog_cancel_frame[e])] = 1'b1;
    end
  end

  // SCRUB WAIT
  // The store RAM scrubs every word after each reset. Compile writes and
  // stream reads wait out the same count here, so requests taken in the first
  // cycle after reset are safe on their own.
  localparam int unsigned STORE_WORDS = NUM_PROG_SLOTS * SLOT_WORDS;

  logic                    scrub_r;
  logic [STORE_ADDR_W-1:0] scrub_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_r       <= 1'b1;
      scrub_count_r <= '0;
    end else if (scrub_r) begin
      scrub_count_r <= scrub_count_r + STORE_ADDR_W'(1);
      if (scrub_count_r == STORE_ADDR_W'(STORE_WORDS - 1)) scrub_r <= 1'b0;
    end
  end

  // READ ARBITER
  // Round robin over the streams with FIFO room. A write and a read take
  // turns when both wait, so neither starves.
  logic [ STREAMS-1:0] grant;
  logic                read_grant;
  logic                write_grant;
  logic [STREAM_W-1:0] rr_r;
  logic [STREAM_W-1:0] grant_idx;
  logic                write_turn_r;

  for (genvar f = 0; f < STREAMS; f++) begin : g_eligible
    assign eligible[f] = active_r[f]
                         && ((count_r[f] + FIFO_CNT_W'(inflight[f])) < FIFO_CNT_W'(FIFO_DEPTH));
  end

  always_comb begin
    grant     = '0;
    grant_idx = '0;
    for (int unsigned offset = STREAMS; offset > 0; offset--) begin
      logic [STREAM_W-1:0] f;
      f = STREAM_W'(index_after(32'(rr_r), offset - 1, STREAMS));
      if (eligible[f]) begin
        grant     = STREAMS'(1) << f;
        grant_idx = f;
      end
    end
  end

  assign write_grant = !scrub_r && i_wr_valid && (!(|eligible) || write_turn_r);
  assign read_grant  = !scrub_r && (|eligible) && !write_grant;
  assign o_wr_ready  = write_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r         <= '0;
      write_turn_r <= 1'b0;
    end else begin
      write_turn_r <= read_grant;
      if (read_grant) rr_r <= STREAM_W'(index_after(32'(grant_idx), 1, STREAMS));
    end
  end

  // STREAM UPDATE
  logic end_read;

  assign end_read = read_grant && (index_r[grant_idx] == last_r[grant_idx]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
    end else begin
      for (int unsigned f = 0; f < STREAMS; f++) begin
        if (cancel[f]) active_r[f] <= 1'b0;
        else if (accept[f]) active_r[f] <= 1'b1;
        else if (read_grant && grant[f] && end_read) active_r[f] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      for (int unsigned fr = 0; fr < NUM_FRAMES; fr++) begin
        if (accept[e*NUM_FRAMES+fr]) begin
          slot_r[e*NUM_FRAMES+fr]  <= i_prog_req[e].prog;
          index_r[e*NUM_FRAMES+fr] <= '0;
          last_r[e*NUM_FRAMES+fr]  <= i_slot_last[i_prog_req[e].prog];
        end else if (read_grant && grant[e*NUM_FRAMES+fr]) begin
          index_r[e*NUM_FRAMES+fr] <= index_r[e*NUM_FRAMES+fr] + WORD_IDX_W'(1);
        end
      end
    end
  end

  assign o_end_valid = end_read;
  assign o_end_slot  = slot_r[grant_idx];

  // A cancel releases the use unless the last word is read in the same
  // cycle, which releases it already. A cancel in the cycle of an accepted
  // request ends the new stream, so that request's use is released at once.
  always_comb begin
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      int unsigned stream;
      stream = e * NUM_FRAMES + int'(i_prog_cancel_frame[e]);
      o_cancel_release[e] = i_prog_cancel_valid[e]
                            && ((active_r[stream] && !(end_read && grant[stream]))
                                || accept[stream]);
      o_cancel_slot[e] = active_r[stream] ? slot_r[stream] : i_prog_req[e].prog;
    end
  end

  // STORE
  logic                    ram_en;
  logic [STORE_ADDR_W-1:0] ram_addr;
  logic [ PROG_WORD_W-1:0] ram_rdata;
  logic                    ram_rvalid;
  logic                    ram_corr;
  logic                    ram_uncorr;

  assign ram_en   = write_grant || read_grant;
  assign ram_addr = write_grant ? i_wr_addr : {slot_r[grant_idx], index_r[grant_idx]};

  fth_ram_sp #(
      .WORDS (NUM_PROG_SLOTS * SLOT_WORDS),
      .DATA_W(PROG_WORD_W),
      .MACRO (MACRO)
  ) u_ram (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (ram_en),
      .i_we        (write_grant),
      .i_addr      (ram_addr),
      .i_wdata     (i_wr_data),
      .o_rdata     (ram_rdata),
      .o_rvalid    (ram_rvalid),
      .o_err_corr  (ram_corr),
      .o_err_uncorr(ram_uncorr)
  );

  // READ RETURN
  logic                   return_valid_r;
  logic [   STREAM_W-1:0] return_stream_r;
  logic [PROG_SLOT_W-1:0] return_slot_r;
  logic                   return_drop_r;
  logic                   return_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) return_valid_r <= 1'b0;
    else return_valid_r <= read_grant;
  end

  always_ff @(posedge i_clk) begin
    if (read_grant) begin
      return_stream_r <= grant_idx;
      return_slot_r   <= slot_r[grant_idx];
      return_drop_r   <= cancel[grant_idx];
    end
  end

  for (genvar f = 0; f < STREAMS; f++) begin : g_inflight
    assign inflight[f] = return_valid_r && (return_stream_r == STREAM_W'(f));
  end

  // The cancel input stays off the RAM address path, so a read may still
  // be granted in the cycle of its stream's cancel. Its word is dropped, as
  // is a word that returns in the cycle of the cancel.
  assign return_push   = return_valid_r && !return_drop_r && !cancel[return_stream_r];
  assign o_read_uncorr = return_valid_r && ram_uncorr;
  assign o_read_slot   = return_slot_r;
  assign o_err_corr    = ram_corr;
  assign o_err_uncorr  = ram_uncorr;

  // PREFETCH FIFOS
  // Each frame has its own array of 516 bits. One array over every frame
  // would exceed the flow's 4,096-bit limit for memories outside a macro.
  logic [STREAMS-1:0][FIFO_PTR_W-1:0] wptr_r;
  logic [STREAMS-1:0][FIFO_PTR_W-1:0] rptr_r;
  logic [STREAMS-1:0][FIFO_W-1:0] head;
  logic [STREAMS-1:0] push;
  logic [STREAMS-1:0] pop;

  for (genvar f = 0; f < STREAMS; f++) begin : g_fifo
    logic [FIFO_W-1:0] entry_r[FIFO_DEPTH];

    always_ff @(posedge i_clk) begin
      if (push[f]) entry_r[wptr_r[f]] <= {ram_uncorr, ram_rdata};
    end

    assign push[f] = return_push && (return_stream_r == STREAM_W'(f));
    assign idle[f] = !active_r[f] && (count_r[f] == '0) && !inflight[f];
    assign head[f] = entry_r[rptr_r[f]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r  <= '0;
      rptr_r  <= '0;
      count_r <= '0;
    end else begin
      for (int unsigned f = 0; f < STREAMS; f++) begin
        if (cancel[f]) begin
          wptr_r[f]  <= '0;
          rptr_r[f]  <= '0;
          count_r[f] <= '0;
        end else begin
          if (push[f]) wptr_r[f] <= wptr_r[f] + FIFO_PTR_W'(1);
          if (pop[f]) rptr_r[f] <= rptr_r[f] + FIFO_PTR_W'(1);
          count_r[f] <= count_r[f] + FIFO_CNT_W'(push[f]) - FIFO_CNT_W'(pop[f]);
        end
      end
    end
  end

  // ENGINE OUTPUT
  // The frame is picked among the frames that are ready in this cycle, so
  // a full frame never blocks its sibling.
  logic [NUM_ENGINES-1:0][FRAME_W-1:0] frame_rr_r;
  logic [NUM_ENGINES-1:0][FRAME_W-1:0] pick;
  logic [NUM_ENGINES-1:0] any;

  always_comb begin
    pop = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      logic [NUM_FRAMES-1:0] offer;
      for (int unsigned fr = 0; fr < NUM_FRAMES; fr++) begin
        offer[fr] = i_rst_n && (count_r[e*NUM_FRAMES+fr] != '0) && i_prog_ready[e][fr]
                    && !cancel[e*NUM_FRAMES+fr];
      end
      any[e]  = |offer;
      pick[e] = '0;
      for (int unsigned offset = NUM_FRAMES; offset > 0; offset--) begin
        logic [FRAME_W-1:0] fr;
        fr = FRAME_W'(frame_rr_r[e] + FRAME_W'(offset - 1));
        if (offer[fr]) pick[e] = fr;
      end
      pop[e*NUM_FRAMES+int'(pick[e])] = any[e];
      o_prog_valid[e] = any[e];
      o_prog_frame[e] = pick[e];
      o_prog_data[e] = head[e*NUM_FRAMES+int'(pick[e])][PROG_WORD_W-1:0];
      o_prog_err[e] = head[e*NUM_FRAMES+int'(pick[e])][PROG_WORD_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_rr_r <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        if (any[e]) frame_rr_r[e] <= pick[e] + FRAME_W'(1);
      end
    end
  end

  assign o_stream_active = active_r;
  assign o_stream_slot   = slot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_return_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) return_valid_r == ram_rvalid);

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_grant && read_grant));

  a_reads_not_starved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_grant && (|eligible) |=> !(write_grant && (|eligible)));

  a_write_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr_addr
  ) && $stable(
      i_wr_data
  ));

  for (genvar f = 0; f < STREAMS; f++) begin : g_stream_checks
    a_fifo_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push[f] && !pop[f] |-> count_r[f] < FIFO_CNT_W'(FIFO_DEPTH));

    a_fifo_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[f] |-> count_r[f] != '0);

    a_accept_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) accept[f] |-> !active_r[f]);

    a_index_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        active_r[f] |-> index_r[f] <= last_r[f]);
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_checks
    a_request_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_prog_req_valid[e] && !o_prog_req_ready[e] |=> i_prog_req_valid[e] && $stable(
        i_prog_req[e]
    ));

    a_pop_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_prog_valid[e] |-> i_prog_ready[e][o_prog_frame[e]]);
  end
`endif

endmodule

// Channel LLRs and stage 0 to 6 LLR slots of one frame, on parity flops.
module fth_pe_llr_mem
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Channel load, 16 LLRs per beat
    input logic                       i_load_en,
    input logic          [BEAT_W-1:0] i_load_index,
    input fth_llr_beat_t              i_load_data,

    // Reads of one chunk pair in the issue cycle
    input  logic                      i_rd_en,
    input  mem_kind_e                 i_rd_src,
    input  logic      [  STAGE_W-1:0] i_rd_stage,
    input  logic      [   BEAT_W-1:0] i_rd_chunk,
    input  logic      [LIST_SIZE-1:0] i_rd_slots,
    input  logic      [  LOG_N_W-1:0] i_root_stage,
    output chunk_t    [LIST_SIZE-1:0] o_slot_a,
    output chunk_t    [LIST_SIZE-1:0] o_slot_b,
    output chunk_t                    o_ch_a,
    output chunk_t                    o_ch_b,
    output logic                      o_rd_err,      // one cycle after the read

    // Writes of one chunk per slot
    input logic                   i_wr_en,
    input logic   [  STAGE_W-1:0] i_wr_stage,
    input logic   [   BEAT_W-1:0] i_wr_chunk,
    input logic   [LIST_SIZE-1:0] i_wr_slots,
    input chunk_t [LIST_SIZE-1:0] i_wr_data
);

  localparam int unsigned FLOP_CHUNKS = stage_chunks(FLOP_STAGES - 1);

  logic [LIST_SIZE-1:0][FLOP_STAGES-1:0][FLOP_CHUNKS-1:0] err;
  logic [CH_CHUNKS-1:0] ch_err;
  chunk_t [LIST_SIZE-1:0][FLOP_STAGES-1:0][FLOP_CHUNKS-1:0] data;
  chunk_t [CH_CHUNKS-1:0] ch_data;

  // CHUNK PAIR OF A READ
  logic [BEAT_W-1:0] rd_half;
  logic [CH_CHUNK_W-1:0] ch_lo;
  logic [CH_CHUNK_W-1:0] ch_hi;

  assign rd_half = BEAT_W'(stage_chunks(32'(i_rd_stage)) / 2);
  assign ch_lo   = CH_CHUNK_W'(i_rd_chunk);
  assign ch_hi   = CH_CHUNK_W'(i_rd_chunk) + CH_CHUNK_W'(stage_chunks(32'(i_root_stage)) / 2);

  // STAGE SLOTS
  for (genvar s = 0; s < LIST_SIZE; s++) begin : g_slot
    for (genvar t = 0; t < FLOP_STAGES; t++) begin : g_stage
      localparam int unsigned CHUNKS = stage_chunks(t);
      localparam int unsigned LLRS = chunk_llrs(t);

      for (genvar k = 0; k < FLOP_CHUNKS; k++) begin : g_chunk
        if (k < CHUNKS) begin : g_used
          logic read;
          logic write;
          logic [LLRS*LLR_W-1:0] rdata;
          logic rvalid;

          assign read = i_rd_en & (i_rd_src == MEM_FLOP) & i_rd_slots[s] &
              (i_rd_stage == STAGE_W'(t)) &
              ((CHUNKS == 1) | (i_rd_chunk == BEAT_W'(k)) |
               (i_rd_chunk + rd_half == BEAT_W'(k)));
          assign write = i_wr_en & i_wr_slots[s] & (i_wr_stage == STAGE_W'(t)) &
              ((CHUNKS == 1) | (i_wr_chunk == BEAT_W'(k)));

          fth_flop_par #(
              .WORDS   (1),
              .DATA_W  (LLRS * LLR_W),
              .READ_LAT(0)
          ) u_chunk (
              .i_clk       (i_clk),
              .i_rst_n     (i_rst_n),
              .i_en        (read | write),
              .i_we        (write),
              .i_addr      (1'b0),
              .i_wdata     (i_wr_data[s][LLRS-1:0]),
              .o_rdata     (rdata),
              .o_rvalid    (rvalid),
              .o_err_parity(err[s][t][k])
          );

          assign data[s][t][k] = chunk_t'(rdata);

          logic unused_rvalid;
          assign unused_rvalid = rvalid;
        end else begin : g_unused
          assign data[s][t][k] = '0;
          assign err[s][t][k]  = 1'b0;
        end
      end
    end

    // Operands of the read stage. Below stage 4 both halves sit in one chunk.
    always_comb begin
      o_slot_a[s] = '0;
      o_slot_b[s] = '0;
      for (int t = 0; t < FLOP_STAGES; t++) begin
        if (i_rd_stage == STAGE_W'(t)) begin
          if (t >= 4) begin
            o_slot_a[s] = data[s][t][i_rd_chunk[2:0]];
            o_slot_b[s] = data[s][t][i_rd_chunk[2:0]+rd_half[2:0]];
          end else begin
            for (int k = 0; k < CHUNK / 2; k++) begin
              if (k < (1 << t) / 2) begin
                o_slot_a[s][k] = data[s][t][0][k];
                o_slot_b[s][k] = data[s][t][0][k+(1<<t)/2];
              end
            end
          end
        end
      end
    end
  end

  // CHANNEL
  for (genvar k = 0; k < CH_CHUNKS; k++) begin : g_channel
    logic read;
    logic write;
    logic [CHUNK_W-1:0] rdata;
    logic rvalid;

    assign read = i_rd_en & (i_rd_src == MEM_CHANNEL) &
        ((ch_lo == CH_CHUNK_W'(k)) | (ch_hi == CH_CHUNK_W'(k)));
    assign write = i_load_en & (i_load_index == BEAT_W'(k / 2));

    fth_flop_par #(
        .WORDS   (1),
        .DATA_W  (CHUNK_W),
        .READ_LAT(0)
    ) u_chunk (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_en        (read | write),
        .i_we        (write),
        .i_addr      (1'b0),
        .i_wdata     (i_load_data[(k%2)*CHUNK+:CHUNK]),
        .o_rdata     (rdata),
        .o_rvalid    (rvalid),
        .o_err_parity(ch_err[k])
    );

    assign ch_data[k] = chunk_t'(rdata);

    logic unused_rvalid;
    assign unused_rvalid = rvalid;
  end

  // READ ERROR
  // The parity check ends late in the issue cycle, so the error is registered
  // and the sequencer fails the frame one cycle later. Only reads granted to
  // this frame raise it, because fth_flop_par gates the check by its read.
  logic rd_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_err_r <= 1'b0;
    else rd_err_r <= (|err) | (|ch_err);
  end

  assign o_ch_a   = ch_data[ch_lo];
  assign o_ch_b   = ch_data[ch_hi];
  assign o_rd_err = rd_err_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en && i_rd_src == MEM_FLOP |-> i_rd_stage >= 1 && i_rd_stage < STAGE_W'(FLOP_STAGES));

  a_write_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> i_wr_stage < STAGE_W'(FLOP_STAGES));

  a_rd_err_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_err |-> $past(i_rd_en));

  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en && i_wr_en && i_rd_src == MEM_FLOP |-> i_rd_stage != i_wr_stage);
`endif

endmodule

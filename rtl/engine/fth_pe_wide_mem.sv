// Stage 7 and 8 LLR slots of both frames in one-port SECDED macros, one bank per slot.
module fth_pe_wide_mem
  import fth_pkg::*;
  import fth_pe_pkg::*;
#(
    parameter string MACRO = "fakeram7_64x256"
) (
    input logic i_clk,
    input logic i_rst_n,

    // Reads of one word per slot, data one cycle later
    input  logic                   i_rd_en,
    input  logic   [  STAGE_W-1:0] i_rd_stage,
    input  logic   [  FRAME_W-1:0] i_rd_frame,
    input  logic   [   BEAT_W-1:0] i_rd_word,
    input  logic   [LIST_SIZE-1:0] i_rd_slots,
    output chunk_t [LIST_SIZE-1:0] o_slot_a,
    output chunk_t [LIST_SIZE-1:0] o_slot_b,
    output logic                   o_err_corr,
    output logic                   o_err_uncorr,

    // Writes of one word per slot
    input logic                        i_wr_en,
    input logic   [  STAGE_W-1:0]      i_wr_stage,
    input logic   [  FRAME_W-1:0]      i_wr_frame,
    input logic   [   BEAT_W-1:0]      i_wr_word,
    input logic   [LIST_SIZE-1:0]      i_wr_slots,
    input chunk_t [LIST_SIZE-1:0][1:0] i_wr_data
);

  localparam int unsigned BANK_STAGES = (NUM_WIDE > 0) ? NUM_WIDE : 1;
  localparam int unsigned ROW_W = (BANK_STAGES > 1) ? $clog2(BANK_STAGES) : 1;

  logic [BANK_STAGES-1:0][LIST_SIZE-1:0][WORD_W-1:0] rdata;
  logic [BANK_STAGES-1:0][LIST_SIZE-1:0] rvalid;
  logic [BANK_STAGES-1:0][LIST_SIZE-1:0] corr;
  logic [BANK_STAGES-1:0][LIST_SIZE-1:0] uncorr;
  logic [BANK_STAGES-1:0][LIST_SIZE-1:0] read_bank;
  logic [BANK_STAGES-1:0][LIST_SIZE-1:0] write_bank;
  logic [ROW_W-1:0] rd_row_r;

  for (genvar w = 0; w < NUM_WIDE; w++) begin : g_stage
    localparam int unsigned STAGE = WIDE_STAGE_LO + w;
    localparam int unsigned SLOT_WORDS = (1 << STAGE) / WORD_LLRS;
    localparam int unsigned WORDS = NUM_FRAMES * SLOT_WORDS;
    localparam int unsigned ADDR_W = $clog2(WORDS);
    localparam int unsigned OFFSET_W = $clog2(SLOT_WORDS);

    logic [ADDR_W-1:0] rd_addr;
    logic [ADDR_W-1:0] wr_addr;

    assign rd_addr = {i_rd_frame, i_rd_word[OFFSET_W-1:0]};
    assign wr_addr = {i_wr_frame, i_wr_word[OFFSET_W-1:0]};

    for (genvar s = 0; s < LIST_SIZE; s++) begin : g_bank
      assign read_bank[w][s]  = i_rd_en & i_rd_slots[s] & (i_rd_stage == STAGE_W'(STAGE));
      assign write_bank[w][s] = i_wr_en & i_wr_slots[s] & (i_wr_stage == STAGE_W'(STAGE));

      fth_ram_sp #(
          .WORDS (WORDS),
          .DATA_W(WORD_W),
          .MACRO (MACRO)
      ) u_bank (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_en        (read_bank[w][s] | write_bank[w][s]),
          .i_we        (write_bank[w][s]),
          .i_addr      (write_bank[w][s] ? wr_addr : rd_addr),
          .i_wdata     (i_wr_data[s]),
          .o_rdata     (rdata[w][s]),
          .o_rvalid    (rvalid[w][s]),
          .o_err_corr  (corr[w][s]),
          .o_err_uncorr(uncorr[w][s])
      );
    end
  end

  // NO BANKS
  // A build for codes of N = 128 or less keeps every stage on flops and has no bank.
  if (NUM_WIDE == 0) begin : g_no_stage
    logic unused_inputs;

    assign rdata = '0;
    assign rvalid = '0;
    assign corr = '0;
    assign uncorr = '0;
    assign read_bank = '0;
    assign write_bank = '0;
    assign unused_inputs = ^{
      i_rd_frame, i_rd_slots, i_wr_en, i_wr_frame, i_wr_slots, i_wr_data, read_bank, write_bank
    };
  end

  logic unused_word;
  assign unused_word = ^{i_rd_word, i_wr_word};

  // READ DATA
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_row_r <= '0;
    else if (i_rd_en) rd_row_r <= ROW_W'(i_rd_stage - STAGE_W'(WIDE_STAGE_LO));
  end

  for (genvar s = 0; s < LIST_SIZE; s++) begin : g_slot
    logic [WORD_W-1:0] word;

    assign word        = rdata[rd_row_r][s];
    assign o_slot_a[s] = chunk_t'(word[0+:CHUNK_W]);
    assign o_slot_b[s] = chunk_t'(word[CHUNK_W+:CHUNK_W]);
  end

  assign o_err_corr   = |corr;
  assign o_err_uncorr = |uncorr;

  logic unused_rvalid;
  assign unused_rvalid = ^rvalid;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar w = 0; w < NUM_WIDE; w++) begin : g_check
    for (genvar s = 0; s < LIST_SIZE; s++) begin : g_bank
      a_one_access :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(read_bank[w][s] && write_bank[w][s]))
      else
        $error(
            "fth_pe_wide_mem: bank %0d of stage %0d read and written together", s, w + WIDE_STAGE_LO
        );
    end
  end

  a_read_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> i_rd_stage >= STAGE_W'(WIDE_STAGE_LO) && i_rd_stage < STAGE_W'(NUM_STAGES));

  a_write_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> i_wr_stage >= STAGE_W'(WIDE_STAGE_LO) && i_wr_stage < STAGE_W'(NUM_STAGES));
`endif

endmodule

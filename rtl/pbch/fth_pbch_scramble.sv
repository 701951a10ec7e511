// Payload scrambling masks of a PBCH job from its cell ID and L_max.
module fth_pbch_scramble
  import fth_pbch_pkg::*;
  import fth_pbch_tables_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_start,
    input logic [CELL_ID_W-1:0] i_cell_id,
    input logic [   LMAX_W-1:0] i_lmax,

    output logic                           o_valid,
    output logic [OFFSETS-1:0][MASK_W-1:0] o_masks   // m[v] in o_masks[v]
);

  logic                                build_r;
  logic [   CELL_ID_W-1:0]             cell_id_r;
  logic [      LMAX_W-1:0]             lmax_r;
  logic [PBCH_SEQ_LEN-1:0]             gold;
  logic [     OFFSETS-1:0][MASK_W-1:0] row_masks [LMAX_CODES];
  logic [      LMAX_W-1:0]             row;
  logic                                valid_r;
  logic [     OFFSETS-1:0][MASK_W-1:0] masks_r;

  // JOB PARAMETERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) build_r <= 1'b0;
    else build_r <= i_start;
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cell_id_r <= i_cell_id;
      lmax_r    <= i_lmax;
    end
  end

  // SEQUENCE
  // The sequence is linear in the cell ID, so the 1,600 steps of its offset
  // and the bits the masks use are one constant matrix.
  always_comb begin
    for (int n = 0; n < PBCH_SEQ_LEN; n++) begin
      gold[n] = PBCH_JUMP_BASE[n] ^ (^(PBCH_JUMP[n] & cell_id_r));
    end
  end

  // MASKS
  // Each LMAX code takes its own row. Positions left out of the scrambling
  // stay zero.
  always_comb begin
    for (int code = 0; code < LMAX_CODES; code++) begin
      for (int v = 0; v < OFFSETS; v++) begin
        for (int i = 0; i < MASK_W; i++) begin
          row_masks[code][v][i] = 1'b0;
          if (PBCH_SCR[code][i] != PBCH_SCR_SKIP) begin
            row_masks[code][v][i] = gold[v*PBCH_SCR_STEP[code]+32'(PBCH_SCR[code][i])];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= build_r;
  end

  // Code 3 is illegal and takes the row of L_max 4.
  assign row = (lmax_r == LMAX_8 || lmax_r == LMAX_64) ? lmax_r : LMAX_4;

  always_ff @(posedge i_clk) begin
    if (build_r) masks_r <= row_masks[row];
  end

  assign o_valid = valid_r;
  assign o_masks = masks_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !build_r && !valid_r)
  else $error("fth_pbch_scramble: job start while masks are built");

  a_lmax_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_lmax != 2'd3)
  else $error("fth_pbch_scramble: LMAX code 3");
`endif

endmodule

// One engine frame: sequencer, program queue and the frame's own memories.
module fth_pe_frame
  import fth_pkg::*;
  import fth_pe_pkg::*;
#(
    parameter int unsigned FRAME = 0,
    parameter string BIT_MACRO = "fakeram7_64x256"
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch, flush and result
    input  logic          i_start,
    input  fth_dispatch_t i_disp,
    input  logic          i_flush,
    output logic          o_busy,
    output logic          o_running,
    output fth_dispatch_t o_disp,
    output logic          o_res_valid,
    output fth_result_t   o_res,
    input  logic          i_res_grant,

    // Channel load
    output logic                       o_load_req,
    input  logic                       i_load_grant,
    input  logic                       i_load_active,
    input  logic                       i_load_done,
    input  logic                       i_load_err,
    input  logic                       i_load_en,
    input  logic          [BEAT_W-1:0] i_load_index,
    input  fth_llr_beat_t              i_load_data,

    // Program
    output logic                                   o_prog_req,
    input  logic                                   i_prog_grant,
    input  logic                                   i_word_valid,
    input  logic           [      PROG_WORD_W-1:0] i_word,
    input  logic                                   i_word_err,
    output logic                                   o_word_ready,
    output logic                                   o_prog_streaming,
    output logic                                   o_prog_stop,
    output logic                                   o_crc_want,
    output logic           [PROG_WORD_ENTRIES-1:0] o_crc_valid,
    output fth_crc_entry_t [PROG_WORD_ENTRIES-1:0] o_crc_entry,
    input  logic                                   i_crc_ready,

    // Unit starts
    output logic                   o_crc_init_req,
    output logic                   o_crc_started,
    input  logic                   i_crc_init_grant,
    output logic [DCI_CRC_LEN-1:0] o_crc_syndrome,
    output logic                   o_path_init,

    // Beats
    output logic  o_beat_valid,
    output beat_t o_beat,
    input  logic  i_beat_grant,
    output logic  o_parked,
    input  logic  i_drained,
    input  logic  i_settled,

    // Reads in the issue cycle
    input  logic                      i_rd_en,
    input  mem_kind_e                 i_rd_src,
    input  logic      [  STAGE_W-1:0] i_rd_stage,
    input  logic      [   BEAT_W-1:0] i_rd_chunk,
    input  logic      [LIST_SIZE-1:0] i_rd_slots,
    output chunk_t    [LIST_SIZE-1:0] o_slot_a,
    output chunk_t    [LIST_SIZE-1:0] o_slot_b,
    output chunk_t                    o_ch_a,
    output chunk_t                    o_ch_b,
    output logic                      o_rd_err,
    input  logic                      i_wide_rd_check,

    // PE cycle
    input  logic                        i_pe_valid,
    input  fth_op_e                     i_pe_op,
    input  logic        [  STAGE_W-1:0] i_pe_stage,
    input  logic        [   BEAT_W-1:0] i_pe_chunk,
    input  logic        [LIST_SIZE-1:0] i_pe_live,
    output chunk_bits_t                 o_beta,
    input  logic                        i_wr_en,
    input  logic        [LIST_SIZE-1:0] i_wr_slots,
    input  chunk_t      [LIST_SIZE-1:0] i_wr_data,
    input  logic                        i_wide_wr_check,

    // Leaves
    input  logic                                      i_stats_valid,
    input  logic                                      i_r0_pending,
    input  logic                                      i_r0_full,
    input  logic                                      i_path_idle,
    output logic                                      o_node_req,
    output logic                                      o_node_ask,
    output fth_instr_t                                o_leaf,
    input  logic                                      i_node_grant,
    input  logic                                      i_done,
    output logic                                      o_leaf_end,
    input  logic                                      i_crc_idle,
    input  logic                                      i_all_failed,
    input  path_map_t                                 i_leaf_anc,
    input  logic       [ LIST_SIZE-1:0]               i_leaf_live,
    input  logic       [ LIST_SIZE-1:0][NODE_MAX-1:0] i_leaf_beta,
    input  logic       [ LIST_SIZE-1:0][NODE_MAX-1:0] i_leaf_bits,
    input  logic       [INFO_CNT_W-1:0]               i_leaf_count,

    // Final choice
    output logic                           o_final_req,
    input  logic                           i_final_grant,
    input  logic                           i_final_valid,
    input  fth_hyp_code_e                  i_final_code,
    input  logic          [    PATH_W-1:0] i_final_path,
    input  logic          [RNTI_IDX_W-1:0] i_final_rnti_idx,
    input  logic          [      PM_W-1:0] i_final_metric,

    // Errors
    input  logic i_mem_err,
    input  logic i_err_corr,
    output logic o_bit_err_corr,
    output logic o_bit_err_uncorr
);

  // PROGRAM
  logic                         prog_start;
  logic                         header_valid;
  logic       [DCI_CRC_LEN-1:0] header_syndrome;
  logic       [            1:0] instr_valid;
  fth_instr_t [            1:0] instr;
  logic       [            1:0] instr_pop;
  logic                         prog_error;

  fth_pe_prog u_prog (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (prog_start),
      .i_stop           (o_prog_stop),
      .i_word_valid     (i_word_valid),
      .i_word           (i_word),
      .i_word_err       (i_word_err),
      .o_word_ready     (o_word_ready),
      .o_header_valid   (header_valid),
      .o_header_syndrome(header_syndrome),
      .o_crc_want       (o_crc_want),
      .o_crc_valid      (o_crc_valid),
      .o_crc_entry      (o_crc_entry),
      .i_crc_ready      (i_crc_ready),
      .o_instr_valid    (instr_valid),
      .o_instr          (instr),
      .i_instr_pop      (instr_pop),
      .o_streaming      (o_prog_streaming),
      .o_error          (prog_error)
  );

  // POINTERS
  path_map_t [NUM_STAGES-1:0] ptr;
  logic      [ LIST_SIZE-1:0] live;
  path_map_t                  alloc_slot;
  logic                       alloc;
  logic      [   STAGE_W-1:0] alloc_stage;

  fth_pe_ptr u_ptr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_start),
      .i_alloc      (alloc),
      .i_alloc_stage(alloc_stage),
      .o_alloc_slot (alloc_slot),
      .i_remap      (o_leaf_end),
      .i_remap_anc  (i_leaf_anc),
      .i_remap_live (i_leaf_live),
      .o_ptr        (ptr),
      .o_live       (live),
      .i_rd_check   (i_rd_en & (i_rd_src == MEM_FLOP) | i_wide_rd_check),
      .i_rd_stage   (i_rd_stage),
      .i_rd_slots   (i_rd_slots),
      .i_wr_check   (i_wr_en | i_wide_wr_check),
      .i_wr_stage   (i_pe_stage - 1'b1),
      .i_wr_slots   (i_wr_slots)
  );

  // SEQUENCER
  logic                 zero;
  logic [  STAGE_W-1:0] zero_stage;
  logic                 zero_right;
  logic                 comb;
  logic [  STAGE_W-1:0] comb_stage;
  logic                 tb_start;
  logic [   PATH_W-1:0] tb_path;
  logic                 tb_done;
  logic [DCI_K_MAX-1:0] tb_bits;
  logic                 tb_uncorr;
  logic                 tb_corr;

  fth_pe_seq #(
      .FRAME(FRAME)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_disp           (i_disp),
      .i_flush          (i_flush),
      .o_busy           (o_busy),
      .o_disp           (o_disp),
      .o_load_req       (o_load_req),
      .i_load_grant     (i_load_grant),
      .i_load_active    (i_load_active),
      .i_load_done      (i_load_done),
      .i_load_err       (i_load_err),
      .o_prog_req       (o_prog_req),
      .i_prog_grant     (i_prog_grant),
      .o_prog_start     (prog_start),
      .o_prog_stop      (o_prog_stop),
      .i_header_valid   (header_valid),
      .i_header_syndrome(header_syndrome),
      .i_instr_valid    (instr_valid),
      .i_instr          (instr),
      .o_instr_pop      (instr_pop),
      .i_prog_error     (prog_error),
      .o_crc_init_req   (o_crc_init_req),
      .o_crc_started    (o_crc_started),
      .i_crc_init_grant (i_crc_init_grant),
      .o_crc_syndrome   (o_crc_syndrome),
      .o_path_init      (o_path_init),
      .i_ptr            (ptr),
      .i_live           (live),
      .i_alloc_slot     (alloc_slot),
      .o_alloc          (alloc),
      .o_alloc_stage    (alloc_stage),
      .i_root_stage     (o_disp.n_log),
      .o_beat_valid     (o_beat_valid),
      .o_beat           (o_beat),
      .i_beat_grant     (i_beat_grant),
      .o_parked         (o_parked),
      .i_drained        (i_drained),
      .i_settled        (i_settled),
      .o_zero           (zero),
      .o_zero_stage     (zero_stage),
      .o_zero_right     (zero_right),
      .o_comb           (comb),
      .o_comb_stage     (comb_stage),
      .i_stats_valid    (i_stats_valid),
      .i_r0_pending     (i_r0_pending),
      .i_r0_full        (i_r0_full),
      .i_path_idle      (i_path_idle),
      .o_running        (o_running),
      .o_node_req       (o_node_req),
      .o_node_ask       (o_node_ask),
      .o_leaf           (o_leaf),
      .i_node_grant     (i_node_grant),
      .i_done           (i_done),
      .o_leaf_end       (o_leaf_end),
      .i_crc_idle       (i_crc_idle),
      .i_all_failed     (i_all_failed),
      .o_final_req      (o_final_req),
      .i_final_grant    (i_final_grant),
      .i_final_valid    (i_final_valid),
      .i_final_code     (i_final_code),
      .i_final_path     (i_final_path),
      .i_final_rnti_idx (i_final_rnti_idx),
      .i_final_metric   (i_final_metric),
      .o_tb_start       (tb_start),
      .o_tb_path        (tb_path),
      .i_tb_done        (tb_done),
      .i_tb_bits        (tb_bits),
      .i_tb_uncorr      (tb_uncorr),
      .i_tb_corr        (tb_corr),
      .i_mem_err        (i_mem_err),
      .i_err_corr       (i_err_corr),
      .o_res_valid      (o_res_valid),
      .o_res            (o_res),
      .i_res_grant      (i_res_grant)
  );

  // LLR SLOTS
  fth_pe_llr_mem u_llr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load_en   (i_load_en),
      .i_load_index(i_load_index),
      .i_load_data (i_load_data),
      .i_rd_en     (i_rd_en),
      .i_rd_src    (i_rd_src),
      .i_rd_stage  (i_rd_stage),
      .i_rd_chunk  (i_rd_chunk),
      .i_rd_slots  (i_rd_slots),
      .i_root_stage(o_disp.n_log),
      .o_slot_a    (o_slot_a),
      .o_slot_b    (o_slot_b),
      .o_ch_a      (o_ch_a),
      .o_ch_b      (o_ch_b),
      .o_rd_err    (o_rd_err),
      .i_wr_en     (i_wr_en),
      .i_wr_stage  (i_pe_stage - 1'b1),
      .i_wr_chunk  (i_pe_chunk),
      .i_wr_slots  (i_wr_slots),
      .i_wr_data   (i_wr_data)
  );

  // PARTIAL SUMS
  fth_pe_psum u_psum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (i_start),
      .i_beat      (i_pe_valid & (i_pe_op != OP_F)),
      .i_beat_gc   (i_pe_op == OP_GC),
      .i_beat_stage(i_pe_stage),
      .i_beat_chunk(i_pe_chunk),
      .i_beat_live (i_pe_live),
      .o_beta      (o_beta),
      .i_comb      (comb),
      .i_comb_stage(comb_stage),
      .i_comb_live (live),
      .i_leaf      (o_leaf_end),
      .i_leaf_stage(o_leaf.stage),
      .i_leaf_right(o_leaf.is_right),
      .i_leaf_anc  (i_leaf_anc),
      .i_leaf_live (i_leaf_live),
      .i_leaf_beta (i_leaf_beta),
      .i_zero      (zero),
      .i_zero_stage(zero_stage),
      .i_zero_right(zero_right),
      .i_zero_live (live)
  );

  // BIT MEMORY
  fth_pe_bits #(
      .MACRO(BIT_MACRO)
  ) u_bits (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init     (i_start),
      .i_wr       (o_leaf_end),
      .i_wr_bits  (i_leaf_bits),
      .i_wr_anc   (i_leaf_anc),
      .i_wr_count (i_leaf_count),
      .i_wr_base  (o_leaf.info_base),
      .i_tb_start (tb_start),
      .i_tb_path  (tb_path),
      .o_tb_done  (tb_done),
      .o_tb_bits  (tb_bits),
      .o_tb_uncorr(tb_uncorr),
      .o_tb_corr  (tb_corr)
  );

  assign o_bit_err_corr   = tb_done & tb_corr;
  assign o_bit_err_uncorr = tb_done & tb_uncorr;

endmodule

module fth_pe_frame_env
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch and flush
    input logic          i_start,
    input fth_dispatch_t i_disp,
    input logic          i_flush,

    // Channel load and program
    input logic                         i_load_grant,
    input logic                         i_load_active,
    input logic                         i_load_done,
    input logic                         i_load_err,
    input logic                         i_prog_grant,
    input logic                         i_header_valid,
    input logic       [DCI_CRC_LEN-1:0] i_header_syndrome,
    input logic       [            1:0] i_instr_valid,
    input fth_instr_t [            1:0] i_instr,
    input logic                         i_prog_error,
    input logic                         i_crc_init_grant,

    // Beat pipeline
    input logic i_beat_grant,
    input logic i_leaf_busy,

    // Leaves and splits
    input logic                      i_stats_valid,
    input logic                      i_r0_pending,
    input logic                      i_r0_full,
    input logic                      i_path_idle,
    input logic                      i_node_grant,
    input logic                      i_done,
    input logic                      i_crc_idle,
    input logic                      i_all_failed,
    input path_map_t                 i_leaf_anc,
    input logic      [LIST_SIZE-1:0] i_leaf_live,

    // Final choice, traceback and result
    input logic                           i_final_grant,
    input logic                           i_final_valid,
    input fth_hyp_code_e                  i_final_code,
    input logic          [    PATH_W-1:0] i_final_path,
    input logic          [RNTI_IDX_W-1:0] i_final_rnti_idx,
    input logic          [      PM_W-1:0] i_final_metric,
    input logic                           i_tb_done,
    input logic          [ DCI_K_MAX-1:0] i_tb_bits,
    input logic                           i_tb_uncorr,
    input logic                           i_tb_corr,
    input logic                           i_mem_err,
    input logic                           i_err_corr,
    input logic                           i_res_grant
);

  // SEQUENCER OUTPUTS
  logic                           busy;
  fth_dispatch_t                  disp;
  logic                           beat_valid;
  beat_t                          beat;
  logic                           alloc;
  logic          [   STAGE_W-1:0] alloc_stage;
  path_map_t                      alloc_slot;
  logic                           leaf_end;
  fth_instr_t                     leaf;
  logic                           node_req;
  logic                           node_ask;
  path_map_t     [NUM_STAGES-1:0] ptr;
  logic          [ LIST_SIZE-1:0] live;

  // PE CYCLE
  // Beats of a 16-bit code read and write flops only, so a beat's writes land
  // in the cycle after its grant, and the frame is drained once they have.
  logic                           pe_valid_r;
  logic          [   STAGE_W-1:0] pe_stage_r;
  logic                           pe_flop_r;  // destination on flops
  logic          [ LIST_SIZE-1:0] pe_live_r;
  path_map_t                      pe_wslot_r;
  logic                           drained;
  logic                           settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pe_valid_r <= 1'b0;
      pe_stage_r <= '0;
      pe_flop_r  <= 1'b0;
      pe_live_r  <= '0;
      pe_wslot_r <= '0;
    end else begin
      pe_valid_r <= i_beat_grant;
      if (i_beat_grant) begin
        pe_stage_r <= beat.stage;
        pe_flop_r  <= beat.dst == MEM_FLOP;
        pe_live_r  <= beat.live;
        pe_wslot_r <= beat.wslot;
      end
    end
  end

  assign drained = !pe_valid_r;
  assign settled = drained && !i_leaf_busy;

  // Slots of the live paths, as the beat pipeline forms its masks.
  function automatic logic [LIST_SIZE-1:0] slot_mask(input path_map_t map,
                                                     input logic [LIST_SIZE-1:0] mask_live);
    logic [LIST_SIZE-1:0] mask;
    mask = '0;
    for (int p = 0; p < LIST_SIZE; p++) if (mask_live[p]) mask[map[p]] = 1'b1;
    return mask;
  endfunction

  logic rd_check;
  logic wr_check;

  assign rd_check = i_beat_grant && beat.src == MEM_FLOP;
  assign wr_check = pe_valid_r && pe_flop_r;

  fth_pe_ptr u_ptr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_start),
      .i_alloc      (alloc),
      .i_alloc_stage(alloc_stage),
      .o_alloc_slot (alloc_slot),
      .i_remap      (leaf_end),
      .i_remap_anc  (i_leaf_anc),
      .i_remap_live (i_leaf_live),
      .o_ptr        (ptr),
      .o_live       (live),
      .i_rd_check   (rd_check),
      .i_rd_stage   (beat.stage),
      .i_rd_slots   (slot_mask(beat.rslot, beat.live)),
      .i_wr_check   (wr_check),
      .i_wr_stage   (pe_stage_r - 1'b1),
      .i_wr_slots   (slot_mask(pe_wslot_r, pe_live_r))
  );

  fth_pe_beat_check u_beat_check (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_grant   (i_beat_grant),
      .i_beat    (beat),
      .i_ptr     (ptr),
      .i_live    (live),
      .i_pe_valid(pe_valid_r),
      .i_pe_stage(pe_stage_r)
  );

  // Outputs that no rule here depends on
  logic                          running;
  logic                          load_req;
  logic                          prog_req;
  logic                          prog_start;
  logic                          prog_stop;
  logic        [            1:0] instr_pop;
  logic                          crc_init_req;
  logic                          crc_started;
  logic        [DCI_CRC_LEN-1:0] crc_syndrome;
  logic                          path_init;
  logic                          zero;
  logic        [    STAGE_W-1:0] zero_stage;
  logic                          zero_right;
  logic                          comb;
  logic        [    STAGE_W-1:0] comb_stage;
  logic                          final_req;
  logic                          tb_start;
  logic        [     PATH_W-1:0] tb_path;
  logic                          res_valid;
  fth_result_t                   res;

  fth_pe_seq #(
      .FRAME(0)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_disp           (i_disp),
      .i_flush          (i_flush),
      .o_busy           (busy),
      .o_disp           (disp),
      .o_load_req       (load_req),
      .i_load_grant     (i_load_grant),
      .i_load_active    (i_load_active),
      .i_load_done      (i_load_done),
      .i_load_err       (i_load_err),
      .o_prog_req       (prog_req),
      .i_prog_grant     (i_prog_grant),
      .o_prog_start     (prog_start),
      .o_prog_stop      (prog_stop),
      .i_header_valid   (i_header_valid),
      .i_header_syndrome(i_header_syndrome),
      .i_instr_valid    (i_instr_valid),
      .i_instr          (i_instr),
      .o_instr_pop      (instr_pop),
      .i_prog_error     (i_prog_error),
      .o_crc_init_req   (crc_init_req),
      .o_crc_started    (crc_started),
      .i_crc_init_grant (i_crc_init_grant),
      .o_crc_syndrome   (crc_syndrome),
      .o_path_init      (path_init),
      .i_ptr            (ptr),
      .i_live           (live),
      .i_alloc_slot     (alloc_slot),
      .o_alloc          (alloc),
      .o_alloc_stage    (alloc_stage),
      .i_root_stage     (disp.n_log),
      .o_beat_valid     (beat_valid),
      .o_beat           (beat),
      .i_beat_grant     (i_beat_grant),
      .o_parked         (),
      .i_drained        (drained),
      .i_settled        (settled),
      .o_zero           (zero),
      .o_zero_stage     (zero_stage),
      .o_zero_right     (zero_right),
      .o_comb           (comb),
      .o_comb_stage     (comb_stage),
      .i_stats_valid    (i_stats_valid),
      .i_r0_pending     (i_r0_pending),
      .i_r0_full        (i_r0_full),
      .i_path_idle      (i_path_idle),
      .o_running        (running),
      .o_node_req       (node_req),
      .o_node_ask       (node_ask),
      .o_leaf           (leaf),
      .i_node_grant     (i_node_grant),
      .i_done           (i_done),
      .o_leaf_end       (leaf_end),
      .i_crc_idle       (i_crc_idle),
      .i_all_failed     (i_all_failed),
      .o_final_req      (final_req),
      .i_final_grant    (i_final_grant),
      .i_final_valid    (i_final_valid),
      .i_final_code     (i_final_code),
      .i_final_path     (i_final_path),
      .i_final_rnti_idx (i_final_rnti_idx),
      .i_final_metric   (i_final_metric),
      .o_tb_start       (tb_start),
      .o_tb_path        (tb_path),
      .i_tb_done        (i_tb_done),
      .i_tb_bits        (i_tb_bits),
      .i_tb_uncorr      (i_tb_uncorr),
      .i_tb_corr        (i_tb_corr),
      .i_mem_err        (i_mem_err),
      .i_err_corr       (i_err_corr),
      .o_res_valid      (res_valid),
      .o_res            (res),
      .i_res_grant      (i_res_grant)
  );

  // INPUT RULES
  fth_instr_t head;
  logic       head_op;
  logic       program_legal;
  logic       dispatch_legal;
  logic       live_legal;
  logic       anc_legal;

  assign head = i_instr[0];
  assign head_op = i_instr_valid[0] && head.op inside {OP_F, OP_G, OP_GC};
  assign program_legal  = !head_op ||
      (head.stage >= LOG_N_W'(1) && head.stage <= LOG_N_W'(DEC_LOG_N_MAX));
  assign dispatch_legal = !i_start || (!busy && i_disp.n_log == LOG_N_W'(DEC_LOG_N_MAX));
  assign live_legal = i_leaf_live[0] && ((i_leaf_live + LIST_SIZE'(1)) & i_leaf_live) == '0;

  always_comb begin
    anc_legal = 1'b1;
    for (int r = 0; r < LIST_SIZE; r++) begin
      if (i_leaf_live[r] && !live[i_leaf_anc[r]]) anc_legal = 1'b0;
    end
  end

  // Unread outputs and fields
  logic unused;
  assign unused = ^{running, load_req, prog_req, prog_start, prog_stop, instr_pop, crc_init_req,
                    crc_started, crc_syndrome, path_init, zero, zero_stage, zero_right, comb,
                    comb_stage, final_req, tb_start, tb_path, res_valid, res, leaf, disp, node_ask,
                    head.is_right, head.info_base, head.leaf, head.u_base};

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb if (first_r) assume (!i_rst_n);

  m_program :
  assume property (@(posedge i_clk) program_legal);
  m_dispatch :
  assume property (@(posedge i_clk) dispatch_legal);
  m_beat_granted :
  assume property (@(posedge i_clk) !i_beat_grant || beat_valid);
  m_node_granted :
  assume property (@(posedge i_clk) !i_node_grant || node_req);
  m_live_prefix :
  assume property (@(posedge i_clk) !leaf_end || live_legal);
  m_anc_live :
  assume property (@(posedge i_clk) !leaf_end || anc_legal);

  // Sequencer state that a 16-bit code keeps fixed
  a_single_beat :
  assert property (@(posedge i_clk) !i_rst_n || u_seq.beat_r == '0);
  a_root_stage :
  assert property (@(posedge i_clk) !i_rst_n || !busy || disp.n_log == LOG_N_W'(DEC_LOG_N_MAX));
`else
  m_program :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) program_legal);
  m_dispatch :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) dispatch_legal);
  m_beat_granted :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_grant |-> beat_valid);
  m_node_granted :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_node_grant |-> node_req);
  m_live_prefix :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) leaf_end |-> live_legal);
  m_anc_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) leaf_end |-> anc_legal);

  a_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_seq.beat_r == '0);
  a_root_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy |-> disp.n_log == LOG_N_W'(DEC_LOG_N_MAX));
`endif

endmodule

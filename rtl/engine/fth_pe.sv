// List-8 polar decoder engine with two frames in flight.
module fth_pe
  import fth_pkg::*;
  import fth_pe_pkg::*;
#(
    parameter string WIDE_MACRO = "fakeram7_64x256",
    parameter string BIT_MACRO  = "fakeram7_64x256"
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic          i_disp_valid,
    output logic          o_disp_ready,
    input  fth_dispatch_t i_disp,

    output logic          o_load_req_valid,
    input  logic          i_load_req_ready,
    output fth_load_req_t o_load_req,
    input  logic          i_load_valid,
    input  fth_llr_beat_t i_load_data,
    input  logic          i_load_last,
    input  logic          i_load_err,

    output logic                            o_prog_req_valid,
    input  logic                            i_prog_req_ready,
    output fth_prog_req_t                   o_prog_req,
    input  logic                            i_prog_valid,
    input  logic          [    FRAME_W-1:0] i_prog_frame,
    input  logic          [PROG_WORD_W-1:0] i_prog_data,
    input  logic                            i_prog_err,
    output logic          [ NUM_FRAMES-1:0] o_prog_ready,
    output logic                            o_prog_cancel_valid,
    output logic          [    FRAME_W-1:0] o_prog_cancel_frame,

    output logic        o_res_valid,
    input  logic        i_res_ready,
    output fth_result_t o_res,

    input logic              i_flush_valid,
    input logic [SLOT_W-1:0] i_flush_slot,

    input  logic               i_restart_valid,
    input  logic [FRAME_W-1:0] i_restart_frame,
    output logic               o_restart_busy,

    output logic            [  NUM_FRAMES-1:0] o_frame_busy,
    output fth_frame_info_t [  NUM_FRAMES-1:0] o_frame_info,
    output logic                               o_err_corr,
    output logic            [PE_ERR_KINDS-1:0] o_err_uncorr
);

  // The deepest RAM wrappers of the engine, a stage 8 bank of both frames and
  // a bit memory bank
  localparam int unsigned WIDE_WORDS =
      (NUM_WIDE > 0) ? NUM_FRAMES * (1 << (NUM_STAGES - 1)) / WORD_LLRS : 0;
  localparam int unsigned SCRUB_CYCLES = (WIDE_WORDS > BIT_WORDS / 2) ? WIDE_WORDS : BIT_WORDS / 2;

  // FRAME SIGNALS
  logic [NUM_FRAMES-1:0] start;
  logic [NUM_FRAMES-1:0] flush;
  logic [NUM_FRAMES-1:0] busy;
  logic [NUM_FRAMES-1:0] running;
  fth_dispatch_t [NUM_FRAMES-1:0] disp;
  logic [NUM_FRAMES-1:0] res_valid;
  fth_result_t [NUM_FRAMES-1:0] res;
  logic [NUM_FRAMES-1:0] res_grant;
  logic [NUM_FRAMES-1:0] load_req;
  logic [NUM_FRAMES-1:0] load_grant;
  logic [NUM_FRAMES-1:0] load_active;
  logic [NUM_FRAMES-1:0] load_done_r;
  logic [NUM_FRAMES-1:0] load_err_r;
  logic [NUM_FRAMES-1:0] load_en;
  logic [NUM_FRAMES-1:0] prog_req;
  logic [NUM_FRAMES-1:0] prog_grant;
  logic [NUM_FRAMES-1:0] prog_streaming;
  logic [NUM_FRAMES-1:0] prog_stop;
  logic [NUM_FRAMES-1:0] crc_want;
  logic [NUM_FRAMES-1:0][PROG_WORD_ENTRIES-1:0] crc_valid;
  fth_crc_entry_t [NUM_FRAMES-1:0][PROG_WORD_ENTRIES-1:0] crc_entry;
  logic [NUM_FRAMES-1:0] crc_ready;
  logic [NUM_FRAMES-1:0] crc_init_req;
  logic [NUM_FRAMES-1:0] crc_started;
  logic [NUM_FRAMES-1:0] crc_init_grant;
  logic [NUM_FRAMES-1:0][DCI_CRC_LEN-1:0] crc_syndrome;
  logic [NUM_FRAMES-1:0] path_init;
  logic [NUM_FRAMES-1:0] beat_valid;
  beat_t [NUM_FRAMES-1:0] beat;
  logic [NUM_FRAMES-1:0] beat_grant;
  logic [NUM_FRAMES-1:0] parked;
  logic [NUM_FRAMES-1:0] drained;
  logic [NUM_FRAMES-1:0] settled;
  logic [NUM_FRAMES-1:0] rd_en;
  mem_kind_e rd_src;
  logic [STAGE_W-1:0] rd_stage;
  logic [BEAT_W-1:0] rd_chunk;
  logic [LIST_SIZE-1:0] rd_slots;
  chunk_t [NUM_FRAMES-1:0][LIST_SIZE-1:0] slot_a;
  chunk_t [NUM_FRAMES-1:0][LIST_SIZE-1:0] slot_b;
  chunk_t [NUM_FRAMES-1:0] ch_a;
  chunk_t [NUM_FRAMES-1:0] ch_b;
  logic [NUM_FRAMES-1:0] rd_err;
  logic [NUM_FRAMES-1:0] wide_rd_check;
  logic [NUM_FRAMES-1:0] pe_valid;
  fth_op_e pe_op;
  logic [STAGE_W-1:0] pe_stage;
  logic [BEAT_W-1:0] pe_chunk;
  logic [LIST_SIZE-1:0] pe_live;
  chunk_bits_t [NUM_FRAMES-1:0] beta;
  logic [NUM_FRAMES-1:0] wr_en;
  logic [LIST_SIZE-1:0] wr_slots;
  chunk_t [LIST_SIZE-1:0] wr_data;
  logic [NUM_FRAMES-1:0] wide_wr_check;
  logic [NUM_FRAMES-1:0] stats_valid;
  leaf_stats_t [NUM_FRAMES-1:0] stats;
  logic [NUM_FRAMES-1:0] r0_full;
  logic [NUM_FRAMES-1:0] r0_valid;
  logic [NUM_FRAMES-1:0][LIST_SIZE-1:0][PEN_W-1:0] r0_pen;
  logic [NUM_FRAMES-1:0] r0_pop;
  logic [NUM_FRAMES-1:0] path_idle;
  logic [NUM_FRAMES-1:0] node_req;
  logic [NUM_FRAMES-1:0] node_ask;
  fth_instr_t [NUM_FRAMES-1:0] leaf;
  logic [NUM_FRAMES-1:0] node_grant;
  logic [NUM_FRAMES-1:0] done;
  logic [NUM_FRAMES-1:0] leaf_end;
  logic [NUM_FRAMES-1:0] crc_idle;
  logic [NUM_FRAMES-1:0] all_failed;
  logic [NUM_FRAMES-1:0] final_req;
  logic [NUM_FRAMES-1:0] final_grant;
  logic [NUM_FRAMES-1:0] final_valid;
  logic [NUM_FRAMES-1:0] mem_err;
  logic [NUM_FRAMES-1:0] err_corr;
  logic [NUM_FRAMES-1:0] wide_err_corr;
  logic [NUM_FRAMES-1:0] wide_err_uncorr;
  logic [NUM_FRAMES-1:0] bit_err_corr;
  logic [NUM_FRAMES-1:0] bit_err_uncorr;
  logic [NUM_FRAMES-1:0] crc_err;

  // RESTART
  // The datapath below runs on dp_rst_n, and the ports pass through the
  // restart unit, which answers for the engine while it restarts.
  logic dp_rst_n;
  logic dp_disp_valid;
  logic dp_disp_ready;
  logic dp_load_req_valid;
  logic dp_load_req_ready;
  fth_load_req_t dp_load_req;
  logic dp_load_valid;
  logic dp_load_busy;
  logic dp_prog_req_valid;
  logic dp_prog_req_ready;
  fth_prog_req_t dp_prog_req;
  logic dp_prog_valid;
  logic [NUM_FRAMES-1:0] dp_prog_ready;
  logic dp_cancel_valid;
  logic [FRAME_W-1:0] dp_cancel_frame;
  logic [NUM_FRAMES-1:0] cancel_pending;
  logic dp_res_valid;
  logic dp_res_ready;
  fth_result_t dp_res;
  logic [FRAME_W-1:0] res_frame;
  logic dp_flush_valid;

  fth_pe_restart #(
      .SCRUB_CYCLES(SCRUB_CYCLES)
  ) u_restart (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_restart_valid    (i_restart_valid),
      .i_restart_frame    (i_restart_frame),
      .o_restart_busy     (o_restart_busy),
      .o_dp_rst_n         (dp_rst_n),
      .i_busy             (busy),
      .i_disp             (disp),
      .i_prog_pending     (prog_req),
      .i_prog_grant       (prog_grant),
      .i_prog_streaming   (prog_streaming),
      .i_cancel_pending   (cancel_pending),
      .i_load_busy        (dp_load_busy),
      .i_res_frame        (res_frame),
      .i_dp_disp_ready    (dp_disp_ready),
      .o_dp_disp_valid    (dp_disp_valid),
      .i_dp_load_req_valid(dp_load_req_valid),
      .i_dp_load_req      (dp_load_req),
      .o_dp_load_req_ready(dp_load_req_ready),
      .o_dp_load_valid    (dp_load_valid),
      .i_dp_prog_req_valid(dp_prog_req_valid),
      .i_dp_prog_req      (dp_prog_req),
      .o_dp_prog_req_ready(dp_prog_req_ready),
      .i_dp_prog_ready    (dp_prog_ready),
      .o_dp_prog_valid    (dp_prog_valid),
      .i_dp_cancel_valid  (dp_cancel_valid),
      .i_dp_cancel_frame  (dp_cancel_frame),
      .i_dp_res_valid     (dp_res_valid),
      .i_dp_res           (dp_res),
      .o_dp_res_ready     (dp_res_ready),
      .o_dp_flush_valid   (dp_flush_valid),
      .i_disp_valid       (i_disp_valid),
      .o_disp_ready       (o_disp_ready),
      .o_load_req_valid   (o_load_req_valid),
      .i_load_req_ready   (i_load_req_ready),
      .o_load_req         (o_load_req),
      .i_load_valid       (i_load_valid),
      .i_load_last        (i_load_last),
      .o_prog_req_valid   (o_prog_req_valid),
      .i_prog_req_ready   (i_prog_req_ready),
      .o_prog_req         (o_prog_req),
      .i_prog_valid       (i_prog_valid),
      .i_prog_frame       (i_prog_frame),
      .i_prog_data        (i_prog_data),
      .i_prog_err         (i_prog_err),
      .o_prog_ready       (o_prog_ready),
      .o_prog_cancel_valid(o_prog_cancel_valid),
      .o_prog_cancel_frame(o_prog_cancel_frame),
      .o_res_valid        (o_res_valid),
      .i_res_ready        (i_res_ready),
      .o_res              (o_res),
      .i_flush_valid      (i_flush_valid),
      .o_frame_busy       (o_frame_busy),
      .o_frame_info       (o_frame_info)
  );

  // PORTS
  logic [FRAME_W-1:0] older_r;
  logic [ BEAT_W-1:0] load_index;

  fth_pe_ports u_ports (
      .i_clk              (i_clk),
      .i_rst_n            (dp_rst_n),
      .i_disp_valid       (dp_disp_valid),
      .o_disp_ready       (dp_disp_ready),
      .i_flush_valid      (dp_flush_valid),
      .i_flush_slot       (i_flush_slot),
      .i_busy             (busy),
      .i_frame_disp       (disp),
      .o_start            (start),
      .o_flush            (flush),
      .o_older            (older_r),
      .i_frame_load_req   (load_req),
      .o_load_req_valid   (dp_load_req_valid),
      .i_load_req_ready   (dp_load_req_ready),
      .o_load_req         (dp_load_req),
      .i_load_valid       (dp_load_valid),
      .i_load_last        (i_load_last),
      .i_load_err         (i_load_err),
      .o_load_grant       (load_grant),
      .o_load_active      (load_active),
      .o_load_en          (load_en),
      .o_load_done        (load_done_r),
      .o_load_err         (load_err_r),
      .o_load_index       (load_index),
      .o_load_busy        (dp_load_busy),
      .i_frame_prog_req   (prog_req),
      .o_prog_req_valid   (dp_prog_req_valid),
      .i_prog_req_ready   (dp_prog_req_ready),
      .o_prog_req         (dp_prog_req),
      .o_prog_grant       (prog_grant),
      .i_prog_stop        (prog_stop),
      .i_prog_streaming   (prog_streaming),
      .o_prog_cancel_valid(dp_cancel_valid),
      .o_prog_cancel_frame(dp_cancel_frame),
      .o_cancel_pending   (cancel_pending),
      .i_frame_res_valid  (res_valid),
      .i_frame_res        (res),
      .o_res_grant        (res_grant),
      .o_res_valid        (dp_res_valid),
      .i_res_ready        (dp_res_ready),
      .o_res              (dp_res),
      .o_res_frame        (res_frame)
  );

  // FRAMES
  path_map_t leaf_anc;
  logic [LIST_SIZE-1:0] leaf_live;
  logic [LIST_SIZE-1:0][NODE_MAX-1:0] leaf_beta;
  logic [LIST_SIZE-1:0][NODE_MAX-1:0] leaf_bits;
  logic [INFO_CNT_W-1:0] leaf_count;
  fth_hyp_code_e final_code;
  logic [PATH_W-1:0] final_path;
  logic [RNTI_IDX_W-1:0] final_rnti_idx;
  logic [PM_W-1:0] final_metric;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
    fth_pe_frame #(
        .FRAME    (f),
        .BIT_MACRO(BIT_MACRO)
    ) u_frame (
        .i_clk           (i_clk),
        .i_rst_n         (dp_rst_n),
        .i_start         (start[f]),
        .i_disp          (i_disp),
        .i_flush         (flush[f]),
        .o_busy          (busy[f]),
        .o_running       (running[f]),
        .o_disp          (disp[f]),
        .o_res_valid     (res_valid[f]),
        .o_res           (res[f]),
        .i_res_grant     (res_grant[f]),
        .o_load_req      (load_req[f]),
        .i_load_grant    (load_grant[f]),
        .i_load_active   (load_active[f]),
        .i_load_done     (load_done_r[f]),
        .i_load_err      (load_err_r[f]),
        .i_load_en       (load_en[f]),
        .i_load_index    (load_index),
        .i_load_data     (i_load_data),
        .o_prog_req      (prog_req[f]),
        .i_prog_grant    (prog_grant[f]),
        .i_word_valid    (dp_prog_valid & (i_prog_frame == FRAME_W'(f))),
        .i_word          (i_prog_data),
        .i_word_err      (i_prog_err),
        .o_word_ready    (dp_prog_ready[f]),
        .o_prog_streaming(prog_streaming[f]),
        .o_prog_stop     (prog_stop[f]),
        .o_crc_want      (crc_want[f]),
        .o_crc_valid     (crc_valid[f]),
        .o_crc_entry     (crc_entry[f]),
        .i_crc_ready     (crc_ready[f]),
        .o_crc_init_req  (crc_init_req[f]),
        .o_crc_started   (crc_started[f]),
        .i_crc_init_grant(crc_init_grant[f]),
        .o_crc_syndrome  (crc_syndrome[f]),
        .o_path_init     (path_init[f]),
        .o_beat_valid    (beat_valid[f]),
        .o_beat          (beat[f]),
        .i_beat_grant    (beat_grant[f]),
        .o_parked        (parked[f]),
        .i_drained       (drained[f]),
        .i_settled       (settled[f]),
        .i_rd_en         (rd_en[f]),
        .i_rd_src        (rd_src),
        .i_rd_stage      (rd_stage),
        .i_rd_chunk      (rd_chunk),
        .i_rd_slots      (rd_slots),
        .o_slot_a        (slot_a[f]),
        .o_slot_b        (slot_b[f]),
        .o_ch_a          (ch_a[f]),
        .o_ch_b          (ch_b[f]),
        .o_rd_err        (rd_err[f]),
        .i_wide_rd_check (wide_rd_check[f]),
        .i_pe_valid      (pe_valid[f]),
        .i_pe_op         (pe_op),
        .i_pe_stage      (pe_stage),
        .i_pe_chunk      (pe_chunk),
        .i_pe_live       (pe_live),
        .o_beta          (beta[f]),
        .i_wr_en         (wr_en[f]),
        .i_wr_slots      (wr_slots),
        .i_wr_data       (wr_data),
        .i_wide_wr_check (wide_wr_check[f]),
        .i_stats_valid   (stats_valid[f]),
        .i_r0_pending    (r0_valid[f]),
        .i_r0_full       (r0_full[f]),
        .i_path_idle     (path_idle[f]),
        .o_node_req      (node_req[f]),
        .o_node_ask      (node_ask[f]),
        .o_leaf          (leaf[f]),
        .i_node_grant    (node_grant[f]),
        .i_done          (done[f]),
        .o_leaf_end      (leaf_end[f]),
        .i_crc_idle      (crc_idle[f]),
        .i_all_failed    (all_failed[f]),
        .i_leaf_anc      (leaf_anc),
        .i_leaf_live     (leaf_live),
        .i_leaf_beta     (leaf_beta),
        .i_leaf_bits     (leaf_bits),
        .i_leaf_count    (leaf_count),
        .o_final_req     (final_req[f]),
        .i_final_grant   (final_grant[f]),
        .i_final_valid   (final_valid[f]),
        .i_final_code    (final_code),
        .i_final_path    (final_path),
        .i_final_rnti_idx(final_rnti_idx),
        .i_final_metric  (final_metric),
        .i_mem_err       (mem_err[f]),
        .i_err_corr      (err_corr[f]),
        .o_bit_err_corr  (bit_err_corr[f]),
        .o_bit_err_uncorr(bit_err_uncorr[f])
    );

    assign mem_err[f]  = rd_err[f] | wide_err_uncorr[f] | crc_err[f];
    assign err_corr[f] = wide_err_corr[f];
  end

  // SHARED PIPELINE
  fth_pe_core #(
      .WIDE_MACRO(WIDE_MACRO)
  ) u_core (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_older          (older_r),
      .i_beat_valid     (beat_valid),
      .i_beat           (beat),
      .o_beat_grant     (beat_grant),
      .i_parked         (parked),
      .o_drained        (drained),
      .o_settled        (settled),
      .o_rd_en          (rd_en),
      .o_rd_src         (rd_src),
      .o_rd_stage       (rd_stage),
      .o_rd_chunk       (rd_chunk),
      .o_rd_slots       (rd_slots),
      .i_slot_a         (slot_a),
      .i_slot_b         (slot_b),
      .i_ch_a           (ch_a),
      .i_ch_b           (ch_b),
      .o_wide_rd_check  (wide_rd_check),
      .o_pe_valid       (pe_valid),
      .o_pe_op          (pe_op),
      .o_pe_stage       (pe_stage),
      .o_pe_chunk       (pe_chunk),
      .o_pe_live        (pe_live),
      .i_beta           (beta),
      .o_wr_en          (wr_en),
      .o_wr_slots       (wr_slots),
      .o_wr_data        (wr_data),
      .o_wide_wr_check  (wide_wr_check),
      .i_leaf_init      (path_init),
      .o_stats_valid    (stats_valid),
      .o_stats          (stats),
      .i_stats_clear    (leaf_end),
      .o_r0_full        (r0_full),
      .o_r0_valid       (r0_valid),
      .o_r0_pen         (r0_pen),
      .i_r0_pop         (r0_pop),
      .o_wide_err_corr  (wide_err_corr),
      .o_wide_err_uncorr(wide_err_uncorr)
  );

  // PATH UNIT
  // Rate-0 requests of a frame finish one cycle after they are taken, in
  // order with its split requests, so a done goes to the oldest request.
  logic path_init_valid;
  logic [FRAME_W-1:0] path_init_frame;
  logic [NUM_FRAMES-1:0] init_pending_r;
  logic [NUM_FRAMES-1:0] init_want;
  logic [NUM_FRAMES-1:0][2:0] r0_out_r;
  logic [NUM_FRAMES-1:0] split_out_r;
  logic [NUM_FRAMES-1:0] node_want;
  logic node_valid;
  logic node_ready;
  logic [FRAME_W-1:0] node_frame;
  logic node_is_r0;
  fth_op_e node_op;
  logic [LIST_SIZE-1:0][PEN_W-1:0] node_pen0;
  logic [LIST_SIZE-1:0][PEN_W-1:0] node_pen1;
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0][MAG_W-1:0] node_mag;
  logic [LIST_SIZE-1:0] node_parity;
  logic done_valid;
  logic [FRAME_W-1:0] done_frame;
  logic [LIST_SIZE-1:0] done_live;
  path_map_t done_anc;
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0] done_flips;
  logic [LIST_SIZE-1:0] done_parity;
  logic [LIST_SIZE-1:0][PM_W-1:0] done_pm;
  logic [NUM_FRAMES-1:0][LIST_SIZE-1:0][PM_W-1:0] path_pm;
  logic [NUM_FRAMES-1:0][LIST_SIZE-1:0] path_live;

  assign init_want = path_init | init_pending_r;
  assign path_init_valid = |init_want;
  assign path_init_frame = older_pick(init_want, older_r);

  // The frame is picked before the fail checks of the frames, which arrive
  // late and would otherwise steer the operands of the metric adders in
  // fth_path. A frame that fails in its pick cycle makes the other one wait a
  // cycle.
  logic [NUM_FRAMES-1:0] node_pick;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_node_want
    assign node_want[f] = running[f] & ~init_want[f] & (r0_valid[f] | node_req[f]);
    assign node_pick[f] = node_ask[f] & ~init_pending_r[f];
  end

  assign node_frame = older_pick(node_pick, older_r);
  assign node_valid = node_want[node_frame];
  assign node_is_r0 = r0_valid[node_frame];
  assign node_op = node_is_r0 ? OP_R0 : leaf[node_frame].op;

  always_comb begin
    for (int path = 0; path < LIST_SIZE; path++) begin
      node_pen0[path]   = node_is_r0 ? r0_pen[node_frame][path] : stats[node_frame][path].pen0;
      node_pen1[path]   = stats[node_frame][path].pen1;
      node_mag[path]    = stats[node_frame][path].mag;
      node_parity[path] = stats[node_frame][path].parity;
    end
  end

  fth_path u_path (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_older      (older_r),
      .i_init_valid (path_init_valid),
      .i_init_frame (path_init_frame),
      .i_node_valid (node_valid),
      .o_node_ready (node_ready),
      .i_node_frame (node_frame),
      .i_node_op    (node_op),
      .i_node_stage (node_is_r0 ? '0 : leaf[node_frame].stage),
      .i_node_pen0  (node_pen0),
      .i_node_pen1  (node_pen1),
      .i_node_mag   (node_mag),
      .i_node_parity(node_parity),
      .o_done_valid (done_valid),
      .o_done_frame (done_frame),
      .o_done_live  (done_live),
      .o_done_anc   (done_anc),
      .o_done_flips (done_flips),
      .o_done_parity(done_parity),
      .o_done_pm    (done_pm),
      .o_pm         (path_pm),
      .o_live       (path_live)
  );

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_path
    logic taken;
    logic finished;
    logic r0_finished;

    assign taken         = node_valid & node_ready & (node_frame == FRAME_W'(f));
    assign finished      = done_valid & (done_frame == FRAME_W'(f));
    assign r0_finished   = finished & (r0_out_r[f] != '0);
    assign r0_pop[f]     = taken & node_is_r0;
    assign node_grant[f] = taken & ~node_is_r0;
    assign done[f]       = finished & ~r0_finished & split_out_r[f];

    always_ff @(posedge i_clk) begin
      if (!dp_rst_n) begin
        init_pending_r[f] <= 1'b0;
        r0_out_r[f]       <= '0;
        split_out_r[f]    <= 1'b0;
      end else if (path_init_valid && path_init_frame == FRAME_W'(f)) begin
        init_pending_r[f] <= 1'b0;
        r0_out_r[f]       <= '0;
        split_out_r[f]    <= 1'b0;
      end else begin
        if (path_init[f]) init_pending_r[f] <= 1'b1;
        r0_out_r[f] <= r0_out_r[f] + 3'(r0_pop[f]) - 3'(r0_finished);
        if (node_grant[f]) split_out_r[f] <= 1'b1;
        else if (done[f]) split_out_r[f] <= 1'b0;
      end
    end

    assign path_idle[f] = ~init_want[f] & (r0_out_r[f] == '0) & ~split_out_r[f];
  end

  logic unused_done_pm;
  assign unused_done_pm = ^done_pm;

  // LEAF DECISIONS
  logic [FRAME_W-1:0] end_frame;

  assign end_frame = leaf_end[1] ? FRAME_W'(1) : FRAME_W'(0);
  assign leaf_anc  = done_anc;
  assign leaf_live = done_live;

  fth_pe_decide u_decide (
      .i_op    (leaf[end_frame].op),
      .i_stage (leaf[end_frame].stage),
      .i_stats (stats[end_frame]),
      .i_anc   (done_anc),
      .i_flips (done_flips),
      .i_parity(done_parity),
      .o_beta  (leaf_beta),
      .o_bits  (leaf_bits),
      .o_count (leaf_count)
  );

  // CRC UNIT
  logic crc_init_valid;
  logic [FRAME_W-1:0] crc_init_frame;
  logic [FRAME_W-1:0] entry_frame;
  logic entry_ready;
  logic [NUM_FRAMES-1:0] job_r;
  logic [NUM_FRAMES-1:0][INFO_CNT_W-1:0] job_count_r;
  logic [NUM_FRAMES-1:0][LIST_SIZE-1:0] job_live_r;
  path_map_t [NUM_FRAMES-1:0] job_anc_r;
  logic [NUM_FRAMES-1:0][LIST_SIZE-1:0][NODE_MAX-1:0] job_bits_r;
  logic crc_busy_r;
  logic [FRAME_W-1:0] crc_frame_r;
  logic [FRAME_W-1:0] job_frame;
  logic job_valid;
  logic job_ready;
  logic node_done;
  logic node_all_failed;
  logic node_err;
  logic [LIST_SIZE-1:0] node_flags;
  logic final_busy_r;
  logic [FRAME_W-1:0] final_frame_r;
  logic [FRAME_W-1:0] final_pick;
  logic final_valid_any;

  assign crc_init_valid = |crc_init_req;
  assign crc_init_frame = older_pick(crc_init_req, older_r);
  assign entry_frame    = older_pick(crc_want & crc_started, older_r);
  assign job_frame      = older_pick(job_r & running, older_r);
  assign job_valid      = ~crc_busy_r & (|(job_r & running));
  assign final_pick     = older_pick(final_req, older_r);

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_crc
    assign crc_init_grant[f] = crc_init_valid & (crc_init_frame == FRAME_W'(f));
    assign crc_ready[f] = entry_ready & crc_started[f] & (entry_frame == FRAME_W'(f));
    assign final_grant[f] = ~final_busy_r & final_req[f] & (final_pick == FRAME_W'(f));
    assign final_valid[f] = final_valid_any & (final_frame_r == FRAME_W'(f));
    assign all_failed[f] = node_done & node_all_failed & (crc_frame_r == FRAME_W'(f));
    assign crc_err[f] = node_done & node_err & (crc_frame_r == FRAME_W'(f));
    assign crc_idle[f] = ~job_r[f] & ~(crc_busy_r & (crc_frame_r == FRAME_W'(f)));

    always_ff @(posedge i_clk) begin
      if (!dp_rst_n || path_init[f]) begin
        job_r[f] <= 1'b0;
      end else if (leaf_end[f]) begin
        job_r[f] <= 1'b1;
      end else if (job_valid && job_ready && job_frame == FRAME_W'(f)) begin
        job_r[f] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (leaf_end[f]) begin
        job_count_r[f] <= leaf_count;
        job_live_r[f]  <= done_live;
        job_anc_r[f]   <= done_anc;
        job_bits_r[f]  <= leaf_bits;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      crc_busy_r <= 1'b0;
      crc_frame_r <= '0;
      final_busy_r <= 1'b0;
      final_frame_r <= '0;
    end else begin
      if (job_valid && job_ready) begin
        crc_busy_r  <= 1'b1;
        crc_frame_r <= job_frame;
      end else if (node_done) begin
        crc_busy_r <= 1'b0;
      end
      if (|final_grant) begin
        final_busy_r  <= 1'b1;
        final_frame_r <= final_pick;
      end else if (final_valid_any) begin
        final_busy_r <= 1'b0;
      end
    end
  end

  fth_crc u_crc (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_init_valid     (crc_init_valid),
      .i_init_frame     (crc_init_frame),
      .i_init_syndrome  (crc_syndrome[crc_init_frame]),
      .i_init_rnti_en   (disp[crc_init_frame].rnti_en),
      .i_init_rnti      (disp[crc_init_frame].rnti),
      .i_entry_valid    (crc_valid[entry_frame]),
      .i_entry_frame    (entry_frame),
      .i_entry          (crc_entry[entry_frame]),
      .o_entry_ready    (entry_ready),
      .i_node_valid     (job_valid),
      .o_node_ready     (job_ready),
      .i_node_frame     (job_frame),
      .i_node_count     (job_count_r[job_frame]),
      .i_node_live      (job_live_r[job_frame]),
      .i_node_anc       (job_anc_r[job_frame]),
      .i_node_bits      (job_bits_r[job_frame]),
      .o_node_done      (node_done),
      .o_node_flags     (node_flags),
      .o_node_all_failed(node_all_failed),
      .o_node_err       (node_err),
      .i_final_valid    (|final_grant),
      .i_final_frame    (final_pick),
      .i_final_pm       (path_pm[final_pick]),
      .i_final_live     (path_live[final_pick]),
      .i_final_threshold(disp[final_pick].threshold),
      .o_final_valid    (final_valid_any),
      .o_final_code     (final_code),
      .o_final_path     (final_path),
      .o_final_rnti_idx (final_rnti_idx),
      .o_final_metric   (final_metric)
  );

  logic unused_flags;
  assign unused_flags               = ^node_flags;

  // STATUS
  assign o_err_corr                 = (|wide_err_corr) | (|bit_err_corr);
  assign o_err_uncorr[PE_ERR_STAGE] = (|wide_err_uncorr) | (|rd_err);
  assign o_err_uncorr[PE_ERR_BITS]  = |bit_err_uncorr;
  assign o_err_uncorr[PE_ERR_CRC]   = |crc_err;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_prog_word_wanted :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      dp_prog_valid && dp_prog_ready[i_prog_frame] |-> busy[i_prog_frame]);

  a_one_leaf_end :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) $onehot0(leaf_end));

  a_done_known :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      done_valid |-> r0_out_r[done_frame] != '0 || split_out_r[done_frame] ||
      init_pending_r[done_frame] || !running[done_frame]);

  a_final_single :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) $onehot0(final_grant));

  a_crc_node_done :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) node_done |-> crc_busy_r);

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_crc_err_check
    a_crc_err_ends_frame :
    assert property (@(posedge i_clk) disable iff (!dp_rst_n) crc_err[f] |=> !running[f]);

    a_wide_err_ends_frame :
    assert property (@(posedge i_clk) disable iff (!dp_rst_n)
        wide_err_uncorr[f] |-> !running[f] ##1 !running[f]);
  end
`endif

endmodule

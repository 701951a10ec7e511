// Per-path distributed CRC, RNTI masks and the final choice of both frames.
module fth_crc
  import fth_pkg::*;
#(
    localparam int unsigned ENTRY_DEPTH = NODE_MAX + PROG_WORD_ENTRIES,
    localparam int unsigned TAKE_W = $clog2(NODE_MAX + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                               i_init_valid,
    input logic [    FRAME_W-1:0]             i_init_frame,
    input logic [DCI_CRC_LEN-1:0]             i_init_syndrome,
    input logic [  MAX_RNTIS-1:0]             i_init_rnti_en,
    input logic [  MAX_RNTIS-1:0][RNTI_W-1:0] i_init_rnti,

    input  logic           [PROG_WORD_ENTRIES-1:0] i_entry_valid,
    input  logic           [          FRAME_W-1:0] i_entry_frame,
    input  fth_crc_entry_t [PROG_WORD_ENTRIES-1:0] i_entry,
    output logic                                   o_entry_ready,

    input  logic                               i_node_valid,
    output logic                               o_node_ready,
    input  logic [  FRAME_W-1:0]               i_node_frame,
    input  logic [   TAKE_W-1:0]               i_node_count,
    input  logic [LIST_SIZE-1:0]               i_node_live,
    input  logic [LIST_SIZE-1:0][  PATH_W-1:0] i_node_anc,
    input  logic [LIST_SIZE-1:0][NODE_MAX-1:0] i_node_bits,
    output logic                               o_node_done,
    output logic [LIST_SIZE-1:0]               o_node_flags,
    output logic                               o_node_all_failed,
    output logic                               o_node_err,

    input logic                           i_final_valid,
    input logic [  FRAME_W-1:0]           i_final_frame,
    input logic [LIST_SIZE-1:0][PM_W-1:0] i_final_pm,
    input logic [LIST_SIZE-1:0]           i_final_live,
    input logic [     PM_W-1:0]           i_final_threshold,

    output logic                           o_final_valid,
    output fth_hyp_code_e                  o_final_code,
    output logic          [    PATH_W-1:0] o_final_path,
    output logic          [RNTI_IDX_W-1:0] o_final_rnti_idx,
    output logic          [      PM_W-1:0] o_final_metric
);

  localparam int unsigned COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam int unsigned UNMASKED = DCI_CRC_LEN - DCI_MASK_LEN;
  localparam int unsigned INDEX_W = $clog2(DCI_CRC_LEN);
  localparam logic [DCI_CRC_LEN-1:0] MASKED_BITS = {DCI_CRC_LEN{1'b1}} << UNMASKED;

  typedef logic [LIST_SIZE-1:0][DCI_CRC_LEN-1:0] syndrome_list_t;
  typedef logic [LIST_SIZE-1:0][MAX_RNTIS-1:0] mask_list_t;

  // FRAME STATE
  syndrome_list_t [NUM_FRAMES-1:0]                            syndrome_r;
  logic           [NUM_FRAMES-1:0][LIST_SIZE-1:0]             flag_r;
  logic           [NUM_FRAMES-1:0]                            error_r;
  mask_list_t     [NUM_FRAMES-1:0]                            mask_r;
  logic           [NUM_FRAMES-1:0][MAX_RNTIS-1:0][RNTI_W-1:0] rnti_r;
  logic                                                       init_hit   [NUM_FRAMES];

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_init_hit
    assign init_hit[f] = i_init_valid & (i_init_frame == FRAME_W'(f));
  end

  // ENTRY BUFFERS
  logic [NUM_FRAMES-1:0][ COUNT_W-1:0]                  buffer_count;
  logic [NUM_FRAMES-1:0]                                pop_pending;
  logic [NUM_FRAMES-1:0][NODE_MAX-1:0]                  head_check;
  logic [NUM_FRAMES-1:0][NODE_MAX-1:0][DCI_CRC_LEN-1:0] head_value;
  logic [NUM_FRAMES-1:0][NODE_MAX-1:0]                  head_error;
  logic                                                 node_accept;

  assign o_entry_ready = i_rst_n &
      (buffer_count[i_entry_frame] <= COUNT_W'(ENTRY_DEPTH - PROG_WORD_ENTRIES));
  assign o_node_ready = i_rst_n & ~pop_pending[i_node_frame] &
      (COUNT_W'(i_node_count) <= buffer_count[i_node_frame]);
  assign node_accept = i_node_valid & o_node_ready;

  // The buffer holds a whole leaf plus one program word, because the last
  // word of a 32-entry leaf can also carry an entry of the next leaf.
  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_buffer
    logic [PROG_WORD_ENTRIES-1:0] push_valid;

    assign push_valid = (o_entry_ready & (i_entry_frame == FRAME_W'(f))) ? i_entry_valid : '0;

    fth_crc_buf #(
        .DEPTH(ENTRY_DEPTH)
    ) u_buffer (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (init_hit[f]),
        .i_push_valid (push_valid),
        .i_push_entry (i_entry),
        .i_pop        (node_accept & (i_node_frame == FRAME_W'(f))),
        .i_pop_count  (i_node_count),
        .o_count      (buffer_count[f]),
        .o_pop_pending(pop_pending[f]),
        .o_head_check (head_check[f]),
        .o_head_value (head_value[f]),
        .o_head_error (head_error[f])
    );
  end

  // UPDATE STAGE 0: CAPTURE THE LEAF
  // Check entries turn into a one-hot column here, so the update stage
  // treats both entry kinds alike.
  logic                                  upd_valid_r;
  logic [  FRAME_W-1:0]                  upd_frame_r;
  logic [LIST_SIZE-1:0]                  upd_live_r;
  logic [LIST_SIZE-1:0][     PATH_W-1:0] upd_anc_r;
  logic [LIST_SIZE-1:0][   NODE_MAX-1:0] upd_bits_r;
  logic [ NODE_MAX-1:0]                  upd_pay_r;
  logic [ NODE_MAX-1:0]                  upd_check_r;
  logic [ NODE_MAX-1:0][DCI_CRC_LEN-1:0] upd_column_r;
  logic                                  upd_error_r;
  logic [ NODE_MAX-1:0]                  take_pay;
  logic [ NODE_MAX-1:0]                  take_check;
  logic [ NODE_MAX-1:0][DCI_CRC_LEN-1:0] take_column;
  logic [ NODE_MAX-1:0]                  take_error;

  always_comb begin
    for (int k = 0; k < NODE_MAX; k++) begin
      logic in_leaf;
      logic check;
      logic [DCI_CRC_LEN-1:0] value;
      in_leaf = TAKE_W'(k) < i_node_count;
      check = head_check[i_node_frame][k];
      value = head_value[i_node_frame][k];
      take_pay[k] = in_leaf & ~check;
      take_check[k] = in_leaf & check;
      take_column[k] = check ? (DCI_CRC_LEN'(1) << value[INDEX_W-1:0]) : value;
      take_error[k] = in_leaf & head_error[i_node_frame][k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) upd_valid_r <= 1'b0;
    else upd_valid_r <= node_accept & ~init_hit[i_node_frame];
  end

  always_ff @(posedge i_clk) begin
    if (node_accept) begin
      upd_frame_r  <= i_node_frame;
      upd_live_r   <= i_node_live;
      upd_anc_r    <= i_node_anc;
      upd_bits_r   <= i_node_bits;
      upd_pay_r    <= take_pay;
      upd_check_r  <= take_check;
      upd_column_r <= take_column;
      upd_error_r  <= |take_error;
    end
  end

  // UPDATE STAGE 1: SYNDROMES AND CHECKS
  logic                                               upd_write;
  logic           [DCI_CRC_LEN-1:0]                   checked;
  logic           [  MAX_RNTIS-1:0][DCI_MASK_LEN-1:0] rnti_reversed;
  logic           [  MAX_RNTIS-1:0][ DCI_CRC_LEN-1:0] rnti_aligned;
  syndrome_list_t                                     syndrome_nxt;
  logic           [  LIST_SIZE-1:0]                   flag_nxt;
  mask_list_t                                         mask_nxt;

  assign upd_write = upd_valid_r & ~init_hit[upd_frame_r];

  // Masked parity bit m is compared with RNTI bit DCI_MASK_LEN - 1 - (m - UNMASKED).
  // The masks are kept at full CRC width, because UNMASKED is zero at the
  // proof size and a split into two slices would leave an empty one.
  always_comb begin
    for (int r = 0; r < MAX_RNTIS; r++) begin
      for (int j = 0; j < DCI_MASK_LEN; j++) begin
        rnti_reversed[r][j] = rnti_r[upd_frame_r][r][DCI_MASK_LEN-1-j];
      end
      rnti_aligned[r] = DCI_CRC_LEN'(rnti_reversed[r]) << UNMASKED;
    end
  end

  always_comb begin
    checked = '0;
    for (int k = 0; k < NODE_MAX; k++) begin
      if (upd_check_r[k]) checked = checked | upd_column_r[k];
    end
  end

  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      logic [PATH_W-1:0] anc;
      logic [DCI_CRC_LEN-1:0] syndrome;
      logic [DCI_CRC_LEN-1:0] decided;
      logic [DCI_CRC_LEN-1:0] mismatch;
      logic [MAX_RNTIS-1:0] mask;
      anc = upd_anc_r[l];
      syndrome = syndrome_r[upd_frame_r][anc];
      decided = '0;
      for (int k = 0; k < NODE_MAX; k++) begin
        if (upd_pay_r[k] && upd_bits_r[l][k]) syndrome = syndrome ^ upd_column_r[k];
        if (upd_check_r[k] && upd_bits_r[l][k]) decided = decided | upd_column_r[k];
      end
      mismatch = checked & ~MASKED_BITS & (decided ^ syndrome);
      mask = mask_r[upd_frame_r][anc];
      for (int r = 0; r < MAX_RNTIS; r++) begin
        if ((checked & MASKED_BITS & (decided ^ syndrome ^ rnti_aligned[r])) != '0) begin
          mask[r] = 1'b0;
        end
      end
      syndrome_nxt[l] = syndrome;
      mask_nxt[l] = mask;
      flag_nxt[l] = flag_r[upd_frame_r][anc] | (|mismatch) |
          ((|(checked & MASKED_BITS)) & (mask == '0));
    end
  end

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_state
    logic write_here;

    assign write_here = upd_write & (upd_frame_r == FRAME_W'(f));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flag_r[f]  <= '0;
        error_r[f] <= 1'b0;
      end else if (init_hit[f]) begin
        flag_r[f]  <= '0;
        error_r[f] <= 1'b0;
      end else if (write_here) begin
        flag_r[f] <= flag_nxt;
        if (upd_error_r) error_r[f] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (init_hit[f]) begin
        for (int l = 0; l < LIST_SIZE; l++) begin
          syndrome_r[f][l] <= i_init_syndrome;
          mask_r[f][l]     <= i_init_rnti_en;
        end
        rnti_r[f] <= i_init_rnti;
      end else if (write_here) begin
        syndrome_r[f] <= syndrome_nxt;
        mask_r[f]     <= mask_nxt;
      end
    end
  end

  // UPDATE DONE
  logic               node_done_r;
  logic [FRAME_W-1:0] node_frame_r;
  logic               all_failed_r;
  logic               node_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) node_done_r <= 1'b0;
    else node_done_r <= upd_write;
  end

  always_ff @(posedge i_clk) begin
    if (upd_write) begin
      node_frame_r <= upd_frame_r;
      all_failed_r <= (upd_live_r & ~flag_nxt) == '0;
      node_err_r   <= upd_error_r;
    end
  end

  assign o_node_done       = node_done_r;
  assign o_node_flags      = flag_r[node_frame_r];
  assign o_node_all_failed = all_failed_r;
  assign o_node_err        = node_err_r;

  // FINAL CHOICE
  logic                                     final_req_r;
  logic          [   FRAME_W-1:0]           final_frame_r;
  logic          [ LIST_SIZE-1:0][PM_W-1:0] final_pm_r;
  logic          [ LIST_SIZE-1:0]           final_live_r;
  logic          [      PM_W-1:0]           final_threshold_r;
  logic          [ LIST_SIZE-1:0]           eligible;
  logic          [ LIST_SIZE-1:0]           winner;
  logic          [      PM_W-1:0]           win_metric;
  logic          [    PATH_W-1:0]           win_path;
  logic          [ MAX_RNTIS-1:0]           win_mask;
  logic          [RNTI_IDX_W-1:0]           win_rnti;
  logic                                     final_valid_r;
  fth_hyp_code_e                            final_code_r;
  logic          [    PATH_W-1:0]           final_path_r;
  logic          [RNTI_IDX_W-1:0]           final_rnti_r;
  logic          [      PM_W-1:0]           final_metric_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) final_req_r <= 1'b0;
    else final_req_r <= i_final_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_final_valid) begin
      final_frame_r     <= i_final_frame;
      final_pm_r        <= i_final_pm;
      final_live_r      <= i_final_live;
      final_threshold_r <= i_final_threshold;
    end
  end

  // Each path compares itself with every other, so the winner comes out
  // one-hot with (metric, path) order. A frame that read a bad entry has no
  // eligible path.
  assign eligible = final_live_r & ~flag_r[final_frame_r] & {LIST_SIZE{~error_r[final_frame_r]}};

  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      winner[l] = eligible[l];
      for (int j = 0; j < LIST_SIZE; j++) begin
        if (j < l && eligible[j] && final_pm_r[j] <= final_pm_r[l]) winner[l] = 1'b0;
        if (j > l && eligible[j] && final_pm_r[j] < final_pm_r[l]) winner[l] = 1'b0;
      end
    end
  end

  always_comb begin
    win_metric = '0;
    win_path   = '0;
    win_mask   = '0;
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (winner[l]) begin
        win_metric = win_metric | final_pm_r[l];
        win_path   = win_path | PATH_W'(l);
        win_mask   = win_mask | mask_r[final_frame_r][l];
      end
    end
    win_rnti = '0;
    for (int r = MAX_RNTIS - 1; r >= 0; r--) begin
      if (win_mask[r]) win_rnti = RNTI_IDX_W'(r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) final_valid_r <= 1'b0;
    else final_valid_r <= final_req_r;
  end

  always_ff @(posedge i_clk) begin
    if (final_req_r) begin
      final_path_r   <= win_path;
      final_rnti_r   <= win_rnti;
      final_metric_r <= win_metric;
      if (error_r[final_frame_r]) final_code_r <= HYP_MEM_ERROR;
      else if (winner == '0) final_code_r <= HYP_CRC_FAIL;
      else if (win_metric <= final_threshold_r) final_code_r <= HYP_DETECTED;
      else final_code_r <= HYP_THRESHOLD;
    end
  end

  assign o_final_valid    = final_valid_r;
  assign o_final_code     = final_code_r;
  assign o_final_path     = final_path_r;
  assign o_final_rnti_idx = final_rnti_r;
  assign o_final_metric   = final_metric_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar i = 0; i < PROG_WORD_ENTRIES; i++) begin : g_lane_check
    a_entry_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_entry_valid[i] && o_entry_ready |-> i_entry[i].op inside {OP_CRC_PAY, OP_CRC_CHK});

    a_check_index :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_entry_valid[i] && o_entry_ready && i_entry[i].op == OP_CRC_CHK |->
        32'(i_entry[i].value) < DCI_CRC_LEN);
  end

  a_node_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      node_accept |-> COUNT_W'(i_node_count) <= buffer_count[i_node_frame] &&
      32'(i_node_count) <= NODE_MAX);

  a_init_not_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_init_valid && i_node_valid && i_init_frame == i_node_frame));

  a_init_not_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_init_valid && i_final_valid && i_init_frame == i_final_frame));

  a_node_done_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      node_accept ##1 !init_hit[upd_frame_r] |-> ##1 o_node_done);

  a_node_done_caused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_node_done |-> $past(node_accept, 2));

  a_final_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_final_valid |-> ##2 o_final_valid);

  a_final_caused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_final_valid |-> $past(
      i_final_valid, 2
  ));

  a_winner_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_req_r |-> $onehot0(winner));

  a_error_final_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      final_req_r && error_r[final_frame_r] |=> o_final_code == HYP_MEM_ERROR);
`endif

endmodule

// Node classification and depth-first program walk of one decode code.
module fth_frz_walk
  import fth_pkg::*;
#(
    parameter int unsigned SLOT_WORDS = 128,
    localparam int unsigned LOG_N_MAX = DEC_LOG_N_MAX,
    localparam int unsigned N_MAX = 1 << LOG_N_MAX,
    localparam int unsigned WORD_IDX_W = $clog2(SLOT_WORDS),
    localparam int unsigned STORE_ADDR_W = PROG_SLOT_W + WORD_IDX_W,
    localparam int unsigned LENGTH_W = WORD_IDX_W + 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start,
    input  logic           [     LOG_N_W-1:0] i_n_log,
    input  logic           [         K_W-1:0] i_k,
    input  logic           [ PROG_SLOT_W-1:0] i_slot,
    input  logic           [       N_MAX-1:0] i_mask,          // stable from start to done
    input  logic                              i_crc_ready,
    input  logic           [ DCI_CRC_LEN-1:0] i_syndrome,
    output logic                              o_lookup_valid,
    output logic           [         K_W-1:0] o_lookup_index,
    input  logic                              i_lookup_valid,
    input  fth_crc_entry_t                    i_lookup_entry,
    output logic                              o_wr_valid,
    input  logic                              i_wr_ready,
    output logic           [STORE_ADDR_W-1:0] o_wr_addr,
    output logic           [ PROG_WORD_W-1:0] o_wr_data,
    output logic                              o_busy,
    output logic                              o_done,
    output logic                              o_fail,          // too long, or K bits not all placed
    output logic           [    LENGTH_W-1:0] o_words
);

  localparam int unsigned HEAP_W = LOG_N_MAX + 1;
  localparam int unsigned NODES = 2 * N_MAX;
  localparam int unsigned POS_W = LOG_N_MAX;
  localparam int unsigned LEAF_W = 6;
  localparam int unsigned DEPTH_W = $clog2(LOG_N_MAX + 1);
  localparam int unsigned NODE_CNT_W = $clog2(NODE_MAX + 1);
  localparam int unsigned REP_LOG = $clog2(REP_MAX);
  localparam int unsigned R1_LOG = $clog2(R1_MAX);
  localparam int unsigned SPC_LOG = $clog2(SPC_MAX);
  localparam int unsigned LANE_W = $clog2(PROG_WORD_ENTRIES);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_CNT_W = FIFO_PTR_W + 1;
  // Entries in flight can still complete two words, so the walk pauses
  // while fewer than two FIFO places are free.
  localparam int unsigned FIFO_EMIT_MAX = FIFO_DEPTH - 2;

  typedef enum logic [2:0] {
    W_IDLE,
    W_HEAD,
    W_VISIT,
    W_CRC,
    W_RETURN,
    W_DRAIN
  } walk_state_e;

  typedef struct packed {
    logic [HEAP_W-1:0]  heap;
    logic [LOG_N_W-1:0] stage;
    logic [POS_W-1:0]   u_base;
    logic               is_right;
    logic               on_spine;
    logic               right_phase;  // left subtree done
    logic [K_W-1:0]     info_base;
  } frame_t;

  function automatic logic [PROG_ENTRY_W-1:0] make_instr(
      input fth_op_e op, input logic [LOG_N_W-1:0] stage, input logic is_right,
      input logic [K_W-1:0] info_base, input logic [LEAF_W-1:0] leaf,
      input logic [POS_W-1:0] u_base);
    fth_instr_t instr;
    instr.op        = op;
    instr.stage     = stage;
    instr.is_right  = is_right;
    instr.info_base = info_base;
    instr.leaf      = leaf;
    instr.u_base    = u_base;
    return instr;
  endfunction

  // NODE FLAGS
  // Heap order: node h has children 2h and 2h+1, and the root of a code of
  // size 2^n is node 2^(LOG_N_MAX - n).
  logic [NODES-1:0] all_frozen;
  logic [NODES-1:0] all_info;
  logic [NODES-1:0] last_only;  // only the last position is information
  logic [NODES-1:0] first_frozen;  // only the first position is frozen

  assign all_frozen[0]   = 1'b0;
  assign all_info[0]     = 1'b0;
  assign last_only[0]    = 1'b0;
  assign first_frozen[0] = 1'b0;

  for (genvar p = 0; p < N_MAX; p++) begin : g_position
    assign all_frozen[N_MAX+p]   = ~i_mask[p];
    assign all_info[N_MAX+p]     = i_mask[p];
    assign last_only[N_MAX+p]    = i_mask[p];
    assign first_frozen[N_MAX+p] = ~i_mask[p];
  end

  for (genvar h = 1; h < N_MAX; h++) begin : g_node
    assign all_frozen[h]   = all_frozen[2*h] & all_frozen[2*h+1];
    assign all_info[h]     = all_info[2*h] & all_info[2*h+1];
    assign last_only[h]    = all_frozen[2*h] & last_only[2*h+1];
    assign first_frozen[h] = first_frozen[2*h] & all_info[2*h+1];
  end

  // WALK STATE
  walk_state_e                   state_r;
  logic        [    LOG_N_W-1:0] n_log_r;
  logic        [        K_W-1:0] k_r;
  logic        [PROG_SLOT_W-1:0] slot_r;
  logic        [     HEAP_W-1:0] cur_heap_r;
  logic        [    LOG_N_W-1:0] cur_stage_r;
  logic        [      POS_W-1:0] cur_base_r;
  logic                          cur_right_r;
  logic                          cur_spine_r;
  frame_t                        stack_r      [LOG_N_MAX];
  logic        [    DEPTH_W-1:0] depth_r;
  logic        [        K_W-1:0] info_cnt_r;
  logic        [     LEAF_W-1:0] leaf_cnt_r;
  logic        [ NODE_CNT_W-1:0] crc_left_r;
  logic                          child_leaf_r;
  logic        [ FIFO_CNT_W-1:0] fifo_count_r;
  logic                          advance;

  assign advance = (fifo_count_r <= FIFO_CNT_W'(FIFO_EMIT_MAX));

  // CLASSIFICATION OF THE CURRENT NODE
  logic                     node_leaf;
  fth_op_e                  node_op;
  logic    [NODE_CNT_W-1:0] node_info;
  logic    [NODE_CNT_W-1:0] node_size;

  always_comb begin
    node_size = NODE_CNT_W'(1) << cur_stage_r;
    node_leaf = 1'b1;
    node_op   = OP_R0;
    node_info = '0;
    if (all_frozen[cur_heap_r]) begin
      node_op = OP_R0;
    end else if (cur_stage_r == '0) begin
      node_op   = OP_R1;
      node_info = NODE_CNT_W'(1);
    end else if (last_only[cur_heap_r] && (cur_stage_r <= LOG_N_W'(REP_LOG))) begin
      node_op   = OP_REP;
      node_info = NODE_CNT_W'(1);
    end else if (all_info[cur_heap_r] && (cur_stage_r <= LOG_N_W'(R1_LOG))) begin
      node_op   = OP_R1;
      node_info = node_size;
    end else if (first_frozen[cur_heap_r] && (cur_stage_r <= LOG_N_W'(SPC_LOG))) begin
      node_op   = OP_SPC;
      node_info = node_size - NODE_CNT_W'(1);
    end else begin
      node_leaf = 1'b0;
      node_op   = OP_F;
    end
  end

  // WALK
  frame_t                    top;
  logic                      emit_valid;
  logic                      emit_lookup;
  logic                      emit_end;
  logic   [PROG_ENTRY_W-1:0] emit_data;

  assign top = stack_r[depth_r-DEPTH_W'(1)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
    end else begin
      case (state_r)
        W_IDLE:  if (i_start) state_r <= W_HEAD;
        W_HEAD:  if (i_crc_ready && advance) state_r <= W_VISIT;
        W_VISIT: begin
          if (advance && node_leaf) state_r <= (node_info != '0) ? W_CRC : W_RETURN;
        end
        W_CRC:   if (advance && (crc_left_r == NODE_CNT_W'(1))) state_r <= W_RETURN;
        W_RETURN: begin
          if (advance) begin
            if (depth_r == '0) state_r <= W_DRAIN;
            else if (!top.right_phase) state_r <= W_VISIT;
          end
        end
        W_DRAIN: if (!o_busy) state_r <= W_IDLE;
        default: state_r <= W_IDLE;
      endcase
    end
  end

  always_comb begin
    emit_valid  = 1'b0;
    emit_lookup = 1'b0;
    emit_end    = 1'b0;
    emit_data   = '0;
    case (state_r)
      W_HEAD: begin
        emit_valid = i_crc_ready && advance;
        emit_data  = {OP_HEADER, 4'h0, i_syndrome};
      end
      W_VISIT: begin
        emit_valid = advance;
        emit_data = make_instr(node_op, cur_stage_r, cur_right_r, info_cnt_r,
                               node_leaf ? leaf_cnt_r : '0, cur_base_r);
      end
      W_CRC: begin
        emit_valid  = advance;
        emit_lookup = 1'b1;
      end
      W_RETURN: begin
        if (depth_r == '0) begin
          emit_valid = advance;
          emit_end   = 1'b1;
          emit_data  = {OP_END, 28'h0};
        end else if (!top.right_phase) begin
          emit_valid = advance;
          emit_data = make_instr(child_leaf_r ? OP_G : OP_GC, top.stage, top.is_right,
                                 top.info_base, '0, top.u_base);
        end else begin
          // A node on the right spine leaves no Comb, because its partial
          // sums are never read.
          emit_valid = advance && top.is_right && !top.on_spine;
          emit_data  = make_instr(OP_C, top.stage, top.is_right, top.info_base, '0, top.u_base);
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (state_r == W_IDLE && i_start) begin
      n_log_r <= i_n_log;
      k_r     <= i_k;
      slot_r  <= i_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      W_HEAD: begin
        cur_heap_r   <= HEAP_W'(1) << (LOG_N_W'(LOG_N_MAX) - n_log_r);
        cur_stage_r  <= n_log_r;
        cur_base_r   <= '0;
        cur_right_r  <= 1'b0;
        cur_spine_r  <= 1'b1;
        depth_r      <= '0;
        info_cnt_r   <= '0;
        leaf_cnt_r   <= '0;
        child_leaf_r <= 1'b0;
      end
      W_VISIT: begin
        if (advance) begin
          if (node_leaf) begin
            leaf_cnt_r   <= leaf_cnt_r + LEAF_W'(1);
            crc_left_r   <= node_info;
            child_leaf_r <= 1'b1;
          end else begin
            stack_r[depth_r] <= '{
                heap: cur_heap_r,
                stage: cur_stage_r,
                u_base: cur_base_r,
                is_right: cur_right_r,
                on_spine: cur_spine_r,
                right_phase: 1'b0,
                info_base: info_cnt_r
            };
            depth_r <= depth_r + DEPTH_W'(1);
            cur_heap_r <= {cur_heap_r[HEAP_W-2:0], 1'b0};
            cur_stage_r <= cur_stage_r - LOG_N_W'(1);
            cur_right_r <= 1'b0;
            cur_spine_r <= 1'b0;
          end
        end
      end
      W_CRC: begin
        if (advance) begin
          info_cnt_r <= info_cnt_r + K_W'(1);
          crc_left_r <= crc_left_r - NODE_CNT_W'(1);
        end
      end
      W_RETURN: begin
        if (advance && depth_r != '0) begin
          if (!top.right_phase) begin
            stack_r[depth_r-DEPTH_W'(1)].right_phase <= 1'b1;
            cur_heap_r <= {top.heap[HEAP_W-2:0], 1'b1};
            cur_stage_r <= top.stage - LOG_N_W'(1);
            cur_base_r <= top.u_base | (POS_W'(1) << (top.stage - LOG_N_W'(1)));
            cur_right_r <= 1'b1;
            cur_spine_r <= top.on_spine;
          end else begin
            depth_r      <= depth_r - DEPTH_W'(1);
            child_leaf_r <= 1'b0;
          end
        end
      end
      default: ;
    endcase

    // The stack depth is also cleared at reset, although W_HEAD clears it
    // before every walk. The mapped clear of one bit reads another, so an
    // unset depth stays X through W_HEAD in a gate-level run from X.
    if (!i_rst_n) depth_r <= '0;
  end

  assign o_lookup_valid = emit_valid && emit_lookup;
  assign o_lookup_index = info_cnt_r;

  // ENTRY PIPELINE
  // Two stages line instructions up with the CRC lookups issued beside them.
  logic                    pipe_valid_r [2];
  logic                    pipe_lookup_r[2];
  logic                    pipe_end_r   [2];
  logic [PROG_ENTRY_W-1:0] pipe_data_r  [2];
  logic [PROG_ENTRY_W-1:0] entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r[0] <= 1'b0;
      pipe_valid_r[1] <= 1'b0;
    end else begin
      pipe_valid_r[0] <= emit_valid;
      pipe_valid_r[1] <= pipe_valid_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_lookup_r[0] <= emit_lookup;
    pipe_end_r[0]    <= emit_end;
    pipe_data_r[0]   <= emit_data;
    pipe_lookup_r[1] <= pipe_lookup_r[0];
    pipe_end_r[1]    <= pipe_end_r[0];
    pipe_data_r[1]   <= pipe_data_r[0];
  end

  assign entry = pipe_lookup_r[1] ? PROG_ENTRY_W'(i_lookup_entry) : pipe_data_r[1];

  // WORD PACKER
  logic [     LANE_W-1:0] lane_r;
  logic [PROG_WORD_W-1:0] word_r;
  logic [PROG_WORD_W-1:0] word_next;
  logic [   LENGTH_W-1:0] word_idx_r;
  logic                   overflow_r;
  logic                   word_done;
  logic                   push;

  always_comb begin
    word_next                                    = word_r;
    word_next[lane_r*PROG_ENTRY_W+:PROG_ENTRY_W] = entry;
  end

  assign word_done = pipe_valid_r[1] && ((lane_r == LANE_W'(PROG_WORD_ENTRIES - 1))
                                         || pipe_end_r[1]);
  assign push = word_done && (word_idx_r < LENGTH_W'(SLOT_WORDS));

  always_ff @(posedge i_clk) begin
    if (state_r == W_IDLE && i_start) begin
      lane_r     <= '0;
      word_r     <= '0;
      word_idx_r <= '0;
      overflow_r <= 1'b0;
    end else if (pipe_valid_r[1]) begin
      if (word_done) begin
        lane_r     <= '0;
        word_r     <= '0;
        word_idx_r <= word_idx_r + LENGTH_W'(push);
        if (!push) overflow_r <= 1'b1;
      end else begin
        lane_r <= lane_r + LANE_W'(1);
        word_r <= word_next;
      end
    end
  end

  // WRITE FIFO
  logic [STORE_ADDR_W-1:0] fifo_addr_r [FIFO_DEPTH];
  logic [ PROG_WORD_W-1:0] fifo_data_r [FIFO_DEPTH];
  logic [  FIFO_PTR_W-1:0] fifo_wptr_r;
  logic [  FIFO_PTR_W-1:0] fifo_rptr_r;
  logic                    pop;

  assign pop = o_wr_valid && i_wr_ready;

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_addr_r[fifo_wptr_r] <= {slot_r, word_idx_r[WORD_IDX_W-1:0]};
      fifo_data_r[fifo_wptr_r] <= word_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wptr_r  <= '0;
      fifo_rptr_r  <= '0;
      fifo_count_r <= '0;
    end else begin
      if (push) fifo_wptr_r <= fifo_wptr_r + FIFO_PTR_W'(1);
      if (pop) fifo_rptr_r <= fifo_rptr_r + FIFO_PTR_W'(1);
      fifo_count_r <= fifo_count_r + FIFO_CNT_W'(push) - FIFO_CNT_W'(pop);
    end
  end

  assign o_wr_valid = (fifo_count_r != '0);
  assign o_wr_addr  = fifo_addr_r[fifo_rptr_r];
  assign o_wr_data  = fifo_data_r[fifo_rptr_r];

  // DONE
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_r <= 1'b0;
    else done_r <= (state_r == W_DRAIN) && !o_busy;
  end

  assign o_busy = pipe_valid_r[0] || pipe_valid_r[1] || (fifo_count_r != '0)
                  || ((state_r != W_IDLE) && (state_r != W_DRAIN));
  assign o_done = done_r;
  assign o_fail = overflow_r || (info_cnt_r != k_r);
  assign o_words = word_idx_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == W_IDLE);

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && !pop |-> fifo_count_r < FIFO_CNT_W'(FIFO_DEPTH));

  a_stack_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == W_VISIT && advance && !node_leaf |-> depth_r < DEPTH_W'(LOG_N_MAX));

  a_lookup_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lookup_valid == (pipe_valid_r[1] && pipe_lookup_r[1]));

  a_write_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_addr
  ) && $stable(
      o_wr_data
  ));

  a_leaf_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == W_VISIT && node_leaf && advance |-> leaf_cnt_r != '1);
`endif

endmodule

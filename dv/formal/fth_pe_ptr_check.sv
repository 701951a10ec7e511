module fth_pe_ptr_check
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_alloc,
    input logic      [STAGE_W-1:0] i_alloc_stage,
    input path_map_t               i_alloc_slot,

    input logic                 i_rd_check,
    input logic [  STAGE_W-1:0] i_rd_stage,
    input logic [LIST_SIZE-1:0] i_rd_slots,
    input logic                 i_wr_check,
    input logic [  STAGE_W-1:0] i_wr_stage,
    input logic [LIST_SIZE-1:0] i_wr_slots,

    input path_map_t [NUM_STAGES-1:0]                           i_ptr,
    input logic      [NUM_STAGES-1:0][LIST_SIZE-1:0][CNT_W-1:0] i_count,
    input logic      [ LIST_SIZE-1:0]                           i_live
);

  typedef logic [LIST_SIZE-1:0][CNT_W-1:0] count_row_t;

  // REFERENCES BY LIVE PATHS
  count_row_t [NUM_STAGES-1:0] refs;

  always_comb begin
    for (int t = 0; t < NUM_STAGES; t++) begin
      for (int s = 0; s < LIST_SIZE; s++) begin
        refs[t][s] = '0;
        for (int p = 0; p < LIST_SIZE; p++) begin
          if (i_live[p] && i_ptr[t][p] == PATH_W'(s)) refs[t][s] = refs[t][s] + CNT_W'(1);
        end
      end
    end
  end

  // STAGE UNDER ALLOCATION
  logic                       stage_ok;
  path_map_t                  old_map;
  count_row_t                 old_count;
  logic       [LIST_SIZE-1:0] zero;  // free before the allocation
  logic       [LIST_SIZE-1:0] mover;  // shares its slot with a lower live path
  logic       [    CNT_W-1:0] zero_total;
  logic       [    CNT_W-1:0] mover_total;
  logic                       paired;  // every used slot shared by two live paths
  path_map_t                  expect_map;

  assign stage_ok  = i_alloc_stage < STAGE_W'(NUM_STAGES);
  assign old_map   = stage_ok ? i_ptr[i_alloc_stage] : '0;
  assign old_count = stage_ok ? i_count[i_alloc_stage] : '0;

  always_comb begin
    for (int s = 0; s < LIST_SIZE; s++) zero[s] = (old_count[s] == '0);
    for (int p = 0; p < LIST_SIZE; p++) begin
      mover[p] = 1'b0;
      for (int q = 0; q < p; q++) begin
        if (i_live[p] && i_live[q] && old_map[q] == old_map[p]) mover[p] = 1'b1;
      end
    end
    zero_total  = CNT_W'($countones(zero));
    mover_total = CNT_W'($countones(mover));
    paired      = (i_live == '1);
    for (int s = 0; s < LIST_SIZE; s++) begin
      if (old_count[s] != '0 && old_count[s] != CNT_W'(2)) paired = 1'b0;
    end
  end

  // The n-th mover in path order takes the n-th free slot in slot order.
  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      int rank;
      int seen;
      rank = 0;
      for (int q = 0; q < p; q++) if (mover[q]) rank++;
      expect_map[p] = old_map[p];
      seen = 0;
      if (mover[p]) begin
        for (int s = 0; s < LIST_SIZE; s++) begin
          if (zero[s]) begin
            if (seen == rank) expect_map[p] = PATH_W'(s);
            seen++;
          end
        end
      end
    end
  end

  // WRITES AND READS
  logic wr_stage_ok;
  logic rd_stage_ok;
  count_row_t wr_count;
  count_row_t rd_count;

  assign wr_stage_ok = i_wr_stage < STAGE_W'(NUM_STAGES);
  assign rd_stage_ok = i_rd_stage < STAGE_W'(NUM_STAGES);
  assign wr_count    = wr_stage_ok ? i_count[i_wr_stage] : '0;
  assign rd_count    = rd_stage_ok ? i_count[i_rd_stage] : '0;

  logic [LIST_SIZE-1:0] wr_owned;  // exactly one reference
  logic [LIST_SIZE-1:0] rd_zero;

  always_comb begin
    for (int s = 0; s < LIST_SIZE; s++) begin
      wr_owned[s] = (wr_count[s] == CNT_W'(1));
      rd_zero[s]  = (rd_count[s] == '0);
    end
  end

  // Path pairs of the allocation and per-path moves
  logic [LIST_SIZE-1:0][LIST_SIZE-1:0] same_slot;
  logic [LIST_SIZE-1:0]                moved_to_used;
  logic [LIST_SIZE-1:0]                keeper_moved;
  logic [LIST_SIZE-1:0]                order_broken;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      for (int q = 0; q < LIST_SIZE; q++) begin
        same_slot[p][q] = (p != q) && i_live[p] && i_live[q] && i_alloc_slot[p] == i_alloc_slot[q];
      end
      moved_to_used[p] = mover[p] && old_count[i_alloc_slot[p]] != '0;
      keeper_moved[p]  = i_live[p] && !mover[p] && i_alloc_slot[p] != old_map[p];
      order_broken[p]  = mover[p] && i_alloc_slot[p] != expect_map[p];
    end
  end

  // Live references of every stage
  logic [NUM_STAGES-1:0][LIST_SIZE-1:0] dangling;
  logic [NUM_STAGES-1:0]                miscounted;

  always_comb begin
    for (int t = 0; t < NUM_STAGES; t++) begin
      miscounted[t] = i_count[t] != refs[t];
      for (int p = 0; p < LIST_SIZE; p++) begin
        dangling[t][p] = i_live[p] && i_count[t][i_ptr[t][p]] == '0;
      end
    end
  end

`ifdef FORMAL
  // ONE-EXPRESSION FORM
  // The formal front end takes a single boolean per clocked assertion, so
  // each implication is written as its disjunction here.
`ifdef FTH_PTR_OWNER
  a_alloc_from_free :
  assert property (@(posedge i_clk) !i_rst_n || !i_alloc || moved_to_used == '0);
  a_alloc_keeper :
  assert property (@(posedge i_clk) !i_rst_n || !i_alloc || keeper_moved == '0);
  a_alloc_distinct :
  assert property (@(posedge i_clk) !i_rst_n || !i_alloc || same_slot == '0);
  a_write_owned :
  assert property (@(posedge i_clk)
      !i_rst_n || !i_wr_check || (wr_stage_ok &&
      (i_wr_slots & ~wr_owned) == '0));
`endif
`ifdef FTH_PTR_FREE
  a_free_suffices :
  assert property (@(posedge i_clk) !i_rst_n || !i_alloc || zero_total >= mover_total);
  a_alloc_ascending :
  assert property (@(posedge i_clk) !i_rst_n || !i_alloc || order_broken == '0);
`endif
`ifdef FTH_PTR_READ
  a_read_referenced :
  assert property (@(posedge i_clk)
      !i_rst_n || !i_rd_check || (rd_stage_ok && (i_rd_slots & rd_zero) == '0));
  a_live_referenced :
  assert property (@(posedge i_clk) !i_rst_n || dangling == '0);
`endif
`ifdef FTH_PTR_COUNT
  a_count_exact :
  assert property (@(posedge i_clk) !i_rst_n || miscounted == '0);
`endif

`ifdef FTH_PTR_COVER
  logic [NUM_STAGES-1:0][LIST_SIZE-1:0] held_r;
  logic [NUM_STAGES-1:0][LIST_SIZE-1:0] returned_r;  // released since reset
  logic [NUM_STAGES-1:0][LIST_SIZE-1:0] released;
  logic                                 reused;

  always_comb begin
    for (int t = 0; t < NUM_STAGES; t++) begin
      for (int s = 0; s < LIST_SIZE; s++) released[t][s] = held_r[t][s] && i_count[t][s] == '0;
    end
    reused = 1'b0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (stage_ok && mover[p] && returned_r[i_alloc_stage][i_alloc_slot[p]]) reused = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_STAGES; t++) begin
      for (int s = 0; s < LIST_SIZE; s++) begin
        held_r[t][s] <= i_rst_n && i_count[t][s] != '0;
        returned_r[t][s] <= i_rst_n && (returned_r[t][s] || released[t][s]);
      end
    end
  end

  c_all_share :
  cover property (@(posedge i_clk) i_rst_n && i_alloc && mover_total == CNT_W'(LIST_SIZE - 1));
  c_pairs_share :
  cover property (@(posedge i_clk) i_rst_n && i_alloc && paired);
  c_release :
  cover property (@(posedge i_clk) i_rst_n && released != '0);
  c_reuse :
  cover property (@(posedge i_clk) i_rst_n && i_alloc && reused);
  c_alloc_under_write :
  cover property (@(posedge i_clk)
      i_rst_n && i_alloc && i_wr_check && i_alloc_stage == i_wr_stage && mover_total == '0);
`endif

`else
  // CONCURRENT FORM
  a_alloc_from_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> moved_to_used == '0)
  else $error("fth_pe_ptr_check: stage %0d movers %b took used slots", i_alloc_stage, mover);

  a_alloc_keeper :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> keeper_moved == '0)
  else $error("fth_pe_ptr_check: stage %0d keepers moved %b", i_alloc_stage, keeper_moved);

  a_alloc_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> same_slot == '0)
  else $error("fth_pe_ptr_check: stage %0d slots %h shared", i_alloc_stage, i_alloc_slot);

  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_check |-> wr_stage_ok && (i_wr_slots & ~wr_owned) == '0)
  else
    $error(
        "fth_pe_ptr_check: stage %0d slots %b written with shared counts", i_wr_stage, i_wr_slots
    );

  a_free_suffices :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> zero_total >= mover_total)
  else
    $error(
        "fth_pe_ptr_check: stage %0d has %0d free slots for %0d movers",
        i_alloc_stage,
        zero_total,
        mover_total
    );

  a_alloc_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> order_broken == '0)
  else
    $error(
        "fth_pe_ptr_check: stage %0d slots %h, expected %h", i_alloc_stage, i_alloc_slot, expect_map
    );

  a_read_referenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_check |-> rd_stage_ok && (i_rd_slots & rd_zero) == '0)
  else
    $error(
        "fth_pe_ptr_check: stage %0d slots %b read after release", i_rd_stage, i_rd_slots & rd_zero
    );

  a_live_referenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dangling == '0)
  else $error("fth_pe_ptr_check: live pointers to released slots %h", dangling);

  a_count_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miscounted == '0)
  else $error("fth_pe_ptr_check: counts %h, references %h", i_count, refs);
`endif

endmodule

// Lazy-copy pointer table, slot reference counts and free list of one frame.
module fth_pe_ptr
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_init,

    // Destination slots of an F or G, taken at its first beat
    input  logic                    i_alloc,
    input  logic      [STAGE_W-1:0] i_alloc_stage,
    output path_map_t               o_alloc_slot,

    // Survivors take the pointers of their node-start paths
    input logic                      i_remap,
    input path_map_t                 i_remap_anc,
    input logic      [LIST_SIZE-1:0] i_remap_live,

    output path_map_t [NUM_STAGES-1:0] o_ptr,
    output logic      [ LIST_SIZE-1:0] o_live,

    // Slots read and written by beats, for the safety checks
    input logic                 i_rd_check,
    input logic [  STAGE_W-1:0] i_rd_stage,
    input logic [LIST_SIZE-1:0] i_rd_slots,
    input logic                 i_wr_check,
    input logic [  STAGE_W-1:0] i_wr_stage,
    input logic [LIST_SIZE-1:0] i_wr_slots
);

  typedef logic [LIST_SIZE-1:0][CNT_W-1:0] count_row_t;

  path_map_t  [NUM_STAGES-1:0] ptr_r;
  count_row_t [NUM_STAGES-1:0] count_r;
  logic       [ LIST_SIZE-1:0] live_r;

  // References to each slot by the live paths
  function automatic count_row_t count_refs(input path_map_t map, input logic [LIST_SIZE-1:0] live);
    count_row_t counts;
    counts = '0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (live[p]) counts[map[p]] = counts[map[p]] + CNT_W'(1);
    end
    return counts;
  endfunction

  // ALLOCATION
  // A path that shares its slot with a lower live path takes a free slot.
  // Free slots are handed out in ascending order to those paths in ascending
  // order, and there are always enough because k sharers leave k - 1 free.
  // Every stage forms its allocation from its own registered row, so the
  // instruction's stage only picks the row to write and stays off this logic.
  path_map_t  [NUM_STAGES-1:0] alloc_row;
  count_row_t [NUM_STAGES-1:0] alloc_count;
  logic                        stage_ok;
  path_map_t                   alloc_new;

  for (genvar t = 0; t < NUM_STAGES; t++) begin : g_alloc
    logic [LIST_SIZE-1:0] free;
    logic [LIST_SIZE-1:0] keep;
    logic [LIST_SIZE-1:0] take;

    always_comb begin
      for (int s = 0; s < LIST_SIZE; s++) free[s] = (count_r[t][s] == '0);
    end

    always_comb begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        keep[p] = live_r[p];
        for (int q = 0; q < p; q++) begin
          if (live_r[q] && ptr_r[t][q] == ptr_r[t][p]) keep[p] = 1'b0;
        end
        take[p] = live_r[p] & ~keep[p];
      end
    end

    always_comb begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        int unsigned rank;
        int unsigned seen;
        rank = 0;
        for (int q = 0; q < p; q++) rank += 32'(take[q]);
        alloc_row[t][p] = ptr_r[t][p];
        seen = 0;
        if (take[p]) begin
          for (int s = 0; s < LIST_SIZE; s++) begin
            if (free[s]) begin
              if (seen == rank) alloc_row[t][p] = PATH_W'(s);
              seen++;
            end
          end
        end
      end
    end

    assign alloc_count[t] = count_refs(alloc_row[t], live_r);
  end

  assign stage_ok = i_alloc_stage < STAGE_W'(NUM_STAGES);
  assign alloc_new = stage_ok ? alloc_row[i_alloc_stage] : '0;
  assign o_alloc_slot = alloc_new;

  // REMAP
  path_map_t [NUM_STAGES-1:0] remap_ptr;

  always_comb begin
    for (int t = 0; t < NUM_STAGES; t++) begin
      for (int r = 0; r < LIST_SIZE; r++) begin
        remap_ptr[t][r] = i_remap_live[r] ? ptr_r[t][i_remap_anc[r]] : '0;
      end
    end
  end

  // TABLE AND COUNTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      ptr_r  <= '0;
      live_r <= LIST_SIZE'(1);
      for (int t = 0; t < NUM_STAGES; t++) begin
        count_r[t]    <= '0;
        count_r[t][0] <= CNT_W'(1);
      end
    end else if (i_remap) begin
      ptr_r  <= remap_ptr;
      live_r <= i_remap_live;
      for (int t = 0; t < NUM_STAGES; t++) count_r[t] <= count_refs(remap_ptr[t], i_remap_live);
    end else if (i_alloc) begin
      for (int t = 0; t < NUM_STAGES; t++) begin
        if (i_alloc_stage == STAGE_W'(t)) begin
          ptr_r[t]   <= alloc_row[t];
          count_r[t] <= alloc_count[t];
        end
      end
    end
  end

  assign o_ptr  = ptr_r;
  assign o_live = live_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  path_map_t alloc_old;

  assign alloc_old = ptr_r[i_alloc_stage];

  for (genvar t = 0; t < NUM_STAGES; t++) begin : g_check
    count_row_t refs;

    assign refs = count_refs(ptr_r[t], live_r);

    a_count_matches_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[t] == refs)
    else $error("fth_pe_ptr: stage %0d counts %h, table references %h", t, count_r[t], refs);
  end

  for (genvar s = 0; s < LIST_SIZE; s++) begin : g_slot
    a_no_read_after_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_check && i_rd_slots[s] |-> count_r[i_rd_stage][s] != '0)
    else $error("fth_pe_ptr: slot %0d of stage %0d read with no reference", s, i_rd_stage);

    a_write_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_check && i_wr_slots[s] |-> count_r[i_wr_stage][s] == CNT_W'(1))
    else
      $error(
          "fth_pe_ptr: slot %0d of stage %0d written with %0d references",
          s,
          i_wr_stage,
          count_r[i_wr_stage][s]
      );
  end

  for (genvar t = 0; t < NUM_STAGES; t++) begin : g_ref
    for (genvar p = 0; p < LIST_SIZE; p++) begin : g_path
      a_reference_counted :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          live_r[p] |-> count_r[t][ptr_r[t][p]] != '0);
    end
  end

  for (genvar p = 0; p < LIST_SIZE; p++) begin : g_path
    a_alloc_from_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc && live_r[p] && alloc_new[p] != alloc_old[p] |->
        count_r[i_alloc_stage][alloc_new[p]] == '0);

    for (genvar q = 0; q < p; q++) begin : g_pair
      a_no_double_allocation :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_alloc && live_r[p] && live_r[q] |-> alloc_new[p] != alloc_new[q]);
    end
  end

  a_live_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r[0] && ((live_r + LIST_SIZE'(1)) & live_r) == '0);

  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc && i_remap));

  a_alloc_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> i_alloc_stage < STAGE_W'(NUM_STAGES));
`endif

endmodule

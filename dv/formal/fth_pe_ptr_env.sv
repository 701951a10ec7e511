module fth_pe_ptr_env
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_init,
    input logic                      i_issue,      // an F, G or GC beat is granted
    input logic      [  STAGE_W-1:0] i_stage,      // its source stage
    input logic                      i_remap,
    input path_map_t                 i_remap_anc,
    input logic      [LIST_SIZE-1:0] i_remap_live
);

  path_map_t [NUM_STAGES-1:0] ptr;
  logic      [ LIST_SIZE-1:0] live;
  path_map_t                  alloc_slot;

  // Slots of the live paths, as the beat pipeline forms its masks.
  function automatic logic [LIST_SIZE-1:0] slot_mask(input path_map_t map,
                                                     input logic [LIST_SIZE-1:0] mask_live);
    logic [LIST_SIZE-1:0] mask;
    mask = '0;
    for (int p = 0; p < LIST_SIZE; p++) if (mask_live[p]) mask[map[p]] = 1'b1;
    return mask;
  endfunction

  // ISSUE CYCLE
  logic [STAGE_W-1:0] child;
  logic               rd_check;
  logic [STAGE_W-1:0] rd_stage;

  assign child    = i_stage - 1'b1;
  assign rd_check = i_issue && i_stage < STAGE_W'(NUM_STAGES);
  assign rd_stage = rd_check ? i_stage : '0;

  // PE CYCLE
  // At N = 16 every op is one beat with a flop source, so the child slots are
  // written exactly one cycle after the grant.
  logic                      wr_valid_r;
  logic      [  STAGE_W-1:0] wr_stage_r;
  path_map_t                 wr_map_r;
  logic      [LIST_SIZE-1:0] wr_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_stage_r <= '0;
      wr_map_r   <= '0;
      wr_live_r  <= '0;
    end else begin
      wr_valid_r <= i_issue;
      if (i_issue) begin
        wr_stage_r <= child;
        wr_map_r   <= alloc_slot;
        wr_live_r  <= live;
      end
    end
  end

  fth_pe_ptr u_ptr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_init),
      .i_alloc      (i_issue),
      .i_alloc_stage(child),
      .o_alloc_slot (alloc_slot),
      .i_remap      (i_remap),
      .i_remap_anc  (i_remap_anc),
      .i_remap_live (i_remap_live),
      .o_ptr        (ptr),
      .o_live       (live),
      .i_rd_check   (rd_check),
      .i_rd_stage   (rd_stage),
      .i_rd_slots   (slot_mask(ptr[rd_stage], live)),
      .i_wr_check   (wr_valid_r),
      .i_wr_stage   (wr_stage_r),
      .i_wr_slots   (slot_mask(wr_map_r, wr_live_r))
  );

  // INPUT RULES
  logic stage_legal;
  logic live_legal;
  logic anc_legal;
  logic one_event;

  assign stage_legal = i_stage >= STAGE_W'(1) && i_stage <= STAGE_W'(NUM_STAGES);
  assign live_legal  = i_remap_live[0] && ((i_remap_live + LIST_SIZE'(1)) & i_remap_live) == '0;
  assign one_event   = !(i_issue && i_remap) && !(i_init && (i_issue || i_remap));

  always_comb begin
    anc_legal = 1'b1;
    for (int r = 0; r < LIST_SIZE; r++) begin
      if (i_remap_live[r] && !live[i_remap_anc[r]]) anc_legal = 1'b0;
    end
  end

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb if (first_r) assume (!i_rst_n);

  m_stage :
  assume property (@(posedge i_clk) !i_issue || stage_legal);
  m_one_event :
  assume property (@(posedge i_clk) one_event);
  m_live_prefix :
  assume property (@(posedge i_clk) !i_remap || live_legal);
  m_anc_live :
  assume property (@(posedge i_clk) !i_remap || anc_legal);
  m_write_before_leaf_end :
  assume property (@(posedge i_clk) !wr_valid_r || !(i_remap || i_init));
`else
  m_stage :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> stage_legal);
  m_one_event :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) one_event);
  m_live_prefix :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_remap |-> live_legal);
  m_anc_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_remap |-> anc_legal);
  m_write_before_leaf_end :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> !(i_remap || i_init));
`endif

endmodule

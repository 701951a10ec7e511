module fth_pe_beat_check
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_grant,
    input beat_t                      i_beat,
    input path_map_t [NUM_STAGES-1:0] i_ptr,
    input logic      [ LIST_SIZE-1:0] i_live,
    input logic                       i_pe_valid,
    input logic      [   STAGE_W-1:0] i_pe_stage
);

  // ISSUE CYCLE
  logic                 flop_read;
  logic [LIST_SIZE-1:0] read_stray;  // live path reading another path's slot

  assign flop_read = i_grant && i_beat.src == MEM_FLOP && i_beat.stage < STAGE_W'(NUM_STAGES);

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      read_stray[p] = i_live[p] && i_beat.rslot[p] != i_ptr[i_beat.stage][p];
    end
  end

  // PE CYCLE
  // At the proof size every beat reaches its PE cycle one cycle after the
  // grant, so the granted beat is kept here for one cycle.
  logic                      held_r;
  logic      [  STAGE_W-1:0] held_stage_r;
  logic                      held_flop_r;  // destination on flops
  logic      [LIST_SIZE-1:0] held_live_r;
  path_map_t                 held_wslot_r;
  logic      [  STAGE_W-1:0] child;
  logic                      flop_write;
  logic      [LIST_SIZE-1:0] write_stray;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= 1'b0;
      held_stage_r <= '0;
      held_flop_r  <= 1'b0;
      held_live_r  <= '0;
      held_wslot_r <= '0;
    end else begin
      held_r <= i_grant;
      if (i_grant) begin
        held_stage_r <= i_beat.stage;
        held_flop_r  <= i_beat.dst == MEM_FLOP;
        held_live_r  <= i_beat.live;
        held_wslot_r <= i_beat.wslot;
      end
    end
  end

  assign child = i_pe_stage - 1'b1;
  assign flop_write = i_pe_valid && held_r && held_flop_r && child < STAGE_W'(NUM_STAGES);

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      write_stray[p] = held_live_r[p] && held_wslot_r[p] != i_ptr[child][p];
    end
  end

  // Only the slots, stages and memories of a beat matter here.
  logic unused_fields;
  assign unused_fields = ^{i_beat.frame, i_beat.op, i_beat.chunk, i_beat.first, i_beat.last,
                           i_beat.pair_hi, i_beat.feed};

`ifdef FORMAL
`ifdef FTH_PTR_READ
  a_read_own_slot :
  assert property (@(posedge i_clk)
      !i_rst_n || !flop_read || (read_stray == '0 && i_beat.live == i_live));
`endif
`ifdef FTH_PTR_OWNER
  a_write_own_slot :
  assert property (@(posedge i_clk)
      !i_rst_n || !i_pe_valid || (held_r && i_pe_stage == held_stage_r &&
      (!flop_write || write_stray == '0)));
`endif
`else
  a_read_own_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flop_read |-> read_stray == '0 && i_beat.live == i_live)
  else
    $error(
        "fth_pe_beat_check: stage %0d paths %b read a slot they do not point to",
        i_beat.stage,
        read_stray
    );

  a_write_own_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pe_valid |-> held_r && i_pe_stage == held_stage_r &&
      (!flop_write || write_stray == '0))
  else
    $error(
        "fth_pe_beat_check: stage %0d paths %b wrote a slot they do not point to",
        child,
        write_stray
    );
`endif

endmodule

// Dispatch: lowest ready hypothesis of the older batch first, idle engines first.
module fth_srch_disp
  import fth_pkg::*;
  import fth_llr_pkg::*;
  import fth_srch_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] i_ready,
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] i_pend,
    input logic [NUM_SLOTS-1:0]               i_stop,
    input logic [   SLOT_W-1:0]               i_older,

    // Lookups of the hypothesis in the second stage
    output logic          [    HYP_W-1:0]                                 o_look_hyp,
    input  fth_hyp_info_t [NUM_SLOTS-1:0]                                 i_look,
    input  fth_batch_t    [NUM_SLOTS-1:0]                                 i_batch,
    input  logic          [NUM_SLOTS-1:0][NUM_PROGS-1:0][PROG_SLOT_W-1:0] i_frz_slot,
    input  logic          [   NUM_AL-1:0][     PM_W-1:0]                  i_threshold,

    // Engines
    input  logic          [NUM_ENGINES-1:0]                 i_engine_en,
    input  logic          [NUM_ENGINES-1:0]                 i_engine_quar,
    input  logic          [NUM_ENGINES-1:0][NUM_FRAMES-1:0] i_frame_busy,
    input  logic          [NUM_ENGINES-1:0]                 i_disp_ready,
    output logic          [NUM_ENGINES-1:0]                 o_disp_valid,
    output fth_dispatch_t                                   o_disp,

    output logic                o_take_valid,
    output logic [  SLOT_W-1:0] o_take_slot,
    output logic [   HYP_W-1:0] o_take_hyp,
    output logic [ENGINE_W-1:0] o_take_engine
);

  // Stage 1 holds the pick, stage 2 the looked-up dispatch.
  logic                                          pick_valid_r;
  logic          [     SLOT_W-1:0]               pick_slot_r;
  logic          [      HYP_W-1:0]               pick_hyp_r;
  logic                                          disp_valid_r;
  fth_dispatch_t                                 disp_r;

  logic          [  NUM_SLOTS-1:0][MAX_HYPS-1:0] avail;
  logic                                          pick_any;
  logic          [     SLOT_W-1:0]               pick_slot;
  logic          [      HYP_W-1:0]               pick_hyp;
  logic                                          live;
  logic                                          leave;
  logic                                          move;
  logic          [NUM_ENGINES-1:0]               usable;
  logic          [NUM_ENGINES-1:0]               idle;
  logic                                          engine_any;
  logic          [   ENGINE_W-1:0]               engine;
  fth_hyp_info_t                                 info;
  fth_batch_t                                    batch;
  fth_dispatch_t                                 disp_nxt;
  logic                                          unused_batch;
  logic          [            3:0]               capacity;

  // PICK
  // The pick is refreshed every cycle, so a better hypothesis that turns
  // ready replaces it. Hypotheses in the second stage, and the pick itself
  // when it moves on, are masked because their slot still shows them
  // pending until an engine takes them.
  always_comb begin
    logic [SLOT_W-1:0] slot;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      avail[s] = i_ready[s];
      if (move && pick_slot_r == SLOT_W'(s)) avail[s][pick_hyp_r] = 1'b0;
      if (disp_valid_r && disp_r.slot == SLOT_W'(s)) avail[s][disp_r.hyp] = 1'b0;
    end
    slot      = (|avail[i_older]) ? i_older : ~i_older;
    pick_any  = |avail[slot];
    pick_slot = slot;
    pick_hyp  = '0;
    for (int h = MAX_HYPS - 1; h >= 0; h--) begin
      if (avail[slot][h]) pick_hyp = HYP_W'(h);
    end
  end

  // ENGINE CHOICE
  always_comb begin
    usable     = i_engine_en & ~i_engine_quar & i_disp_ready;
    engine_any = |usable;
    engine     = '0;
    for (int e = 0; e < NUM_ENGINES; e++) idle[e] = usable[e] & ~(|i_frame_busy[e]);
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (idle[e] || (usable[e] && idle == '0)) engine = ENGINE_W'(e);
    end
  end

  // Free frames of the usable engines. A pick moves on only when a frame
  // will be free for it in the next cycle, so it never waits in the second
  // stage while a better hypothesis turns ready.
  always_comb begin
    capacity = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_engine_en[e] && !i_engine_quar[e]) begin
        capacity = capacity + 4'(!i_frame_busy[e][0]) + 4'(!i_frame_busy[e][1]);
      end
    end
  end

  // A dispatch leaves when an engine takes it, or is dropped once its
  // hypothesis was skipped, failed or aborted.
  assign live  = disp_valid_r & i_pend[disp_r.slot][disp_r.hyp] & ~i_stop[disp_r.slot];
  assign leave = disp_valid_r & (~live | engine_any);
  assign move  = pick_valid_r & (~disp_valid_r | leave) & (capacity > 4'(live & engine_any));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      disp_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= pick_any;
      if (move) disp_valid_r <= 1'b1;
      else if (leave) disp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_slot_r <= pick_slot;
    pick_hyp_r  <= pick_hyp;
    if (move) disp_r <= disp_nxt;
  end

  // LOOKUP
  assign unused_batch = ^{batch.ring_idx, batch.seq, batch.cand_et, batch.deadline,
                         batch.cand_count, batch.hyp_count, batch.result_addr};
  assign o_look_hyp = pick_hyp_r;
  assign info = i_look[pick_slot_r];
  assign batch = i_batch[pick_slot_r];

  always_comb begin
    disp_nxt           = '0;
    disp_nxt.slot      = pick_slot_r;
    disp_nxt.hyp       = pick_hyp_r;
    disp_nxt.bank      = BANK_W'(pick_slot_r);
    disp_nxt.cand      = info.cand;
    disp_nxt.al        = fth_al_e'(info.al);
    disp_nxt.n_log     = al_n_log(info.al);
    disp_nxt.e         = al_e(info.al);
    disp_nxt.a         = batch.a[info.size];
    disp_nxt.k         = dci_k(batch.a[info.size]);
    disp_nxt.mode      = rm_mode(info.al, disp_nxt.k);
    disp_nxt.prog      = i_frz_slot[pick_slot_r][info.prog];
    disp_nxt.rnti_en   = batch.rnti_mask[info.size];
    disp_nxt.rnti      = batch.rnti;
    disp_nxt.threshold = i_threshold[info.al];
  end

  // OUTPUT
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_valid
    assign o_disp_valid[e] = i_rst_n & live & engine_any & (engine == ENGINE_W'(e));
  end

  assign o_disp        = disp_r;
  assign o_take_valid  = live & engine_any;
  assign o_take_slot   = disp_r.slot;
  assign o_take_hyp    = disp_r.hyp;
  assign o_take_engine = engine;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_taken_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |o_disp_valid |-> |(o_disp_valid & i_disp_ready));

  a_one_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_disp_valid));

  a_usable_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |o_disp_valid |-> |(o_disp_valid & i_engine_en & ~i_engine_quar));

  a_idle_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |(o_disp_valid & ~idle) |-> idle == '0)
  else $error("fth_srch_disp: busy engine chosen while one is idle");

  a_stages_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r && disp_valid_r |-> pick_slot_r != disp_r.slot || pick_hyp_r != disp_r.hyp);
`endif

endmodule

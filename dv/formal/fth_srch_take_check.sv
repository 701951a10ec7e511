module fth_srch_take_check
  import fth_pkg::*;
  import fth_srch_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot state
    input logic [NUM_SLOTS-1:0]                           i_alloc,
    input logic [NUM_SLOTS-1:0]                           i_free,      // SL_FREE
    input logic [NUM_SLOTS-1:0]                           i_unbound,   // SL_EXPAND or SL_BIND
    input logic [NUM_SLOTS-1:0]                           i_stop,
    input logic [NUM_SLOTS-1:0]                           i_ended,
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0]             i_pend,
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0]             i_llr_ok,
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0]             i_sibling,   // sibling_found_r
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0]             i_take,
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0][CAND_W-1:0] i_cand,
    input logic [NUM_SLOTS-1:0]                           i_ev_valid,
    input logic [NUM_SLOTS-1:0][  CAND_W-1:0]             i_ev_cand,

    // Record unit to the slots
    input logic              i_requeue_valid,
    input logic [SLOT_W-1:0] i_requeue_slot,
    input logic [ HYP_W-1:0] i_requeue_hyp,
    input logic              i_resolve_valid,
    input logic [SLOT_W-1:0] i_resolve_slot,
    input logic [ HYP_W-1:0] i_resolve_hyp,

    // Dispatch stages
    input logic              i_pick_valid,
    input logic [SLOT_W-1:0] i_pick_slot,
    input logic [ HYP_W-1:0] i_pick_hyp,
    input logic              i_disp_valid,
    input logic [SLOT_W-1:0] i_disp_slot,
    input logic [ HYP_W-1:0] i_disp_hyp,

    // fth_llr stand-in
    input logic [NUM_BANKS-1:0]                i_bank_bound,
    input logic [NUM_BANKS-1:0]                i_bank_ended,
    input logic [NUM_BANKS-1:0][MAX_CANDS-1:0] i_bank_seen
);

  localparam int unsigned HYP_SEL_W = $clog2(MAX_HYPS);
  localparam int unsigned CAND_SEL_W = $clog2(MAX_CANDS);

  // RUNNING HYPOTHESES
  // Taken by an engine, and neither requeued nor resolved since.
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] running_r;
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] requeue_mask;
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] resolve_mask;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_mask
    for (genvar h = 0; h < MAX_HYPS; h++) begin : g_hyp
      assign requeue_mask[s][h] = i_requeue_valid && i_requeue_slot == SLOT_W'(s) &&
          i_requeue_hyp == HYP_W'(h);
      assign resolve_mask[s][h] = i_resolve_valid && i_resolve_slot == SLOT_W'(s) &&
          i_resolve_hyp == HYP_W'(h);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!i_rst_n || i_alloc[s]) running_r[s] <= '0;
      else running_r[s] <= (running_r[s] | i_take[s]) & ~requeue_mask[s] & ~resolve_mask[s];
    end
  end

  function automatic logic hyp_bit(input logic [MAX_HYPS-1:0] mask, input logic [HYP_W-1:0] hyp);
    return (32'(hyp) < MAX_HYPS) && mask[hyp[HYP_SEL_W-1:0]];
  endfunction

  function automatic logic cand_seen(input logic [MAX_CANDS-1:0] seen,
                                     input logic [CAND_W-1:0] cand);
    return (32'(cand) < MAX_CANDS) && seen[cand[CAND_SEL_W-1:0]];
  endfunction

  // INVARIANTS
  // Slot s always binds bank s, so both share an index.
  logic requeue_ok;
  logic stages_differ;
  logic [NUM_SLOTS-1:0] pick_ok;
  logic [NUM_SLOTS-1:0] disp_ok;
  logic [NUM_SLOTS-1:0] pend_idle;
  logic [NUM_SLOTS-1:0] unbound_idle;
  logic [NUM_SLOTS-1:0] bank_ok;
  logic [NUM_SLOTS-1:0] event_seen;
  logic [NUM_SLOTS-1:0] ok_seen;
  logic [NUM_SLOTS-1:0] ok_once;

  assign requeue_ok = !i_requeue_valid || hyp_bit(running_r[i_requeue_slot], i_requeue_hyp);
  assign stages_differ = !(i_pick_valid && i_disp_valid) || i_pick_slot != i_disp_slot ||
      i_pick_hyp != i_disp_hyp;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic                 pick_here;
    logic                 disp_here;
    logic [HYP_SEL_W-1:0] pick;
    logic [HYP_SEL_W-1:0] disp;

    assign pick_here = i_pick_valid && i_pick_slot == SLOT_W'(s);
    assign disp_here = i_disp_valid && i_disp_slot == SLOT_W'(s);
    assign pick = i_pick_hyp[HYP_SEL_W-1:0];
    assign disp = i_disp_hyp[HYP_SEL_W-1:0];

    // A picked hypothesis had its CAND_OK, runs in no engine, and pends no
    // longer once a sibling has detected.
    assign pick_ok[s] = !pick_here || (32'(i_pick_hyp) < MAX_HYPS && !i_free[s] &&
        i_llr_ok[s][pick] && !running_r[s][pick] && !(i_sibling[s][pick] && i_pend[s][pick]));

    // A dispatch that can still be taken had its CAND_OK and no sibling
    // detection.
    assign disp_ok[s] = !disp_here || (32'(i_disp_hyp) < MAX_HYPS && !running_r[s][disp] &&
        (!i_pend[s][disp] || i_stop[s] || (i_llr_ok[s][disp] && !i_sibling[s][disp])));

    assign pend_idle[s] = (i_pend[s] & running_r[s]) == '0;

    // Before the bank is bound no engine, event or CAND_OK is seen.
    assign unbound_idle[s] = !(i_free[s] || i_unbound[s]) ||
        (!i_bank_bound[s] && !i_ev_valid[s] &&
         (!i_unbound[s] || (running_r[s] == '0 && i_llr_ok[s] == '0 && !i_ended[s])));
    assign bank_ok[s] = i_free[s] || i_unbound[s] ||
        (i_bank_bound[s] && (!i_ended[s] || i_bank_ended[s]));

    // An event and a CAND_OK are already marked seen at the stand-in, so
    // their candidate gets no second event.
    assign event_seen[s] = i_free[s] || i_unbound[s] || !i_ev_valid[s] || cand_seen(
        i_bank_seen[s], i_ev_cand[s]
    );

    always_comb begin
      ok_seen[s] = 1'b1;
      ok_once[s] = 1'b1;
      for (int h = 0; h < MAX_HYPS; h++) begin
        if (i_llr_ok[s][h] && !i_free[s] && !i_unbound[s] && !cand_seen(
                i_bank_seen[s], i_cand[s][h]
            ))
          ok_seen[s] = 1'b0;
        if (i_llr_ok[s][h] && i_ev_valid[s] && i_ev_cand[s] == i_cand[s][h]) ok_once[s] = 1'b0;
      end
    end
  end

`ifdef FORMAL
`ifdef FTH_SRCH_TAKE
  // ONE-EXPRESSION FORM
  // The record unit's outputs are cut in the take task, and this is its one
  // rule that the invariants need (a_requeue_running of fth_srch_slot).
  m_requeue_running :
  assume property (@(posedge i_clk) !i_rst_n || requeue_ok);

  a_stages_differ :
  assert property (@(posedge i_clk) !i_rst_n || stages_differ);
  a_pick_ok :
  assert property (@(posedge i_clk) !i_rst_n || &pick_ok);
  a_disp_ok :
  assert property (@(posedge i_clk) !i_rst_n || &disp_ok);
  a_pend_idle :
  assert property (@(posedge i_clk) !i_rst_n || &pend_idle);
  a_unbound_idle :
  assert property (@(posedge i_clk) !i_rst_n || &unbound_idle);
  a_bank_ok :
  assert property (@(posedge i_clk) !i_rst_n || &bank_ok);
  a_event_seen :
  assert property (@(posedge i_clk) !i_rst_n || &event_seen);
  a_ok_seen :
  assert property (@(posedge i_clk) !i_rst_n || &ok_seen);
  a_ok_once :
  assert property (@(posedge i_clk) !i_rst_n || &ok_once);
`endif
`ifdef FTH_SRCH_TAKE_COVER
  c_take :
  cover property (@(posedge i_clk) i_rst_n && |i_take);
  c_requeue :
  cover property (@(posedge i_clk) i_rst_n && i_requeue_valid);
`endif
`else
  // CONCURRENT FORM
  a_requeue_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_requeue_valid |-> requeue_ok)
  else
    $error("fth_srch_take_check: requeue of hypothesis %0d, which is not running", i_requeue_hyp);

  a_stages_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> stages_differ);

  a_pick_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> &pick_ok)
  else $error("fth_srch_take_check: pick of hypothesis %0d of slot %0d", i_pick_hyp, i_pick_slot);

  a_disp_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid |-> &disp_ok)
  else
    $error("fth_srch_take_check: dispatch of hypothesis %0d of slot %0d", i_disp_hyp, i_disp_slot);

  a_pend_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &pend_idle);

  a_unbound_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &unbound_idle);

  a_bank_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &bank_ok);

  a_event_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_ev_valid |-> &event_seen);

  a_ok_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &ok_seen);

  a_ok_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_ev_valid |-> &ok_once)
  else $error("fth_srch_take_check: second event for a candidate with CAND_OK");
`endif

endmodule

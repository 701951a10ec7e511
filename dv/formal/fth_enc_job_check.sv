module fth_enc_job_check
  import fth_pkg::*;
  import fth_if_pkg::*;
#(
    parameter  int unsigned ENC_JOBS  = 4,
    localparam int unsigned ENC_PTR_W = $clog2(ENC_JOBS) + 1,
    localparam int unsigned ENC_IDX_W = ENC_PTR_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // jobs and payload beats taken
    input logic         i_take_job,
    input fth_enc_job_t i_ejob,
    input logic         i_take_beat,
    input logic         i_beat_mem_err,

    // job table
    input logic [ENC_PTR_W-1:0]                 i_head,
    input logic [ENC_PTR_W-1:0]                 i_tail,
    input logic [ ENC_JOBS-1:0][RING_IDX_W-1:0] i_ring,
    input logic [ ENC_JOBS-1:0][  CB_TAG_W-1:0] i_tag,
    input logic [ ENC_JOBS-1:0][   ENC_E_W-1:0] i_e,
    input logic [ ENC_JOBS-1:0]                 i_axi,
    input logic [ ENC_JOBS-1:0]                 i_illegal,
    input logic [ ENC_JOBS-1:0]                 i_mem,
    input logic [ ENC_JOBS-1:0]                 i_aborted,
    input logic [ ENC_JOBS-1:0]                 i_pay_done,

    // payload intake
    input logic [RD_BEAT_W-1:0] i_intake_beats,  // payload beats still due
    input logic [ENC_IDX_W-1:0] i_intake_job,
    input logic                 i_intake_store,
    input logic                 i_crc_busy,
    input logic [          1:0] i_crc_lasts,     // last beats in the CRC stages
    input logic                 i_crc_ordered,   // nothing behind a last beat

    // headers, taken whenever offered
    input logic           i_frame_valid,
    input fth_enc_frame_t i_frame
);

  localparam int unsigned SEQ_W = RING_IDX_W;
  localparam int unsigned SHADOW = 8;  // more than the jobs the table holds
  localparam int unsigned SHADOW_W = $clog2(SHADOW);

  // LEGAL SET
  // Written from the legal-set table of the standard, apart from fth_enc.
  function automatic logic uci_legal(input logic [ENC_A_W-1:0] a, input logic [ENC_E_W-1:0] e);
    logic [ENC_E_W-1:0] k;
    logic [ENC_E_W-1:0] n_pc;
    k = ENC_E_W'(a) + ((a >= ENC_A_W'(20)) ? ENC_E_W'(11) : ENC_E_W'(6));
    n_pc = (k >= ENC_E_W'(18) && k <= ENC_E_W'(25)) ? ENC_E_W'(3) : '0;
    return a >= ENC_A_W'(12) && a <= ENC_A_W'(1012) && e >= k + n_pc &&
        e <= ENC_E_W'(ENC_E_MAX) && !(a >= ENC_A_W'(360) && e >= ENC_E_W'(1088));
  endfunction

  // JOB COUNTS
  logic [SEQ_W-1:0] accepted_r;
  logic [SEQ_W-1:0] headers_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      headers_r  <= '0;
    end else begin
      accepted_r <= accepted_r + SEQ_W'(i_take_job);
      headers_r  <= headers_r + SEQ_W'(i_frame_valid);
    end
  end

  // SHADOW OF EACH JOB
  // Jobs are named by their ring index, which the fetcher hands out in
  // sequence. The table holds at most four jobs, so the low three bits tell
  // every held job apart.
  logic [SHADOW-1:0][CB_TAG_W-1:0] tag_r;
  logic [SHADOW-1:0]               axi_r;
  logic [SHADOW-1:0]               illegal_r;
  logic [SHADOW-1:0]               mem_r;
  logic [SHADOW-1:0]               abort_r;
  logic [ SEQ_W-1:0]               intake;
  logic [ SEQ_W-1:0]               held;

  assign intake = accepted_r - SEQ_W'(1);
  assign held   = accepted_r - headers_r;

  // An abort catches every job in the table, the one taken in the pulse
  // cycle included.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SHADOW; j++) begin
      if (i_abort && SEQ_W'(SHADOW_W'(SHADOW_W'(j) - headers_r[SHADOW_W-1:0])) < held) begin
        abort_r[j] <= 1'b1;
      end
    end
    if (i_take_beat && i_beat_mem_err) mem_r[intake[SHADOW_W-1:0]] <= 1'b1;
    if (i_take_job) begin
      tag_r[i_ejob.ring_idx[SHADOW_W-1:0]]     <= i_ejob.desc.tag;
      axi_r[i_ejob.ring_idx[SHADOW_W-1:0]]     <= i_ejob.axi_err;
      illegal_r[i_ejob.ring_idx[SHADOW_W-1:0]] <= !uci_legal(i_ejob.desc.a, i_ejob.desc.e);
      mem_r[i_ejob.ring_idx[SHADOW_W-1:0]]     <= 1'b0;
      abort_r[i_ejob.ring_idx[SHADOW_W-1:0]]   <= i_abort;
    end
  end

  // HEADER CODE
  // The first that applies of a failed read, an illegal descriptor, a memory
  // error and an abort. Memory errors have sources beyond the payload beats,
  // so a job without a payload error may still end JOB_MEM_ERROR.
  function automatic logic code_fits(input logic [SHADOW_W-1:0] s, input fth_job_code_e code);
    if (axi_r[s]) return code == JOB_AXI_ERROR;
    if (illegal_r[s]) return code == JOB_ILLEGAL;
    if (mem_r[s]) return code == JOB_MEM_ERROR;
    if (abort_r[s]) return code == JOB_MEM_ERROR || code == JOB_ABORTED;
    return code == JOB_OK || code == JOB_MEM_ERROR;
  endfunction

  logic [SHADOW_W-1:0] head_job;
  logic                header_in_order;
  logic                header_tagged;
  logic                header_code;
  logic                header_legal;

  assign head_job = headers_r[SHADOW_W-1:0];
  assign header_in_order = i_frame.ring_idx == headers_r;
  assign header_tagged = i_frame.tag == tag_r[head_job];
  assign header_code = code_fits(head_job, i_frame.code);
  assign header_legal = i_frame.code != JOB_OK || (i_frame.e != '0 && 32'(i_frame.e) <= ENC_E_MAX);

  // TRACKING
  // The table entries and the payload intake must agree with the jobs they
  // hold, which the induction cannot learn on its own. The payload being
  // taken belongs to the newest job, whose payload is not yet complete, and
  // a last beat in the CRC stages ends the intake.
  logic [    SEQ_W-1:0] count;
  logic [ENC_IDX_W-1:0] newest;
  logic                 intake_busy;
  logic                 intake_tracked;
  logic                 entries_tracked;
  logic                 tracked;

  assign count = SEQ_W'(ENC_PTR_W'(i_tail - i_head));
  assign newest = ENC_IDX_W'(i_tail) - ENC_IDX_W'(1);
  assign intake_busy = i_intake_beats != '0 || i_crc_busy;
  assign intake_tracked = (!intake_busy || (count != '0 && i_intake_job == newest &&
      !i_pay_done[newest])) && (!i_crc_busy || i_intake_store) && i_crc_lasts <= 2'd1 &&
      (i_intake_beats == '0 || i_crc_lasts == '0) && i_crc_ordered &&
      (!i_crc_busy || i_crc_lasts != '0 || i_intake_beats != '0);

  always_comb begin
    entries_tracked = count == held && count <= SEQ_W'(ENC_JOBS);
    for (int i = 0; i < ENC_JOBS; i++) begin
      logic [ENC_IDX_W-1:0] e;
      logic [    SEQ_W-1:0] job;
      logic [ SHADOW_W-1:0] s;
      e   = ENC_IDX_W'(i_head) + ENC_IDX_W'(i);
      job = headers_r + SEQ_W'(i);
      s   = job[SHADOW_W-1:0];
      if (SEQ_W'(i) < count) begin
        if (i_ring[e] != job || i_tag[e] != tag_r[s] || i_axi[e] != axi_r[s] ||
            i_illegal[e] != illegal_r[s] || (mem_r[s] && !i_mem[e]) ||
            i_aborted[e] != abort_r[s] ||
            (!i_illegal[e] && (i_e[e] == '0 || 32'(i_e[e]) > ENC_E_MAX))) begin
          entries_tracked = 1'b0;
        end
      end
    end
  end

  assign tracked = entries_tracked && intake_tracked;

`ifdef FORMAL
  // ONE-EXPRESSION FORM
`ifndef FTH_ENC_RM_SIDE
  a_enc_tracked :
  assert property (@(posedge i_clk) !i_rst_n || tracked);
`endif

`ifdef FTH_ENC_HEADER
  a_header_has_job :
  assert property (@(posedge i_clk) !i_rst_n || !i_frame_valid || held != '0);
  a_header_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !i_frame_valid || header_in_order);
  a_header_tagged :
  assert property (@(posedge i_clk) !i_rst_n || !i_frame_valid || header_tagged);
  a_header_code :
  assert property (@(posedge i_clk) !i_rst_n || !i_frame_valid || header_code);
  a_header_legal :
  assert property (@(posedge i_clk) !i_rst_n || !i_frame_valid || header_legal);
  a_jobs_held :
  assert property (@(posedge i_clk) !i_rst_n || held <= SEQ_W'(ENC_JOBS));
`endif

`else
  // CONCURRENT FORM
  a_enc_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked)
  else
    $error(
        "fth_enc_job_check: job table out of step (entries %0d, intake %0d)",
        entries_tracked,
        intake_tracked
    );

  a_header_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_valid |-> held != '0)
  else $error("fth_enc_job_check: header with no job held");

  a_header_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_valid |-> header_in_order)
  else
    $error(
        "fth_enc_job_check: header of ring index %0d, expected %0d", i_frame.ring_idx, headers_r
    );

  a_header_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_valid |-> header_tagged)
  else $error("fth_enc_job_check: header TAG %0h of job %0d", i_frame.tag, headers_r);

  a_header_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_valid |-> header_code)
  else
    $error(
        "fth_enc_job_check: code %0d for job %0d (axi %0d illegal %0d memory %0d abort %0d)",
        i_frame.code,
        headers_r,
        axi_r[head_job],
        illegal_r[head_job],
        mem_r[head_job],
        abort_r[head_job]
    );

  a_header_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_valid |-> header_legal)
  else $error("fth_enc_job_check: JOB_OK header with E of %0d", i_frame.e);

  a_jobs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= SEQ_W'(ENC_JOBS))
  else $error("fth_enc_job_check: %0d jobs without a header", held);
`endif

endmodule

module fth_job_stat_check
  import fth_pkg::*;
  import fth_if_pkg::*;
#(
    parameter int unsigned TAKE_BOUND = 19,  // offered to taken, ring with room
    parameter int unsigned POST_BOUND = 8    // taken to posted
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_sreq_valid,
    input logic        i_sreq_ready,
    input fth_status_t i_sreq,
    input logic        i_ereq_valid,
    input logic        i_ereq_ready,
    input fth_status_t i_ereq,

    input fth_ring_t i_ssr,
    input fth_ring_t i_esr,
    input logic      i_hold_busy,

    input logic        i_ssr_inc,
    input logic        i_esr_inc,
    input logic        i_slog_valid,
    input fth_status_t i_slog_status,

    input logic                         i_wr_req_valid,
    input logic                         i_wr_req_ready,
    input fth_wr_req_t                  i_wr_req,
    input logic                         i_wr_data_valid,
    input logic                         i_wr_data_ready,
    input logic        [AXI_DATA_W-1:0] i_wr_data,
    input logic                         i_wr_done_valid,
    input logic        [           1:0] i_wr_done_resp,

    input logic        [       1:0] i_state,
    input logic                     i_ring,
    input fth_status_t              i_status,
    input logic        [LINE_W-1:0] i_line,
    input logic                     i_req_pend,
    input logic                     i_data_pend,
    input logic                     i_fail
);

  localparam int unsigned POSTS_W = RING_IDX_W + 1;  // one more bit for the lap

  // HANDSHAKES
  logic take_search;
  logic take_encode;
  logic take;
  logic req_take;
  logic data_take;
  logic post;

  assign take_search = i_sreq_valid & i_sreq_ready;
  assign take_encode = i_ereq_valid & i_ereq_ready;
  assign take        = take_search | take_encode;
  assign req_take    = i_wr_req_valid & i_wr_req_ready;
  assign data_take   = i_wr_data_valid & i_wr_data_ready;
  assign post        = i_ssr_inc | i_esr_inc;

  // EXPECTED ENTRY
  fth_status_t take_status;
  fth_ring_t   take_ring;

  assign take_ring = take_encode ? i_esr : i_ssr;

  always_comb begin
    take_status          = take_encode ? i_ereq : i_sreq;
    take_status.phase    = take_ring.phase;
    take_status.job_type = take_encode ? JOB_ENCODE : JOB_SEARCH;
  end

  // STATUS IN FLIGHT
  logic                         busy_r;
  logic                         encode_r;  // the status in flight is an encode status
  logic                         req_seen_r;
  logic                         data_seen_r;
  logic                         done_seen_r;
  logic                         done_last_r;
  logic        [           1:0] resp_r;
  fth_status_t                  status_r;
  logic        [    LINE_W-1:0] line_r;
  logic        [RING_IDX_W-1:0] index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      req_seen_r  <= 1'b0;
      data_seen_r <= 1'b0;
      done_seen_r <= 1'b0;
      done_last_r <= 1'b0;
    end else begin
      done_last_r <= i_wr_done_valid;
      if (take) begin
        busy_r      <= 1'b1;
        req_seen_r  <= 1'b0;
        data_seen_r <= 1'b0;
        done_seen_r <= 1'b0;
      end else begin
        if (post) busy_r <= 1'b0;
        if (req_take) req_seen_r <= 1'b1;
        if (data_take) data_seen_r <= 1'b1;
        if (i_wr_done_valid) done_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      encode_r <= take_encode;
      status_r <= take_status;
      line_r   <= take_ring.base + LINE_W'(take_ring.prod);
      index_r  <= take_ring.prod;
    end
    if (i_wr_done_valid) resp_r <= i_wr_done_resp;
  end

  // POSTS PER RING
  logic [POSTS_W-1:0] search_posts_r;
  logic [POSTS_W-1:0] encode_posts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_posts_r <= '0;
      encode_posts_r <= '0;
    end else begin
      search_posts_r <= search_posts_r + POSTS_W'(i_ssr_inc);
      encode_posts_r <= encode_posts_r + POSTS_W'(i_esr_inc);
    end
  end

  // The n-th status of a ring sits in slot n mod 2^SIZE with the phase of
  // lap n / 2^SIZE, the first lap having phase 1.
  function automatic logic ring_at(input fth_ring_t ring, input logic [POSTS_W-1:0] posts);
    logic [RING_SIZE_W-1:0] log_size;
    log_size = (ring.size > RING_SIZE_W'(RING_LOG_MAX)) ? RING_SIZE_W'(RING_LOG_MAX) : ring.size;
    return ring.prod == (RING_IDX_W'(posts) & ring_mask(
        ring.size
    )) && ring.phase == !posts[log_size];
  endfunction

  logic      search_at;
  logic      encode_at;
  fth_ring_t flight_ring;
  logic      slot_held;

  assign search_at   = ring_at(i_ssr, search_posts_r);
  assign encode_at   = ring_at(i_esr, encode_posts_r);
  assign flight_ring = encode_r ? i_esr : i_ssr;
  assign slot_held   = flight_ring.prod == index_r && flight_ring.base + LINE_W'(index_r) == line_r;

  // WRITER STATE
  // The writer's own registers must agree with the status in flight, which
  // the induction cannot learn on its own.
  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_ISSUE = 2'd1;
  localparam logic [1:0] ST_WAIT = 2'd2;

  logic tracked;

  always_comb begin
    unique case (i_state)
      ST_IDLE: tracked = !busy_r && !done_last_r;
      ST_ISSUE:
      tracked = busy_r && !done_seen_r && !done_last_r && req_seen_r == !i_req_pend &&
          data_seen_r == !i_data_pend;
      ST_WAIT: tracked = busy_r && req_seen_r && data_seen_r && !done_seen_r && !done_last_r;
      default:
      tracked = busy_r && req_seen_r && data_seen_r && done_seen_r && done_last_r &&
          i_fail == (resp_r != AXI_OKAY);
    endcase
    if (busy_r && (i_ring != encode_r || i_status != status_r || i_line != line_r)) tracked = 1'b0;
    if (busy_r && i_hold_busy) tracked = 1'b0;
  end

  // PROGRESS
  logic [4:0] search_wait_r;
  logic [4:0] encode_wait_r;
  logic [4:0] post_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_wait_r <= '0;
      encode_wait_r <= '0;
      post_wait_r   <= '0;
    end else begin
      search_wait_r <= (i_sreq_valid && !take_search && !i_hold_busy && !ring_full(
          i_ssr.prod, i_ssr.cons, i_ssr.size
      )) ? search_wait_r + 5'd1 : '0;
      encode_wait_r <= (i_ereq_valid && !take_encode && !i_hold_busy && !ring_full(
          i_esr.prod, i_esr.cons, i_esr.size
      )) ? encode_wait_r + 5'd1 : '0;
      post_wait_r <= (busy_r && !post) ? post_wait_r + 5'd1 : '0;
    end
  end

`ifdef FORMAL
  // ONE-EXPRESSION FORM
  a_writer_tracked :
  assert property (@(posedge i_clk) !i_rst_n || tracked);

`ifdef FTH_JOB_ONCE
  a_take_one :
  assert property (@(posedge i_clk) !i_rst_n || !(take_search && take_encode));
  a_take_idle :
  assert property (@(posedge i_clk) !i_rst_n || !take || !busy_r);
  a_request_once :
  assert property (@(posedge i_clk) !i_rst_n || !req_take || (busy_r && !req_seen_r));
  a_data_once :
  assert property (@(posedge i_clk) !i_rst_n || !data_take || (busy_r && !data_seen_r));
  a_post_once :
  assert property (@(posedge i_clk)
      !i_rst_n || !post || (busy_r && req_seen_r && data_seen_r && done_seen_r &&
      !(i_ssr_inc && i_esr_inc) && i_esr_inc == encode_r));
  a_post_after_done :
  assert property (@(posedge i_clk) !i_rst_n || !done_last_r || post);
`endif
`ifdef FTH_JOB_SLOT
  a_entry_exact :
  assert property (@(posedge i_clk) !i_rst_n || !data_take || i_wr_data == AXI_DATA_W'(status_r));
  a_entry_address :
  assert property (@(posedge i_clk)
      !i_rst_n || !req_take || (i_wr_req.addr == {line_r, 4'd0} && i_wr_req.len == '0));
  a_slot_held :
  assert property (@(posedge i_clk) !i_rst_n || !busy_r || slot_held);
  a_index_per_post :
  assert property (@(posedge i_clk) !i_rst_n || (search_at && encode_at));
`endif
`ifdef FTH_JOB_LOG
  a_failed_logged :
  assert property (@(posedge i_clk) !i_rst_n || i_slog_valid == (post && resp_r != AXI_OKAY));
  a_logged_whole :
  assert property (@(posedge i_clk) !i_rst_n || !i_slog_valid || i_slog_status == status_r);
  a_log_free :
  assert property (@(posedge i_clk) !i_rst_n || !i_slog_valid || !i_hold_busy);
  a_held_blocks :
  assert property (@(posedge i_clk) !i_rst_n || !take || !i_hold_busy);
`endif
`ifdef FTH_JOB_PROGRESS
  a_take_bound :
  assert property (@(posedge i_clk)
      !i_rst_n || (search_wait_r <= 5'(TAKE_BOUND) && encode_wait_r <= 5'(TAKE_BOUND)));
  a_post_bound :
  assert property (@(posedge i_clk) !i_rst_n || post_wait_r <= 5'(POST_BOUND));
`endif

`ifdef FTH_JOB_COVER
  c_failed_post :
  cover property (@(posedge i_clk) i_rst_n && i_slog_valid);
  c_search_wrap :
  cover property (@(posedge i_clk) i_rst_n && i_ssr_inc && i_ssr.size == 4'd1 && !i_ssr.phase);
  c_encode_after_search :
  cover property (@(posedge i_clk) i_rst_n && take_encode && i_sreq_valid);
  c_held_wait :
  cover property (@(posedge i_clk) i_rst_n && i_hold_busy && i_sreq_valid && i_ereq_valid);
  c_full_wait :
  cover property (@(posedge i_clk) i_rst_n && i_sreq_valid && ring_full(
      i_ssr.prod, i_ssr.cons, i_ssr.size
  ) && i_ssr.size != '0);
`endif

`else
  // CONCURRENT FORM
  a_writer_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked)
  else $error("fth_job_stat_check: writer state %0d out of step with its status", i_state);

  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_search && take_encode));

  a_take_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !busy_r)
  else $error("fth_job_stat_check: status taken with another in flight");

  a_request_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_take |-> busy_r && !req_seen_r)
  else $error("fth_job_stat_check: second write request for one status");

  a_data_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_take |-> busy_r && !data_seen_r)
  else $error("fth_job_stat_check: second data beat for one status");

  a_post_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post |-> busy_r && req_seen_r && data_seen_r && done_seen_r && !(i_ssr_inc && i_esr_inc) &&
      i_esr_inc == encode_r)
  else $error("fth_job_stat_check: post without a written status of its ring");

  a_post_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_last_r |-> post)
  else $error("fth_job_stat_check: write done (response %0d) not posted", resp_r);

  a_entry_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_take |-> i_wr_data == AXI_DATA_W'(status_r))
  else $error("fth_job_stat_check: entry %h written, %h taken", i_wr_data, status_r);

  a_entry_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_take |-> i_wr_req.addr == {line_r, 4'd0} && i_wr_req.len == '0)
  else $error("fth_job_stat_check: entry written at %h, slot %h", i_wr_req.addr, {line_r, 4'd0});

  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> slot_held)
  else $error("fth_job_stat_check: producer index moved under a status in flight");

  a_index_per_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_at && encode_at)
  else
    $error(
        "fth_job_stat_check: producer %0d/%0d phase %0d/%0d after %0d/%0d posts",
        i_ssr.prod,
        i_esr.prod,
        i_ssr.phase,
        i_esr.phase,
        search_posts_r,
        encode_posts_r
    );

  a_failed_logged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slog_valid == (post && resp_r != AXI_OKAY))
  else $error("fth_job_stat_check: failed status not logged, or a good one logged");

  a_logged_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slog_valid |-> i_slog_status == status_r);

  a_log_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slog_valid |-> !i_hold_busy)
  else $error("fth_job_stat_check: failed status offered to a busy holding register");

  a_held_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !i_hold_busy);

  a_take_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      search_wait_r <= 5'(TAKE_BOUND) && encode_wait_r <= 5'(TAKE_BOUND))
  else $error("fth_job_stat_check: status with room waited %0d/%0d", search_wait_r, encode_wait_r);

  a_post_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) post_wait_r <= 5'(POST_BOUND))
  else $error("fth_job_stat_check: status in flight for %0d cycles", post_wait_r);
`endif

endmodule

// AXI write engine: requests split at 4 KB, W in address order, B in order on ID 0.
module fth_dma_wr
  import fth_pkg::*;
  import fth_if_pkg::*;
#(
    parameter  int unsigned PORTS       = 2,
    parameter  int unsigned OUTSTANDING = 8,
    localparam int unsigned PORT_W      = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic         [PORTS-1:0]                 i_req_valid,
    output logic         [PORTS-1:0]                 o_req_ready,
    input  fth_wr_req_t  [PORTS-1:0]                 i_req,
    input  logic         [PORTS-1:0]                 i_data_valid,
    output logic         [PORTS-1:0]                 o_data_ready,
    input  logic         [PORTS-1:0][AXI_DATA_W-1:0] i_data,
    output logic         [PORTS-1:0]                 o_done_valid,
    output fth_wr_done_t                             o_done,
    output logic                                     o_err_inc,

    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,

    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic                  o_axi_wlast,

    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp
);

  localparam int unsigned LEFT_W = WR_LEN_W + 1;

  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [WR_LEN_W-1:0] len;
  } w_entry_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic              last;  // last burst of its request
    fth_job_ref_t      job;
  } b_entry_t;

  // CURRENT REQUEST
  logic                                 cur_valid_r;
  logic         [           PORT_W-1:0] cur_port_r;
  logic         [           LINE_W-1:0] cur_line_r;
  logic         [           LEFT_W-1:0] cur_left_r;
  fth_job_ref_t                         cur_job_r;
  logic         [           PORT_W-1:0] rr_r;

  logic                                 grant_valid;
  logic         [           PORT_W-1:0] grant;
  logic         [                  8:0] to_page;
  logic         [           LEFT_W-1:0] burst;
  logic                                 burst_last;
  logic                                 issue;

  // AW STAGE
  logic                                 aw_valid_r;
  logic         [           LINE_W-1:0] aw_line_r;
  logic         [         WR_LEN_W-1:0] aw_len_r;
  logic                                 aw_open;

  // QUEUES
  w_entry_t                             wq_head;
  logic                                 wq_full;
  logic                                 wq_empty;
  logic                                 wq_pop;
  b_entry_t                             bq_head;
  logic                                 bq_full;
  logic                                 bq_empty;
  logic                                 bq_pop;
  logic         [$clog2(OUTSTANDING):0] unused_wq_count;
  logic         [$clog2(OUTSTANDING):0] unused_bq_count;

  // W STAGE
  logic                                 w_valid_r;
  logic         [       AXI_DATA_W-1:0] w_data_r;
  logic                                 w_last_r;
  logic         [         WR_LEN_W-1:0] w_beat_r;
  logic                                 w_open;
  logic                                 w_take;
  logic                                 w_take_last;

  // B STAGE
  logic                                 b_valid_r;
  logic         [                  1:0] b_resp_r;
  logic         [                  1:0] b_acc_r;
  logic         [                  1:0] b_resp_all;

  // REQUEST ARBITER
  always_comb begin
    grant_valid = 1'b0;
    grant       = '0;
    for (int k = 1; k <= PORTS; k++) begin
      int index;
      index = int'(rr_r) + k;
      if (index >= PORTS) index -= PORTS;
      if (!grant_valid && i_req_valid[index]) begin
        grant_valid = 1'b1;
        grant       = PORT_W'(index);
      end
    end
    grant_valid = grant_valid & ~cur_valid_r;
  end

  always_comb begin
    o_req_ready = '0;
    if (grant_valid) o_req_ready[grant] = 1'b1;
  end

  // SPLIT
  assign aw_open    = ~aw_valid_r | i_axi_awready;
  assign to_page    = page_beats(cur_line_r[7:0]);
  assign burst      = (9'(cur_left_r) > to_page) ? LEFT_W'(to_page) : cur_left_r;
  assign burst_last = (burst == cur_left_r);
  assign issue      = cur_valid_r & aw_open & ~wq_full & ~bq_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      rr_r        <= '0;
    end else if (grant_valid) begin
      cur_valid_r <= 1'b1;
      rr_r        <= grant;
    end else if (issue && burst_last) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_valid) begin
      cur_port_r <= grant;
      cur_line_r <= i_req[grant].addr[AXI_ADDR_W-1:4];
      cur_left_r <= LEFT_W'(i_req[grant].len) + LEFT_W'(1);
      cur_job_r  <= i_req[grant].job;
    end else if (issue) begin
      cur_line_r <= cur_line_r + LINE_W'(burst);
      cur_left_r <= cur_left_r - burst;
    end
  end

  // AW CHANNEL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aw_valid_r <= 1'b0;
    else if (issue) aw_valid_r <= 1'b1;
    else if (i_axi_awready) aw_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_line_r <= cur_line_r;
      aw_len_r  <= WR_LEN_W'(burst - LEFT_W'(1));
    end
  end

  fth_dma_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(OUTSTANDING)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (issue),
      .i_data (w_entry_t'{port: cur_port_r, len: WR_LEN_W'(burst - LEFT_W'(1))}),
      .o_full (wq_full),
      .i_pop  (wq_pop),
      .o_data (wq_head),
      .o_empty(wq_empty),
      .o_count(unused_wq_count)
  );

  fth_dma_fifo #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(OUTSTANDING)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (issue),
      .i_data (b_entry_t'{port: cur_port_r, last: burst_last, job: cur_job_r}),
      .o_full (bq_full),
      .i_pop  (bq_pop),
      .o_data (bq_head),
      .o_empty(bq_empty),
      .o_count(unused_bq_count)
  );

  // W CHANNEL
  // Data of the burst at the head of the queue is taken from its port, so W
  // bursts leave in AW order.
  assign w_open      = ~w_valid_r | i_axi_wready;
  assign w_take      = w_open & ~wq_empty & i_data_valid[wq_head.port];
  assign w_take_last = w_take & (w_beat_r == wq_head.len);
  assign wq_pop      = w_take_last;

  always_comb begin
    o_data_ready = '0;
    if (w_take) o_data_ready[wq_head.port] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_last_r  <= 1'b0;
      w_beat_r  <= '0;
    end else begin
      if (w_take) w_valid_r <= 1'b1;
      else if (i_axi_wready) w_valid_r <= 1'b0;
      if (w_take) begin
        w_last_r <= w_take_last;
        w_beat_r <= w_take_last ? '0 : w_beat_r + WR_LEN_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_take) w_data_r <= i_data[wq_head.port];
  end

  // B CHANNEL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else b_valid_r <= i_axi_bvalid;
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid) b_resp_r <= i_axi_bresp;
  end

  assign bq_pop     = b_valid_r;
  assign b_resp_all = resp_merge(b_acc_r, b_resp_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_acc_r <= AXI_OKAY;
    else if (b_valid_r) b_acc_r <= bq_head.last ? AXI_OKAY : b_resp_all;
  end

  always_comb begin
    o_done_valid = '0;
    if (b_valid_r && bq_head.last) o_done_valid[bq_head.port] = 1'b1;
  end

  assign o_done    = '{job: bq_head.job, resp: b_resp_all};
  assign o_err_inc = b_valid_r & (b_resp_r != AXI_OKAY);

  // OUTPUTS
  assign o_axi_awvalid = aw_valid_r & i_rst_n;
  assign o_axi_awaddr  = {aw_line_r, 4'd0};
  assign o_axi_awlen   = 8'(aw_len_r);
  assign o_axi_wvalid  = w_valid_r & i_rst_n;
  assign o_axi_wdata   = w_data_r;
  assign o_axi_wlast   = w_last_r;
  assign o_axi_bready  = i_rst_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=>
      o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=>
      o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> 9'(o_axi_awaddr[11:4]) + 9'(o_axi_awlen) < 9'(PAGE_BEATS))
  else $error("fth_dma_wr: write burst crosses a 4 KB boundary");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> !bq_empty)
  else $error("fth_dma_wr: write response with no burst outstanding");

  a_bid_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> i_axi_bid == '0);

  a_burst_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> burst != '0);
`endif

endmodule

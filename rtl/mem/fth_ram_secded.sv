// Reset scrub, request gating and SECDED code of a RAM wrapper.
module fth_ram_secded
  import fth_mem_pkg::*;
#(
    parameter  int unsigned WORDS  = 32,
    parameter  int unsigned DATA_W = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned CODE_W = DATA_W + secded_check_width(DATA_W)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_read,       // requests of the unit
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [DATA_W-1:0] i_wdata,
    output logic              o_read,       // requests to the storage
    output logic              o_write,
    output logic [ADDR_W-1:0] o_waddr,
    output logic [CODE_W-1:0] o_wcode,
    input  logic [CODE_W-1:0] i_rcode,
    input  logic              i_rvalid,
    output logic [DATA_W-1:0] o_rdata,
    output logic              o_err_corr,
    output logic              o_err_uncorr
);

  localparam int unsigned CHECK_W = CODE_W - DATA_W;

  logic               scrub_r;
  logic [ ADDR_W-1:0] scrub_addr_r;
  logic [ DATA_W-1:0] write_data;
  logic [CHECK_W-1:0] write_check;
  logic               corr;
  logic               uncorr;

  // SCRUB
  // Every reset is followed by WORDS cycles that write zero data with its
  // check bits to each word in turn, so no stale or random word is ever read
  // back as an uncorrectable error. The unit must leave the RAM alone
  // meanwhile.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_r      <= 1'b1;
      scrub_addr_r <= '0;
    end else if (scrub_r) begin
      scrub_addr_r <= scrub_addr_r + 1'b1;
      if (32'(scrub_addr_r) == WORDS - 1) scrub_r <= 1'b0;
    end
  end

  // REQUESTS
  // Requests are dropped while reset is asserted. A reset in mid-traffic
  // therefore never writes a word or returns a read.
  assign o_read     = i_read & i_rst_n & ~scrub_r;
  assign o_write    = (i_write | scrub_r) & i_rst_n;
  assign o_waddr    = scrub_r ? scrub_addr_r : i_waddr;
  assign write_data = scrub_r ? '0 : i_wdata;

  // ENCODE
  fth_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (write_data),
      .o_check(write_check)
  );

  assign o_wcode = {write_check, write_data};

  // DECODE
  fth_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data  (i_rcode[DATA_W-1:0]),
      .i_check (i_rcode[CODE_W-1:DATA_W]),
      .o_data  (o_rdata),
      .o_corr  (corr),
      .o_uncorr(uncorr)
  );

  assign o_err_corr   = i_rvalid & corr;
  assign o_err_uncorr = i_rvalid & uncorr;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_err_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_err_corr && o_err_uncorr));

  a_no_access_in_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_r |-> !i_read && !i_write)
  else $error("%m: access during the scrub");
`endif

endmodule

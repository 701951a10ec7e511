// Error counter increments of the units, summed and registered for fth_csr.
module fth_top_cnt
  import fth_pkg::*;
  import fth_if_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [          1:0] i_dma_ecc_corr,
    input logic [          1:0] i_dma_ecc_uncorr,
    input logic [          1:0] i_dma_axi_err,
    input logic                 i_dma_log_drop,
    input logic [CNT_INC_W-1:0] i_llr_ecc_corr,
    input logic [CNT_INC_W-1:0] i_llr_ecc_uncorr,
    input logic [CNT_INC_W-1:0] i_llr_drop,
    input logic [CNT_INC_W-1:0] i_llr_err,
    input logic                 i_frz_ecc_corr,
    input logic                 i_frz_ecc_uncorr,

    input logic [NUM_ENGINES-1:0]                   i_pe_ecc_corr,
    input logic [NUM_ENGINES-1:0][PE_ERR_KINDS-1:0] i_pe_ecc_uncorr,

    input logic i_enc_ecc_corr,
    input logic i_enc_ecc_uncorr,
    input logic i_rm_ecc_corr,
    input logic i_rm_ecc_uncorr,

    input logic [NUM_ENGINES-1:0] i_ras_wdog,
    input logic [NUM_ENGINES-1:0] i_ras_restart,

    output logic [NUM_CNT-1:0][CNT_INC_W-1:0] o_cnt_inc
);

  // One bit over the increment width, so the assertions below can see an
  // overflow. The widest sum is CNT_ECC_UNCORR at 3 + 3 + 1 + 12 + 1 + 1.
  localparam int unsigned SUM_W = CNT_INC_W + 1;

  logic [  SUM_W-1:0]                pe_corr;
  logic [  SUM_W-1:0]                pe_stage;
  logic [  SUM_W-1:0]                pe_bits;
  logic [  SUM_W-1:0]                pe_crc;
  logic [  SUM_W-1:0]                wdog;
  logic [  SUM_W-1:0]                restart;
  logic [  SUM_W-1:0]                unc_llr;
  logic [  SUM_W-1:0]                unc_prog;
  logic [  SUM_W-1:0]                unc_dma;
  logic [  SUM_W-1:0]                unc_enc;
  logic [  SUM_W-1:0]                ecc_corr;
  logic [  SUM_W-1:0]                ecc_uncorr;
  logic [NUM_CNT-1:0][CNT_INC_W-1:0] cnt_nxt;
  logic [NUM_CNT-1:0][CNT_INC_W-1:0] cnt_r;

  // ENGINE PULSES
  always_comb begin
    pe_corr  = '0;
    pe_stage = '0;
    pe_bits  = '0;
    pe_crc   = '0;
    wdog     = '0;
    restart  = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      pe_corr  = pe_corr + SUM_W'(i_pe_ecc_corr[e]);
      pe_stage = pe_stage + SUM_W'(i_pe_ecc_uncorr[e][PE_ERR_STAGE]);
      pe_bits  = pe_bits + SUM_W'(i_pe_ecc_uncorr[e][PE_ERR_BITS]);
      pe_crc   = pe_crc + SUM_W'(i_pe_ecc_uncorr[e][PE_ERR_CRC]);
      wdog     = wdog + SUM_W'(i_ras_wdog[e]);
      restart  = restart + SUM_W'(i_ras_restart[e]);
    end
  end

  // SUMS PER COUNTER
  assign unc_llr = SUM_W'(i_llr_ecc_uncorr);
  assign unc_prog = SUM_W'(i_frz_ecc_uncorr);
  assign unc_dma = SUM_W'(i_dma_ecc_uncorr);
  assign unc_enc = SUM_W'(i_enc_ecc_uncorr) + SUM_W'(i_rm_ecc_uncorr);

  assign ecc_corr = SUM_W'(i_dma_ecc_corr) + SUM_W'(i_llr_ecc_corr) + SUM_W'(i_frz_ecc_corr) +
      pe_corr + SUM_W'(i_enc_ecc_corr) + SUM_W'(i_rm_ecc_corr);
  assign ecc_uncorr = unc_llr + pe_stage + pe_bits + pe_crc + unc_prog + unc_dma + unc_enc;

  always_comb begin
    cnt_nxt                 = '0;
    cnt_nxt[CNT_ECC_CORR]   = ecc_corr[CNT_INC_W-1:0];
    cnt_nxt[CNT_ECC_UNCORR] = ecc_uncorr[CNT_INC_W-1:0];
    cnt_nxt[CNT_AXI_ERR]    = CNT_INC_W'(i_dma_axi_err);
    cnt_nxt[CNT_WDOG]       = wdog[CNT_INC_W-1:0];
    cnt_nxt[CNT_LLR_DROP]   = i_llr_drop;
    cnt_nxt[CNT_LLR_ERR]    = i_llr_err;
    cnt_nxt[CNT_RESTART]    = restart[CNT_INC_W-1:0];
    cnt_nxt[CNT_LOG_DROP]   = CNT_INC_W'(i_dma_log_drop);
    cnt_nxt[CNT_UNC_LLR]    = unc_llr[CNT_INC_W-1:0];
    cnt_nxt[CNT_UNC_STAGE]  = pe_stage[CNT_INC_W-1:0];
    cnt_nxt[CNT_UNC_BITS]   = pe_bits[CNT_INC_W-1:0];
    cnt_nxt[CNT_UNC_CRC]    = pe_crc[CNT_INC_W-1:0];
    cnt_nxt[CNT_UNC_PROG]   = unc_prog[CNT_INC_W-1:0];
    cnt_nxt[CNT_UNC_DMA]    = unc_dma[CNT_INC_W-1:0];
    cnt_nxt[CNT_UNC_ENC]    = unc_enc[CNT_INC_W-1:0];
    cnt_nxt[CNT_UNC_LOG]    = '0;  // added in fth_csr
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

  assign o_cnt_inc = cnt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ecc_corr_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ecc_corr[CNT_INC_W]);

  a_ecc_uncorr_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ecc_uncorr[CNT_INC_W]);

  // The total is exactly the sum of the kinds
  a_uncorr_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(cnt_r[CNT_ECC_UNCORR]) == 32'(cnt_r[CNT_UNC_LLR]) + 32'(cnt_r[CNT_UNC_STAGE]) +
      32'(cnt_r[CNT_UNC_BITS]) + 32'(cnt_r[CNT_UNC_CRC]) + 32'(cnt_r[CNT_UNC_PROG]) +
      32'(cnt_r[CNT_UNC_DMA]) + 32'(cnt_r[CNT_UNC_ENC]));
`endif

endmodule

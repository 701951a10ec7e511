// Burst store of four one-port SECDED slots.
module fth_pbch_store
  import fth_pkg::*;
  import fth_pbch_pkg::*;
#(
    parameter string MACRO = "fakeram_32x46"
) (
    input logic i_clk,
    input logic i_rst_n,

    // New burst
    input logic          i_wr_valid,
    input fth_store_wr_t i_wr,

    // Combiner reads, data and checks one cycle later
    input  logic          [ STORE_SLOTS-1:0] i_rd_valid,
    input  logic          [STORE_WORD_W-1:0] i_rd_word,
    output fth_llr_beat_t [ STORE_SLOTS-1:0] o_rd_data,
    output logic          [ STORE_SLOTS-1:0] o_rd_valid,
    output logic          [ STORE_SLOTS-1:0] o_err_corr,
    output logic          [ STORE_SLOTS-1:0] o_err_uncorr
);

  logic [STORE_SLOTS-1:0] write;

  // SLOTS
  for (genvar s = 0; s < STORE_SLOTS; s++) begin : g_slot
    logic [STORE_WORD_W-1:0] addr;

    assign write[s] = i_wr_valid && i_wr.slot == STORE_SLOT_W'(s);
    assign addr     = write[s] ? i_wr.word : i_rd_word;

    fth_ram_sp #(
        .WORDS (STORE_WORDS),
        .DATA_W($bits(fth_llr_beat_t)),
        .MACRO (MACRO)
    ) u_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_en        (write[s] | i_rd_valid[s]),
        .i_we        (write[s]),
        .i_addr      (addr),
        .i_wdata     (i_wr.data),
        .o_rdata     (o_rd_data[s]),
        .o_rvalid    (o_rd_valid[s]),
        .o_err_corr  (o_err_corr[s]),
        .o_err_uncorr(o_err_uncorr[s])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_one_port :
  assert property ((write & i_rd_valid) == '0)
  else $error("fth_pbch_store: slot read and written in one cycle");

  a_one_write :
  assert property ($onehot0(write))
  else $error("fth_pbch_store: two slots written in one cycle");

  // A reset of one edge cancels the read asked for in its own cycle.
  a_read_latency :
  assert property (o_rd_valid == $past(i_rst_n ? i_rd_valid : '0))
  else $error("fth_pbch_store: read latency is not one cycle");
`endif

endmodule

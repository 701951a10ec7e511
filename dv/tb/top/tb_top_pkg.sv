package tb_top_pkg;

  import fth_pkg::*;
  import fth_model_pkg::*;
  import fth_model_dec_pkg::*;
  import fth_model_srch_pkg::*;

  // REGISTER MAP
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_CMD = 12'h00C;
  localparam bit [11:0] REG_STATUS = 12'h010;
  localparam bit [11:0] REG_SDR_BASE_LO = 12'h040;
  localparam bit [11:0] REG_SDR_BASE_HI = 12'h044;
  localparam bit [11:0] REG_SDR_SIZE = 12'h048;
  localparam bit [11:0] REG_SDR_PROD = 12'h04C;
  localparam bit [11:0] REG_SDR_CONS = 12'h050;
  localparam bit [11:0] REG_SSR_BASE_LO = 12'h060;
  localparam bit [11:0] REG_SSR_BASE_HI = 12'h064;
  localparam bit [11:0] REG_SSR_SIZE = 12'h068;
  localparam bit [11:0] REG_SSR_CONS = 12'h070;
  localparam bit [11:0] REG_THR_AL1 = 12'h0C0;
  localparam bit [11:0] REG_CNT_AXI_ERR = 12'h108;
  localparam bit [11:0] REG_CNT_LLR_DROP = 12'h110;
  localparam bit [11:0] REG_CNT_LLR_ERR = 12'h114;

  localparam bit [31:0] ID_VALUE = 32'h4653_4C31;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  // MEMORY MAP OF THE TESTS
  localparam bit [39:0] SDR_BASE = 40'h12_3400_0000;
  localparam bit [39:0] SSR_BASE = 40'h12_3500_0000;
  localparam bit [39:0] TABLE_BASE = 40'h45_0000_0000;
  localparam bit [39:0] RESULT_BASE = 40'h67_0000_0000;
  localparam int RESULT_SPAN = SUMMARY_OFFSET + STATUS_BYTES * (1 + MAX_HYPS / 4);
  localparam int NUM_BUFFERS = 16;

  typedef bit [AXI_DATA_W-1:0] word_t;

  `include "tb_top_rng.svh"
  `include "tb_top_apb.svh"
  `include "tb_top_axi_mem.svh"
  `include "tb_top_streams.svh"
  `include "tb_top_loop.svh"
  `include "tb_top_traffic.svh"
  `include "tb_top_scoreboard.svh"
  `include "tb_top_host.svh"
  `include "tb_top_env.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_enc_vectors.svh"
  `include "tb_top_enc_host.svh"
  `include "tb_top_enc_tests.svh"
  `include "tb_top_net_tests.svh"

  // The recovery and performance groups reach into every engine of the
  // design, so a build with fewer engines leaves them out.
`ifdef TB_TOP_PORTS_ONLY
  `include "tb_top_ports_only.svh"
`else
  `include "tb_top_ras_door.svh"
  `include "tb_top_ras_tests.svh"
  `include "tb_top_perf_tests.svh"
`endif

endpackage

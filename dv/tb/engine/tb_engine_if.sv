interface tb_engine_if (
    input logic clk
);

  import fth_pkg::*;

  logic rst_n;

  // DISPATCH
  logic disp_valid;
  logic disp_ready;
  fth_dispatch_t disp;

  // LLR LOAD
  logic load_req_valid;
  logic load_req_ready;
  fth_load_req_t load_req;
  logic load_valid;
  fth_llr_beat_t load_data;
  logic load_last;
  logic load_err;

  // PROGRAM
  logic prog_req_valid;
  logic prog_req_ready;
  fth_prog_req_t prog_req;
  logic prog_valid;
  logic [FRAME_W-1:0] prog_frame;
  logic [PROG_WORD_W-1:0] prog_data;
  logic prog_err;
  logic [NUM_FRAMES-1:0] prog_ready;
  logic prog_cancel_valid;
  logic [FRAME_W-1:0] prog_cancel_frame;

  // RESULT
  logic res_valid;
  logic res_ready;
  fth_result_t res;
  logic [NUM_FRAMES-1:0] frame_res_valid;  // each frame's result before the port picks one

  // FLUSH AND STATUS
  logic flush_valid;
  logic [SLOT_W-1:0] flush_slot;
  logic [NUM_FRAMES-1:0] frame_busy;
  fth_frame_info_t [NUM_FRAMES-1:0] frame_info;
  logic err_corr;
  logic [PE_ERR_KINDS-1:0] err_uncorr;
  logic uncorr_allowed;  // a test expects o_err_uncorr

  // RESTART
  logic restart_valid;
  logic [FRAME_W-1:0] restart_frame;
  logic restart_busy;
  logic stuck;  // the testbench holds the path unit's node ready low

  // BACKDOOR REQUESTS
  // A test fills the fields and then changes backdoor_request. tb_engine acts in
  // the same time step and counts the memory words it touched in backdoor_hits.
  int backdoor_request;
  int backdoor_hits;
  int backdoor_op;
  int backdoor_frame;
  int backdoor_slot;
  int backdoor_stage;
  int backdoor_chunk;
  int backdoor_bank;
  int backdoor_addr;
  int backdoor_count;
  int backdoor_bits[2];
  logic [31:0] bit_words_written[NUM_FRAMES][2];  // per bit memory bank, set by a compare

  // CRC entries of a started frame that a later update reads, from crc_first up
  // to crc_end, driven by tb_engine
  int crc_first[NUM_FRAMES];
  int crc_end[NUM_FRAMES];

  // Cycles the older frame waited on the other frame, by cause (the WAIT
  // constants of tb_engine_pkg), counted by tb_engine and cleared by a test
  int older_waits[16];
  int older_busy_cycles;
  int younger_idle_held;  // younger beat held for the older frame with no beat issued

endinterface

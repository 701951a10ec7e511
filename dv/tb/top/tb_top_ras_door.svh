// MEMORY BACKDOOR AND FORCES
// Flips go through the flip_bit functions of the flop wrappers and macro
// models. Generate indices must be constants, so every target is spelled out.
// Double flips sit in one macro column of one word, so SECDED sees a double
// error whatever the data width.

`define FTH_RAS_DUT $root.tb_top.dut
`define FTH_RAS_PE(e) `FTH_RAS_DUT.g_engine[e].u_pe
`define FTH_RAS_CELL g_macro.g_row[0].g_col[0].u_cell.g_macro.u_macro

`define FTH_RAS_STAGE_FLOP(f, t) \
    `FTH_RAS_PE(0).g_frame[f].u_frame.u_llr.g_slot[0].g_stage[t].g_chunk[0].g_used.u_chunk.flip_bit('0, bit_index); \
    `FTH_RAS_PE(0).g_frame[f].u_frame.u_llr.g_slot[1].g_stage[t].g_chunk[0].g_used.u_chunk.flip_bit('0, bit_index); \
    `FTH_RAS_PE(0).g_frame[f].u_frame.u_llr.g_slot[2].g_stage[t].g_chunk[0].g_used.u_chunk.flip_bit('0, bit_index); \
    `FTH_RAS_PE(0).g_frame[f].u_frame.u_llr.g_slot[3].g_stage[t].g_chunk[0].g_used.u_chunk.flip_bit('0, bit_index); \
    `FTH_RAS_PE(0).g_frame[f].u_frame.u_llr.g_slot[4].g_stage[t].g_chunk[0].g_used.u_chunk.flip_bit('0, bit_index); \
    `FTH_RAS_PE(0).g_frame[f].u_frame.u_llr.g_slot[5].g_stage[t].g_chunk[0].g_used.u_chunk.flip_bit('0, bit_index); \
    `FTH_RAS_PE(0).g_frame[f].u_frame.u_llr.g_slot[6].g_stage[t].g_chunk[0].g_used.u_chunk.flip_bit('0, bit_index); \
    `FTH_RAS_PE(0).g_frame[f].u_frame.u_llr.g_slot[7].g_stage[t].g_chunk[0].g_used.u_chunk.flip_bit('0, bit_index);

`define FTH_RAS_CHANNEL(f, k) \
    `FTH_RAS_PE(0).g_frame[f].u_frame.u_llr.g_channel[k].u_chunk.flip_bit('0, bit_index);

`define FTH_RAS_BANK(b, h) \
    if (bank == b && sub == h) \
      `FTH_RAS_DUT.u_llr.g_bank[b].g_sub[h].u_ram.`FTH_RAS_CELL.flip_bit(word, bits[i]);

`define FTH_RAS_WIDE(w, s) \
    `FTH_RAS_PE(0).u_core.u_wide.g_stage[w].g_bank[s].u_bank.`FTH_RAS_CELL.flip_bit(addr, bits[i]);

`define FTH_RAS_CRC(e, f) `FTH_RAS_PE(e).u_crc.g_buffer[f].u_buffer

`define FTH_RAS_CRC_STATE(e, f) \
    if (engine == e && frame == f) begin \
      started = `FTH_RAS_PE(e).crc_started[f]; \
      count = int'(`FTH_RAS_CRC(e, f).count_r); \
      take = int'(`FTH_RAS_CRC(e, f).take); \
    end

`define FTH_RAS_CRC_FLIP(e, f) \
    if (engine == e && frame == f) `FTH_RAS_CRC(e, f).flip_bit(6'(index), 5'(bit_index));

/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */

typedef enum int {
  RAS_MEM_LLR_BANK,
  RAS_MEM_LLR_STAGE,
  RAS_MEM_PE_FLOPS,
  RAS_MEM_PE_WIDE,
  RAS_MEM_PE_BITS,
  RAS_MEM_PROG,
  RAS_MEM_FRZ_FLOPS,
  RAS_MEM_DMA,
  RAS_MEM_LOG,
  RAS_MEM_KINDS
} fth_ras_mem_e;

class fth_ras_door;
  fth_rng rng;
  int flips;  // stored bits flipped since the last clear

  function new(fth_rng rng);
    this.rng = rng;
  endfunction

  // Two distinct bits below width, or one
  function void pick_bits(int count, int width, output int bits[$]);
    bits = {};
    bits.push_back(rng.range(0, width - 1));
    if (count > 1) begin
      int second;
      do second = rng.range(0, width - 1); while (second == bits[0]);
      bits.push_back(second);
    end
  endfunction

  // LLR BANKS AND STAGING ACCUMULATOR
  // Bank word a is word a / 8 of sub-bank a % 8, one macro each. The flips
  // stay in code bits 0 to 38.
  function void llr_bank(int bank, int count);
    for (int addr = 0; addr < MAX_CANDS * DEC_N_MAX / LLR_LANES; addr++) llr_word(bank, addr, count);
  endfunction

  function void llr_word(int bank, int addr, int count);
    int bits[$];
    int sub;
    int word;
    sub  = addr % 8;
    word = addr / 8;
    pick_bits(count, 39, bits);
    foreach (bits[i]) begin
      `FTH_RAS_BANK(0, 0)
      `FTH_RAS_BANK(0, 1)
      `FTH_RAS_BANK(0, 2)
      `FTH_RAS_BANK(0, 3)
      `FTH_RAS_BANK(0, 4)
      `FTH_RAS_BANK(0, 5)
      `FTH_RAS_BANK(0, 6)
      `FTH_RAS_BANK(0, 7)
      `FTH_RAS_BANK(1, 0)
      `FTH_RAS_BANK(1, 1)
      `FTH_RAS_BANK(1, 2)
      `FTH_RAS_BANK(1, 3)
      `FTH_RAS_BANK(1, 4)
      `FTH_RAS_BANK(1, 5)
      `FTH_RAS_BANK(1, 6)
      `FTH_RAS_BANK(1, 7)
      flips++;
    end
  endfunction

  function void llr_stage(int count);
    int bits[$];
    for (int addr = 0; addr < DEC_N_MAX / LLR_LANES; addr++) begin
      pick_bits(count, 46, bits);
      foreach (bits[i]) begin
        `FTH_RAS_DUT.u_llr.u_stage.u_ram.`FTH_RAS_CELL.flip_bit(addr, bits[i]);
        flips++;
      end
    end
  endfunction

  // ENGINE 0 MEMORIES OF ONE FRAME
  // Parity sees one flip, so the flop arrays always take a single one.
  function void pe_flops(int frame);
    int bit_index;
    bit_index = 0;
    if (frame == 0) begin
      `FTH_RAS_STAGE_FLOP(0, 0)
      `FTH_RAS_STAGE_FLOP(0, 1)
      `FTH_RAS_STAGE_FLOP(0, 2)
      `FTH_RAS_STAGE_FLOP(0, 3)
      `FTH_RAS_STAGE_FLOP(0, 4)
      `FTH_RAS_STAGE_FLOP(0, 5)
      `FTH_RAS_STAGE_FLOP(0, 6)
      `FTH_RAS_CHANNEL(0, 0)
      `FTH_RAS_CHANNEL(0, 1)
      `FTH_RAS_CHANNEL(0, 2)
      `FTH_RAS_CHANNEL(0, 3)
    end else begin
      `FTH_RAS_STAGE_FLOP(1, 0)
      `FTH_RAS_STAGE_FLOP(1, 1)
      `FTH_RAS_STAGE_FLOP(1, 2)
      `FTH_RAS_STAGE_FLOP(1, 3)
      `FTH_RAS_STAGE_FLOP(1, 4)
      `FTH_RAS_STAGE_FLOP(1, 5)
      `FTH_RAS_STAGE_FLOP(1, 6)
      `FTH_RAS_CHANNEL(1, 0)
      `FTH_RAS_CHANNEL(1, 1)
      `FTH_RAS_CHANNEL(1, 2)
      `FTH_RAS_CHANNEL(1, 3)
    end
    flips += 7 * LIST_SIZE + 4;
  endfunction

  // Stages 7 and 8 are shared by both frames, and the frame is the high address bit.
  function void pe_wide(int frame, int count);
    int bits[$];
    for (int w = 0; w < 2; w++) begin
      int words;
      words = (1 << (7 + w)) / 16;
      for (int word = 0; word < words; word++) begin
        int addr;
        addr = frame * words + word;
        pick_bits(count, 137, bits);
        foreach (bits[i]) begin
          if (w == 0) begin
            `FTH_RAS_WIDE(0, 0)
            `FTH_RAS_WIDE(0, 1)
            `FTH_RAS_WIDE(0, 2)
            `FTH_RAS_WIDE(0, 3)
            `FTH_RAS_WIDE(0, 4)
            `FTH_RAS_WIDE(0, 5)
            `FTH_RAS_WIDE(0, 6)
            `FTH_RAS_WIDE(0, 7)
          end else begin
            `FTH_RAS_WIDE(1, 0)
            `FTH_RAS_WIDE(1, 1)
            `FTH_RAS_WIDE(1, 2)
            `FTH_RAS_WIDE(1, 3)
            `FTH_RAS_WIDE(1, 4)
            `FTH_RAS_WIDE(1, 5)
            `FTH_RAS_WIDE(1, 6)
            `FTH_RAS_WIDE(1, 7)
          end
          flips += LIST_SIZE;
        end
      end
    end
  endfunction

  function void pe_bits(int frame, int count);
    int bits[$];
    for (int addr = 0; addr < 32; addr++) begin
      pick_bits(count, 256, bits);
      foreach (bits[i]) begin
        if (frame == 0) begin
          `FTH_RAS_PE(0).g_frame[0].u_frame.u_bits.g_bank[0].u_bank.`FTH_RAS_CELL.flip_bit(addr, bits[i]);
          `FTH_RAS_PE(0).g_frame[0].u_frame.u_bits.g_bank[1].u_bank.`FTH_RAS_CELL.flip_bit(addr, bits[i]);
        end else begin
          `FTH_RAS_PE(0).g_frame[1].u_frame.u_bits.g_bank[0].u_bank.`FTH_RAS_CELL.flip_bit(addr, bits[i]);
          `FTH_RAS_PE(0).g_frame[1].u_frame.u_bits.g_bank[1].u_bank.`FTH_RAS_CELL.flip_bit(addr, bits[i]);
        end
        flips += 2;
      end
    end
  endfunction

  // CRC ENTRY BUFFERS OF EVERY ENGINE FRAME
  // Entries from take up to count wait for a leaf update. Slots above count
  // hold stale data, and a buffer is cleared when its frame starts.
  function void crc_buffer(int engine, int frame, output bit started, output int count,
                           output int take);
    started = 1'b0;
    count = 0;
    take = 0;
    `FTH_RAS_CRC_STATE(0, 0)
    `FTH_RAS_CRC_STATE(0, 1)
    `FTH_RAS_CRC_STATE(1, 0)
    `FTH_RAS_CRC_STATE(1, 1)
    `FTH_RAS_CRC_STATE(2, 0)
    `FTH_RAS_CRC_STATE(2, 1)
    `FTH_RAS_CRC_STATE(3, 0)
    `FTH_RAS_CRC_STATE(3, 1)
  endfunction

  function void crc_entry(int engine, int frame, int index, int bit_index);
    `FTH_RAS_CRC_FLIP(0, 0)
    `FTH_RAS_CRC_FLIP(0, 1)
    `FTH_RAS_CRC_FLIP(1, 0)
    `FTH_RAS_CRC_FLIP(1, 1)
    `FTH_RAS_CRC_FLIP(2, 0)
    `FTH_RAS_CRC_FLIP(2, 1)
    `FTH_RAS_CRC_FLIP(3, 0)
    `FTH_RAS_CRC_FLIP(3, 1)
    flips++;
  endfunction

  // COMPILER AND PROGRAM STORE
  function void prog_store(int count);
    int bits[$];
    for (int addr = 0; addr < NUM_PROG_SLOTS * 128; addr++) begin
      pick_bits(count, 39, bits);
      foreach (bits[i]) begin
        `FTH_RAS_DUT.u_frz.u_store.u_ram.`FTH_RAS_CELL.flip_bit(addr, bits[i]);
        flips++;
      end
    end
  endfunction

  // One quarter of the words, so that later quarters can land later
  function void frz_flops(int quarter);
    for (int addr = quarter; addr < (DCI_A_MAX + 3) / 4; addr += 4) begin
      `FTH_RAS_DUT.u_frz.u_crc.u_columns.flip_bit(addr, 0);
      flips++;
    end
    for (int addr = quarter; addr < DCI_K_MAX / 4; addr += 4) begin
      `FTH_RAS_DUT.u_frz.u_crc.u_pattern.flip_bit(addr, 0);
      flips++;
    end
  endfunction

  // DMA LANDING BUFFER AND ERROR LOG
  function void dma_buffer(int count);
    int bits[$];
    for (int addr = 0; addr < 2 * fth_if_pkg::RD_BEATS_MAX; addr++) begin
      pick_bits(count, 137, bits);
      foreach (bits[i]) begin
        `FTH_RAS_DUT.u_dma.u_sfetch.u_buffer.g_flop.flip_bit(addr, bits[i]);
        flips++;
      end
    end
  endfunction

  function void error_log(int count);
    int bits[$];
    for (int addr = 0; addr < 16; addr++) begin
      pick_bits(count, 32, bits);
      foreach (bits[i]) begin
        `FTH_RAS_DUT.u_csr.u_log.u_ram.g_flop.flip_bit(addr, bits[i]);
        flips++;
      end
    end
  endfunction

  // ENCODER PAYLOAD AND RATE MATCHER FRAME BUFFER
  // Both payload slots are flipped, because the slot that a job takes is not
  // visible from the ports.
  function void enc_payload(int count);
    int bits[$];
    for (int addr = 0; addr < fth_enc_pkg::PAY_WORDS; addr++) begin
      pick_bits(count, 72, bits);
      foreach (bits[i]) begin
        `FTH_RAS_DUT.u_enc.u_pay_even.g_flop.flip_bit(addr, bits[i]);
        `FTH_RAS_DUT.u_enc.u_pay_odd.g_flop.flip_bit(addr, bits[i]);
        flips += 2;
      end
    end
  endfunction

  function void rm_frame(int count);
    int bits[$];
    for (int addr = 0; addr < fth_rm_pkg::FB_WORDS; addr++) begin
      pick_bits(count, 138, bits);
      foreach (bits[i]) begin
        `FTH_RAS_DUT.u_rm.u_fbuf.u_ram.`FTH_RAS_CELL.flip_bit(addr, bits[i]);
        flips++;
      end
    end
  endfunction

  // STUCK ENGINE
  // VALID and READY of an engine's program stream are both held low, so
  // neither fth_frz nor the engine sees a transfer and the stream resumes
  // cleanly on release. Every frame of the engine starves for words.
  task hold_prog(int engine);
    case (engine)
      0: begin
        force `FTH_RAS_PE(0).i_prog_valid = 1'b0;
        force `FTH_RAS_PE(0).o_prog_ready = '0;
      end
      1: begin
        force `FTH_RAS_PE(1).i_prog_valid = 1'b0;
        force `FTH_RAS_PE(1).o_prog_ready = '0;
      end
      2: begin
        force `FTH_RAS_PE(2).i_prog_valid = 1'b0;
        force `FTH_RAS_PE(2).o_prog_ready = '0;
      end
      default: begin
        force `FTH_RAS_PE(3).i_prog_valid = 1'b0;
        force `FTH_RAS_PE(3).o_prog_ready = '0;
      end
    endcase
  endtask

  task free_prog(int engine);
    case (engine)
      0: begin
        release `FTH_RAS_PE(0).i_prog_valid;
        release `FTH_RAS_PE(0).o_prog_ready;
      end
      1: begin
        release `FTH_RAS_PE(1).i_prog_valid;
        release `FTH_RAS_PE(1).o_prog_ready;
      end
      2: begin
        release `FTH_RAS_PE(2).i_prog_valid;
        release `FTH_RAS_PE(2).o_prog_ready;
      end
      default: begin
        release `FTH_RAS_PE(3).i_prog_valid;
        release `FTH_RAS_PE(3).o_prog_ready;
      end
    endcase
  endtask
endclass

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */

// ENGINE AND BUS MONITOR
// Tracks which hypothesis runs in which frame from the dispatch ports, and
// the cycles of write responses, error responses and interrupt edges.
class fth_ras_probe;
  virtual fth_ctl_if ctl;
  virtual fth_axi_if axi;

  // Engines
  bit busy[MAX_ENGINES][NUM_FRAMES];
  int running[MAX_ENGINES][NUM_FRAMES];  // slot * 64 + hypothesis
  longint rise_cycle[MAX_ENGINES][NUM_FRAMES];
  int handed[MAX_ENGINES];  // dispatch waiting for its frame, -1 for none
  int dispatches[MAX_ENGINES];
  int results[MAX_ENGINES];
  int requeues[MAX_ENGINES];
  int engine_errors[MAX_ENGINES];
  longint busy_cycles[MAX_ENGINES];
  int uncorr_pulses[MAX_ENGINES][PE_ERR_KINDS];  // o_err_uncorr, one count per pulse bit

  // Bus
  bit [39:0] aw_addr[$];
  int aw_beats[$];
  longint b_cycle[bit [35:0]];  // B response of the latest write of each word
  longint error_cycles[$];  // SLVERR or DECERR on R or B
  longint irq_rises[$];
  bit irq_last;

  function new(virtual fth_ctl_if ctl, virtual fth_axi_if axi);
    this.ctl = ctl;
    this.axi = axi;
    clear();
  endfunction

  function void clear();
    foreach (busy[e, f]) begin
      busy[e][f] = 1'b0;
      running[e][f] = -1;
      rise_cycle[e][f] = -1;
    end
    foreach (handed[e]) begin
      handed[e] = -1;
      dispatches[e] = 0;
      results[e] = 0;
      requeues[e] = 0;
      engine_errors[e] = 0;
      busy_cycles[e] = 0;
    end
    foreach (uncorr_pulses[e, k]) uncorr_pulses[e][k] = 0;
    aw_addr = {};
    aw_beats = {};
    b_cycle.delete();
    error_cycles = {};
    irq_rises = {};
  endfunction

  task run();
    forever begin
      @(posedge ctl.clk);
      if (!ctl.rst_n) begin
        aw_addr = {};
        aw_beats = {};
        foreach (busy[e, f]) busy[e][f] = 1'b0;
        foreach (handed[e]) handed[e] = -1;
        irq_last = 1'b0;
        continue;
      end
      sample_engine(0, `FTH_RAS_PE(0).i_disp_valid && `FTH_RAS_PE(0).o_disp_ready,
                    {`FTH_RAS_PE(0).i_disp.slot, `FTH_RAS_PE(0).i_disp.hyp},
                    `FTH_RAS_PE(0).o_frame_busy,
                    `FTH_RAS_PE(0).o_res_valid && `FTH_RAS_PE(0).i_res_ready,
                    `FTH_RAS_PE(0).o_res);
      sample_engine(1, `FTH_RAS_PE(1).i_disp_valid && `FTH_RAS_PE(1).o_disp_ready,
                    {`FTH_RAS_PE(1).i_disp.slot, `FTH_RAS_PE(1).i_disp.hyp},
                    `FTH_RAS_PE(1).o_frame_busy,
                    `FTH_RAS_PE(1).o_res_valid && `FTH_RAS_PE(1).i_res_ready,
                    `FTH_RAS_PE(1).o_res);
      sample_engine(2, `FTH_RAS_PE(2).i_disp_valid && `FTH_RAS_PE(2).o_disp_ready,
                    {`FTH_RAS_PE(2).i_disp.slot, `FTH_RAS_PE(2).i_disp.hyp},
                    `FTH_RAS_PE(2).o_frame_busy,
                    `FTH_RAS_PE(2).o_res_valid && `FTH_RAS_PE(2).i_res_ready,
                    `FTH_RAS_PE(2).o_res);
      sample_engine(3, `FTH_RAS_PE(3).i_disp_valid && `FTH_RAS_PE(3).o_disp_ready,
                    {`FTH_RAS_PE(3).i_disp.slot, `FTH_RAS_PE(3).i_disp.hyp},
                    `FTH_RAS_PE(3).o_frame_busy,
                    `FTH_RAS_PE(3).o_res_valid && `FTH_RAS_PE(3).i_res_ready,
                    `FTH_RAS_PE(3).o_res);
      count_uncorr(0, `FTH_RAS_PE(0).o_err_uncorr);
      count_uncorr(1, `FTH_RAS_PE(1).o_err_uncorr);
      count_uncorr(2, `FTH_RAS_PE(2).o_err_uncorr);
      count_uncorr(3, `FTH_RAS_PE(3).o_err_uncorr);
      sample_bus();
      if (ctl.irq && !irq_last) irq_rises.push_back(ctl.cycle);
      irq_last = ctl.irq;
    end
  endtask

  function void sample_engine(int e, bit take, bit [SLOT_W+HYP_W-1:0] id,
                              bit [NUM_FRAMES-1:0] frame_busy, bit result, fth_result_t res);
    for (int f = 0; f < NUM_FRAMES; f++) begin
      if (frame_busy[f] && !busy[e][f]) begin
        rise_cycle[e][f] = ctl.cycle;
        running[e][f] = handed[e];
        handed[e] = -1;
      end
      if (frame_busy[f]) busy_cycles[e]++;
      busy[e][f] = frame_busy[f];
    end
    if (take) begin
      handed[e] = int'(id);
      dispatches[e]++;
    end
    if (result) begin
      results[e]++;
      if (res.requeue) requeues[e]++;
      else if (res.code == HYP_ENGINE_ERROR) engine_errors[e]++;
    end
  endfunction

  function void count_uncorr(int e, bit [PE_ERR_KINDS-1:0] pulses);
    for (int k = 0; k < PE_ERR_KINDS; k++) if (pulses[k]) uncorr_pulses[e][k]++;
  endfunction

  function void sample_bus();
    if (axi.awvalid && axi.awready) begin
      aw_addr.push_back(axi.awaddr);
      aw_beats.push_back(int'(axi.awlen) + 1);
    end
    if (axi.bvalid && axi.bready && aw_addr.size() != 0) begin
      bit [39:0] addr;
      int beats;
      addr  = aw_addr.pop_front();
      beats = aw_beats.pop_front();
      for (int b = 0; b < beats; b++) begin
        bit [39:0] word;
        word = addr + 40'(16 * b);
        b_cycle[word[39:4]] = ctl.cycle;
      end
      if (axi.bresp != RESP_OKAY) error_cycles.push_back(ctl.cycle);
    end
    if (axi.rvalid && axi.rready && axi.rresp != RESP_OKAY) begin
      if (error_cycles.size() == 0 || error_cycles[$] != ctl.cycle - 1)
        error_cycles.push_back(ctl.cycle);
    end
  endfunction

  // B response of the write that covered addr, or -1
  function longint written_at(bit [39:0] addr);
    return b_cycle.exists(addr[39:4]) ? b_cycle[addr[39:4]] : -1;
  endfunction

  function longint irq_after(longint cycle);
    foreach (irq_rises[i]) if (irq_rises[i] >= cycle) return irq_rises[i];
    return -1;
  endfunction

  function longint error_after(longint cycle);
    foreach (error_cycles[i]) if (error_cycles[i] >= cycle) return error_cycles[i];
    return -1;
  endfunction

  // Frame of engine e that runs the hypothesis, or -1
  function int frame_of(int e, int slot, int hyp);
    for (int f = 0; f < NUM_FRAMES; f++) if (busy[e][f] && running[e][f] == 64 * slot + hyp) return f;
    return -1;
  endfunction
endclass

// LLR BANK CLOSE MONITOR
// Samples at the falling edge, as the performance probes do, so the port
// handshakes and the search interface of fth_llr are counted on one footing.
`define FTH_RAS_LLR `FTH_RAS_DUT.u_llr

class fth_close_probe;
  virtual fth_ctl_if ctl;
  virtual fth_apb_if apb;
  virtual fth_llr_if llr;

  int seq;  // watched batch
  int end_seq;  // batch whose first beat ends the watched one
  int bank;  // bank of the watched batch, -1 until bound
  longint bind_cycle;
  longint abort_cycle;  // CMD write with SRCH_ABORT
  longint beat_cycle;  // first beat of end_seq taken
  longint close_cycle;
  longint end_cycle;

  // Candidate events of the watched bank
  longint event_cycle[$];
  int event_cand[$];
  bit event_bad[$];

  function new(virtual fth_ctl_if ctl, virtual fth_apb_if apb, virtual fth_llr_if llr);
    this.ctl = ctl;
    this.apb = apb;
    this.llr = llr;
    watch(-1, -1);
  endfunction

  function void watch(int seq, int end_seq);
    this.seq = seq;
    this.end_seq = end_seq;
    bank = -1;
    bind_cycle = -1;
    abort_cycle = -1;
    beat_cycle = -1;
    close_cycle = -1;
    end_cycle = -1;
    event_cycle = {};
    event_cand = {};
    event_bad = {};
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      if (!ctl.rst_n || seq < 0) continue;
      if (`FTH_RAS_LLR.i_batch_valid && `FTH_RAS_LLR.o_batch_ready && `FTH_RAS_LLR.i_batch.bound &&
          int'(`FTH_RAS_LLR.i_batch.seq) == seq && bind_cycle < 0) begin
        bind_cycle = ctl.cycle;
        bank = int'(`FTH_RAS_LLR.i_batch.bank);
      end
      if (apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == REG_CMD &&
          apb.pwdata[0] && abort_cycle < 0)
        abort_cycle = ctl.cycle;
      if (llr.tvalid && llr.tready && int'(llr.tuser[21:CAND_W]) == end_seq && beat_cycle < 0)
        beat_cycle = ctl.cycle;
      if (bank < 0) continue;
      if (`FTH_RAS_LLR.i_close_valid && int'(`FTH_RAS_LLR.i_close_bank) == bank && close_cycle < 0)
        close_cycle = ctl.cycle;
      if (`FTH_RAS_LLR.o_end_valid && int'(`FTH_RAS_LLR.o_end_bank) == bank && end_cycle < 0)
        end_cycle = ctl.cycle;
      if (`FTH_RAS_LLR.o_cand_valid && int'(`FTH_RAS_LLR.o_cand.bank) == bank && end_cycle < 0) begin
        event_cycle.push_back(ctl.cycle);
        event_cand.push_back(int'(`FTH_RAS_LLR.o_cand.cand));
        event_bad.push_back(`FTH_RAS_LLR.o_cand.status != fth_llr_pkg::CAND_OK);
      end
    end
  endtask

  // Bad candidate events sent after the close, and in its cycle
  function int bad_after_close(bit same_cycle);
    int count;
    count = 0;
    if (close_cycle < 0) return 0;
    foreach (event_cycle[i]) begin
      if (!event_bad[i]) continue;
      if (same_cycle ? event_cycle[i] == close_cycle : event_cycle[i] > close_cycle) count++;
    end
    return count;
  endfunction
endclass

`undef FTH_RAS_LLR

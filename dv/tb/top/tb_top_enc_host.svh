// CODED-BIT BEAT AS SEEN AT THE PORT
typedef struct {
  bit [63:0] data;
  bit        last;
  bit [15:0] user;
  longint    offer_cycle;   // first cycle with TVALID high for this beat
  longint    accept_cycle;
} fth_enc_beat_t;

// CODED-BIT FRAME
class fth_enc_frame;
  bit [7:0] tag;
  bit abort;
  bit bits[$];
  fth_enc_beat_t beats[$];

  function longint first_offer();
    return beats[0].offer_cycle;
  endfunction

  function longint last_offer();
    return beats[$].offer_cycle;
  endfunction

  function longint last_accept();
    return beats[$].accept_cycle;
  endfunction
endclass

// ONE ENCODE JOB
class fth_enc_job;
  int number;  // submission order since the last start, also its status order
  int ring_idx;
  bit [7:0] tag;
  int a;
  int e;
  bit payload[];
  bit expected[];  // coded bits of a JOB_OK frame
  bit legal;
  bit [1:0] desc_resp;
  bit [1:0] payload_resp;
  bit [1:0] status_resp;
  bit may_abort;  // an ENC_ABORT may reach it
  longint doorbell_cycle;

  // Observed
  bit done;
  word_t status;
  bit [1:0] status_write_resp;
  longint status_cycle;  // address handshake of its status write
  fth_enc_frame frame;

  function string describe();
    return
        $sformatf("encode job %0d (ring %0d, tag %0d, A %0d, E %0d)", number, ring_idx, tag, a, e);
  endfunction

  function fth_job_code_e base_code();
    if (desc_resp != RESP_OKAY || payload_resp != RESP_OKAY) return JOB_AXI_ERROR;
    if (!legal) return JOB_ILLEGAL;
    return JOB_OK;
  endfunction

  function int beats();
    return (e + 63) / 64;
  endfunction
endclass

// ENCODE HOST AND SCOREBOARD
// Drives the encode rings and checks every status write and coded-bit frame
// in job order. Statuses are taken from the bus as they are written, so a
// failed status write is still seen.
class fth_enc_host;
  // Registers
  localparam bit [11:0] EDR_BASE_LO = 12'h080;
  localparam bit [11:0] EDR_BASE_HI = 12'h084;
  localparam bit [11:0] EDR_SIZE = 12'h088;
  localparam bit [11:0] EDR_PROD = 12'h08C;
  localparam bit [11:0] EDR_CONS = 12'h090;
  localparam bit [11:0] ESR_BASE_LO = 12'h0A0;
  localparam bit [11:0] ESR_BASE_HI = 12'h0A4;
  localparam bit [11:0] ESR_SIZE = 12'h0A8;
  localparam bit [11:0] ESR_PROD = 12'h0AC;
  localparam bit [11:0] ESR_CONS = 12'h0B0;
  localparam bit [11:0] ERRLOG_STAT = 12'h140;
  localparam bit [11:0] ERRLOG_DATA0 = 12'h144;
  localparam bit [11:0] ERRLOG_POP = 12'h158;
  localparam bit [31:0] CTRL_BOTH = 32'h3;
  localparam bit [31:0] CMD_ENC_ABORT = 32'h2;
  localparam int STATUS_ENC_IDLE = 2;
  localparam int LOG_KIND_AXI = 3;
  localparam int LOG_KIND_STATUS = 5;

  // Memory map
  localparam bit [39:0] EDR_BASE = 40'h23_4000_0000;
  localparam bit [39:0] ESR_BASE = 40'h23_5000_0000;
  localparam bit [39:0] PAYLOAD_BASE = 40'h89_0000_0000;
  localparam int ENC_DESC_BYTES = 32;
  localparam int PAYLOAD_SLOTS = 512;

  virtual fth_ctl_if ctl;
  virtual fth_cb_if cb_vif;
  fth_apb_driver apb;
  fth_axi_mem mem;
  fth_rng rng;

  int edr_log = 3;
  int esr_log = 3;
  int poll_interval = 8;
  int wait_limit = 100000;  // cycles a submission may wait for ring space
  int stall_limit = 50000;  // cycles without a beat or status before a wait gives up
  bit keep_finished = 1'b1;
  bit quiet;  // count failures without printing them, for the checker's own test

  // Ring state
  int edr_prod;
  int edr_cons_seen;
  int submitted;
  int statuses_seen;
  int statuses_acked;
  bit stuck;  // the descriptor ring stopped moving, later submissions are skipped
  bit hold_acks;  // leave ESR_CONS alone, so the status ring fills
  longint cons_cycles[$];  // completion cycle of each ESR_CONS write
  int cons_counts[$];  // statuses consumed by that write
  bit running;
  bit monitors_started;
  fth_enc_job open[$];
  fth_enc_job finished[$];

  // Stream state
  fth_enc_frame frames[$];  // complete frames not yet matched to a status
  fth_enc_frame current;
  bit offering;
  longint offer_cycle;
  int frames_seen;
  longint last_progress;

  // Counts
  int failures;
  int frames_compared;
  longint bits_compared;
  int cut_frames;
  int skipped;
  int codes[int];

  function new(virtual fth_ctl_if ctl, virtual fth_cb_if cb_vif, fth_apb_driver apb,
               fth_axi_mem mem, fth_rng rng);
    this.ctl = ctl;
    this.cb_vif = cb_vif;
    this.apb = apb;
    this.mem = mem;
    this.rng = rng;
  endfunction

  function void fail(string text);
    failures++;
    if (!quiet) $display("enc: FAIL %0s", text);
  endfunction

  function int edr_entries();
    return 1 << edr_log;
  endfunction

  function int esr_entries();
    return 1 << esr_log;
  endfunction

  function bit [39:0] esr_slot_addr(int number);
    return ESR_BASE + 40'(STATUS_BYTES * (number % esr_entries()));
  endfunction

  // SETUP
  // Called after a block reset, with the search rings already set up
  task start();
    open = {};
    finished = {};
    frames = {};
    current = null;
    offering = 1'b0;
    edr_prod = 0;
    edr_cons_seen = 0;
    submitted = 0;
    statuses_seen = 0;
    statuses_acked = 0;
    stuck = 1'b0;
    hold_acks = 1'b0;
    cons_cycles = '{0};
    cons_counts = '{0};
    mem.side_writes = {};
    mem.side_low = ESR_BASE;
    mem.side_high = ESR_BASE + 40'(STATUS_BYTES * esr_entries() - 1);
    mem.side_on = 1'b1;
    mem.fill_zero(ESR_BASE, STATUS_BYTES * esr_entries());
    apb.write(EDR_BASE_LO, EDR_BASE[31:0]);
    apb.write(EDR_BASE_HI, 32'(EDR_BASE[39:32]));
    apb.write(EDR_SIZE, 32'(edr_log));
    apb.write(ESR_BASE_LO, ESR_BASE[31:0]);
    apb.write(ESR_BASE_HI, 32'(ESR_BASE[39:32]));
    apb.write(ESR_SIZE, 32'(esr_log));
    apb.write(REG_CTRL, CTRL_BOTH);
    running = 1'b1;
    if (!monitors_started) begin
      monitors_started = 1'b1;
      fork
        watch_stream();
        watch_status();
        acknowledge();
      join_none
    end
  endtask

  function void clear_counts();
    failures = 0;
    frames_compared = 0;
    bits_compared = 0;
    cut_frames = 0;
    skipped = 0;
    frames_seen = 0;
    codes.delete();
  endfunction

  // JOBS
  // Random payload, replaced by the caller where the payload is given
  function fth_enc_job new_job(int a, int e);
    fth_enc_job job;
    fth_code code;
    job = new();
    job.a = a;
    job.e = e;
    job.payload = new[a];
    foreach (job.payload[i]) job.payload[i] = rng.chance(50);
    code = new(1'b0, a, e);
    job.legal = code.legal;
    return job;
  endfunction

  // Expected frame from the model
  function void expect_model(fth_enc_job job);
    if (job.legal) fth_encoder::encode_uci(job.payload, job.e, job.expected);
  endfunction

  // A random (A, E) inside the legal set
  function void random_legal(output int a, output int e);
    fth_code code;
    do begin
      int k;
      int e_min;
      int e_max;
      a = rng.chance(30) ? rng.range(12, 40) : rng.range(12, 1012);
      k = a + ((a <= 19) ? 6 : 11);
      e_min = k + ((k >= 18 && k <= 25) ? 3 : 0);
      e_max = (a >= 360) ? 1087 : ENC_E_MAX;
      if (rng.chance(50) && e_max > 1100) e_max = 1100;
      e = rng.range(e_min, e_max);
      code = new(1'b0, a, e);
    end while (!code.legal);
  endfunction

  // SUBMISSION
  task wait_ring_space();
    bit [31:0] cons;
    longint limit;
    limit = ctl.cycle + wait_limit;
    while ((edr_prod + 1) % edr_entries() == edr_cons_seen && !stuck) begin
      apb.read(EDR_CONS, cons);
      edr_cons_seen = int'(cons[7:0]);
      if ((edr_prod + 1) % edr_entries() != edr_cons_seen) break;
      if (ctl.cycle > limit) begin
        fail($sformatf(
             "encode descriptor ring full for %0d cycles, EDR_CONS %0d", wait_limit, edr_cons_seen
             ));
        stuck = 1'b1;
        break;
      end
      repeat (poll_interval) @(posedge ctl.clk);
    end
  endtask

  // Payload bit i goes to bit i mod 128 of beat i / 128. Bits past A are random.
  function bit [39:0] place_payload(fth_enc_job job, output word_t beats[$]);
    bit [39:0] addr;
    int count;
    count = (job.a + 127) / 128;
    if (count == 0) count = 1;
    beats = {};
    for (int b = 0; b < count; b++) beats.push_back(rng.word());
    foreach (job.payload[i]) beats[i/128][i%128] = job.payload[i];
    addr = PAYLOAD_BASE + 40'(8192 * (job.number % PAYLOAD_SLOTS));
    if (count > 1 && rng.chance(25)) addr += 40'(4096 - 16 * rng.range(1, count - 1));
    else addr += 40'(16 * rng.range(0, 200));
    return addr;
  endfunction

  task submit(fth_enc_job job);
    word_t desc[2];
    word_t beats[$];
    bit [39:0] payload_addr;
    bit [39:0] slot_addr;

    wait_ring_space();
    if (stuck) begin
      skipped++;
      return;
    end
    job.number = submitted;
    job.ring_idx = edr_prod;
    job.tag = 8'(submitted);
    job.frame = null;
    job.done = 1'b0;

    // Payload and descriptor
    payload_addr = place_payload(job, beats);
    foreach (beats[b]) mem.poke(payload_addr + 40'(16 * b), beats[b]);
    desc[0] = '0;
    desc[0][9:0] = 10'(job.a);
    desc[0][23:16] = job.tag;
    desc[0][45:32] = 14'(job.e);
    desc[0][103:64] = payload_addr | 40'(rng.range(0, 15));
    desc[1] = '0;
    slot_addr = EDR_BASE + 40'(ENC_DESC_BYTES * edr_prod);
    mem.poke(slot_addr, desc[0]);
    mem.poke(slot_addr + 40'd16, desc[1]);

    // Error responses stay armed until the test clears them, except on the
    // status slot, which later laps reuse
    if (job.desc_resp != RESP_OKAY) begin
      mem.add_error(slot_addr, ENC_DESC_BYTES, 1'b1, 1'b0, job.desc_resp, -1);
    end
    if (job.payload_resp != RESP_OKAY) begin
      mem.add_error(payload_addr, 16 * beats.size(), 1'b1, 1'b0, job.payload_resp, -1);
    end
    if (job.status_resp != RESP_OKAY) begin
      mem.add_error(esr_slot_addr(job.number), STATUS_BYTES, 1'b0, 1'b1, job.status_resp, 1);
    end

    open.push_back(job);
    submitted++;
    edr_prod = (edr_prod + 1) % edr_entries();
    apb.write(EDR_PROD, 32'(edr_prod));
    job.doorbell_cycle = ctl.cycle;
  endtask

  // STREAM MONITOR
  task watch_stream();
    forever begin
      @(posedge ctl.clk);
      if (!ctl.rst_n) begin
        current  = null;
        offering = 1'b0;
        continue;
      end
      if (cb_vif.tvalid && !offering) begin
        offering = 1'b1;
        offer_cycle = ctl.cycle;
      end
      if (cb_vif.tvalid && cb_vif.tready) begin
        fth_enc_beat_t beat;
        int valid;
        beat.data = cb_vif.tdata;
        beat.last = cb_vif.tlast;
        beat.user = cb_vif.tuser;
        beat.offer_cycle = offer_cycle;
        beat.accept_cycle = ctl.cycle;
        last_progress = ctl.cycle;
        offering = 1'b0;
        if (current == null) begin
          current = new();
          current.tag = beat.user[7:0];
        end
        current.beats.push_back(beat);
        valid = int'(beat.user[14:8]);
        for (int i = 0; i < valid && i < 64; i++) current.bits.push_back(beat.data[i]);
        if (beat.last) begin
          current.abort = beat.user[15];
          frames.push_back(current);
          frames_seen++;
          current = null;
        end
      end
    end
  endtask

  // STATUS MONITOR
  task watch_status();
    forever begin
      @(posedge ctl.clk);
      while (mem.side_writes.size() != 0) begin
        fth_axi_burst burst;
        burst = mem.side_writes.pop_front();
        for (int b = 0; b < burst.beats; b++) begin
          status_write(burst.beat_addr(b), burst.data[b], burst);
        end
      end
    end
  endtask

  // Consumer index follows the statuses seen
  task acknowledge();
    forever begin
      repeat (poll_interval) @(posedge ctl.clk);
      if (!ctl.rst_n || !running || hold_acks || statuses_acked == statuses_seen) continue;
      statuses_acked = statuses_seen;
      apb.write(ESR_CONS, 32'(statuses_acked % esr_entries()));
      cons_cycles.push_back(ctl.cycle);
      cons_counts.push_back(statuses_acked);
    end
  endtask

  function void status_write(bit [39:0] addr, word_t entry, fth_axi_burst burst);
    fth_enc_job job;
    bit phase;
    int consumed;
    phase = ((statuses_seen / esr_entries()) % 2) == 0;

    // The ring holds at most 2^SIZE - 1 statuses. Only ESR_CONS writes done
    // before the address handshake count, which can only excuse the block.
    consumed = 0;
    for (int i = cons_cycles.size() - 1; i >= 0; i--) begin
      if (cons_cycles[i] < burst.addr_cycle) begin
        consumed = cons_counts[i];
        break;
      end
    end
    if (statuses_seen - consumed >= esr_entries() - 1) begin
      fail($sformatf(
           "encode status %0d written with %0d of %0d ring entries unconsumed",
           statuses_seen,
           statuses_seen - consumed,
           esr_entries()
           ));
    end
    if (addr != esr_slot_addr(statuses_seen) || entry[8] != phase) begin
      fail($sformatf(
           "encode status %0d written at %h with phase %0d, expected %h with phase %0d",
           statuses_seen,
           addr,
           entry[8],
           esr_slot_addr(
               statuses_seen
           ),
           phase
           ));
    end
    statuses_seen++;
    last_progress = ctl.cycle;
    if (open.size() == 0) begin
      fail($sformatf("encode status %h with no open encode job", entry));
      return;
    end
    job = open.pop_front();
    job.done = 1'b1;
    job.status = entry;
    job.status_cycle = burst.addr_cycle;
    job.status_write_resp = burst.resp[0];
    check_job(job);
    if (keep_finished) finished.push_back(job);
  endfunction

  // STATUS AND FRAME CHECKS
  function void check_job(fth_enc_job job);
    fth_job_code_e code;
    fth_job_code_e want;
    fth_enc_frame head;
    bit own_frame;
    longint cycles;
    word_t reserved;
    string name;

    name = job.describe();
    code = fth_job_code_e'(job.status[13:10]);
    want = job.base_code();
    if (codes.exists(int'(code))) codes[int'(code)]++;
    else codes[int'(code)] = 1;

    // Fields. The search-only fields and reserved bits are taken to be zero.
    if (int'(job.status[7:0]) != job.ring_idx) begin
      fail($sformatf("%0s: ring index %0d", name, job.status[7:0]));
    end
    if (job.status[9] != JOB_ENCODE) fail($sformatf("%0s: job type %0d", name, job.status[9]));
    if (job.desc_resp == RESP_OKAY && job.status[47:32] != {8'h0, job.tag}) begin
      fail($sformatf("%0s: TAG field %h", name, job.status[47:32]));
    end
    reserved = job.status;
    reserved[13:0] = '0;
    reserved[47:32] = '0;
    reserved[95:64] = '0;
    if (reserved != '0)
      fail($sformatf("%0s: nonzero reserved or search bits in %h", name, job.status));
    if (!(code == want || (job.may_abort && want == JOB_OK && code == JOB_ABORTED))) begin
      fail($sformatf(
           "%0s: code %0s, expected %0s%0s",
           name,
           code.name(),
           want.name(),
           job.may_abort ? " or JOB_ABORTED" : ""
           ));
    end

    // Its frame, if any, is the oldest one not yet matched
    head = (frames.size() != 0) ? frames[0] : null;
    own_frame = head != null && head.tag == job.tag && job.desc_resp == RESP_OKAY;
    if (own_frame) begin
      void'(frames.pop_front());
      job.frame = head;
    end
    if (code == JOB_OK && job.frame == null) begin
      fail($sformatf("%0s: JOB_OK without its frame (%0d unmatched frames)", name, frames.size()));
    end else if (code == JOB_OK) begin
      check_frame(job, 1'b0);
    end else if (code == JOB_ABORTED && job.frame != null) begin
      check_frame(job, 1'b1);
    end else if (job.frame != null) begin
      fail($sformatf("%0s: frame sent for a job with %0s", name, code.name()));
    end

    // Cycles from acceptance to the status offer
    cycles = longint'(job.status[95:64]);
    if (cycles <= 0 || cycles > job.status_cycle - job.doorbell_cycle) begin
      fail($sformatf(
           "%0s: cycles %0d, doorbell to status write %0d",
           name,
           cycles,
           job.status_cycle - job.doorbell_cycle
           ));
    end
    if (job.frame != null && cycles < job.frame.last_accept() - job.frame.first_offer()) begin
      fail($sformatf(
           "%0s: cycles %0d, shorter than its frame (%0d)",
           name,
           cycles,
           job.frame.last_accept() - job.frame.first_offer()
           ));
    end
  endfunction

  function void check_frame(fth_enc_job job, bit cut);
    fth_enc_frame frame;
    int beats;
    int last_valid;
    string name;
    frame = job.frame;
    name = job.describe();
    beats = frame.beats.size();
    last_valid = int'(frame.beats[$].user[14:8]);
    foreach (frame.beats[b]) begin
      if (frame.beats[b].user[7:0] != job.tag) begin
        fail($sformatf("%0s: beat %0d has tag %0d", name, b, frame.beats[b].user[7:0]));
        break;
      end
    end
    if (cut) begin
      cut_frames++;
      if (!frame.abort) fail($sformatf("%0s: JOB_ABORTED frame without the abort flag", name));
      if (beats > job.beats() || frame.bits.size() > job.e) begin
        fail($sformatf("%0s: cut frame of %0d beats and %0d bits", name, beats, frame.bits.size()));
      end
    end else begin
      if (frame.abort) fail($sformatf("%0s: JOB_OK frame with the abort flag", name));
      if (beats != job.beats() || last_valid != job.e - 64 * (job.beats() - 1)) begin
        fail($sformatf(
             "%0s: %0d beats, last with %0d valid bits, expected %0d and %0d",
             name,
             beats,
             last_valid,
             job.beats(),
             job.e - 64 * (job.beats() - 1)
             ));
      end
    end
    for (int i = 0; i < frame.bits.size() && i < job.expected.size(); i++) begin
      if (frame.bits[i] != job.expected[i]) begin
        fail($sformatf(
             "%0s: coded bit %0d (beat %0d, bit %0d) is %0d", name, i, i / 64, i % 64, frame.bits[i]
             ));
        break;
      end
    end
    frames_compared++;
    bits_compared += frame.bits.size();
  endfunction

  // WAITING
  // Every open job must have its status within the timeout, and no frame may
  // be left without a job.
  task finish(longint timeout, string what);
    wait_statuses(timeout);
    repeat (4 * poll_interval) @(posedge ctl.clk);
    foreach (open[i]) fail($sformatf("%0s: no status for %0s", what, open[i].describe()));
    open = {};
    foreach (frames[i]) begin
      fail($sformatf(
           "%0s: frame with tag %0d, %0d bits, matches no job",
           what,
           frames[i].tag,
           frames[i].bits.size()
           ));
    end
    frames = {};
    if (current != null) fail($sformatf("%0s: frame still open without TLAST", what));
    if (skipped != 0) fail($sformatf("%0s: %0d jobs never submitted", what, skipped));
    skipped = 0;
  endtask

  // Waits for the statuses of every job submitted so far, without failing.
  // It also gives up once the block has made no progress for stall_limit
  // cycles, so a run against a block that never answers ends in good time.
  task wait_statuses(longint timeout);
    longint limit;
    limit = ctl.cycle + timeout;
    if (last_progress < ctl.cycle) last_progress = ctl.cycle;
    while (open.size() != 0 && ctl.cycle < limit && ctl.cycle - last_progress < stall_limit)
      @(posedge ctl.clk);
  endtask

  task check_idle(string what);
    bit [31:0] status;
    apb.read(REG_STATUS, status);
    if (!status[STATUS_ENC_IDLE]) fail($sformatf("%0s: STATUS.ENC_IDLE clear with no job", what));
  endtask

  // ERROR LOG
  task read_log(output int entries, output bit [31:0] words[5]);
    bit [31:0] stat;
    apb.read(ERRLOG_STAT, stat);
    entries = int'(stat[4:0]);
    for (int i = 0; i < 5; i++) apb.read(ERRLOG_DATA0 + 12'(4 * i), words[i]);
  endtask

  task pop_log();
    apb.write(ERRLOG_POP, 32'h1);
  endtask

  function string counts();
    string text;
    text = $sformatf(
        "%0d encode statuses, %0d frames compared (%0d bits, %0d cut)",
        statuses_seen,
        frames_compared,
        bits_compared,
        cut_frames
    );
    foreach (codes[c]) begin
      fth_job_code_e code;
      code = fth_job_code_e'(c);
      text = {text, $sformatf(", %0s %0d", code.name(), codes[c])};
    end
    return text;
  endfunction
endclass

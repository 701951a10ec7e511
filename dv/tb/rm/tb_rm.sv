module tb_rm;
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_model_pkg::*;
  import tb_rm_pkg::*;

  localparam int FB_DEPTH = 64;
  localparam int FB_CODE_W = 138;  // 128 data, the poison mark and 9 SECDED check bits
  localparam int TIMEOUT = 200000;

  // DUT
  logic                           clk;
  logic                           rst_n;
  logic           [         31:0] now;
  logic                           enc_abort;
  logic                           frame_valid;
  logic                           frame_ready;
  fth_enc_frame_t                 frame;
  logic                           cw_valid;
  logic                           cw_ready;
  fth_cw_beat_t                   cw;
  logic                           cb_tvalid;
  logic                           cb_tready;
  logic           [CB_DATA_W-1:0] cb_tdata;
  logic                           cb_tlast;
  logic           [CB_USER_W-1:0] cb_tuser;
  logic                           estat_valid;
  logic                           estat_ready;
  fth_status_t                    estat;
  logic                           idle;
  logic                           ecc_corr;
  logic                           ecc_uncorr;

  fth_rm u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_now        (now),
      .i_enc_abort  (enc_abort),
      .i_frame_valid(frame_valid),
      .o_frame_ready(frame_ready),
      .i_frame      (frame),
      .i_cw_valid   (cw_valid),
      .o_cw_ready   (cw_ready),
      .i_cw         (cw),
      .o_cb_tvalid  (cb_tvalid),
      .i_cb_tready  (cb_tready),
      .o_cb_tdata   (cb_tdata),
      .o_cb_tlast   (cb_tlast),
      .o_cb_tuser   (cb_tuser),
      .o_estat_valid(estat_valid),
      .i_estat_ready(estat_ready),
      .o_estat      (estat),
      .o_idle       (idle),
      .o_ecc_corr   (ecc_corr),
      .o_ecc_uncorr (ecc_uncorr)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // i_now carries the low bits of an unwrapped count, which can skip ahead
  // over an idle stretch
  longint now_long;
  longint now_skip = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_long <= 0;
    end else begin
      now_long <= now_long + 1 + now_skip;
      now_skip = 0;
    end
  end

  assign now = now_long[31:0];

  // CHECKS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("tb_rm: FAIL %s", what);
    end
  endfunction

  // SHARED STATE
  longint cycle = 0;
  int job_count = 0;
  rm_job src_q[$];  // not yet offered
  rm_job offered;  // header on the port
  rm_job taken_q[$];  // taken, status not yet offered
  rm_job stream_q[$];  // frames still expected on the stream
  rm_job last_beat_job;
  fth_cw_beat_t cw_q[$];
  int src_gap_pct = 20;
  int cw_gap_pct = 20;
  int ready_pct = 70;
  int stat_ready_pct = 70;
  int statuses = 0;
  int frames_done = 0;
  int cuts = 0;
  int no_frames = 0;
  int corr_seen = 0;
  int uncorr_seen = 0;
  bit beat_hold = 1'b0;
  bit stat_hold = 1'b0;
  bit stat_shown = 1'b0;  // a status was on the port in the previous cycle
  logic [CB_DATA_W+CB_USER_W:0] beat_prev;
  fth_status_t stat_prev;
  longint header_take_cycle = -1;
  longint first_offer_cycle = -1;
  longint last_accept_cycle = -1;
  longint bits_accepted = 0;
  bit adding_done = 1'b0;

  // status offers, in i_now cycles
  longint offer_latency = -1;  // last beat taken to status offer
  longint prev_offer = -1;
  int waited_framed = 0;
  int exact_no_frame = 0;
  int shown_late_no_frame = 0;
  longint shown_late_max = 0;
  int bounded_no_frame = 0;
  int abort_at_take = 0;
  int aborted_in_unit = 0;
  int aborted_upstream = 0;

  // SCOREBOARD
  function automatic void on_take(rm_job job);
    job.take_cycle = cycle;
    job.take_now = now_long;
    job.beats_total = (job.e + 63) / 64;
    job.beats_seen = 0;
    job.cut_pending = 1'b0;
    job.stream_done = 1'b0;
    header_take_cycle = cycle;
    if (job.code == JOB_OK) begin
      job.expect_code = job.mem_fault ? JOB_MEM_ERROR : JOB_OK;
      stream_q.push_back(job);
      job.cw_beats(cw_q);
    end else begin
      job.expect_code = job.code;
    end
    taken_q.push_back(job);
  endfunction

  function automatic void end_stream(rm_job job);
    job.stream_done      = 1'b1;
    job.last_offer_cycle = cycle;
    last_beat_job        = job;
    void'(stream_q.pop_front());
  endfunction

  function automatic void on_beat(logic [63:0] data, logic last, logic [15:0] user);
    rm_job        job;
    int           index;
    bit           natural_last;
    int           count;
    bit    [63:0] expected;
    if (stream_q.size() == 0) begin
      check(1'b0, $sformatf("beat with no frame expected, user %04h", user));
      return;
    end
    job          = stream_q[0];
    index        = job.beats_seen;
    natural_last = (index == job.beats_total - 1);
    count        = natural_last ? job.e - 64 * index : 64;
    expected     = job.expected_beat(index);
    if (index == 0) job.first_beat_cycle = cycle;
    if (first_offer_cycle < 0) first_offer_cycle = cycle;
    check(
        user[7:0] == job.tag && int'(user[14:8]) == count, $sformatf(
        "%s beat %0d user %04h, expected tag %02h count %0d", job.name, index, user, job.tag, count
        ));
    if (job.cut_pending) begin
      check(last && user[15], $sformatf(
            "%s beat %0d after the abort is not a cut end", job.name, index));
      check(data == expected, $sformatf("%s cut beat %0d data", job.name, index));
      cuts++;
      end_stream(job);
    end else if (job.mem_fault && user[15]) begin
      check(last, $sformatf("%s error cut without TLAST", job.name));
      cuts++;
      end_stream(job);
    end else begin
      check(!user[15], $sformatf("%s beat %0d abort flag", job.name, index));
      check(last == natural_last, $sformatf("%s beat %0d TLAST %0b", job.name, index, last));
      check(data == expected, $sformatf(
            "%s beat %0d data %016h, expected %016h", job.name, index, data, expected));
      if (natural_last) begin
        frames_done++;
        end_stream(job);
      end
    end
    job.beats_seen++;
  endfunction

  // A whole frame is offered the measured latency after its last beat is
  // taken. A job without a frame is offered two cycles after the later of the
  // previous offer and its settle cycle, however late its status shows. The
  // ports do not show when a buffer error before the first beat settles, so
  // that count is only bounded.
  function automatic void on_status(fth_status_t status, bit port_busy);
    rm_job       job;
    fth_status_t expected;
    longint      shown;
    longint      accept;
    longint      offer;
    longint      start;
    bit          counted;
    if (taken_q.size() == 0) begin
      check(1'b0, "status with no job");
      return;
    end
    job = taken_q.pop_front();
    statuses++;
    expected          = '0;
    expected.ring_idx = job.ring_idx;
    expected.code     = job.expect_code;
    expected.seq_tag  = 16'(job.tag);
    shown             = now_long;
    accept            = job.accept_now;
    counted           = 1'b0;

    // offer cycle
    if (job.beats_seen > 0 && job.expect_code == JOB_OK) begin
      if (offer_latency < 0 && !port_busy) offer_latency = shown - job.last_accept_now;
      check(offer_latency >= 0, $sformatf(
            "%s status waited before any offer latency was measured", job.name));
      offer = job.last_accept_now + offer_latency;
      if (port_busy) begin
        check(shown >= offer, $sformatf(
              "%s status shown %0d cycles after its last beat, before its offer %0d cycles after",
              job.name,
              shown - job.last_accept_now,
              offer_latency
              ));
        waited_framed++;
      end else begin
        check(shown == offer, $sformatf(
              "%s status offered %0d cycles after its last beat, earlier frames %0d",
              job.name,
              shown - job.last_accept_now,
              offer_latency
              ));
      end
    end else if (job.beats_seen > 0) begin
      // The rest of a cut frame is read and dropped before its offer.
      start = job.last_accept_now + ((offer_latency < 0) ? 1 : offer_latency);
      offer = port_busy ? accept + longint'(status.cycles) : shown;
      check(offer >= start && offer <= shown, $sformatf(
            "%s cut frame status cycles %0d outside %0d to %0d",
            job.name,
            status.cycles,
            start - accept,
            shown - accept
            ));
      counted = port_busy;
    end else if (job.settle_now >= 0) begin
      start = (prev_offer > job.settle_now) ? prev_offer : job.settle_now;
      offer = start + 2;
      check(shown >= offer, $sformatf(
            "%s status shown in cycle %0d, before its offer in %0d (settled %0d, previous offer %0d)",
            job.name,
            shown,
            offer,
            job.settle_now,
            prev_offer
            ));
      exact_no_frame++;
      if (shown > offer) shown_late_no_frame++;
      if (shown - offer > shown_late_max) shown_late_max = shown - offer;
      check(longint'(status.cycles) == offer - accept, $sformatf(
            "%s status cycles %0d, expected %0d: settled %0d, previous offer %0d, shown %0d (cycles from acceptance)",
            job.name,
            status.cycles,
            offer - accept,
            job.settle_now - accept,
            (prev_offer < 0) ? -1 : prev_offer - accept,
            shown - accept
            ));
      counted = 1'b1;
    end else begin
      start = job.take_now;
      if (job.fault_now > start) start = job.fault_now;
      if (prev_offer > start) start = prev_offer;
      offer = accept + longint'(status.cycles);
      check(offer >= start + 2 && offer <= shown, $sformatf(
            "%s status cycles %0d outside %0d to %0d (taken %0d, previous offer %0d)",
            job.name,
            status.cycles,
            start + 2 - accept,
            shown - accept,
            job.take_now - accept,
            (prev_offer < 0) ? -1 : prev_offer - accept
            ));
      counted = 1'b1;
      bounded_no_frame++;
    end
    expected.cycles = counted ? status.cycles : 32'(offer - accept);
    prev_offer = offer;

    check(status == expected, $sformatf(
          "%s status ring %0d code %0d tag %0d cycles %0d, expected ring %0d code %0d tag %0d cycles %0d",
          job.name,
          status.ring_idx,
          status.code,
          status.seq_tag,
          status.cycles,
          expected.ring_idx,
          expected.code,
          expected.seq_tag,
          expected.cycles
          ));
    if (job.code == JOB_OK && !job.stream_done) begin
      // Only a planted error may end a frame before its first beat.
      check(job.mem_fault && job.beats_seen == 0 && stream_q.size() > 0 && stream_q[0] == job,
            $sformatf("%s status before its frame ended (%0d beats)", job.name, job.beats_seen));
      if (stream_q.size() > 0 && stream_q[0] == job) void'(stream_q.pop_front());
      if (job.beats_seen == 0) no_frames++;
    end else if (job.code == JOB_OK) begin
      check(job.last_accept_cycle >= 0 && job.last_accept_cycle < cycle, $sformatf(
            "%s status offered before its last beat was taken", job.name));
    end
  endfunction

  // Every job in this unit's hands that has not offered its status and its
  // natural last beat is aborted: no frame when no beat was offered, else a cut.
  function automatic void on_abort();
    foreach (taken_q[i]) begin
      rm_job job;
      job = taken_q[i];
      if (job.code != JOB_OK || job.stream_done) continue;
      job.expect_code = JOB_ABORTED;
      if (job.beats_seen == 0) begin
        foreach (stream_q[k]) begin
          if (stream_q[k] == job) begin
            stream_q.delete(k);
            break;
          end
        end
        job.stream_done = 1'b1;
        job.last_accept_cycle = cycle;
        job.settle_now = now_long;
        aborted_in_unit++;
        no_frames++;
      end else begin
        job.cut_pending = 1'b1;
      end
    end
  endfunction

  // PORT AGENTS
  // One block samples every port so that a take, an offered beat, a status
  // and an abort of the same cycle are seen in that order.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      check(!frame_ready && !cw_ready && !cb_tvalid && !estat_valid,
            "ready or valid high in reset");
      cw_valid    <= 1'b0;
      cb_tready   <= 1'b0;
      estat_ready <= 1'b0;
      beat_hold  = 1'b0;
      stat_hold  = 1'b0;
      stat_shown = 1'b0;
      prev_offer = -1;
    end else begin
      if (ecc_corr) corr_seen++;
      if (ecc_uncorr) uncorr_seen++;

      // header
      if (frame_valid && frame_ready) begin
        on_take(offered);
        offered = null;
        frame_valid <= 1'b0;
      end

      // stream
      if (cb_tvalid) begin
        if (beat_hold) begin
          check(beat_prev == {cb_tdata, cb_tlast, cb_tuser}, "beat changed under backpressure");
        end else begin
          on_beat(cb_tdata, cb_tlast, cb_tuser);
        end
        if (cb_tready) begin
          bits_accepted += cb_tlast ? longint'(cb_tuser[14:8]) : longint'(64);
          last_accept_cycle = cycle;
          if (cb_tlast && last_beat_job != null) begin
            last_beat_job.last_accept_cycle = cycle;
            last_beat_job.last_accept_now = now_long;
            last_beat_job = null;
          end
        end
      end
      beat_hold = cb_tvalid && !cb_tready;
      beat_prev = {cb_tdata, cb_tlast, cb_tuser};

      // status
      if (estat_valid) begin
        if (stat_hold) check(stat_prev == estat, "status changed under backpressure");
        else on_status(estat, stat_shown);
      end
      stat_hold  = estat_valid && !estat_ready;
      stat_shown = estat_valid;
      stat_prev  = estat;

      // abort
      if (enc_abort) begin
        foreach (src_q[i]) begin
          if (src_q[i].code == JOB_OK) begin
            src_q[i].code = JOB_ABORTED;
            src_q[i].abort_now = now_long;
            aborted_upstream++;
          end
        end
        on_abort();
      end

      // next header
      if (offered == null && src_q.size() > 0 && $urandom_range(99) >= src_gap_pct) begin
        offered = src_q.pop_front();
        stamp_ready(offered);
        frame_valid <= 1'b1;
        frame       <= offered.header();
      end

      // codeword beats
      if (!cw_valid || cw_ready) begin
        if (cw_q.size() > 0 && $urandom_range(99) >= cw_gap_pct) begin
          cw_valid <= 1'b1;
          cw       <= cw_q.pop_front();
        end else begin
          cw_valid <= 1'b0;
        end
      end

      cb_tready   <= ($urandom_range(99) < ready_pct);
      estat_ready <= ($urandom_range(99) < stat_ready_pct);
    end
  end

  // JOBS
  function automatic rm_job make_job(int a, int e, string name);
    rm_job job;
    bit    payload[];
    job = new(name);
    random_bits(a, payload);
    if (!job.build(a, e, payload)) return null;
    return job;
  endfunction

  // The stand-in accepts a job when it is added.
  function automatic void add(rm_job job);
    job.id           = job_count;
    job.ring_idx     = 8'(job_count);
    job.tag          = 8'($urandom());
    job.accept_now   = now_long;
    job.accept_cycle = 32'(now_long);
    job_count++;
    src_q.push_back(job);
  endfunction

  // Settle stamp of a header about to be offered, as fth_enc sets it. A
  // failed read settles at acceptance and a job that the stand-in aborted at
  // the pulse or later. Other failed headers settle anywhere from acceptance
  // to the offer, often long before it. A JOB_OK header gets a value that the
  // unit must ignore.
  function automatic void stamp_ready(rm_job job);
    longint from;
    longint span;
    longint ready;
    int     pick;
    from = (job.abort_now >= 0) ? job.abort_now : job.accept_now;
    span = now_long - from;
    pick = $urandom_range(3);
    if (job.code == JOB_OK) begin
      if (pick == 0) ready = longint'($urandom());
      else if (pick == 1) ready = job.accept_now;
      else ready = now_long + longint'($urandom_range(0, 300));
    end else if (job.code == JOB_AXI_ERROR) begin
      ready = from;
    end else if (pick == 0) begin
      ready = from;
    end else if (pick == 1) begin
      ready = from + longint'($urandom_range(0, 32'((span > 40) ? 40 : span)));
    end else if (pick == 2) begin
      ready = now_long;
    end else begin
      ready = from + longint'($urandom_range(0, 32'(span)));
    end
    job.ready_cycle = 32'(ready);
    if (job.code != JOB_OK) job.settle_now = ready;
  endfunction

  function automatic rm_job random_job(string name);
    rm_job job;
    do begin
      int a;
      int e;
      a = (($urandom_range(3) == 0) ? $urandom_range(12, 40) : $urandom_range(12, 1012));
      e = $urandom_range(a + 11, ENC_E_MAX);
      if ($urandom_range(2) == 0) e = $urandom_range(a + 11, a + 700);
      if (e > ENC_E_MAX) e = ENC_E_MAX;
      job = make_job(a, e, name);
    end while (job == null);
    return job;
  endfunction

  function automatic rm_job failed_job(fth_job_code_e code, string name);
    rm_job job;
    job       = new(name);
    job.a     = $urandom_range(12, 1012);
    job.e     = $urandom_range(0, 16383);
    job.n_log = $urandom_range(0, 15);
    job.mode  = $urandom_range(0, 2);
    job.code  = code;
    return job;
  endfunction

  function automatic rm_job short_job(string name);
    rm_job job;
    do job = make_job($urandom_range(12, 60), $urandom_range(80, 700), name); while (job == null);
    return job;
  endfunction

  // SEQUENCING
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_done(string what);
    int waited;
    waited = 0;
    while (src_q.size() > 0 || offered != null || cw_q.size() > 0 || taken_q.size() > 0 ||
           !idle || cw_valid) begin
      @(posedge clk);
      waited++;
      if (waited > TIMEOUT) begin
        check(1'b0, $sformatf(
              "%s: time-out with %0d jobs open, %0d frames open",
              what,
              taken_q.size(),
              stream_q.size()
              ));
        return;
      end
    end
    check(stream_q.size() == 0, $sformatf("%s: frames left open", what));
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    enc_abort = 1'b1;
    @(negedge clk);
    enc_abort = 1'b0;
  endtask

  task automatic reset_unit(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    taken_q.delete();
    stream_q.delete();
    cw_q.delete();
    last_beat_job = null;
    rst_n = 1'b1;
  endtask

  function automatic void report_test(string name, int passed_before, int failed_before);
    $display("tb_rm: %-12s %0d checks, %0d failed", name,
             passed - passed_before + failed - failed_before, failed - failed_before);
  endfunction

  // VECTOR FILE
  function automatic void split(string line, ref string tokens[$]);
    string token;
    token = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte ch;
      ch = line[i];
      if (ch == " " || ch == "\t" || ch == "\n" || ch == 8'd13) begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(ch)};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  function automatic int load_vectors(string path);
    int    fd;
    int    count;
    string line;
    string tokens[$];
    fd = $fopen(path, "r");
    count = 0;
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      rm_job job;
      int    a;
      int    e;
      int    n;
      bit    payload[];
      bit    coded[];
      if (line.len() == 0 || line[0] == "#") continue;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens.size() != 9) begin
        check(1'b0, $sformatf("unparsed vector line: %s", line));
        continue;
      end
      a = tokens[1].atoi();
      e = tokens[2].atoi();
      n = tokens[3].atoi();
      payload = new[tokens[7].len()];
      coded = new[tokens[8].len()];
      foreach (payload[i]) payload[i] = (tokens[7][i] == "1");
      foreach (coded[i]) coded[i] = (tokens[8][i] == "1");
      job = new(tokens[0]);
      if (!job.build(a, e, payload) || payload.size() != a || coded.size() != e) begin
        check(1'b0, $sformatf("%s: vector outside the legal set or malformed", tokens[0]));
        continue;
      end
      check(job.n == n, $sformatf("%s: model N %0d, vector N %0d", tokens[0], job.n, n));
      check(job.coded == coded, $sformatf("%s: model coded bits differ from the vector", tokens[0]
            ));
      job.coded = coded;
      add(job);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // FLIPS
  task automatic flip_fbuf_word(int addr, int bits);
    int first_bit;
    first_bit = $urandom_range(0, FB_CODE_W - 1);
    for (int i = 0; i < bits; i++) begin
      u_dut.u_fbuf.u_ram.g_macro.g_row[0].g_col[0].u_cell.g_macro.u_macro.flip_bit(
          6'(addr), 8'((first_bit + 37 * i) % FB_CODE_W));
    end
  endtask

  // Waits until the ring holds unread words, and returns the newest but one.
  task automatic pick_unread_word(output int addr);
    while (u_dut.u_fbuf.used_r < 7'd20) @(posedge clk);
    @(negedge clk);
    addr = (int'(u_dut.u_fbuf.rd_ptr_r) + int'(u_dut.u_fbuf.used_r) - 2) % FB_DEPTH;
  endtask

  // Status READY stays low while two frames and a run of failed headers
  // queue, so every failed header but the first waits behind another one.
  task automatic held_round(string name, int failed_count, int ready_after);
    rm_job job;
    int    waited;
    stat_ready_pct = 0;
    add(short_job({name, "_first"}));
    job = short_job({name, "_second"});
    add(job);
    for (int i = 0; i < failed_count; i++) begin
      if (i % 2 == 0) add(failed_job(JOB_ILLEGAL, {name, "_illegal"}));
      else add(failed_job(JOB_AXI_ERROR, {name, "_axi_error"}));
    end
    waited = 0;
    while ((job.last_accept_cycle < 0 || taken_q.size() > 0 && src_q.size() > 0) &&
           waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(job.last_accept_cycle >= 0, $sformatf(
          "%s_second: last beat never taken with the status port held", name));
    wait_cycles($urandom_range(4, 60));
    stat_ready_pct = ready_after;
    wait_done(name);
  endtask

  // A pulse while the first status waits for ring space and jobs with and
  // without a frame queue behind it, in the unit and, in the later rounds,
  // in the stand-in as well. In odd rounds the pulse falls in the cycle a
  // JOB_OK header is taken, if one is.
  task automatic abort_wait_round(int round);
    rm_job         job;
    int            waited;
    fth_job_code_e codes  [$];
    stat_ready_pct = 0;
    job = short_job("wait_first");
    add(job);
    codes = '{JOB_OK, JOB_OK, JOB_OK, JOB_ILLEGAL, JOB_AXI_ERROR, JOB_MEM_ERROR, JOB_OK};
    if (round >= 4) codes = {codes, JOB_OK, JOB_ILLEGAL, JOB_OK, JOB_AXI_ERROR, JOB_OK, JOB_OK};
    codes.shuffle();
    foreach (codes[i]) begin
      case (codes[i])
        JOB_ILLEGAL: add(failed_job(JOB_ILLEGAL, "wait_illegal"));
        JOB_AXI_ERROR: add(failed_job(JOB_AXI_ERROR, "wait_axi_error"));
        JOB_MEM_ERROR: add(failed_job(JOB_MEM_ERROR, "wait_mem_error"));
        default: add(short_job("wait_ok"));
      endcase
    end
    waited = 0;
    while (job.last_accept_cycle < 0 && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(job.last_accept_cycle >= 0,
          "wait_first: last beat never taken with the status port held");
    @(negedge clk);
    if (round % 2 == 1) begin
      add(short_job("wait_take"));
      waited = 0;
      while (!(frame_valid && frame_ready && offered != null && offered.code == JOB_OK) &&
             waited < 300) begin
        @(negedge clk);
        waited++;
      end
      if (waited < 300) abort_at_take++;
    end else begin
      repeat ((round % 4 == 0) ? $urandom_range(0, 40) : $urandom_range(80, 150)) @(negedge clk);
    end
    enc_abort = 1'b1;
    @(negedge clk);
    enc_abort = 1'b0;
    wait_cycles($urandom_range(4, 60));
    stat_ready_pct = (round % 4 < 2) ? 100 : 30;
    wait_done("abort_wait");
  endtask

  // Lets i_now run on over a stretch in which no port moves. It moves in
  // steps of 2^28 with two cycles between, so that a unit that compares it
  // with its own stamps in every cycle sees each part of the stretch.
  task automatic skip_time(longint cycles);
    longint left;
    left = cycles;
    while (left > 0) begin
      @(negedge clk);
      now_skip = (left > (64'd1 << 28)) ? (64'd1 << 28) : left;
      left -= now_skip;
      @(negedge clk);
    end
  endtask

  function automatic longint skip_to_wrap(int margin);
    longint low;
    low = now_long & 64'hFFFF_FFFF;
    return 64'h1_0000_0000 - longint'(margin) - low - 1;
  endfunction

  task automatic time_cases();
    rm_job job;
    ready_pct   = 100;
    src_gap_pct = 0;

    // wrap of i_now under a run of jobs
    wait_done("wrap");
    skip_time(skip_to_wrap($urandom_range(10, 80)));
    for (int i = 0; i < 12; i++) begin
      case (i % 4)
        0: add(failed_job(JOB_ILLEGAL, "wrap_illegal"));
        1: add(failed_job(JOB_AXI_ERROR, "wrap_axi_error"));
        default: add(short_job("wrap_ok"));
      endcase
    end
    wait_cycles($urandom_range(20, 120));
    pulse_abort();
    add(failed_job(JOB_ILLEGAL, "wrap_illegal"));
    add(short_job("wrap_ok"));
    wait_done("wrap");
    check(now < 32'h8000_0000, $sformatf("wrap: i_now %08h at the end, no wrap under the jobs", now
          ));

    // long idle with the unit empty
    skip_time(64'h8000_0000 + longint'($urandom_range(0, 1 << 29)));
    add(failed_job(JOB_AXI_ERROR, "idle_axi_error"));
    wait_done("idle");
    skip_time(64'h8000_0000 + longint'($urandom_range(0, 1 << 29)));
    add(failed_job(JOB_ILLEGAL, "idle_illegal"));
    add(short_job("idle_ok"));
    wait_done("idle");

    // header held upstream over a long idle, its count still below 2^31
    src_gap_pct = 100;
    add(failed_job(JOB_MEM_ERROR, "idle_upstream"));
    wait_cycles(4);
    skip_time(64'h4000_0000 + longint'($urandom_range(0, 1 << 29)));
    src_gap_pct = 0;
    wait_done("idle_upstream");

    // status held for ring space over a long idle
    stat_ready_pct = 0;
    job = short_job("idle_held");
    add(job);
    while (job.last_accept_cycle < 0) @(posedge clk);
    wait_cycles(10);
    skip_time(64'h8000_0000 + longint'($urandom_range(0, 1 << 29)));
    add(failed_job(JOB_AXI_ERROR, "idle_held_axi_error"));
    add(short_job("idle_held_next"));
    add(failed_job(JOB_ILLEGAL, "idle_held_illegal"));
    wait_cycles(20);
    stat_ready_pct = 100;
    wait_done("idle_held");

    stat_ready_pct = 70;
    ready_pct      = 70;
    src_gap_pct    = 20;
  endtask

  function automatic void finish_run();
    $display("tb_rm: %0d statuses, %0d full frames, %0d cut, %0d without a frame", statuses,
             frames_done, cuts, no_frames);
    $display("tb_rm: status offered %0d cycles after the last beat, %0d whole frames shown later",
             offer_latency, waited_framed);
    $display(
        "tb_rm: %0d counts of jobs without a frame checked exactly, %0d of them shown after the offer, by up to %0d cycles, and %0d bounded",
        exact_no_frame, shown_late_no_frame, shown_late_max, bounded_no_frame);
    $display("tb_rm: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rm: %0d checks failed", failed);
    $finish;
  endfunction

  // TESTS
  string vector_dir;
  int    before_pass;
  int    before_fail;

  initial begin
    rm_job  job;
    rm_job  long_job;
    int     addr;
    int     count;
    int     corr_before;
    int     uncorr_before;
    longint release_cycle;
    int     before_unit;
    int     before_upstream;
    int     a_values        [4];
    int     e_values        [6];

    e_values = '{8192, 4096, 1024, 512, 256, 128};
    if (!$value$plusargs("vectors_dir=%s", vector_dir)) vector_dir = "dv/tests/cases";
    rst_n        = 1'b0;
    enc_abort    = 1'b0;
    frame_valid  = 1'b0;
    cw_valid     = 1'b0;
    frame        = '0;
    cw           = '0;

    // first cycle after reset
    before_pass  = passed;
    before_fail  = failed;
    job          = make_job(200, 8192, "first");
    job.id       = job_count;
    job.ring_idx = 8'(job_count);
    job.tag      = 8'hA5;
    job_count++;
    job.accept_cycle = 0;
    job.accept_now   = 0;
    stamp_ready(job);
    offered = job;
    frame = job.header();
    frame_valid = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
    @(posedge clk);
    #0;
    check(header_take_cycle == release_cycle, $sformatf(
          "header taken in cycle %0d, reset ended in cycle %0d", header_take_cycle, release_cycle));
    wait_done("first");
    report_test("first_cycle", before_pass, before_fail);

    // i_now wrap and long stretches without an offer, alone
    if ($test$plusargs("time_only")) begin
      before_pass = passed;
      before_fail = failed;
      time_cases();
      report_test("time", before_pass, before_fail);
      finish_run();
    end

    // vectors
    before_pass = passed;
    before_fail = failed;
    count = load_vectors({vector_dir, "/uci_vectors.txt"});
    wait_done("vectors");
    $display("tb_rm: %0d vectors run", count);
    report_test("vectors", before_pass, before_fail);

    // every N in every mode it has
    before_pass = passed;
    before_fail = failed;
    begin
      int found [int];
      int tries;
      tries = 0;
      while (found.size() < 15 && tries < 4000) begin
        int n_log;
        int a;
        int e;
        n_log = $urandom_range(5, 10);
        a = (n_log < 8) ? $urandom_range(12, 20) : $urandom_range(12, 359);
        e = $urandom_range((1 << n_log) / 2, (1 << n_log) * 2);
        job = make_job(a, e, "every_n");
        tries++;
        if (job == null) continue;
        if (found.exists(job.n_log * 4 + job.mode) && found[job.n_log*4+job.mode] >= 3) continue;
        if (!found.exists(job.n_log * 4 + job.mode)) found[job.n_log*4+job.mode] = 0;
        found[job.n_log*4+job.mode]++;
        job.name = $sformatf("n%0d_m%0d", job.n, job.mode);
        add(job);
      end
      $display("tb_rm: %0d code size and mode pairs after %0d draws", found.size(), tries);
      check(found.size() >= 15, "every N from 32 to 1024 with each mode it allows");
    end
    wait_done("every_n");
    report_test("every_n", before_pass, before_fail);

    // boundaries
    before_pass = passed;
    before_fail = failed;
    a_values = '{12, 100, 200, 359};
    foreach (a_values[i]) begin
      job = make_job(a_values[i], 8192, "e8192");
      if (job != null) add(job);
    end
    for (int n_log = 6; n_log <= 10; n_log++) begin
      for (int delta = -1; delta <= 1; delta++) begin
        int e;
        e   = (1 << n_log) + delta;
        job = make_job((e / 3 > 359) ? 300 : ((e / 3 < 12) ? 12 : e / 3), e, $sformatf("e%0d", e));
        if (job != null) add(job);
        job = make_job((e / 8 < 12) ? 12 : e / 8, e, $sformatf("e%0d", e));
        if (job != null) add(job);
      end
    end
    a_values = '{20, 50, 100, 300};
    foreach (a_values[i]) begin
      int k;
      int e_edge;
      k = a_values[i] + 11;
      e_edge = (16 * k + 6) / 7;  // smallest E that punctures
      for (int delta = -1; delta <= 1; delta++) begin
        job = make_job(a_values[i], e_edge + delta, $sformatf("edge_k%0d_e%0d", k, e_edge + delta));
        if (job != null) add(job);
      end
    end
    wait_done("boundaries");
    report_test("boundaries", before_pass, before_fail);

    // frames of one group between long ones, back to back
    before_pass = passed;
    before_fail = failed;
    ready_pct   = 100;
    src_gap_pct = 0;
    cw_gap_pct  = 0;
    for (int i = 0; i < 120; i++) begin
      do begin
        if ($urandom_range(2) == 0)
          job = make_job($urandom_range(12, 60), $urandom_range(80, 700), "short_mix");
        else job = make_job($urandom_range(12, 19), $urandom_range(18, 40), "single_group");
      end while (job == null);
      add(job);
    end
    wait_done("single_group");
    ready_pct   = 70;
    src_gap_pct = 20;
    cw_gap_pct  = 20;
    report_test("short", before_pass, before_fail);

    // failed headers between good ones
    before_pass = passed;
    before_fail = failed;
    for (int i = 0; i < 60; i++) begin
      case ($urandom_range(
          5
      ))
        0: add(failed_job(JOB_ILLEGAL, "illegal"));
        1: add(failed_job(JOB_AXI_ERROR, "axi_error"));
        2: add(failed_job(JOB_MEM_ERROR, "mem_error"));
        3: add(failed_job(JOB_ABORTED, "enc_aborted"));
        default: add(random_job("between"));
      endcase
    end
    wait_done("failed_headers");
    report_test("failed_hdrs", before_pass, before_fail);

    // random jobs under random stalls
    before_pass = passed;
    before_fail = failed;
    for (int i = 0; i < 300; i++) begin
      src_gap_pct = $urandom_range(0, 50);
      if ($urandom_range(9) == 0) add(failed_job(JOB_ILLEGAL, "illegal"));
      else add(random_job("random"));
    end
    ready_pct = 50;
    wait_done("random");
    ready_pct   = 70;
    src_gap_pct = 20;
    report_test("random", before_pass, before_fail);

    // statuses queued behind a held port
    before_pass = passed;
    before_fail = failed;
    ready_pct   = 100;
    src_gap_pct = 0;
    for (int round = 0; round < 8; round++) begin
      held_round("held", (round % 2 == 0) ? 2 : 1, (round < 4) ? 100 : 30);
    end
    report_test("held_status", before_pass, before_fail);

    // runs of failed headers behind a held status
    before_pass = passed;
    before_fail = failed;
    for (int round = 0; round < 4; round++) begin
      held_round("chain", (round % 2 == 1) ? 3 : 2, (round < 2) ? 100 : 30);
    end
    report_test("held_chain", before_pass, before_fail);

    // abort while a status waits for ring space
    before_pass = passed;
    before_fail = failed;
    before_unit = aborted_in_unit;
    before_upstream = aborted_upstream;
    for (int round = 0; round < 8; round++) abort_wait_round(round);
    stat_ready_pct = 70;
    ready_pct      = 70;
    src_gap_pct    = 20;
    $display(
        "tb_rm: abort_wait: %0d jobs aborted in the unit, %0d upstream, %0d pulses in a take cycle",
        aborted_in_unit - before_unit, aborted_upstream - before_upstream, abort_at_take);
    report_test("abort_wait", before_pass, before_fail);

    // abort before any beat
    before_pass = passed;
    before_fail = failed;
    for (int i = 0; i < 4; i++) add(random_job("abort_before"));
    while (taken_q.size() == 0) @(posedge clk);
    pulse_abort();
    wait_done("abort_before");

    // abort in mid-frame
    ready_pct = 20;
    add(make_job(200, 8192, "abort_during"));
    add(random_job("abort_during_next"));
    while (stream_q.size() == 0 || stream_q[0].beats_seen < 10) @(posedge clk);
    pulse_abort();
    ready_pct = 70;
    wait_done("abort_during");

    // abort after the last beat, before the status
    stat_ready_pct = 0;
    job = make_job(100, 1000, "abort_after");
    add(job);
    while (!job.stream_done || job.last_accept_cycle < 0) @(posedge clk);
    wait_cycles(3);
    pulse_abort();
    stat_ready_pct = 70;
    wait_done("abort_after");
    check(job.expect_code == JOB_OK, "a frame whose last beat was offered keeps JOB_OK");

    // random aborts under load
    ready_pct = 40;
    fork
      begin
        // Jobs reach the stand-in one at a time, as fth_enc would accept them,
        // so that a pulse leaves later jobs alone.
        for (int i = 0; i < 300; i++) begin
          while (src_q.size() > 1) @(posedge clk);
          if ($urandom_range(9) == 0) add(failed_job(JOB_AXI_ERROR, "axi_error"));
          else add(random_job("abort_random"));
        end
        adding_done = 1'b1;
      end
      begin
        while (!adding_done) begin
          wait_cycles($urandom_range(5, 600));
          pulse_abort();
        end
      end
    join
    wait_done("abort_random");
    ready_pct = 70;
    $display("tb_rm: %0d cut frames, %0d jobs without a frame so far", cuts, no_frames);
    report_test("abort", before_pass, before_fail);

    // codeword parity error before the frame starts
    before_pass = passed;
    before_fail = failed;
    uncorr_before = uncorr_seen;
    ready_pct = 0;
    long_job = make_job(200, 8192, "flip_cw_first");
    add(long_job);
    job = make_job(100, 2000, "flip_cw");
    add(job);
    while (!(job.take_cycle > 0 && cw_q.size() == 0 && !cw_valid &&
             u_dut.u_cw_store.full_r[u_dut.walk_bank_r] && !u_dut.u_walk.active_r == 1'b0))
    @(posedge clk);
    @(negedge clk);
    u_dut.u_cw_store.flip_bit(u_dut.walk_bank_r, 4'($urandom_range(0, 15)), 6'($urandom_range(0, 63
                              )));
    job.mem_fault = 1'b1;
    job.fault_now = now_long;
    job.expect_code = JOB_MEM_ERROR;
    ready_pct = 70;
    wait_done("flip_cw");
    check(job.beats_seen == 0, "codeword parity error before the first beat sends no frame");
    check(uncorr_seen == uncorr_before + 1, $sformatf(
          "one uncorrectable pulse for the codeword error, saw %0d", uncorr_seen - uncorr_before));

    // single flip in the frame buffer
    corr_before = corr_seen;
    ready_pct = 0;
    job = make_job(200, 8192, "flip_fb_single");
    add(job);
    pick_unread_word(addr);
    flip_fbuf_word(addr, 1);
    ready_pct = 70;
    wait_done("flip_fb_single");
    check(corr_seen == corr_before + 1, $sformatf(
          "corrected pulses %0d, expected 1", corr_seen - corr_before));

    // double flip in the frame buffer after the first beat
    uncorr_before = uncorr_seen;
    ready_pct = 0;
    job = make_job(200, 8192, "flip_fb_double");
    add(job);
    pick_unread_word(addr);
    flip_fbuf_word(addr, 2);
    job.mem_fault = 1'b1;
    job.expect_code = JOB_MEM_ERROR;
    ready_pct = 70;
    wait_done("flip_fb_double");
    check(job.beats_seen > 0 && job.beats_seen < job.beats_total, $sformatf(
          "uncorrectable word cuts the frame (%0d of %0d beats)", job.beats_seen, job.beats_total));
    check(uncorr_seen == uncorr_before + 1, $sformatf(
          "uncorrectable pulses %0d, expected 1", uncorr_seen - uncorr_before));
    add(random_job("after_flips"));
    wait_done("after_flips");
    report_test("flips", before_pass, before_fail);

    // reset in mid-frame, a header waiting through it
    before_pass = passed;
    before_fail = failed;
    ready_pct   = 30;
    add(make_job(200, 8192, "reset_victim"));
    add(random_job("reset_victim_next"));
    while (stream_q.size() == 0 || stream_q[0].beats_seen < 8) @(posedge clk);
    job = make_job(150, 3000, "after_reset");
    job.id = job_count;
    job.ring_idx = 8'(job_count);
    job.tag = 8'h3C;
    job_count++;
    @(negedge clk);
    rst_n = 1'b0;
    src_q.delete();
    wait_cycles(1);
    @(negedge clk);
    offered = job;
    job.accept_cycle = 0;
    job.accept_now = 0;
    stamp_ready(job);
    frame = job.header();
    frame_valid = 1'b1;
    cw_valid = 1'b0;
    repeat (3) @(negedge clk);
    taken_q.delete();
    stream_q.delete();
    cw_q.delete();
    last_beat_job = null;
    rst_n = 1'b1;
    release_cycle = cycle;
    @(posedge clk);
    #0;
    check(header_take_cycle == release_cycle, "header taken in the first cycle after a reset");
    add(random_job("after_reset_next"));
    wait_done("reset");
    report_test("reset", before_pass, before_fail);

    // throughput of back-to-back frames with TREADY high
    ready_pct = 100;
    stat_ready_pct = 100;
    src_gap_pct = 0;
    cw_gap_pct = 0;
    foreach (e_values[i]) begin
      int     frames;
      longint bits_before;
      frames = (e_values[i] >= 4096) ? 12 : 32;
      wait_done("throughput");
      wait_cycles(4);
      first_offer_cycle = -1;
      bits_before = bits_accepted;
      for (int f = 0; f < frames; f++) begin
        job = make_job((e_values[i] >= 1088) ? 200 : e_values[i] / 4, e_values[i], "throughput");
        add(job);
      end
      wait_done("throughput");
      $display(
          "tb_rm: throughput E = %0d (N = %0d): %0.2f coded bits per cycle over %0d frames",
          e_values[i], job.n,
          real'(bits_accepted - bits_before) / real'(last_accept_cycle - first_offer_cycle + 1),
          frames);
    end

    // header to last beat, N = 1024, E = 8192
    wait_cycles(10);
    job = make_job(200, 8192, "latency");
    add(job);
    wait_done("latency");
    $display("tb_rm: N = %0d, E = 8192: %0d cycles from header to last beat, first beat after %0d",
             job.n, job.last_accept_cycle - job.take_cycle, job.first_beat_cycle - job.take_cycle);

    finish_run();
  end

  initial begin
    #20000000;
    $display("tb_rm: time-out");
    $display("tb_rm: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_rm: time-out");
  end

endmodule

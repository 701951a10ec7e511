module tb_srch_model;

  import fth_pkg::*;
  import fth_model_pkg::*;
  import fth_model_dec_pkg::*;
  import fth_model_srch_pkg::*;

  int passed;
  int failed;
  int thresholds[NUM_AL] = '{default: PM_MAX};

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_srch_model: FAIL %0s", what);
    end
  endfunction

  // A legal descriptor: sizes 40 and 84, RNTIs 0 to 2, three candidates
  function automatic fth_srch_desc base_desc();
    fth_srch_desc desc;
    desc = new();
    desc.size_valid = 4'b0011;
    desc.a[0] = 8'd40;
    desc.a[1] = 8'd84;
    desc.rnti_valid = 8'b0000_0111;
    desc.rnti[0] = 16'hFFFF;
    desc.rnti[1] = 16'h1234;
    desc.rnti[2] = 16'h4321;
    desc.rnti_mask[0] = 8'b0000_0011;
    desc.rnti_mask[1] = 8'b0000_0100;
    desc.cand_addr = 40'h10_0000_0100;
    desc.result_addr = 40'h10_0000_1000;
    desc.add_candidate(AL_1, 0, 4'b0011);
    desc.add_candidate(AL_2, 2, 4'b0001);
    desc.add_candidate(AL_16, 16, 4'b0011);
    return desc;
  endfunction

  function automatic fth_srch_batch make_batch(fth_srch_desc desc, int seq);
    fth_srch_batch batch;
    batch = new(desc, seq % 8, seq, thresholds);
    return batch;
  endfunction

  function automatic bit only_rule(fth_srch_desc desc, fth_srch_rule_e rule);
    bit [NUM_RULES-1:0] want;
    want = '0;
    want[rule] = 1'b1;
    return desc.violations() == want;
  endfunction

  // PACKING
  task automatic test_packing();
    fth_srch_desc desc;
    fth_srch_desc copy;
    fth_beat_t beats[DESC_BEATS];
    fth_beat_t table_beats[$];

    desc = base_desc();
    desc.cand_et = 1'b1;
    desc.deadline = 32'hDEAD_0042;
    desc.rnti[7] = 16'hA5C3;
    desc.pack(beats);
    check(beats[0][6:0] == 3 && beats[0][7] && beats[0][11:8] == 4'b0011,
          "beat 0 counts and flags");
    check(beats[0][23:16] == 8'h07 && beats[0][63:32] == 32'hDEAD_0042,
          "beat 0 RNTIs and deadline");
    check(
        beats[0][71:64] == 40 && beats[0][79:72] == 84 && beats[0][103:96] == 8'h03 &&
          beats[0][111:104] == 8'h04,
        "beat 0 sizes and masks");
    check(beats[1][15:0] == 16'hFFFF && beats[1][127:112] == 16'hA5C3, "beat 1 RNTIs");
    check(beats[2][39:0] == 40'h10_0000_0100 && beats[2][103:64] == 40'h10_0000_1000,
          "beat 2 addresses");
    check(beats[3] == '0 && beats[0][15:12] == 0 && beats[0][31:24] == 0, "reserved bits zero");

    copy = new();
    copy.unpack(beats);
    check(
        copy.cand_count == 3 && copy.cand_et && copy.deadline == 32'hDEAD_0042 &&
          copy.a[1] == 84 && copy.rnti_mask[1] == 8'h04 && copy.rnti[7] == 16'hA5C3 &&
          copy.result_addr == desc.result_addr,
        "descriptor round trip");

    desc.pack_table(table_beats);
    check(table_beats.size() == 1, "three entries fill one table beat");
    check(
        table_beats[0][15:0] == 16'h0c00 && table_beats[0][31:16] == 16'h0411 &&
          table_beats[0][47:32] == 16'h0c84,
        "table entry layout");
    copy.unpack_table(table_beats, 3);
    check(copy.violations() == '0, "unpacked table is legal");
  endtask

  // LEGALITY
  task automatic test_rules();
    fth_srch_desc desc;

    desc = base_desc();
    check(desc.violations() == '0, "base descriptor legal");
    check(desc.hypothesis_count() == 5, "base descriptor has five hypotheses");

    // Candidate count
    desc = base_desc();
    desc.cand_count = 0;
    check(desc.violations() [RULE_CAND_COUNT], "CAND_COUNT 0");
    desc = new();
    desc.size_valid = 4'b0001;
    desc.a[0] = 8'd20;
    desc.rnti_valid = 8'b1;
    desc.rnti_mask[0] = 8'b1;
    for (int c = 0; c < 64; c++) desc.add_candidate(AL_4, c, 4'b0001);
    check(desc.violations() == '0, "64 candidates and 64 hypotheses legal");
    desc.add_candidate(AL_4, 64, 4'b0000);
    check(only_rule(desc, RULE_CAND_COUNT), "CAND_COUNT 65");

    // Hypothesis count
    desc = base_desc();
    foreach (desc.table_entries[c]) desc.table_entries[c][13:10] = 4'b0000;
    check(only_rule(desc, RULE_HYP_COUNT), "hypothesis count 0");
    desc = base_desc();
    desc.table_entries = {};
    desc.size_valid = 4'b1111;
    desc.a[2] = 8'd12;
    desc.a[3] = 8'd60;
    desc.rnti_mask[2] = 8'b1;
    desc.rnti_mask[3] = 8'b1;
    for (int c = 0; c < 17; c++) desc.add_candidate(AL_8, c, 4'b1111);
    check(only_rule(desc, RULE_HYP_COUNT), "hypothesis count 68");
    desc.table_entries[16][13:10] = 4'b0000;
    check(desc.violations() == '0, "64 hypotheses and an empty candidate legal");

    // Payload size
    desc = base_desc();
    desc.a[0] = 8'd11;
    check(only_rule(desc, RULE_SIZE_A), "A 11");
    desc.a[0] = 8'd12;
    check(desc.violations() == '0, "A 12 legal");
    desc = base_desc();
    desc.table_entries[0][13:10] = 4'b0001;
    desc.a[1] = 8'd141;
    check(only_rule(desc, RULE_SIZE_A), "A 141");
    desc.a[1] = 8'd140;
    check(desc.violations() == '0, "A 140 legal at AL 16");
    desc = base_desc();
    desc.a[3] = 8'd0;
    check(desc.violations() == '0, "A of a size that is not valid is ignored");

    // Candidate sizes and aggregation level
    desc = base_desc();
    desc.table_entries[1][13:10] = 4'b0101;
    check(only_rule(desc, RULE_CAND_SIZE), "candidate enables a size that is not valid");
    desc = base_desc();
    desc.table_entries[2][2:0] = 3'd5;
    check(only_rule(desc, RULE_CAND_AL), "aggregation level code 5");
    desc.table_entries[2][2:0] = 3'd7;
    check(only_rule(desc, RULE_CAND_AL), "aggregation level code 7");

    // Code rate: A + 24 = 108 is the largest legal payload at AL 1
    desc = base_desc();
    desc.a[1] = 8'd85;
    check(only_rule(desc, RULE_CODE_RATE), "A 85 at AL 1");
    desc.table_entries[0][13:10] = 4'b0001;
    check(desc.violations() == '0, "A 85 legal when only AL 16 enables it");

    // RNTIs
    desc = base_desc();
    desc.rnti[2] = desc.rnti[1];
    check(only_rule(desc, RULE_RNTI_REPEAT), "repeated valid RNTI");
    desc = base_desc();
    desc.rnti[5] = desc.rnti[1];
    check(desc.violations() == '0, "repeat of an RNTI that is not valid is legal");
    desc = base_desc();
    desc.rnti_mask[1] = 8'h00;
    check(only_rule(desc, RULE_MASK_ZERO), "zero RNTI mask");
    desc = base_desc();
    desc.rnti_mask[0] = 8'b0000_1001;
    check(only_rule(desc, RULE_MASK_INVALID), "mask selects an RNTI that is not valid");
    desc = base_desc();
    desc.rnti_mask[3] = 8'b1000_0000;
    check(desc.violations() == '0, "mask of a size that is not valid is ignored");

    // Alignment
    desc = base_desc();
    desc.cand_addr[3:0] = 4'h8;
    check(only_rule(desc, RULE_ALIGN), "CAND_ADDR misaligned");
    desc = base_desc();
    desc.result_addr[0] = 1'b1;
    check(only_rule(desc, RULE_ALIGN), "RESULT_ADDR misaligned");
  endtask

  // EXPANSION
  task automatic test_expansion();
    fth_srch_desc desc;
    fth_srch_hyp hyps[$];
    int want_cand[$] = '{0, 0, 1, 2, 2, 2, 2};
    int want_size[$] = '{1, 3, 0, 0, 1, 2, 3};
    bit ok;

    desc = new();
    desc.size_valid = 4'b1111;
    desc.a = '{8'd20, 8'd30, 8'd40, 8'd50};
    desc.rnti_valid = 8'b11;
    desc.rnti = '{16'h1, 16'h2, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0, 16'h0};
    desc.rnti_mask = '{8'b01, 8'b10, 8'b11, 8'b01};
    desc.add_candidate(AL_4, 8, 4'b1010);
    desc.add_candidate(AL_2, 3, 4'b0001);
    desc.add_candidate(AL_8, 40, 4'b1111);
    desc.expand(hyps);

    ok = hyps.size() == 7;
    foreach (hyps[h]) begin
      if (h < 7 && (hyps[h].index != h || hyps[h].cand != want_cand[h] ||
                    hyps[h].size != want_size[h])) begin
        ok = 1'b0;
      end
    end
    check(ok, "candidate-major expansion order");
    check(
        hyps[1].a == 50 && hyps[1].e == 432 && hyps[1].al_code == int'(AL_4) &&
          hyps[1].start_cce == 8 && hyps[1].rnti_en == 8'b01,
        "hypothesis fields");
    check(hyps[6].e == 864 && hyps[2].e == 216, "E of AL 8 and AL 2");
  endtask

  function automatic bit same_bits(bit left[], bit right[]);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[i]) if (left[i] != right[i]) return 1'b0;
    return 1'b1;
  endfunction

  // RECORDS, SUMMARY AND STATUS
  function automatic fth_dec_result hand_result(fth_hyp_code_e code, int metric, int rnti_idx,
                                                int a, int k, int seed);
    fth_dec_result result;
    result = new();
    result.code = code;
    result.metric = metric;
    result.rnti_idx = rnti_idx;
    result.cbits = new[k];
    result.payload = new[a];
    foreach (result.cbits[i]) result.cbits[i] = bit'(((i * 7 + seed) % 5) == 1);
    foreach (result.payload[j]) result.payload[j] = bit'(((j * 3 + seed) % 4) == 0);
    return result;
  endfunction

  task automatic test_records();
    fth_srch_desc desc;
    fth_srch_batch batch;
    fth_beat_t beat0;
    fth_beat_t beat1;
    fth_beat_t summary[$];
    fth_beat_t status;
    int detected_metric[5] = '{300, 120, 0, 120, 500};

    // Hypotheses 0..4: (0,0) (0,1) (1,0) (2,0) (2,1) with sizes 40 and 84
    desc  = base_desc();
    batch = make_batch(desc, 9);
    foreach (batch.llr_state[c]) batch.llr_state[c] = LLR_GOOD;
    batch.dec[0] = hand_result(HYP_DETECTED, detected_metric[0], 1, 40, 64, 1);
    batch.dec[1] = hand_result(HYP_DETECTED, detected_metric[1], 2, 84, 108, 2);
    batch.dec[2] = hand_result(HYP_CRC_FAIL, 0, 0, 40, 64, 3);
    batch.dec[3] = hand_result(HYP_DETECTED, detected_metric[3], 1, 40, 64, 1);
    batch.dec[4] = hand_result(HYP_THRESHOLD, detected_metric[4], 2, 84, 108, 5);

    // Record layout
    batch.build_record(1, HYP_DETECTED, 1'b0, beat0, beat1);
    check(
        beat0[3:0] == HYP_DETECTED && beat0[13:8] == 1 && beat0[19:14] == 0 &&
          beat0[21:20] == 1 && beat0[24:22] == AL_1 && beat0[27:25] == 2 &&
          beat0[39:32] == 84 && beat0[51:40] == 120,
        "record header fields");
    check(
        beat0[64] == batch.dec[1].payload[0] && beat0[127] == batch.dec[1].payload[63] &&
          beat1[0] == batch.dec[1].payload[64] && beat1[19] == batch.dec[1].payload[83] &&
          beat1[127:20] == '0,
        "record payload bits and zero fill above A");
    batch.build_record(2, HYP_CRC_FAIL, 1'b0, beat0, beat1);
    check(beat0[127:40] == '0 && beat0[27:25] == 0 && beat1 == '0,
          "no payload, metric or RNTI without a CRC pass");

    // Record checks
    batch.build_record(0, HYP_DETECTED, 1'b0, beat0, beat1);
    check(batch.check_record(0, beat0, beat1) == "", "model record accepted");
    beat0[70] = !beat0[70];
    check(batch.check_record(0, beat0, beat1) != "", "payload error caught");
    batch.build_record(0, HYP_SKIPPED, 1'b0, beat0, beat1);
    check(batch.check_record(0, beat0, beat1) != "", "skip refused without CAND_ET");
    batch.build_record(0, HYP_ABORTED, 1'b0, beat0, beat1);
    check(batch.check_record(0, beat0, beat1) != "", "abort refused without deadline or abort");
    batch.build_record(0, HYP_DETECTED, 1'b1, beat0, beat1);
    check(batch.check_record(0, beat0, beat1) != "", "corrected flag refused without injection");

    // Candidate-level early termination: hypothesis 4 may be skipped by 3
    desc.cand_et = 1'b1;
    check(batch.allowed(4) == (code_bit(HYP_THRESHOLD) | code_bit(HYP_SKIPPED)),
          "sibling of a detection may be skipped");
    check(batch.allowed(2) == code_bit(HYP_CRC_FAIL), "lone candidate may not be skipped");
    desc.deadline = 1000;
    check(batch.allowed(2) == (code_bit(HYP_CRC_FAIL) | code_bit(HYP_ABORTED)),
          "deadline allows aborts");
    desc.deadline = 0;

    // Observed outcomes: 3 detected, 4 skipped
    for (int h = 0; h < 5; h++) begin
      fth_hyp_code_e code;
      code = (h == 4) ? HYP_SKIPPED : batch.dec[h].code;
      batch.build_record(h, code, 1'b0, beat0, beat1);
      check(batch.check_record(h, beat0, beat1) == "", $sformatf("record %0d allowed", h));
    end
    check(batch.check_skips() == "", "skip backed by a detected sibling");

    // Ranking: metrics 300, 120, 120 give hypotheses 1, 3, 0
    batch.build_summary(summary);
    check(summary.size() == 2, "summary of three detections has two beats");
    check(summary[0][6:0] == 3 && summary[0][14:8] == 5 && summary[0][31:16] == 9,
          "summary header");
    check(summary[1][5:0] == 1 && summary[1][37:32] == 3 && summary[1][69:64] == 0,
          "ranked by metric then hypothesis index");
    check(summary[1][19:8] == 120 && summary[1][22:20] == 2 && summary[1][86:84] == 1,
          "entry metric and RNTI index");
    check(!summary[1][6] && !summary[1][38] && summary[1][70],
          "equal size, RNTI and CRC bits flag the later detection only");
    check(summary[1][127:96] == '0, "unused entry zero");
    check(batch.check_summary(summary) == "", "summary accepted");

    // Status
    status = '0;
    status[7:0] = 8'(batch.ring_index);
    status[8] = 1'b1;
    status[13:10] = JOB_HYP_ERRORS;
    status[22:16] = 7'd3;
    status[47:32] = 16'd9;
    status[95:64] = 32'd5000;
    check(batch.check_status(status) != "", "JOB_HYP_ERRORS refused without error outcomes");
    status[13:10] = JOB_OK;
    check(batch.check_status(status) == "", "status accepted");
    status[30:24] = 7'd1;
    check(batch.check_status(status) != "", "error count checked");
    status[30:24] = 7'd0;
    status[47:32] = 16'd10;
    check(batch.check_status(status) != "", "sequence number checked");
    status[47:32] = 16'd9;
    status[100]   = 1'b1;
    check(batch.check_status(status) != "", "reserved bits checked");

    // Illegal batch
    desc = base_desc();
    desc.rnti_mask[0] = 8'h00;
    batch = make_batch(desc, 3);
    status = '0;
    status[7:0] = 8'(batch.ring_index);
    status[13:10] = JOB_ILLEGAL;
    status[47:32] = 16'd3;
    check(batch.check_status(status) == "", "illegal batch status");
    status[13:10] = JOB_OK;
    check(batch.check_status(status) != "", "illegal batch may not complete");
  endtask

  // LLR INGEST
  function automatic void push_cand(ref fth_stream_beat_t beats[$], input int seq, int cand, int e,
                                    int value, int beat_count = -1,
                                    bit [LLR_LANES-1:0] last_keep = '0);
    int count;
    count = (beat_count < 0) ? beats_of_e(e) : beat_count;
    for (int b = 0; b < count; b++) begin
      fth_stream_beat_t beat;
      beat.user = {16'(seq), 6'(cand)};
      beat.last = (b == count - 1);
      beat.keep = beat.last ? ((last_keep != 0) ? last_keep : last_keep_of_e(e)) : '1;
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        beat.data[8*lane+:8] = {2'b11, 6'(value + lane)};
      end
      beats.push_back(beat);
    end
  endfunction

  task automatic test_ingest();
    fth_srch_ingest ingest;
    fth_srch_batch batch[4];
    fth_stream_beat_t beats[$];
    fth_srch_desc desc;

    check(last_keep_of_e(108) == 16'h0FFF && last_keep_of_e(1728) == 16'hFFFF,
          "last TKEEP of AL 1 and AL 16");
    check(beats_of_e(108) == 7 && beats_of_e(1728) == 108, "beats per candidate");

    // Batches 4 (illegal), 5 and 6 legal, 7 legal and never streamed
    ingest = new();
    for (int i = 0; i < 4; i++) begin
      desc = base_desc();
      if (i == 0) desc.rnti[1] = desc.rnti[0];
      batch[i] = make_batch(desc, 4 + i);
      ingest.add_batch(batch[i]);
    end

    push_cand(beats, 4, 0, 108, 1);  // illegal batch, dropped
    push_cand(beats, 5, 0, 108, -5);  // good
    push_cand(beats, 5, 2, 1728, 3, 107);  // one beat short
    push_cand(beats, 5, 0, 108, 7);  // repeat, first copy stands
    push_cand(beats, 5, 3, 216, 0);  // out of range
    push_cand(beats, 6, 2, 1728, 9, -1, 16'h00FF);  // wrong last TKEEP
    push_cand(beats, 6, 0, 108, 2);  // good
    push_cand(beats, 5, 1, 216, 4);  // late, behind P
    push_cand(beats, 6, 1, 216, 31);  // good, ends without a later batch
    foreach (beats[i]) ingest.beat(beats[i]);

    check(
        batch[1].llr_state[0] == LLR_GOOD && batch[1].llrs[0].value.size() == 108 &&
          batch[1].llrs[0].value[0] == -5 && batch[1].llrs[0].value[17] == -4,
        "first copy stands with sign-extended lanes");
    check(batch[1].llr_state[2] == LLR_BAD, "short candidate fails");
    check(batch[1].llr_state[1] == LLR_BAD, "candidate missing when the next batch starts fails");
    check(batch[2].llr_state[2] == LLR_BAD, "wrong last TKEEP fails");
    check(batch[2].llr_state[0] == LLR_GOOD && batch[2].llr_state[1] == LLR_GOOD,
          "next batch's candidates stored");
    check(batch[2].llrs[1].value[0] == 31 && batch[2].llrs[1].value[1] == -32,
          "lane values wrap as 6-bit two's complement");
    check(batch[3].llr_state[0] == LLR_PENDING, "unstreamed batch still pending");
    check(ingest.dropped_by_sequence == 7 + 14, "illegal and late beats dropped by sequence");
    check(ingest.llr_errors == 4, "four candidates logged with LLR errors");
    check(ingest.ended_without_tlast == 1, "one candidate ended without TLAST");
    check(ingest.dropped_malformed == 107 + 7 + 14 + 108, "malformed beats dropped");

    // A beat of a later batch at the port ends batch 7 before it is accepted
    beats = {};
    push_cand(beats, 7, 0, 108, 0);
    push_cand(beats, 8, 0, 108, 0);
    for (int i = 0; i < 7; i++) ingest.beat(beats[i]);
    ingest.present(beats[0]);
    check(batch[3].llr_state[0] == LLR_GOOD && batch[3].llr_state[1] == LLR_PENDING,
          "presented beat of the same batch ends nothing");
    ingest.present(beats[7]);
    check(
        batch[3].llr_state[1] == LLR_BAD && batch[3].llr_state[2] == LLR_BAD &&
          ingest.ended_without_tlast == 3,
        "presented beat of the next batch ends batch 7");
  endtask

  // First beats: TLAST on the first beat, unkept lanes without TLAST, and a
  // short first beat cut by the next candidate index
  task automatic test_first_beats();
    fth_srch_ingest ingest;
    fth_srch_batch batch;
    fth_stream_beat_t beats[$];
    fth_stream_beat_t beat;
    fth_srch_desc desc;
    int first;

    desc = base_desc();
    desc.add_candidate(AL_4, 4, 4'b0001);
    batch  = make_batch(desc, 0);
    ingest = new();
    ingest.add_batch(batch);

    push_cand(beats, 0, 0, 108, 1, 1);  // TLAST on the first beat
    first = beats.size();
    push_cand(beats, 0, 1, 216, 2);  // unkept lanes in the first beat
    beats[first].keep = 16'h00FF;
    push_cand(beats, 0, 2, 1728, 3, 1, 16'h7FFF);  // short first beat, cut
    beat = beats.pop_back();
    beat.last = 1'b0;
    beats.push_back(beat);
    push_cand(beats, 0, 3, 432, -7);  // good
    push_cand(beats, 0, 9, 108, 0, 1);  // out of range, one beat
    push_cand(beats, 0, 3, 432, 5, 1, 16'hFFFF);  // repeat, one beat
    foreach (beats[i]) ingest.beat(beats[i]);

    check(batch.llr_state[0] == LLR_BAD, "one-beat candidate fails");
    check(batch.llr_state[1] == LLR_BAD, "first beat with unkept lanes fails the candidate");
    check(batch.llr_state[2] == LLR_BAD, "short first beat cut by the next index fails");
    check(batch.llr_state[3] == LLR_GOOD && batch.llrs[3].value[0] == -7,
          "candidate after the cut stored");
    check(ingest.llr_errors == 5 && ingest.ended_without_tlast == 0,
          "five candidates logged, none ended");
    check(ingest.dropped_malformed == 1 + 14 + 1 + 1 + 1, "malformed beats dropped");
  endtask

  // DECODE THROUGH THE DECODER MODEL
  task automatic test_decode();
    fth_srch_desc desc;
    fth_srch_batch batch;
    fth_srch_ingest ingest;
    fth_dec_model model;
    fth_stream_beat_t beats[$];
    bit payload[];
    bit coded[];
    fth_beat_t beat0;
    fth_beat_t beat1;

    // Noiseless DCI of size 1 (A 84) on candidate 2 (AL 16) with RNTI 2
    desc   = base_desc();
    batch  = make_batch(desc, 0);
    ingest = new();
    ingest.add_batch(batch);
    payload = new[84];
    foreach (payload[j]) payload[j] = bit'((j * 5 + 3) % 7 < 3);
    fth_encoder::encode_dci(payload, desc.rnti[2], 16, coded);
    check(coded.size() == 1728, "encoder gives E bits");

    for (int c = 0; c < 3; c++) begin
      int e;
      e = batch.cand_e(c);
      for (int b = 0; b < beats_of_e(e); b++) begin
        fth_stream_beat_t beat;
        beat.user = {16'd0, 6'(c)};
        beat.last = (b == beats_of_e(e) - 1);
        beat.keep = beat.last ? last_keep_of_e(e) : '1;
        beat.data = '0;
        for (int lane = 0; lane < LLR_LANES; lane++) begin
          int k;
          k = 16 * b + lane;
          if (c == 2 && k < e) beat.data[8*lane+:8] = coded[k] ? 8'hF8 : 8'h08;
          else beat.data[8*lane+:8] = 8'((k * 13) % 17 - 8);
        end
        ingest.beat(beat);
      end
    end

    model = new();
    batch.decode(model);
    check(batch.dec[4].code == HYP_DETECTED && batch.dec[4].rnti_idx == 2,
          "noiseless DCI detected with its RNTI");
    check(same_bits(batch.dec[4].payload, payload), "decoded payload equals the sent one");
    check(batch.dec[3].code != HYP_DETECTED, "other size of the same candidate not detected");
    batch.build_record(4, HYP_DETECTED, 1'b0, beat0, beat1);
    check(batch.check_record(4, beat0, beat1) == "" && beat0[51:40] == 0,
          "noiseless record has metric 0");
  endtask

  initial begin
    test_packing();
    test_rules();
    test_expansion();
    test_records();
    test_ingest();
    test_first_beats();
    test_decode();
    $display("tb_srch_model: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_srch_model: failures");
    $finish;
  end

endmodule

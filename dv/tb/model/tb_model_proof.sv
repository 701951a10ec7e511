module tb_model_proof;

  import fth_pkg::*;
  import fth_tables_pkg::*;
  import fth_model_pkg::*;
  import fth_model_dec_pkg::*;

  localparam int N = DEC_N_MAX;
  localparam int E_LIST[3] = '{DEC_N_MAX, E_PER_CCE, 16 * E_PER_CCE};
  localparam int CODES_PER_A = 30;
  localparam int ENCODES_PER_A = 20;
  localparam int FRAMES_PER_POINT = 12;
  localparam int WRONG_RNTI_FRAMES = 200;
  localparam int NOISY_E[2] = '{DEC_N_MAX, E_PER_CCE};
  localparam real SNR_DB[6] = '{-2.0, 0.0, 2.0, 4.0, 8.0, 10.0};
  localparam real HIGH_SNR_DB = 8.0;  // from here on the list result must equal ML

  typedef bit [N-1:0] word_t;

  int passed;
  int failed;
  fth_dec_model model;

  word_t book[DCI_A_MAX+1][];  // codewords of each A at RNTI 0

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_model_proof: FAIL %0s", what);
    end
  endfunction

  `include "tb_model_util.svh"

  function automatic word_t pack_word(bit bits[]);
    word_t value;
    value = '0;
    foreach (bits[i]) value[i] = bits[i];
    return value;
  endfunction

  function automatic int pack_payload(bit payload[]);
    int value;
    value = 0;
    foreach (payload[j]) value |= int'(payload[j]) << j;
    return value;
  endfunction

  function automatic void unpack_payload(int value, int a, output bit payload[]);
    payload = new[a];
    foreach (payload[j]) payload[j] = value[j];
  endfunction

  function automatic void random_payload(int a, output bit payload[]);
    payload = new[a];
    foreach (payload[j]) payload[j] = 1'($urandom);
  endfunction

  // RNTI list whose masked bits differ between entries, sent RNTI at index
  function automatic void rnti_set(int index, output bit [RNTI_W-1:0] list[MAX_RNTIS]);
    for (int r = 0; r < MAX_RNTIS; r++) begin
      bit unique_value;
      do begin
        list[r] = RNTI_W'($urandom);
        unique_value = 1'b1;
        for (int q = 0; q < r; q++) begin
          if (list[q][DCI_MASK_LEN-1:0] == list[r][DCI_MASK_LEN-1:0]) unique_value = 1'b0;
        end
      end while (!unique_value);
    end
  endfunction

  // REFERENCE ENCODER
  // Built from the standard tables alone. The frozen set is the N - K least
  // reliable positions below N, the CRC comes from long division, and the
  // transform uses the generator matrix, where G[i][j] is 1 when j is a
  // bit subset of i.
  function automatic void reference_info(int k, output bit info[N]);
    int count;
    info  = '{default: 0};
    count = 0;
    for (int i = 1023; i >= 0 && count < k; i--) begin
      if (int'(REL_SEQ[i]) < N) begin
        info[int'(REL_SEQ[i])] = 1'b1;
        count++;
      end
    end
  endfunction

  function automatic int divide(bit bits[]);
    int remainder;
    int generator;
    generator = (1 << DCI_CRC_LEN) | int'(CRC6_POLY);
    remainder = 0;
    foreach (bits[i]) begin
      remainder = (remainder << 1) | int'(bits[i]);
      if (remainder[DCI_CRC_LEN]) remainder ^= generator;
    end
    return remainder;
  endfunction

  // Parity bits p_0 .. p_5 with the RNTI mask, p_0 first
  function automatic void reference_parity(bit payload[], bit [RNTI_W-1:0] rnti,
                                           output bit parity[]);
    bit message[];
    int remainder;
    message = new[DCI_CRC_LEN + payload.size() + DCI_CRC_LEN];
    for (int i = 0; i < DCI_CRC_LEN; i++) message[i] = 1'b1;
    foreach (payload[j]) message[DCI_CRC_LEN+j] = payload[j];
    remainder = divide(message);
    parity = new[DCI_CRC_LEN];
    foreach (parity[m]) begin
      parity[m] = remainder[DCI_CRC_LEN-1-m];
      if (m >= int'(DCI_CRC_LEN - DCI_MASK_LEN)) begin
        parity[m] ^= rnti[DCI_MASK_LEN-1-(m-(DCI_CRC_LEN-DCI_MASK_LEN))];
      end
    end
  endfunction

  function automatic word_t reference_encode(bit payload[], bit [RNTI_W-1:0] rnti);
    bit info[N];
    bit parity[];
    bit c[];
    bit u[N];
    word_t x;
    int index;

    reference_parity(payload, rnti, parity);
    c = new[payload.size() + DCI_CRC_LEN];
    foreach (payload[j]) c[j] = payload[j];
    foreach (parity[m]) c[payload.size()+m] = parity[m];

    reference_info(c.size(), info);
    u = '{default: 0};
    index = 0;
    for (int i = 0; i < N; i++) if (info[i]) u[i] = c[index++];

    x = '0;
    for (int j = 0; j < N; j++) begin
      for (int i = 0; i < N; i++) if ((i & j) == j) x[j] ^= u[i];
    end
    return x;
  endfunction

  // ML REFERENCE
  // Encoding is affine in (payload, RNTI), so a codeword is the payload
  // codeword at RNTI 0 xor the RNTI's own offset.
  function automatic void build_book(int a);
    bit payload[];
    book[a] = new[1 << a];
    for (int value = 0; value < (1 << a); value++) begin
      unpack_payload(value, a, payload);
      book[a][value] = reference_encode(payload, '0);
    end
  endfunction

  function automatic word_t rnti_offset(int a, bit [RNTI_W-1:0] rnti);
    bit zero[];
    zero = new[a];
    return reference_encode(zero, rnti) ^ book[a][0];
  endfunction

  function automatic int discrepancy(int llr[], word_t x);
    int total;
    total = 0;
    foreach (llr[i]) if ((llr[i] < 0) != x[i]) total += (llr[i] < 0) ? -llr[i] : llr[i];
    return total;
  endfunction

  // Best (payload, RNTI) over the enabled RNTIs, ties counted
  function automatic void ml_decode(int a, int llr[], bit [RNTI_W-1:0] list[MAX_RNTIS],
                                    bit [MAX_RNTIS-1:0] enable, output int best_payload,
                                    output int best_index, output int best, output int ties);
    best = -1;
    ties = 0;
    best_payload = 0;
    best_index = 0;
    for (int r = 0; r < MAX_RNTIS; r++) begin
      word_t offset;
      if (!enable[r]) continue;
      offset = rnti_offset(a, list[r]);
      for (int value = 0; value < (1 << a); value++) begin
        int total;
        total = discrepancy(llr, book[a][value] ^ offset);
        if (best < 0 || total < best) begin
          best = total;
          best_payload = value;
          best_index = r;
          ties = 1;
        end else if (total == best) begin
          ties++;
        end
      end
    end
  endfunction

  // STIMULUS
  function automatic void noiseless_llrs(bit coded[], output int llr[]);
    llr = new[coded.size()];
    foreach (coded[i]) begin
      int level;
      level  = 1 + int'($urandom_range(30));
      llr[i] = coded[i] ? -level : level;
    end
  endfunction

  // The decoder runs every split step that the walk counts.
  function automatic bit steps_agree(fth_code c, fth_dec_result result);
    int leaves;
    int internal_nodes;
    int split_steps;
    int length;
    if (result.code == HYP_EARLY_STOP) return 1'b1;
    fth_dec_model::code_counts(c, leaves, internal_nodes, split_steps, length);
    return result.split_steps == split_steps && result.leaves == leaves;
  endfunction

  // The winner's metric equals the recomputed metric of its own word.

  // PROGRAMS
  // E changes only the rate matching at N = 16, so every E must give the
  // program of E = N.
  task automatic run_programs();
    for (int a = DCI_A_MIN; a <= DCI_A_MAX; a++) begin
      fth_code c;
      fth_code wrong_e;
      bit [31:0] entries[$];
      fth_instr_t last;
      bit program_ok;
      bit info[N];
      bit same_set;
      int kinds[string];
      int crc_entries;
      int leaves;
      int internal_nodes;
      int split_steps;
      int length;
      word_t info_mask;

      kinds.delete();
      c = new(1'b1, a, N);
      check(c.legal && c.n == N && c.k == a + DCI_CRC_LEN && c.mode == 0, $sformatf(
            "A %0d: legal %0d N %0d K %0d mode %0d", a, c.legal, c.n, c.k, c.mode));
      if (!c.legal || c.n != N) continue;

      // Information set and input interleaver
      reference_info(c.k, info);
      same_set  = 1'b1;
      info_mask = '0;
      for (int i = 0; i < N; i++) begin
        if (info[i] == c.frozen[i] || c.pc_pos[i]) same_set = 1'b0;
        info_mask[i] = !c.frozen[i];
      end
      check(same_set, $sformatf("A %0d: information set differs from the reliability order", a));
      foreach (c.dci_ilv[i]) begin
        check(c.dci_ilv[i] == i, $sformatf(
              "A %0d: interleaver moves c %0d to c' %0d", a, c.dci_ilv[i], i));
      end

      fth_dec_model::compile(c, entries);
      fth_dec_model::code_counts(c, leaves, internal_nodes, split_steps, length);
      last = entries[entries.size()-1];
      crc_entries = 0;
      foreach (entries[index]) begin
        fth_instr_t ins;
        ins = entries[index];
        if (ins.op inside {OP_R0, OP_REP, OP_R1, OP_SPC}) kinds[ins.op.name()]++;
        if (ins.op inside {OP_CRC_PAY, OP_CRC_CHK}) crc_entries++;
      end
      program_ok = entries[0][31:28] == OP_HEADER && last.op == OP_END &&
          crc_entries == c.k && internal_nodes > 0;
      check(program_ok, $sformatf(
            "A %0d: program of %0d entries, %0d CRC entries, %0d internal nodes",
            a,
            entries.size(),
            crc_entries,
            internal_nodes
            ));

      // Other E: repetition of the natural order
      foreach (E_LIST[index]) begin
        fth_code other;
        bit [31:0] other_entries[$];
        bit same;
        other = new(1'b1, a, E_LIST[index]);
        same  = other.legal && other.n == N && other.mode == 0;
        if (same) begin
          fth_dec_model::compile(other, other_entries);
          same = other_entries == entries;
          foreach (other.rm_index[i]) begin
            if (other.rm_index[i] != i % N || other.cbi_index[i] != i) same = 1'b0;
          end
        end
        check(same, $sformatf(
              "A %0d E %0d: code or program differs from E = %0d", a, E_LIST[index], N));
      end
      wrong_e = new(1'b1, a, N + 1);
      check(!wrong_e.legal, $sformatf("A %0d E %0d is legal", a, N + 1));

      $display(
          "tb_model_proof: A %2d K %2d info %04h: %0d leaves (R0 %0d, REP %0d, R1 %0d, SPC %0d), %0d internal nodes, %0d split steps, %0d entries",
          a, c.k, info_mask, leaves, kinds["OP_R0"], kinds["OP_REP"], kinds["OP_R1"],
          kinds["OP_SPC"], internal_nodes, split_steps, length);
    end
  endtask

  // ENCODER AGAINST THE REFERENCE
  task automatic run_encoder();
    int total;
    for (int a = DCI_A_MIN; a <= DCI_A_MAX; a++) begin
      build_book(a);
      for (int trial = 0; trial < ENCODES_PER_A; trial++) begin
        bit payload[];
        bit coded[];
        bit parity[];
        bit whole[];
        bit [RNTI_W-1:0] rnti;
        word_t expected;
        bit same;
        int e;

        random_payload(a, payload);
        rnti = RNTI_W'($urandom);
        e = E_LIST[trial%$size(E_LIST)];
        fth_encoder::encode_dci_e(payload, rnti, e, coded);
        expected = reference_encode(payload, rnti);
        same = coded.size() == e;
        foreach (coded[i]) if (coded[i] != expected[i%N]) same = 1'b0;
        check(same, $sformatf("A %0d E %0d: model codeword differs from %04h", a, e, expected));

        // Model CRC, unmasked, leaves no remainder behind the prefix
        parity = fth_code::dci_crc(payload, '0);
        whole  = new[DCI_CRC_LEN + a + DCI_CRC_LEN];
        foreach (whole[i]) begin
          if (i < DCI_CRC_LEN) whole[i] = 1'b1;
          else if (i < DCI_CRC_LEN + a) whole[i] = payload[i-DCI_CRC_LEN];
          else whole[i] = parity[i-DCI_CRC_LEN-a];
        end
        check(divide(whole) == 0, $sformatf(
              "A %0d: CRC of %0s leaves a remainder", a, bit_text(payload)));

        // Affine codebook
        check(expected == (book[a][pack_payload(payload)] ^ rnti_offset(a, rnti)), $sformatf(
              "A %0d: codebook entry differs from the direct encode", a));
        total++;
      end
    end
    $display("tb_model_proof: %0d codewords against the reference encoder", total);
  endtask

  // NOISELESS ROUND TRIPS
  task automatic run_noiseless();
    int total;
    for (int a = DCI_A_MIN; a <= DCI_A_MAX; a++) begin
      for (int trial = 0; trial < CODES_PER_A; trial++) begin
        fth_code c;
        fth_dec_result result;
        bit payload[];
        bit coded[];
        int rx[];
        int stored[];
        bit [RNTI_W-1:0] list[MAX_RNTIS];
        bit [MAX_RNTIS-1:0] enable;
        int index;
        int ml_payload;
        int ml_index;
        int ml_best;
        int ml_ties;
        int e;
        bit detected_ok;
        bit ml_right;

        e = E_LIST[trial%$size(E_LIST)];
        c = new(1'b1, a, e);
        random_payload(a, payload);
        index = int'($urandom_range(MAX_RNTIS - 1));
        rnti_set(index, list);
        enable = MAX_RNTIS'($urandom) | (MAX_RNTIS'(1) << index);
        fth_encoder::encode_dci_e(payload, list[index], e, coded);
        noiseless_llrs(coded, rx);
        stored = rate_recover(c, rx);
        result = model.decode(c, stored, list, enable, PM_MAX);
        total++;

        detected_ok = result.code == HYP_DETECTED && result.rnti_idx == index &&
            result.metric == 0 && same_bits(result.payload, payload) &&
            metric_agrees(c, stored, result) && steps_agree(c, result);
        check(detected_ok, $sformatf(
              "noiseless A %0d E %0d trial %0d: expected rnti %0d payload %0s, observed %0s rnti %0d metric %0d payload %0s, %0d split steps",
              a,
              e,
              trial,
              index,
              bit_text(
                  payload
              ),
              result.code.name(),
              result.rnti_idx,
              result.metric,
              bit_text(
                  result.payload
              ),
              result.split_steps
              ));

        ml_decode(a, stored, list, enable, ml_payload, ml_index, ml_best, ml_ties);
        ml_right = ml_best == 0 && ml_ties == 1 && ml_payload == pack_payload(payload) &&
            ml_index == index;
        check(ml_right, $sformatf(
              "noiseless A %0d trial %0d: ML payload %0h rnti %0d discrepancy %0d ties %0d",
              a,
              trial,
              ml_payload,
              ml_index,
              ml_best,
              ml_ties
              ));
      end
    end
    $display("tb_model_proof: %0d noiseless frames, each detected with its payload and RNTI",
             total);
  endtask

  // NOISY FRAMES AGAINST ML
  // SNR is per mother-code bit, so a repeated code gets less per coded bit.
  task automatic run_noisy();
    $display(
        "tb_model_proof:     E   SNR  frames  list ok  ML ok  agree  list worse  no list word  early stops");
    foreach (NOISY_E[n]) begin
      foreach (SNR_DB[s]) begin
        int  frames;
        int  list_ok;
        int  ml_ok;
        int  agree;
        int  worse;
        int  missed;
        int  early;
        int  e;
        real channel_db;
        e = NOISY_E[n];
        channel_db = SNR_DB[s] - 10.0 * $log10(real'(e) / real'(N));
        for (int a = DCI_A_MIN; a <= DCI_A_MAX; a++) begin
          for (int trial = 0; trial < FRAMES_PER_POINT; trial++) begin
            fth_code c;
            fth_dec_result result;
            bit payload[];
            bit coded[];
            int rx[];
            int stored[];
            bit [RNTI_W-1:0] list[MAX_RNTIS];
            bit [MAX_RNTIS-1:0] enable;
            int index;
            int ml_payload;
            int ml_index;
            int ml_best;
            int ml_ties;
            string where;

            where = $sformatf("E %0d SNR %0.1f A %0d trial %0d", e, SNR_DB[s], a, trial);
            c = new(1'b1, a, e);
            random_payload(a, payload);
            index = int'($urandom_range(MAX_RNTIS - 1));
            rnti_set(index, list);
            enable = MAX_RNTIS'($urandom) | (MAX_RNTIS'(1) << index);
            fth_encoder::encode_dci_e(payload, list[index], e, coded);
            noisy_llrs(coded, channel_db, rx);
            stored = rate_recover(c, rx);
            result = model.decode(c, stored, list, enable, PM_MAX);
            ml_decode(a, stored, list, enable, ml_payload, ml_index, ml_best, ml_ties);
            frames++;
            early += int'(result.code == HYP_EARLY_STOP);
            ml_ok += int'(ml_ties == 1 && ml_payload == pack_payload(payload) && ml_index == index);

            check(metric_agrees(c, stored, result), $sformatf(
                  "%0s: metric %0d is not the metric of the decided word", where, result.metric));
            check(steps_agree(c, result), $sformatf(
                  "%0s: %0d split steps over %0d leaves", where, result.split_steps, result.leaves
                  ));

            if (result.code == HYP_DETECTED) begin
              word_t decided;
              int total;
              bit consistent;
              bit limited_ok;
              fth_dec_result limited;

              list_ok += int'(result.rnti_idx == index && same_bits(result.payload, payload));

              // The decided word is a codeword of the reported RNTI. Its metric
              // never exceeds its discrepancy on the stored LLRs, because the
              // decoder only loses magnitude to saturation.
              decided = book[a][pack_payload(result.payload)] ^
                  rnti_offset(a, list[result.rnti_idx]);
              total = discrepancy(stored, decided);
              consistent = enable[result.rnti_idx] && result.metric <= total && total >= ml_best;
              check(consistent, $sformatf(
                    "%0s: rnti %0d metric %0d, discrepancy %0d of the decided word, ML %0d",
                    where,
                    result.rnti_idx,
                    result.metric,
                    total,
                    ml_best
                    ));

              if (total == ml_best) agree++;
              else worse++;

              // The same frame just above the threshold
              if (result.metric > 0) begin
                limited = model.decode(c, stored, list, enable, result.metric - 1);
                limited_ok = limited.code == HYP_THRESHOLD && limited.metric == result.metric &&
                    same_bits(limited.cbits, result.cbits);
                check(limited_ok, $sformatf(
                      "%0s: threshold %0d gives %0s", where, result.metric - 1, limited.code.name()
                      ));
              end

              if (SNR_DB[s] >= HIGH_SNR_DB) begin
                check(total == ml_best, $sformatf(
                      "%0s: list word at discrepancy %0d, ML at %0d", where, total, ml_best));
              end
            end else begin
              missed++;
              check(result.code inside {HYP_CRC_FAIL, HYP_EARLY_STOP}, $sformatf(
                    "%0s: outcome %0s", where, result.code.name()));
              if (SNR_DB[s] >= HIGH_SNR_DB) begin
                check(1'b0, $sformatf(
                      "%0s: %0s where ML has discrepancy %0d", where, result.code.name(), ml_best));
              end
            end
          end
        end
        $display("tb_model_proof: %5d %5.1f  %6d  %7d  %5d  %5d  %10d  %12d  %11d", e, SNR_DB[s],
                 frames, list_ok, ml_ok, agree, worse, missed, early);
      end
    end
  endtask

  // SENT RNTI NOT ENABLED
  // Half of the frames enable one other RNTI only, so that some stop early.
  task automatic run_wrong_rnti();
    int detected;
    int early;
    for (int trial = 0; trial < WRONG_RNTI_FRAMES; trial++) begin
      fth_code c;
      fth_dec_result result;
      bit payload[];
      bit coded[];
      int rx[];
      int stored[];
      bit [RNTI_W-1:0] list[MAX_RNTIS];
      bit [MAX_RNTIS-1:0] enable;
      int a;
      int index;
      int other;
      int e;
      int leaves;
      int internal_nodes;
      int split_steps;
      int length;
      bit allowed;

      a = int'($urandom_range(DCI_A_MAX, DCI_A_MIN));
      e = E_LIST[trial%$size(E_LIST)];
      c = new(1'b1, a, e);
      random_payload(a, payload);
      index = int'($urandom_range(MAX_RNTIS - 1));
      other = (index + 1 + int'($urandom_range(MAX_RNTIS - 2))) % MAX_RNTIS;
      rnti_set(index, list);
      enable = (trial % 2 == 0) ? ~(MAX_RNTIS'(1) << index) : MAX_RNTIS'(1) << other;
      fth_encoder::encode_dci_e(payload, list[index], e, coded);
      noiseless_llrs(coded, rx);
      stored = rate_recover(c, rx);
      result = model.decode(c, stored, list, enable, PM_MAX);
      fth_dec_model::code_counts(c, leaves, internal_nodes, split_steps, length);
      detected += int'(result.code == HYP_DETECTED);
      early += int'(result.code == HYP_EARLY_STOP);
      allowed = (result.code != HYP_DETECTED || (result.metric > 0 && enable[result.rnti_idx])) &&
          (result.code != HYP_EARLY_STOP || result.stop_leaf < leaves - 1);
      check(allowed, $sformatf(
            "A %0d with rnti %0d disabled: %0s rnti %0d metric %0d stop leaf %0d",
            a,
            index,
            result.code.name(),
            result.rnti_idx,
            result.metric,
            result.stop_leaf
            ));
    end
    $display(
        "tb_model_proof: %0d noiseless frames with the sent RNTI disabled, %0d detected at a nonzero metric, %0d early stops",
        WRONG_RNTI_FRAMES, detected, early);
    check(early > 0, "no frame with the sent RNTI disabled stopped early");
  endtask

  initial begin
    model = new();

    run_programs();
    run_encoder();
    run_noiseless();
    run_noisy();
    run_wrong_rnti();

    $display("tb_model_proof: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_model_proof: %0d checks failed", failed);
    $finish;
  end

endmodule

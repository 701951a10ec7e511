module tb_model_dec;

  import fth_pkg::*;
  import fth_model_pkg::*;
  import fth_model_dec_pkg::*;

  localparam int AL_LIST[NUM_AL] = '{1, 2, 4, 8, 16};
  localparam int A_SPREAD[15] = '{12, 13, 19, 20, 24, 31, 40, 48, 57, 64, 80, 96, 110, 125, 140};
  localparam int PAYLOADS_PER_CODE = 3;

  int passed;
  int failed;
  fth_dec_model model;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_model_dec: FAIL %0s", what);
    end
  endfunction

  // PARSING
  function automatic void split_words(string line, output string words[$]);
    int start;
    words = {};
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      bit blank;
      blank = (i == line.len()) || line[i] == " " || line[i] == "\t" || line[i] == "\n" ||
          line[i] == "\r";
      if (blank && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!blank && start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit parse_bits(string text, int count, output bit bits[]);
    bits = new[count];
    if (text.len() != count) return 1'b0;
    for (int i = 0; i < count; i++) begin
      if (text[i] == "1") bits[i] = 1'b1;
      else if (text[i] != "0") return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int hex_digit(byte character);
    int code;
    code = int'(character);
    if (character >= "0" && character <= "9") return code - int'("0");
    if (character >= "a" && character <= "f") return code - int'("a") + 10;
    if (character >= "A" && character <= "F") return code - int'("A") + 10;
    return -1;
  endfunction

  // Two hex digits per LLR, a 6-bit value sign-extended to 8 bits
  function automatic bit parse_llrs(string text, int count, output int llr[]);
    llr = new[count];
    if (text.len() != 2 * count) return 1'b0;
    for (int i = 0; i < count; i++) begin
      int  high;
      int  low;
      byte value;
      high = hex_digit(text[2*i]);
      low  = hex_digit(text[2*i+1]);
      if (high < 0 || low < 0) return 1'b0;
      value  = byte'(high * 16 + low);
      llr[i] = int'(value);
      if (llr[i] < -32 || llr[i] > 31) return 1'b0;
    end
    return 1'b1;
  endfunction

  // STIMULUS HELPERS
  function automatic void noiseless_llrs(bit coded[], output int llr[]);
    llr = new[coded.size()];
    foreach (coded[k]) begin
      int level;
      level  = 1 + int'($urandom_range(30));
      llr[k] = coded[k] ? -level : level;
    end
  endfunction

  // Eight distinct RNTIs with the wanted one at the given index
  function automatic void rnti_set(bit [15:0] wanted, int index, output bit [15:0] list[8]);
    for (int r = 0; r < 8; r++) begin
      bit unique_value;
      if (r == index) begin
        list[r] = wanted;
        continue;
      end
      do begin
        list[r] = 16'($urandom);
        unique_value = (list[r] != wanted);
        for (int q = 0; q < r; q++) if (list[q] == list[r]) unique_value = 1'b0;
      end while (!unique_value);
    end
  endfunction

  `include "tb_model_util.svh"

  // The winner's metric equals the recomputed metric of its own word.

  // Decodes with the RNTI at a random index and checks a clean detection.
  function automatic bit decode_matches(fth_code c, int rx[], bit payload[], bit [15:0] rnti,
                                        string what);
    fth_dec_result result;
    bit [15:0] list[8];
    int index;
    bit ok;
    index = int'($urandom_range(7));
    rnti_set(rnti, index, list);
    result = model.decode(c, rate_recover(c, rx), list, 8'hff, PM_MAX);
    ok = result.code == HYP_DETECTED && result.rnti_idx == index &&
        same_bits(result.payload, payload);
    if (!ok) begin
      $display("tb_model_dec: %0s A %0d E %0d: expected DETECTED rnti %0d payload %0s", what, c.a,
               c.e, index, bit_text(payload));
      $display("tb_model_dec: %0s observed %0s rnti %0d metric %0d payload %0s", what,
               result.code.name(), result.rnti_idx, result.metric, bit_text(result.payload));
    end
    return ok;
  endfunction

  // VECTOR FILE
  task automatic run_vectors(string path);
    int fd;
    string line;
    int line_number;
    int clean_total;
    int noisy_total;
    int noisy_good;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_model_dec: cannot open %0s", path);
    line_number = 0;
    clean_total = 0;
    noisy_total = 0;
    noisy_good  = 0;

    while (!$feof(
        fd
    )) begin
      string words[$];
      string where;
      int a;
      int al;
      int e;
      int n;
      int k;
      bit [15:0] rnti;
      bit payload[];
      bit coded[];
      bit encoded[];
      int rx[];
      fth_code c;
      string mode_letter;

      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      split_words(line, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      where = $sformatf("%0s:%0d", path, line_number);
      if (words.size() != 11) begin
        check(1'b0, $sformatf("%0s has %0d fields", where, words.size()));
        continue;
      end

      a = words[1].atoi();
      al = words[2].atoi();
      e = words[3].atoi();
      n = words[4].atoi();
      k = words[5].atoi();
      rnti = 16'(words[7].atohex());
      if (words[7].len() != 4 || !parse_bits(
              words[8], a, payload
          ) || !parse_bits(
              words[9], e, coded
          )) begin
        check(1'b0, $sformatf("%0s does not parse", where));
        continue;
      end

      // Code parameters agree with the vector
      c = new(1'b1, a, e);
      mode_letter = (c.mode == 0) ? "R" : (c.mode == 1) ? "P" : "S";
      check(c.legal && e == E_PER_CCE * al && c.n == n && c.k == k && mode_letter == words[6],
            $sformatf(
            "%0s code N %0d K %0d mode %0s, model N %0d K %0d mode %0s",
            where,
            n,
            k,
            words[6],
            c.n,
            c.k,
            mode_letter
            ));
      if (!c.legal || c.n != n) continue;

      fth_encoder::encode_dci(payload, rnti, al, encoded);
      check(same_bits(encoded, coded), $sformatf(
            "%0s coded bits differ from the model encoder", where));

      if (words[10] == "-") begin
        clean_total++;
        noiseless_llrs(coded, rx);
        check(decode_matches(c, rx, payload, rnti, where), $sformatf("%0s noiseless decode", where
              ));
      end else begin
        fth_dec_result result;
        bit [15:0] list[8];
        int index;
        if (!parse_llrs(words[10], e, rx)) begin
          check(1'b0, $sformatf("%0s LLRs do not parse", where));
          continue;
        end
        noisy_total++;
        index = int'($urandom_range(7));
        rnti_set(rnti, index, list);
        result = model.decode(c, rate_recover(c, rx), list, 8'hff, PM_MAX);
        check(metric_agrees(c, rate_recover(c, rx), result), $sformatf(
              "%0s metric %0d is not the metric of the decided word", where, result.metric));
        if (result.code == HYP_DETECTED && result.rnti_idx == index && same_bits(
                result.payload, payload
            ))
          noisy_good++;
      end
    end
    $fclose(fd);

    check(clean_total > 0, $sformatf("%0s holds no noiseless vector", path));
    $display("tb_model_dec: %0d noiseless vectors, %0d noisy vectors of which %0d decode correctly",
             clean_total, noisy_total, noisy_good);
  endtask

  // SYNDROME AGAINST THE MODEL CRC
  task automatic run_crc_checks();
    for (int a = DCI_A_MIN; a <= DCI_A_MAX; a++) begin
      bit payload[];
      bit [15:0] rnti;
      bit [23:0] syndrome;
      bit [23:0] expected;
      payload = new[a];
      foreach (payload[j]) payload[j] = 1'($urandom);
      rnti = 16'($urandom);
      syndrome = fth_code::dci_crc_init(a);
      foreach (payload[j]) if (payload[j]) syndrome ^= fth_code::dci_crc_column(a, j);
      for (int i = 0; i < DCI_MASK_LEN; i++) syndrome[8+i] ^= rnti[15-i];
      expected = fth_code::pack_parity(fth_code::dci_crc(payload, rnti));
      check(syndrome == expected, $sformatf("A %0d syndrome %h, CRC %h", a, syndrome, expected));
    end
  endtask

  // EVERY LEGAL CODE COMPILES
  task automatic run_compile_all();
    int codes;
    int longest;
    for (int al_index = 0; al_index < NUM_AL; al_index++) begin
      for (int a = DCI_A_MIN; a <= DCI_A_MAX; a++) begin
        fth_code c;
        bit [31:0] entries[$];
        fth_instr_t last;
        c = new(1'b1, a, E_PER_CCE * AL_LIST[al_index]);
        if (!c.legal) continue;
        codes++;
        fth_dec_model::compile(c, entries);
        last = entries[entries.size()-1];
        check(entries[0][31:28] == OP_HEADER && last.op == OP_END && c.n <= DEC_N_MAX, $sformatf(
              "program of A %0d AL %0d", a, AL_LIST[al_index]));
        if (entries.size() > longest) longest = entries.size();
      end
    end
    $display("tb_model_dec: %0d legal codes compiled, longest program %0d entries (%0d words)",
             codes, longest, (longest + PROG_WORD_ENTRIES - 1) / PROG_WORD_ENTRIES);
  endtask

  task automatic report_worst_codes();
    int worst_a [4] = '{140, 140, 100, 140};
    int worst_al[4] = '{8, 16, 4, 4};
    foreach (worst_a[i]) begin
      fth_code c;
      int leaves;
      int internal_nodes;
      int split_steps;
      int length;
      bit [31:0] entries[$];
      int kinds[string];
      c = new(1'b1, worst_a[i], E_PER_CCE * worst_al[i]);
      fth_dec_model::code_counts(c, leaves, internal_nodes, split_steps, length);
      fth_dec_model::compile(c, entries);
      kinds.delete();
      foreach (entries[e]) begin
        fth_instr_t ins;
        ins = entries[e];
        if (ins.op inside {OP_R0, OP_REP, OP_R1, OP_SPC}) kinds[ins.op.name()]++;
      end
      $display(
          "tb_model_dec: N %0d A %0d AL %0d: %0d leaves (R0 %0d, REP %0d, R1 %0d, SPC %0d), %0d internal nodes, %0d split steps, %0d entries",
          c.n, c.a, worst_al[i], leaves, kinds["OP_R0"], kinds["OP_REP"], kinds["OP_R1"],
          kinds["OP_SPC"], internal_nodes, split_steps, length);
    end
  endtask

  // MODEL ENCODER ROUND TRIP
  task automatic run_random();
    int total;
    for (int al_index = 0; al_index < NUM_AL; al_index++) begin
      foreach (A_SPREAD[i]) begin
        fth_code c;
        c = new(1'b1, A_SPREAD[i], E_PER_CCE * AL_LIST[al_index]);
        if (!c.legal) continue;
        for (int trial = 0; trial < PAYLOADS_PER_CODE; trial++) begin
          bit payload[];
          bit coded[];
          int rx[];
          bit [15:0] rnti;
          payload = new[c.a];
          foreach (payload[j]) payload[j] = 1'($urandom);
          rnti = 16'($urandom);
          fth_encoder::encode_dci(payload, rnti, AL_LIST[al_index], coded);
          noiseless_llrs(coded, rx);
          total++;
          check(decode_matches(c, rx, payload, rnti, "round trip"), $sformatf(
                "round trip A %0d AL %0d trial %0d", c.a, AL_LIST[al_index], trial));
        end
      end
    end
    $display("tb_model_dec: %0d encoder round trips", total);
  endtask

  // NOISY FRAMES: WINNER METRIC AGAINST ITS OWN WORD
  task automatic run_noisy();
    int total;
    int detected;
    for (int al_index = 0; al_index < NUM_AL; al_index++) begin
      foreach (A_SPREAD[i]) begin
        fth_code c;
        c = new(1'b1, A_SPREAD[i], E_PER_CCE * AL_LIST[al_index]);
        if (!c.legal) continue;
        for (int trial = 0; trial < PAYLOADS_PER_CODE; trial++) begin
          bit payload[];
          bit coded[];
          int rx[];
          int stored[];
          bit [15:0] list[8];
          fth_dec_result result;
          payload = new[c.a];
          foreach (payload[j]) payload[j] = 1'($urandom);
          rnti_set(16'($urandom), 0, list);
          fth_encoder::encode_dci(payload, list[0], AL_LIST[al_index], coded);
          noisy_llrs(coded, real'(int'($urandom_range(50)) - 30) / 10.0, rx);
          stored = rate_recover(c, rx);
          result = model.decode(c, stored, list, 8'hff, PM_MAX);
          total++;
          detected += int'(result.code == HYP_DETECTED);
          check(metric_agrees(c, stored, result), $sformatf(
                "noisy A %0d AL %0d trial %0d: metric %0d is not the metric of the decided word",
                c.a,
                AL_LIST[al_index],
                trial,
                result.metric
                ));
        end
      end
    end
    $display("tb_model_dec: %0d noisy frames between -3 and 2 dB, %0d detected", total, detected);
  endtask

  initial begin
    string cases;
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases";
    model = new();

    run_crc_checks();
    run_compile_all();
    report_worst_codes();
    run_vectors({cases, "/dci_vectors.txt"});
    run_random();
    run_noisy();

    $display("tb_model_dec: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_model_dec: %0d checks failed", failed);
    $finish;
  end

endmodule

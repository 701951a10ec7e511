module tb_vectors;
  import fth_pkg::*;
  import fth_model_pkg::*;

  int passed = 0;
  int failed = 0;

  function automatic void record(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_vectors: FAIL %s", what);
    end
  endfunction

  // PARSING
  function automatic void split(string line, ref string tokens[$]);
    string token = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte ch = line[i];
      if (ch == " " || ch == "\t" || ch == "\n" || ch == 8'd13) begin
        if (token.len() > 0) begin
          tokens.push_back(token);
        end
        token = "";
      end else begin
        token = {token, string'(ch)};
      end
    end
    if (token.len() > 0) begin
      tokens.push_back(token);
    end
  endfunction

  function automatic bit parse_uint(string text, output int value);
    value = 0;
    if (text.len() == 0 || text.len() > 9) begin
      return 1'b0;
    end
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") begin
        return 1'b0;
      end
      value = value * 10 + int'(text[i]) - int'("0");
    end
    return 1'b1;
  endfunction

  function automatic bit parse_hex_digit(byte ch, output int value);
    if (ch >= "0" && ch <= "9") begin
      value = int'(ch) - int'("0");
    end else if (ch >= "a" && ch <= "f") begin
      value = int'(ch) - int'("a") + 10;
    end else if (ch >= "A" && ch <= "F") begin
      value = int'(ch) - int'("A") + 10;
    end else begin
      value = 0;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit parse_hex(string text, int digits, output int value);
    int digit;
    value = 0;
    if (text.len() != digits) begin
      return 1'b0;
    end
    for (int i = 0; i < digits; i++) begin
      if (!parse_hex_digit(text[i], digit)) begin
        return 1'b0;
      end
      value = value * 16 + digit;
    end
    return 1'b1;
  endfunction

  function automatic bit parse_bits(string text, int length, output bit value[]);
    value = new[text.len()];
    if (text.len() != length) begin
      return 1'b0;
    end
    for (int i = 0; i < length; i++) begin
      if (text[i] == "0") begin
        value[i] = 1'b0;
      end else if (text[i] == "1") begin
        value[i] = 1'b1;
      end else begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit parse_mode(string text, output int mode);
    mode = -1;
    case (text)
      "R": mode = 0;
      "P": mode = 1;
      "S": mode = 2;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // LLRs are not used by the encoder, but a malformed field still fails.
  function automatic bit parse_llr(string text, int length);
    int value;
    if (text == "-") begin
      return 1'b1;
    end
    if (text.len() != 2 * length) begin
      return 1'b0;
    end
    for (int i = 0; i < text.len(); i++) begin
      if (!parse_hex_digit(text[i], value)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic string first_mismatch(bit expected[], bit observed[]);
    if (expected.size() != observed.size()) begin
      return $sformatf("length %0d, model %0d", expected.size(), observed.size());
    end
    foreach (expected[i]) begin
      if (expected[i] != observed[i]) begin
        return $sformatf("first difference at bit %0d", i);
      end
    end
    return "";
  endfunction

  // DCI VECTORS
  function automatic void check_dci(string tokens[$], int line_no);
    int a_len, level, e_len, n_len, k_len, mode, rnti;
    bit ok;
    bit payload[];
    bit coded[];
    bit model[];
    bit [23:0] syndrome;
    fth_bits_t parity;
    fth_code code;
    string where;
    string found;
    string diff;

    where = $sformatf("dci_vectors.txt line %0d", line_no);
    ok = tokens.size() == 11;
    if (ok) begin
      ok &= parse_uint(tokens[1], a_len);
      ok &= parse_uint(tokens[2], level);
      ok &= parse_uint(tokens[3], e_len);
      ok &= parse_uint(tokens[4], n_len);
      ok &= parse_uint(tokens[5], k_len);
      ok &= parse_mode(tokens[6], mode);
      ok &= parse_hex(tokens[7], 4, rnti);
    end
    if (ok) begin
      ok &= parse_bits(tokens[8], a_len, payload);
      ok &= parse_bits(tokens[9], e_len, coded);
      ok &= parse_llr(tokens[10], e_len);
    end
    if (!ok) begin
      record(1'b0, {where, ": line does not parse"});
      return;
    end
    where = {where, " (", tokens[0], ")"};

    // Code parameters
    code = new(1'b1, a_len, e_len);
    ok = code.legal && e_len == E_PER_CCE * level;
    ok &= code.n == n_len && code.k == k_len && code.mode == mode;
    found = $sformatf("legal %0d N %0d K %0d mode %0d", code.legal, code.n, code.k, code.mode);
    record(ok, {where, ": model code ", found});

    // Coded bits
    fth_encoder::encode_dci(payload, 16'(rnti), level, model);
    diff = first_mismatch(coded, model);
    record(diff == "", {where, ": coded bits, ", diff});

    // The linear CRC map must agree with the direct CRC.
    syndrome = fth_code::dci_crc_init(a_len);
    foreach (payload[j]) begin
      if (payload[j]) begin
        syndrome ^= fth_code::dci_crc_column(a_len, j);
      end
    end
    parity = fth_code::dci_crc(payload, 16'h0000);
    record(syndrome == fth_code::pack_parity(parity), {where, ": CRC linear map"});
  endfunction

  // UCI VECTORS
  function automatic void check_uci(string tokens[$], int line_no);
    int a_len, e_len, n_len, k_len, mode, n_pc;
    bit ok;
    bit payload[];
    bit coded[];
    bit model[];
    fth_code code;
    string where;
    string found;
    string diff;

    where = $sformatf("uci_vectors.txt line %0d", line_no);
    ok = tokens.size() == 9;
    if (ok) begin
      ok &= parse_uint(tokens[1], a_len);
      ok &= parse_uint(tokens[2], e_len);
      ok &= parse_uint(tokens[3], n_len);
      ok &= parse_uint(tokens[4], k_len);
      ok &= parse_mode(tokens[5], mode);
      ok &= parse_uint(tokens[6], n_pc);
    end
    if (ok) begin
      ok &= parse_bits(tokens[7], a_len, payload);
      ok &= parse_bits(tokens[8], e_len, coded);
    end
    if (!ok) begin
      record(1'b0, {where, ": line does not parse"});
      return;
    end
    where = {where, " (", tokens[0], ")"};

    // Code parameters
    code = new(1'b0, a_len, e_len);
    ok = code.legal && code.n == n_len && code.k == k_len;
    ok &= code.mode == mode && code.n_pc == n_pc;
    found = $sformatf("legal %0d N %0d K %0d mode %0d npc %0d", code.legal, code.n, code.k,
                      code.mode, code.n_pc);
    record(ok, {where, ": model code ", found});

    fth_encoder::encode_uci(payload, e_len, model);
    diff = first_mismatch(coded, model);
    record(diff == "", {where, ": coded bits, ", diff});
  endfunction

  task automatic check_file(string path, bit is_dci);
    int fd;
    int line_no = 0;
    int vectors = 0;
    string line;
    string tokens[$];

    fd = $fopen(path, "r");
    if (fd == 0) begin
      record(1'b0, {path, ": cannot open"});
      return;
    end
    forever begin
      if ($fgets(line, fd) == 0) begin
        break;
      end
      line_no++;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") begin
        continue;
      end
      vectors++;
      if (is_dci) begin
        check_dci(tokens, line_no);
      end else begin
        check_uci(tokens, line_no);
      end
    end
    $fclose(fd);
    record(vectors > 0, {path, ": no vectors"});
  endtask

  // PBCH COMBINING VECTORS
  function automatic bit parse_llrs(string text, output fth_pbch_llrs_t values);
    int high, low;
    values = new[PBCH_MODEL_N];
    if (text.len() != 2 * PBCH_MODEL_N) begin
      return 1'b0;
    end
    foreach (values[j]) begin
      if (!parse_hex_digit(text[2*j], high) || !parse_hex_digit(text[2*j+1], low)) begin
        return 1'b0;
      end
      values[j] = int'($signed(8'(16 * high + low)));
    end
    return 1'b1;
  endfunction

  function automatic bit [31:0] pack32(bit value[]);
    bit [31:0] word = '0;
    foreach (value[i]) begin
      word[i] = value[i];
    end
    return word;
  endfunction

  function automatic int lmax_code_of(int l_max);
    case (l_max)
      4: return 0;
      8: return 1;
      64: return 2;
      default: return 3;
    endcase
  endfunction

  // One case is a case line and the lines after it, each checked as it is read.
  class pbch_case;
    string name;
    fth_pbch_job job;
    fth_pbch_store store;
    bit [31:0] raw;
    int slot_dist[PBCH_MODEL_SLOTS];
    bit [3:0] members;
    int cands;
    int last_p;
  endclass

  function automatic pbch_case pbch_start(string tokens[$], string where);
    pbch_case item;
    int value;
    int l_max;
    bit ok;
    bit mib[];

    item = new();
    item.job = new();
    item.store = new();
    item.last_p = -1;
    ok = tokens.size() == 14;
    if (ok) begin
      item.name = tokens[1];
      ok &= parse_uint(tokens[2], item.job.cell_id);
      ok &= parse_uint(tokens[3], l_max);
      ok &= parse_bits(tokens[4], PBCH_MODEL_MIB, mib);
      ok &= parse_uint(tokens[6], value);
      item.job.new_burst = value[0];
      ok &= parse_uint(tokens[7], item.job.new_slot);
      ok &= parse_uint(tokens[8], value);
      item.job.old_mask = 4'(value);
      for (int s = 0; s < PBCH_MODEL_SLOTS; s++) begin
        ok &= parse_uint(tokens[9+s], item.job.distance[s]);
      end
      ok &= parse_hex(tokens[13], 4, value);
      item.job.hyp_mask = 16'(value);
    end
    if (!ok) begin
      record(1'b0, {where, ": case line does not parse"});
      return null;
    end
    item.job.lmax_code = lmax_code_of(l_max);
    item.job.make_masks();
    for (int s = 0; s < PBCH_MODEL_SLOTS; s++) begin
      item.slot_dist[s] = -1;
    end
    return item;
  endfunction

  function automatic void pbch_line(pbch_case item, string tokens[$], string where);
    int p, slot, value;
    bit bits[];
    fth_pbch_llrs_t llrs;
    fth_pbch_llrs_t model;
    fth_pbch_word512_t flips;
    fth_pbch_word512_t codeword;
    fth_pbch_result result;
    bit [127:0] beat;
    string diff;

    where = {where, " (", item.name, ")"};
    case (tokens[0])
      "raw": begin
        if (tokens.size() != 2 || !parse_bits(tokens[1], PBCH_MODEL_A, bits)) begin
          record(1'b0, {where, ": raw line does not parse"});
          return;
        end
        item.raw = pack32(bits);
      end

      "code": begin
        if (tokens.size() != 2 || !parse_bits(tokens[1], PBCH_MODEL_N, bits)) begin
          record(1'b0, {where, ": code line does not parse"});
          return;
        end
        codeword = fth_pbch_code::encode(item.raw);
        diff = "";
        foreach (bits[j]) begin
          if (bits[j] != codeword[j] && diff == "") diff = $sformatf("first difference at %0d", j);
        end
        record(diff == "", {where, ": stored codeword of the reference burst, ", diff});
      end

      "mask": begin
        if (tokens.size() != 3 || !parse_uint(tokens[1], value) || value > 3 ||
            !parse_bits(tokens[2], PBCH_MODEL_A, bits)) begin
          record(1'b0, {where, ": mask line does not parse"});
          return;
        end
        record(item.job.masks[value] == pack32(bits), $sformatf(
               "%s: mask m[%0d] %h, model %h", where, value, pack32(bits), item.job.masks[value]));
      end

      "burst": begin
        if (tokens.size() != 4 || !parse_uint(tokens[1], slot) || slot > 3 ||
            !parse_uint(tokens[2], value) || !parse_llrs(tokens[3], llrs)) begin
          record(1'b0, {where, ": burst line does not parse"});
          return;
        end
        item.store.llrs[slot] = llrs;
        item.store.valid[slot] = 1'b1;
        item.slot_dist[slot] = value;
        item.members[slot] = 1'b1;
        if (item.job.new_burst && slot == item.job.new_slot) begin
          record(value == 0, {where, ": new burst with a distance"});
        end else begin
          record(item.job.old_mask[slot] && item.job.distance[slot] == value,
                 $sformatf("%s: burst in slot %0d is not an older slot of the job", where, slot));
        end
      end

      "flip": begin
        if (tokens.size() != 4 || !parse_uint(tokens[1], p) || !parse_uint(tokens[2], slot) ||
            slot > 3 || item.slot_dist[slot] < 0 || !parse_bits(tokens[3], PBCH_MODEL_N, bits)) begin
          record(1'b0, {where, ": flip line does not parse"});
          return;
        end
        flips = item.job.flip(p, item.slot_dist[slot]);
        diff = "";
        foreach (bits[j]) begin
          if (bits[j] != flips[j] && diff == "") diff = $sformatf("first difference at %0d", j);
        end
        record(diff == "", $sformatf("%s: flip of slot %0d under p %0d, %s", where, slot, p, diff));
      end

      "cand": begin
        if (tokens.size() != 3 || !parse_uint(tokens[1], p) || p > 15 ||
            !parse_llrs(tokens[2], llrs)) begin
          record(1'b0, {where, ": cand line does not parse"});
          return;
        end
        record(item.job.hyp_mask[p] && p > item.last_p && item.job.p_of(item.cands) == p,
               $sformatf("%s: candidate of p %0d out of order or not selected", where, p));
        record(item.members == (item.job.old_mask |
                                (item.job.new_burst ? 4'(1 << item.job.new_slot) : 4'(0))),
               {where, ": bursts differ from the job's slots"});
        record(item.job.legal(item.store.valid), {where, ": job is illegal in the model"});
        model = item.job.candidate(p, item.store.llrs);
        diff = "";
        foreach (model[j]) begin
          if (model[j] != llrs[j] && diff == "") begin
            diff = $sformatf("position %0d is %0d, model %0d", j, llrs[j], model[j]);
          end
        end
        record(diff == "", $sformatf("%s: combined candidate of p %0d, %s", where, p, diff));
        item.last_p = p;
        item.cands++;
      end

      "post": begin
        if (tokens.size() != 4 || !parse_uint(tokens[1], p) || p > 15 ||
            !parse_bits(tokens[2], PBCH_MODEL_A, bits) || !parse_uint(tokens[3], value)) begin
          record(1'b0, {where, ": post line does not parse"});
          return;
        end
        result = new();
        result.post(item.job, p, int'(HYP_DETECTED), item.raw, 100);
        record(result.payload == pack32(bits) && result.position == value &&
               result.code == ((value == p) ? int'(HYP_DETECTED) : PBCH_MODEL_HYP_TIMING),
               $sformatf("%s: post-processing under p %0d gives %h position %0d code %0d", where,
                         p, result.payload, result.position, result.code));

        // Record fields of that outcome, and of a CRC failure, which carries p alone
        beat = result.record_beat(item.cands - 1, 1'b0);
        record(beat[3:0] == 4'(result.code) && beat[13:8] == 6'(item.cands - 1) &&
               beat[19:14] == 6'(item.cands - 1) && beat[24:22] == 3'd3 && beat[39:32] == 8'd32 &&
               beat[51:40] == 12'd100 && beat[55:52] == 4'(p) && beat[95:64] == pack32(bits) &&
               beat[127:96] == item.raw, $sformatf("%s: record beat under p %0d is %h", where, p,
                                                   beat));
        result.post(item.job, p, int'(HYP_CRC_FAIL), item.raw, 100);
        beat = result.record_beat(item.cands - 1, 1'b1);
        record(beat[3:0] == 4'(HYP_CRC_FAIL) && beat[4] && beat[55:52] == 4'(p) &&
               beat[51:40] == '0 && beat[127:64] == '0, $sformatf(
               "%s: record beat of a CRC failure under p %0d is %h", where, p, beat));
      end

      default: record(1'b0, {where, ": unknown line ", tokens[0]});
    endcase
  endfunction

  function automatic void pbch_end(pbch_case item);
    if (item == null) return;
    record(item.cands == item.job.hyp_count(), $sformatf(
           "%s: %0d candidates for %0d hypotheses", item.name, item.cands, item.job.hyp_count()));
  endfunction

  task automatic check_pbch_file(string path);
    int fd;
    int line_no = 0;
    int cases = 0;
    string line;
    string tokens[$];
    pbch_case item;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      record(1'b0, {path, ": cannot open"});
      return;
    end
    forever begin
      if ($fgets(line, fd) == 0) begin
        break;
      end
      line_no++;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") begin
        continue;
      end
      if (tokens[0] == "case") begin
        pbch_end(item);
        item = pbch_start(tokens, $sformatf("pbch_vectors.txt line %0d", line_no));
        cases++;
      end else if (item != null) begin
        pbch_line(item, tokens, $sformatf("pbch_vectors.txt line %0d", line_no));
      end else begin
        record(1'b0, $sformatf("pbch_vectors.txt line %0d: no case before it", line_no));
      end
    end
    pbch_end(item);
    $fclose(fd);
    record(cases > 0, {path, ": no vectors"});
  endtask

  // LEGAL SET EDGES
  task automatic check_legal(bit is_dci, int a_len, int e_len, bit expected);
    fth_code code = new(is_dci, a_len, e_len);
    string   kind = is_dci ? "DCI" : "UCI";
    record(code.legal == expected, $sformatf(
           "%s A=%0d E=%0d legal %0d, expected %0d", kind, a_len, e_len, code.legal, expected));
  endtask

  task automatic check_legal_set();
    check_legal(1'b0, 11, 100, 1'b0);
    check_legal(1'b0, 12, 21, 1'b1);
    check_legal(1'b0, 12, 20, 1'b0);
    check_legal(1'b0, 20, 31, 1'b1);
    check_legal(1'b0, 20, 30, 1'b0);
    check_legal(1'b0, 20, 8192, 1'b1);
    check_legal(1'b0, 20, 8193, 1'b0);
    check_legal(1'b0, 359, 8192, 1'b1);
    check_legal(1'b0, 360, 1087, 1'b1);
    check_legal(1'b0, 360, 1088, 1'b0);
    check_legal(1'b0, 1012, 1087, 1'b1);
    check_legal(1'b0, 1013, 1087, 1'b0);
    check_legal(1'b1, 12, 108, 1'b1);
    check_legal(1'b1, 11, 108, 1'b0);
    check_legal(1'b1, 84, 108, 1'b1);
    check_legal(1'b1, 85, 108, 1'b0);
    check_legal(1'b1, 140, 216, 1'b1);
    check_legal(1'b1, 141, 1728, 1'b0);
    check_legal(1'b1, 40, 100, 1'b0);
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("vectors_dir=%s", dir)) begin
      dir = "dv/tests/cases/";
    end
    if (dir.len() > 0 && dir[dir.len()-1] != "/") begin
      dir = {dir, "/"};
    end

    check_file({dir, "dci_vectors.txt"}, 1'b1);
    check_file({dir, "uci_vectors.txt"}, 1'b0);
    check_pbch_file({dir, "pbch_vectors.txt"});
    check_legal_set();

    $display("tb_vectors: %0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_vectors: model and vectors disagree");
    end
    $finish;
  end

endmodule

module tb_accuracy;

  import fth_pkg::*;
  import fth_model_pkg::*;
  import fth_model_dec_pkg::*;

  fth_dec_model model;
  fth_code codes[int];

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

  function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return int'(character) - int'("0");
    if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
    if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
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
      if (llr[i] < -(1 << (CH_LLR_W - 1)) || llr[i] >= (1 << (CH_LLR_W - 1))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit parse_rntis(string text, output bit [15:0] list[8]);
    if (text.len() != 8 * 4) return 1'b0;
    for (int r = 0; r < 8; r++) begin
      int value;
      value = 0;
      for (int i = 0; i < 4; i++) begin
        int digit;
        digit = hex_digit(text[4*r+i]);
        if (digit < 0) return 1'b0;
        value = value * 16 + digit;
      end
      list[r] = 16'(value);
    end
    return 1'b1;
  endfunction

  function automatic fth_code code_of(int a, int e);
    int key;
    key = a * 65536 + e;
    if (!codes.exists(key)) codes[key] = new(1'b1, a, e);
    return codes[key];
  endfunction

  function automatic string bit_text(bit bits[]);
    string text;
    text = "";
    foreach (bits[i]) text = {text, bits[i] ? "1" : "0"};
    return text;
  endfunction

  // FINAL PATHS
  // One metric:check pair per final path. The check value holds the eight
  // unmasked CRC syndrome bits above the 16 masked ones, arranged so that a
  // path passes when the upper byte is zero and the lower 16 bits equal an
  // enabled RNTI.
  function automatic string path_text(fth_code c);
    string text;
    int position[];
    position = new[c.k];
    foreach (c.dci_ilv[i]) position[c.dci_ilv[i]] = i;
    text = "";
    for (int l = 0; l < model.live; l++) begin
      bit [7:0] unmasked;
      bit [15:0] masked;
      for (int m = 0; m < DCI_CRC_LEN; m++) begin
        bit value;
        value = model.path[l].cbits[position[c.a+m]] ^ model.path[l].syndrome[m];
        if (m < DCI_CRC_LEN - DCI_MASK_LEN) unmasked[m] = value;
        else masked[DCI_MASK_LEN-1-(m-(DCI_CRC_LEN-DCI_MASK_LEN))] = value;
      end
      text = {text, (l == 0) ? "" : ",", $sformatf("%0d:%06h", model.path[l].metric,
                                                    {unmasked, masked})};
    end
    return text;
  endfunction

  // FRAME LOOP
  // Input lines: id A AL threshold rntis llrs. Output lines: id outcome rnti metric payload,
  // and with +paths the final paths of a decode run without early stop.
  initial begin
    string in_path;
    string out_path;
    int in_fd;
    int out_fd;
    int line_number;
    int frames;
    bit paths;

    if (!$value$plusargs("frames=%s", in_path)) $fatal(1, "tb_accuracy: +frames= is missing");
    if (!$value$plusargs("results=%s", out_path)) $fatal(1, "tb_accuracy: +results= is missing");
    in_fd = $fopen(in_path, "r");
    if (in_fd == 0) $fatal(1, "tb_accuracy: cannot open %0s", in_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "tb_accuracy: cannot write %0s", out_path);
    model = new();
    paths = $test$plusargs("paths");
    model.early_stop = !paths;
    line_number = 0;
    frames = 0;

    while (!$feof(
        in_fd
    )) begin
      string line;
      string words[$];
      int a;
      int al;
      int threshold;
      bit [15:0] list[8];
      int rx[];
      fth_code c;
      fth_dec_result result;

      line = "";
      if ($fgets(line, in_fd) == 0) break;
      line_number++;
      split_words(line, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      if (words.size() != 6)
        $fatal(1, "tb_accuracy: line %0d has %0d fields", line_number, words.size());

      a = words[1].atoi();
      al = words[2].atoi();
      threshold = words[3].atoi();
      c = code_of(a, E_PER_CCE * al);
      if (!c.legal)
        $fatal(1, "tb_accuracy: line %0d, A %0d AL %0d is not legal", line_number, a, al);
      if (threshold < 0 || threshold > PM_MAX) begin
        $fatal(1, "tb_accuracy: line %0d, threshold %0d", line_number, threshold);
      end
      if (!parse_rntis(words[4], list) || !parse_llrs(words[5], c.e, rx)) begin
        $fatal(1, "tb_accuracy: line %0d does not parse", line_number);
      end

      result = model.decode(c, rate_recover(c, rx), list, 8'hff, threshold);
      if (paths) begin
        $fdisplay(out_fd, "%0s %0d %0d %0d %0s %0s", words[0], int'(result.code),
                  result.rnti_idx, result.metric, bit_text(result.payload), path_text(c));
      end else begin
        $fdisplay(out_fd, "%0s %0d %0d %0d %0s", words[0], int'(result.code), result.rnti_idx,
                  result.metric, bit_text(result.payload));
      end
      frames++;
    end

    $fclose(in_fd);
    $fclose(out_fd);
    $display("tb_accuracy: %0d frames decoded", frames);
    $finish;
  end

endmodule

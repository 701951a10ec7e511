// Code construction of one DCI or UCI job, after TS 38.212 (NR; Multiplexing
// and channel coding) clauses 5.3.1, 5.4.1, 6.3.1 and 7.3.
class fth_code;

  localparam int UCI_A_MIN = 12;
  localparam int UCI_A_MAX = 1012;  // one code block below A = 1013
  localparam int UCI_SEG_A = 360;  // segmented at A >= 360 with E >= 1088
  localparam int UCI_SEG_E = 1088;
  localparam int UCI_PC_WM_GAP = 192;
  localparam int DCI_ILV_K_MAX = 164;

  bit is_dci;
  int a, k, e, n, n_log, n_pc, n_pc_wm;
  int crc_len;
  int mode;  // 0 repetition, 1 puncturing, 2 shortening
  bit legal;

  // Parity-check positions belong to the information set, so frozen is 0 there.
  bit frozen[];
  bit prefrozen[];
  bit pc_pos[];
  int info_pos[$];  // u indices of c'_0 .. c'_(K-1), ascending

  int subblock[];  // J(i) for i < N
  int rm_index[];  // natural index of transmitted bit, before the coded-bit interleaver
  bit punctured[];
  bit shortened[];
  int cbi_index[];  // coded bit k is rate-matched bit cbi_index[k]
  int dci_ilv[];  // c' bit i is c bit dci_ilv[i]

  function new(bit is_dci, int a, int e);
    this.is_dci = is_dci;
    this.a = a;
    this.e = e;
    legal = 1'b0;

    // PAYLOAD AND CRC
    if (is_dci) begin
      crc_len = DCI_CRC_LEN;
      n_pc = 0;
      n_pc_wm = 0;
    end else begin
      crc_len = (a <= 19) ? 6 : 11;
      n_pc = (a + crc_len >= 18 && a + crc_len <= 25) ? 3 : 0;
      n_pc_wm = (n_pc > 0 && e - (a + crc_len) + 3 > UCI_PC_WM_GAP) ? 1 : 0;
    end
    k = a + crc_len;

    if (check_set()) begin
      legal = build();
    end
  endfunction

  // LEGAL SET
  function bit check_set();
    if (is_dci) begin
      bit level_ok = 1'b0;
      for (int level = 1; level <= 16; level *= 2) begin
        if (e == E_PER_CCE * level) begin
          level_ok = 1'b1;
        end
      end
`ifdef FTH_PROOF_SIZE
      if (e == DEC_N_MAX) begin
        level_ok = 1'b1;
      end
`endif
      return level_ok && a >= DCI_A_MIN && a <= DCI_A_MAX && k <= e;
    end
    if (a < UCI_A_MIN || a > UCI_A_MAX || e > ENC_E_MAX) begin
      return 1'b0;
    end
    if (a >= UCI_SEG_A && e >= UCI_SEG_E) begin
      return 1'b0;
    end
    return k + n_pc <= e;
  endfunction

  // CONSTRUCTION
  function bit build();
    int e_log;
    int n_max;
    int n1;
    int n2;
    int limit;
    int reliable[$];  // information set, most reliable first
    int weight_min;
    int wm_pos;

    // Mother code size, clause 5.3.1
    e_log = ceil_log2(e);
    if (8 * e <= 9 * (1 << (e_log - 1)) && 16 * k < 9 * e) begin
      n1 = e_log - 1;
    end else begin
      n1 = e_log;
    end
    n2 = ceil_log2(8 * k);
    n_max = is_dci ? DEC_LOG_N_MAX : ENC_LOG_N_MAX;
    n_log = min_int(min_int(n1, n2), n_max);
    if (n_log < min_int(5, n_max)) begin
      n_log = min_int(5, n_max);
    end
    n = 1 << n_log;

    // Codes below N = 32 exist only at the proof size. They keep the natural
    // order, because the sub-block pattern needs N / 32 blocks.
    subblock = new[n];
    for (int i = 0; i < n; i++) begin
      subblock[i] = (n < 32) ? i : SUBBLOCK_PERM[(32*i)/n] * (n / 32) + i % (n / 32);
    end

    // Rate matching mode and pre-frozen set, clause 5.4.1.1
    prefrozen = new[n];
    punctured = new[n];
    shortened = new[n];
    if (e >= n) begin
      mode = 0;
    end else if (16 * k <= 7 * e) begin
      mode = 1;
      for (int i = 0; i < n - e; i++) begin
        punctured[subblock[i]] = 1'b1;
        prefrozen[subblock[i]] = 1'b1;
      end
      if (4 * e >= 3 * n) begin
        limit = ceil_div(3 * n - 2 * e, 4);
      end else begin
        limit = ceil_div(9 * n - 4 * e, 16);
      end
      for (int i = 0; i < limit; i++) begin
        prefrozen[i] = 1'b1;
      end
    end else begin
      mode = 2;
      for (int i = e; i < n; i++) begin
        shortened[subblock[i]] = 1'b1;
        prefrozen[subblock[i]] = 1'b1;
      end
    end

    // Information set from the polar sequence
    for (int i = 1023; i >= 0 && reliable.size() < k + n_pc; i--) begin
      int q = int'(REL_SEQ[i]);
      if (q < n && !prefrozen[q]) begin
        reliable.push_back(q);
      end
    end
    if (reliable.size() < k + n_pc) begin
      return 1'b0;
    end

    // Parity-check positions, clause 5.3.1.2
    pc_pos = new[n];
    for (int i = k + n_pc_wm; i < k + n_pc; i++) begin
      pc_pos[reliable[i]] = 1'b1;
    end
    if (n_pc_wm > 0) begin
      weight_min = 32;
      wm_pos = -1;
      for (int i = 0; i < k; i++) begin
        if ($countones(reliable[i]) < weight_min) begin
          weight_min = $countones(reliable[i]);
          wm_pos = reliable[i];
        end
      end
      pc_pos[wm_pos] = 1'b1;
    end

    frozen = new[n];
    foreach (frozen[i]) begin
      frozen[i] = 1'b1;
    end
    foreach (reliable[i]) begin
      frozen[reliable[i]] = 1'b0;
    end
    info_pos.delete();
    for (int i = 0; i < n; i++) begin
      if (!frozen[i] && !pc_pos[i]) begin
        info_pos.push_back(i);
      end
    end

    // Bit selection, clause 5.4.1.2
    rm_index = new[e];
    for (int i = 0; i < e; i++) begin
      case (mode)
        0: rm_index[i] = subblock[i%n];
        1: rm_index[i] = subblock[i+n-e];
        default: rm_index[i] = subblock[i];
      endcase
    end

    build_cbi();
    build_dci_ilv();
    return 1'b1;
  endfunction

  // Triangular interleaver of clause 5.4.1.3, read column by column. Row r
  // starts at r * T - r * (r - 1) / 2, so no matrix is kept.
  function void build_cbi();
    int side = 0;
    int out = 0;
    cbi_index = new[e];
    if (is_dci) begin
      foreach (cbi_index[i]) begin
        cbi_index[i] = i;
      end
      return;
    end
    while (side * (side + 1) / 2 < e) begin
      side++;
    end
    for (int col = 0; col < side; col++) begin
      for (int row = 0; row < side - col; row++) begin
        int index = row * side - row * (row - 1) / 2 + col;
        if (index < e) begin
          cbi_index[out++] = index;
        end
      end
    end
  endfunction

  // Input interleaver of clause 5.3.1.1, taken from the K = 164 pattern
  function void build_dci_ilv();
    int count = 0;
    dci_ilv = new[k];
    if (!is_dci) begin
      foreach (dci_ilv[i]) begin
        dci_ilv[i] = i;
      end
      return;
    end
    for (int m = 0; m < DCI_ILV_K_MAX; m++) begin
      if (int'(DCI_ILV_MAX[m]) >= DCI_ILV_K_MAX - k) begin
        dci_ilv[count++] = int'(DCI_ILV_MAX[m]) - (DCI_ILV_K_MAX - k);
      end
    end
  endfunction

  // CRC
  // Parity bits are returned p_0 first, p_0 being the first one sent. In the
  // 24-bit values of the DCI linear map, bit m holds p_m.
  static function fth_bits_t crc_bits(bit msg[], int crc_len);
    bit [23:0] poly;
    bit [23:0] mask;
    bit [23:0] state = '0;
    fth_bits_t parity;
    parity = new[crc_len];
    case (crc_len)
      24: poly = CRC24C_POLY;
      11: poly = 24'(CRC11_POLY);
      6:  poly = 24'(CRC6_POLY);
      default: begin
        $error("fth_code: no CRC of length %0d", crc_len);
        return parity;
      end
    endcase
    mask = (24'(1) << crc_len) - 24'(1);
    foreach (msg[i]) begin
      bit feedback = msg[i] ^ state[crc_len-1];
      state = (state << 1) & mask;
      if (feedback) begin
        state ^= poly;
      end
    end
    for (int m = 0; m < crc_len; m++) begin
      parity[m] = state[crc_len-1-m];
    end
    return parity;
  endfunction

  // Clause 7.3.2: parity of 24 ones followed by the payload, with the RNTI
  // (MSB first) added to p_8 .. p_23. The proof size takes six ones and masks
  // p_0 .. p_5 with RNTI bits 5 .. 0.
  static function fth_bits_t dci_crc(bit a[], bit [15:0] rnti);
    fth_bits_t parity;
    bit prefixed[];
    prefixed = new[a.size() + DCI_CRC_LEN];
    for (int i = 0; i < DCI_CRC_LEN; i++) begin
      prefixed[i] = 1'b1;
    end
    foreach (a[i]) begin
      prefixed[DCI_CRC_LEN+i] = a[i];
    end
    parity = crc_bits(prefixed, DCI_CRC_LEN);
    foreach (parity[m]) begin
      parity[m] ^= rnti_bit(rnti, m);
    end
    return parity;
  endfunction

  // RNTI bit added to p_m. The last DCI_MASK_LEN parity bits take RNTI bits
  // DCI_MASK_LEN - 1 down to 0.
  static function bit rnti_bit(bit [15:0] rnti, int m);
    int unmasked = DCI_CRC_LEN - DCI_MASK_LEN;
    return (m >= unmasked) ? rnti[DCI_MASK_LEN-1-(m-unmasked)] : 1'b0;
  endfunction

  static function bit [23:0] dci_crc_column(int a_len, int j);
    fth_bits_t parity;
    bit unit[];
    unit = new[a_len];
    unit[j] = 1'b1;
    parity = crc_bits(unit, DCI_CRC_LEN);
    return pack_parity(parity);
  endfunction

  static function bit [23:0] dci_crc_init(int a_len);
    fth_bits_t parity;
    bit prefixed[];
    prefixed = new[a_len + DCI_CRC_LEN];
    for (int i = 0; i < DCI_CRC_LEN; i++) begin
      prefixed[i] = 1'b1;
    end
    parity = crc_bits(prefixed, DCI_CRC_LEN);
    return pack_parity(parity);
  endfunction

  // HELPERS
  static function bit [23:0] pack_parity(fth_bits_t parity);
    bit [23:0] value = '0;
    foreach (parity[m]) begin
      value[m] = parity[m];
    end
    return value;
  endfunction

  static function int ceil_log2(int value);
    int result = 0;
    while ((1 << result) < value) begin
      result++;
    end
    return result;
  endfunction

  static function int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  static function int min_int(int left, int right);
    return (left < right) ? left : right;
  endfunction

endclass

// PBCH combining after TS 38.212 (NR; Multiplexing and channel coding)
// clauses 7.1.1 to 7.1.5, with the pseudo-random sequence of TS 38.211 (NR;
// Physical channels and modulation) clause 5.2.1. The tables below follow
// dv/scripts/gen_pbch.py, which checks them against py3gpp.

// PBCH CONSTANTS
localparam int PBCH_MODEL_MIB = 24;
localparam int PBCH_MODEL_A = 32;
localparam int PBCH_MODEL_K = 56;
localparam int PBCH_MODEL_N = 512;
localparam int PBCH_MODEL_E = 864;
localparam int PBCH_MODEL_LANES = 16;
localparam int PBCH_MODEL_WORDS = 32;
localparam int PBCH_MODEL_HYPS = 16;
localparam int PBCH_MODEL_SLOTS = 4;
localparam int PBCH_MODEL_CELL_MAX = 1007;
localparam int PBCH_MODEL_HYP_TIMING = 10;  // outcome code, not in fth_hyp_code_e before PBCH

typedef bit [PBCH_MODEL_N-1:0] fth_pbch_word512_t;  // bit j is stored position j
typedef int fth_pbch_llrs_t[];

// PBCH CODE
class fth_pbch_code;

  // Table 7.1.1-1, G(j) for j = 0 to 31
  // verilog_format: off
  localparam int PATTERN[32] = '{
      16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
      9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31
  };
  // verilog_format: on

  // Interleaver slots j of the timing bits
  localparam int SLOT_SFN_BIT3 = 6;
  localparam int SLOT_SFN_BIT2 = 7;
  localparam int SLOT_SFN_BIT1 = 8;
  localparam int SLOT_SFN_BIT0 = 9;
  localparam int SLOT_HALF_FRAME = 10;
  localparam int SLOT_EXTRA = 11;
  localparam int SLOT_OTHER = 14;

  localparam int GOLD_OFFSET = 1600;
  localparam int GOLD_BITS = 4 * PBCH_MODEL_A;

  static bit built;
  static int position[PBCH_MODEL_A];  // a-bar bit i goes to a bit position[i]
  static fth_pbch_word512_t unit[PBCH_MODEL_A];  // U[i] = enc(e_i)
  static fth_code code;

  static function void build();
    int other;
    if (built) return;

    // Slots of a-bar: the MIB's SFN field, the other MIB bits, the SFN LSBs,
    // the half-frame bit and the three extra bits
    other = SLOT_OTHER;
    for (int i = 0; i < PBCH_MODEL_MIB; i++) begin
      if (i >= 1 && i <= 6) position[i] = PATTERN[i-1];
      else position[i] = PATTERN[other++];
    end
    position[24] = PATTERN[SLOT_SFN_BIT3];
    position[25] = PATTERN[SLOT_SFN_BIT2];
    position[26] = PATTERN[SLOT_SFN_BIT1];
    position[27] = PATTERN[SLOT_SFN_BIT0];
    position[28] = PATTERN[SLOT_HALF_FRAME];
    for (int i = 0; i < 3; i++) position[29+i] = PATTERN[SLOT_EXTRA+i];

    // The PBCH code is the DCI code of A = 32 at AL 8 with another CRC start
    code = new(1'b1, PBCH_MODEL_A, PBCH_MODEL_E);
    if (!code.legal || code.n != PBCH_MODEL_N || code.mode != 0)
      $fatal(1, "fth_pbch_code: A = 32 at E = 864 is not N = 512 with repetition");
    built = 1'b1;
    for (int i = 0; i < PBCH_MODEL_A; i++) begin
      bit [31:0] single;
      single  = 32'(1) << i;
      unit[i] = encode_direct(single);
    end
  endfunction

  // PAYLOAD ORDER
  static function bit [31:0] interleave(bit [31:0] a_bar);
    bit [31:0] a;
    build();
    a = '0;
    for (int i = 0; i < PBCH_MODEL_A; i++) a[position[i]] = a_bar[i];
    return a;
  endfunction

  static function bit [31:0] deinterleave(bit [31:0] a);
    bit [31:0] a_bar;
    build();
    for (int i = 0; i < PBCH_MODEL_A; i++) a_bar[i] = a[position[i]];
    return a_bar;
  endfunction

  // Position in a of the timing bit of weight 2^k in p
  static function int tpos(int k);
    build();
    case (k)
      0: return PATTERN[SLOT_HALF_FRAME];
      1: return PATTERN[SLOT_SFN_BIT0];
      2: return PATTERN[SLOT_SFN_BIT1];
      default: return PATTERN[SLOT_SFN_BIT2];
    endcase
  endfunction

  // The timing bits of p, placed in a
  static function bit [31:0] timing_word(int p);
    bit [31:0] word;
    word = '0;
    for (int k = 0; k < 4; k++) if (p[k]) word[tpos(k)] = 1'b1;
    return word;
  endfunction

  // Scrambling offset of a burst at position x, from the 2nd and 3rd SFN LSBs
  static function int offset_of(int x);
    return (x >> 2) & 3;
  endfunction

  // SCRAMBLING, CLAUSE 7.1.2
  static function int l_max_of(int lmax_code);
    case (lmax_code)
      0: return 4;
      1: return 8;
      default: return 64;
    endcase
  endfunction

  static function bit unscrambled(int lmax_code, int a_index);
    int slots[$];
    slots = '{SLOT_HALF_FRAME, SLOT_SFN_BIT2, SLOT_SFN_BIT1};
    if (l_max_of(lmax_code) == 64) begin
      slots.push_back(SLOT_EXTRA);
      slots.push_back(SLOT_EXTRA + 1);
      slots.push_back(SLOT_EXTRA + 2);
    end
    foreach (slots[k]) if (PATTERN[slots[k]] == a_index) return 1'b1;
    return 1'b0;
  endfunction

  // c(n) for n = 0 to GOLD_BITS - 1, stepped serially through the offset
  static function bit [GOLD_BITS-1:0] gold(int c_init);
    bit [30:0] x1;
    bit [30:0] x2;
    bit [GOLD_BITS-1:0] chips;
    x1 = 31'd1;
    x2 = 31'(c_init);
    for (int n = 0; n < GOLD_OFFSET + GOLD_BITS; n++) begin
      if (n >= GOLD_OFFSET) chips[n-GOLD_OFFSET] = x1[0] ^ x2[0];
      x1 = {x1[3] ^ x1[0], x1[30:1]};
      x2 = {x2[3] ^ x2[2] ^ x2[1] ^ x2[0], x2[30:1]};
    end
    return chips;
  endfunction

  // m[v], bit i for payload bit a'_i
  static function bit [31:0] mask(int cell_id, int lmax_code, int v);
    bit [GOLD_BITS-1:0] chips;
    bit [31:0] value;
    int step;
    int j;
    chips = gold(cell_id);
    step = PBCH_MODEL_A - ((l_max_of(lmax_code) == 64) ? 6 : 3);
    j = v * step;
    value = '0;
    for (int i = 0; i < PBCH_MODEL_A; i++) begin
      if (!unscrambled(lmax_code, i)) value[i] = chips[j++];
    end
    return value;
  endfunction

  // ENCODING
  // CRC24C from a zero start, input interleaver, polar code and repetition.
  // The first 512 transmitted bits are the stored order.
  static function fth_pbch_word512_t encode_direct(bit [31:0] x);
    bit payload[];
    bit c[];
    bit c_prime[];
    bit coded[];
    fth_bits_t parity;
    fth_pbch_word512_t word;
    payload = new[PBCH_MODEL_A];
    foreach (payload[i]) payload[i] = x[i];
    parity = fth_code::crc_bits(payload, PBCH_MODEL_K - PBCH_MODEL_A);
    c = new[PBCH_MODEL_K];
    foreach (payload[i]) c[i] = payload[i];
    foreach (parity[i]) c[PBCH_MODEL_A+i] = parity[i];
    c_prime = new[PBCH_MODEL_K];
    foreach (c_prime[i]) c_prime[i] = c[code.dci_ilv[i]];
    fth_encoder::encode(code, c_prime, coded);
    for (int j = 0; j < PBCH_MODEL_N; j++) word[j] = coded[j];
    return word;
  endfunction

  // enc(x) from the unit codewords, which linearity allows
  static function fth_pbch_word512_t encode(bit [31:0] x);
    fth_pbch_word512_t word;
    build();
    word = '0;
    for (int i = 0; i < PBCH_MODEL_A; i++) if (x[i]) word ^= unit[i];
    return word;
  endfunction

  // 864 transmitted bits of a payload a', the stored order repeated
  static function void transmitted(bit [31:0] a_prime, output bit coded[]);
    fth_pbch_word512_t word;
    word  = encode(a_prime);
    coded = new[PBCH_MODEL_E];
    foreach (coded[k]) coded[k] = word[k%PBCH_MODEL_N];
  endfunction

endclass

// JOB
// Fields keep the descriptor's meaning: distances in half-frames back from
// the reference, hypotheses p with bit p of hyp_mask.
class fth_pbch_job;
  int slot;  // batch slot
  int bank;
  int seq;
  int cell_id;
  int lmax_code;
  bit new_burst;
  int new_slot;
  bit [3:0] old_mask;
  int distance[PBCH_MODEL_SLOTS];
  bit [15:0] hyp_mask;

  bit [31:0] masks[4];  // m[v]

  function void make_masks();
    for (int v = 0; v < 4; v++) masks[v] = fth_pbch_code::mask(cell_id, lmax_code, v);
  endfunction

  function bit [127:0] masks_packed();
    return {masks[3], masks[2], masks[1], masks[0]};
  endfunction

  function int hyp_count();
    return $countones(hyp_mask);
  endfunction

  // p of hypothesis h, the h-th selected value in ascending order
  function int p_of(int h);
    int count;
    count = 0;
    for (int p = 0; p < PBCH_MODEL_HYPS; p++) begin
      if (hyp_mask[p]) begin
        if (count == h) return p;
        count++;
      end
    end
    return -1;
  endfunction

  function int h_of(int p);
    int count;
    count = 0;
    for (int x = 0; x < p; x++) if (hyp_mask[x]) count++;
    return count;
  endfunction

  function int max_dist();
    int value;
    value = 0;
    for (int s = 0; s < PBCH_MODEL_SLOTS; s++) begin
      if (old_mask[s] && distance[s] > value) value = distance[s];
    end
    return value;
  endfunction

  // Slots combined by every hypothesis, in slot order, with their distances
  function void bursts(output int slots[$], output int dists[$]);
    slots = {};
    dists = {};
    for (int s = 0; s < PBCH_MODEL_SLOTS; s++) begin
      if (new_burst && s == new_slot) begin
        slots.push_back(s);
        dists.push_back(0);
      end else if (old_mask[s]) begin
        slots.push_back(s);
        dists.push_back(distance[s]);
      end
    end
  endfunction

  // Store rules of the descriptor against the valid bits
  function bit legal(bit [3:0] slot_valid);
    if (cell_id > PBCH_MODEL_CELL_MAX || lmax_code > 2) return 1'b0;
    if (hyp_mask == '0) return 1'b0;
    if (!new_burst && old_mask == '0) return 1'b0;
    if (new_burst && old_mask[new_slot]) return 1'b0;
    if ((old_mask & ~slot_valid) != '0) return 1'b0;
    for (int p = 0; p < PBCH_MODEL_HYPS; p++) if (hyp_mask[p] && p < max_dist()) return 1'b0;
    return 1'b1;
  endfunction

  // FLIPS
  // Codeword difference of a burst at q = p - d against one at p, in stored
  // order
  function fth_pbch_word512_t flip(int p, int d);
    int q;
    bit [31:0] delta;
    q = p - d;
    if (d == 0) return '0;
    delta = fth_pbch_code::timing_word(p) ^ fth_pbch_code::timing_word(q);
    delta ^= masks[fth_pbch_code::offset_of(p)] ^ masks[fth_pbch_code::offset_of(q)];
    return fth_pbch_code::encode(delta);
  endfunction

  // COMBINED CANDIDATE
  // Full-width sum over the bursts, then one saturation to [-127, 127]
  function fth_pbch_llrs_t candidate(int p, fth_pbch_llrs_t store[PBCH_MODEL_SLOTS]);
    fth_pbch_llrs_t values;
    int slots[$];
    int dists[$];
    fth_pbch_word512_t flips[$];
    bursts(slots, dists);
    foreach (slots[b]) flips.push_back(flip(p, dists[b]));
    values = new[PBCH_MODEL_N];
    foreach (values[j]) begin
      int sum;
      sum = 0;
      foreach (slots[b]) begin
        int llr;
        llr = store[slots[b]][j];
        sum += flips[b][j] ? -llr : llr;
      end
      values[j] = (sum > LLR_MAX) ? LLR_MAX : ((sum < -LLR_MAX) ? -LLR_MAX : sum);
    end
    return values;
  endfunction

  function string describe();
    return $sformatf(
        "seq %0d cell %0d lmax %0d new %0d/%0d old %b dist %0d %0d %0d %0d hyps %h",
        seq,
        cell_id,
        lmax_code,
        new_burst,
        new_slot,
        old_mask,
        distance[0],
        distance[1],
        distance[2],
        distance[3],
        hyp_mask
    );
  endfunction
endclass

// BURST STORE
// Valid bits and contents as the unit's ports show them
class fth_pbch_store;
  bit [3:0] valid;
  fth_pbch_llrs_t llrs[PBCH_MODEL_SLOTS];

  function new();
    foreach (llrs[s]) llrs[s] = new[PBCH_MODEL_N];
  endfunction

  // The scrub writes zero to every word.
  function void reset();
    valid = '0;
    foreach (llrs[s]) foreach (llrs[s][j]) llrs[s][j] = 0;
  endfunction

  function void job_start(fth_pbch_job job);
    if (job.new_burst) valid[job.new_slot] = 1'b0;
  endfunction

  function void write(int slot, int word, int values[PBCH_MODEL_LANES]);
    for (int k = 0; k < PBCH_MODEL_LANES; k++) llrs[slot][PBCH_MODEL_LANES*word+k] = values[k];
  endfunction

  function void burst_stored(fth_pbch_job job);
    valid[job.new_slot] = 1'b1;
  endfunction

  function void store_error(int slot);
    valid[slot] = 1'b0;
  endfunction
endclass

// DECODED PAYLOAD
// Post-processing of a CRC-passing winner under hypothesis p
class fth_pbch_result;
  int p;
  int code;  // fth_hyp_code_e value, or PBCH_MODEL_HYP_TIMING
  bit [31:0] raw;  // a', as it entered CRC attachment
  bit [31:0] payload;  // a-bar, MIB bits first
  int position;  // 2 x (SFN mod 8) + half-frame bit, as decoded
  int metric;

  static function int position_of(bit [31:0] payload);
    // a-bar 25 to 27 are the 3rd to 1st SFN LSBs, a-bar 28 the half-frame bit
    return 2 * (4 * payload[25] + 2 * payload[26] + payload[27]) + payload[28];
  endfunction

  // The decoder's outcome in, the record's outcome out
  function void post(fth_pbch_job job, int p, int decoder_code, bit [31:0] raw, int metric);
    this.p = p;
    this.code = decoder_code;
    this.metric = 0;
    this.raw = '0;
    this.payload = '0;
    position = -1;
    if (decoder_code != int'(HYP_DETECTED) && decoder_code != int'(HYP_THRESHOLD)) return;
    this.raw = raw;
    this.metric = metric;
    payload = fth_pbch_code::deinterleave(raw ^ job.masks[fth_pbch_code::offset_of(p)]);
    position = position_of(payload);
    if (position != p) code = PBCH_MODEL_HYP_TIMING;
  endfunction

  function bit carries_payload();
    return code == int'(HYP_DETECTED) || code == int'(HYP_THRESHOLD) ||
        code == PBCH_MODEL_HYP_TIMING;
  endfunction

  // Beat 0 of the result record, hypothesis h of the job
  function bit [127:0] record_beat(int h, bit corrected);
    bit [127:0] beat;
    beat = '0;
    beat[3:0] = 4'(code);
    beat[4] = corrected;
    beat[13:8] = 6'(h);
    beat[19:14] = 6'(h);
    beat[24:22] = 3'd3;
    beat[39:32] = 8'(PBCH_MODEL_A);
    beat[55:52] = 4'(p);
    if (carries_payload()) begin
      beat[51:40]  = 12'(metric);
      beat[95:64]  = payload;
      beat[127:96] = raw;
    end
    return beat;
  endfunction
endclass

// Jobs of the rate matcher testbench, built with the encoder model.
package tb_rm_pkg;
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_model_pkg::*;

  class rm_job;
    int                   id;
    int                   a;
    int                   e;
    int                   n;
    int                   n_log;
    int                   mode;
    fth_job_code_e        code;  // header code
    bit            [ 7:0] tag;
    bit            [ 7:0] ring_idx;
    bit            [31:0] accept_cycle;
    bit            [31:0] ready_cycle;
    bit                   payload                                                      [];
    bit                   d                                                            [];
    bit                   coded                                                        [];
    string                name;

    // scoreboard state
    fth_job_code_e        expect_code;
    int                   beats_total;
    int                   beats_seen;
    bit                   cut_pending;
    bit                   stream_done;
    bit                   mem_fault;  // an uncorrectable error was planted in its data
    longint               take_cycle;
    longint               first_beat_cycle;
    longint               last_offer_cycle;
    longint               last_accept_cycle;

    // i_now cycles of the count rule, unwrapped
    longint               accept_now;
    longint               abort_now;  // the stand-in marked it JOB_ABORTED
    longint               take_now;
    longint               last_accept_now;
    longint               settle_now;  // outcome settled, when the ports show it
    longint               fault_now;  // error planted before its first beat

    function new(string name = "job");
      this.name = name;
      code = JOB_OK;
      last_accept_cycle = -1;
      first_beat_cycle = -1;
      accept_now = 0;
      abort_now = -1;
      take_now = -1;
      last_accept_now = -1;
      settle_now = -1;
      fault_now = -1;
    endfunction

    // Codeword and transmitted bits of a UCI payload. Returns 0 outside the
    // legal set.
    function bit build(int a, int e, bit payload[]);
      fth_code   code_info;
      fth_bits_t parity;
      bit        c         [];
      bit        u         [];
      code_info = new(1'b0, a, e);
      if (!code_info.legal) return 1'b0;
      this.a = a;
      this.e = e;
      this.payload = payload;
      parity = fth_code::crc_bits(payload, code_info.crc_len);
      c = new[code_info.k];
      foreach (payload[i]) c[i] = payload[i];
      foreach (parity[i]) c[a+i] = parity[i];
      fth_encoder::insert_bits(code_info, c, u);
      fth_encoder::polar_transform(u, d);
      fth_encoder::encode(code_info, c, coded);
      n     = code_info.n;
      n_log = code_info.n_log;
      mode  = code_info.mode;
      code  = JOB_OK;
      return 1'b1;
    endfunction

    function fth_enc_frame_t header();
      fth_enc_frame_t frame;
      frame.ring_idx     = ring_idx;
      frame.tag          = tag;
      frame.e            = ENC_E_W'(e);
      frame.n_log        = LOG_N_W'(n_log);
      frame.mode         = fth_rm_mode_e'(mode);
      frame.code         = code;
      frame.accept_cycle = accept_cycle;
      frame.ready_cycle  = ready_cycle;
      return frame;
    endfunction

    // Codeword beats, d_64c in bit 0, one beat for N = 32
    function void cw_beats(ref fth_cw_beat_t beats[$]);
      int count;
      count = (n < 64) ? 1 : n / 64;
      for (int b = 0; b < count; b++) begin
        fth_cw_beat_t beat;
        beat = '0;
        for (int i = 0; i < 64; i++) begin
          if (b * 64 + i < n) beat.data[i] = d[b*64+i];
        end
        beat.last = (b == count - 1);
        beats.push_back(beat);
      end
    endfunction

    function bit [63:0] expected_beat(int index);
      bit [63:0] data;
      data = '0;
      for (int i = 0; i < 64; i++) begin
        if (index * 64 + i < e) data[i] = coded[index*64+i];
      end
      return data;
    endfunction
  endclass

  function automatic void random_bits(int count, ref bit bits[]);
    bits = new[count];
    foreach (bits[i]) bits[i] = 1'($urandom());
  endfunction

endpackage

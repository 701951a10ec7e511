class fth_encoder;

  static function void encode_dci(bit a[], bit [15:0] rnti, int al, output bit coded[]);
    encode_dci_e(a, rnti, E_PER_CCE * al, coded);
  endfunction

  static function void encode_dci_e(bit a[], bit [15:0] rnti, int e, output bit coded[]);
    fth_code code;
    fth_bits_t parity;
    bit c[];
    bit c_prime[];

    code = new(1'b1, a.size(), e);

    if (!code.legal) begin
      $error("fth_encoder: DCI A=%0d E=%0d is outside the legal set", a.size(), e);
      coded = new[0];
      return;
    end

    parity = fth_code::dci_crc(a, rnti);
    c = new[code.k];
    foreach (a[i]) begin
      c[i] = a[i];
    end
    foreach (parity[i]) begin
      c[a.size()+i] = parity[i];
    end

    c_prime = new[code.k];
    foreach (c_prime[i]) begin
      c_prime[i] = c[code.dci_ilv[i]];
    end
    encode(code, c_prime, coded);
  endfunction

  static function void encode_uci(bit a[], int e, output bit coded[]);
    fth_code code;
    fth_bits_t parity;
    bit c[];

    code = new(1'b0, a.size(), e);

    if (!code.legal) begin
      $error("fth_encoder: UCI A=%0d E=%0d is outside the legal set", a.size(), e);
      coded = new[0];
      return;
    end

    parity = fth_code::crc_bits(a, code.crc_len);
    c = new[code.k];
    foreach (a[i]) begin
      c[i] = a[i];
    end
    foreach (parity[i]) begin
      c[a.size()+i] = parity[i];
    end
    encode(code, c, coded);
  endfunction

  // From c' (after any input interleaving) to the transmitted bits
  static function void encode(fth_code code, bit c_prime[], output bit coded[]);
    bit u[];
    bit d[];
    bit selected[];

    insert_bits(code, c_prime, u);
    polar_transform(u, d);

    selected = new[code.e];
    foreach (selected[i]) begin
      selected[i] = d[code.rm_index[i]];
    end

    coded = new[code.e];
    foreach (coded[i]) begin
      coded[i] = selected[code.cbi_index[i]];
    end
  endfunction

  // Frozen bits are zero. A parity-check bit takes the head of a 5-bit cyclic
  // register that every information bit is added into (clause 5.3.1.2).
  static function void insert_bits(fth_code code, bit c_prime[], output bit u[]);
    bit [4:0] shift = '0;
    int k_index = 0;

    u = new[code.n];
    for (int i = 0; i < code.n; i++) begin
      shift = {shift[0], shift[4:1]};
      if (code.pc_pos[i]) begin
        u[i] = shift[0];
      end else if (!code.frozen[i]) begin
        u[i] = c_prime[k_index++];
        shift[0] ^= u[i];
      end
    end
  endfunction

  // d = u G_N with G_N the n-fold Kronecker power of [1 0; 1 1]
  static function void polar_transform(bit u[], output bit d[]);
    d = u;
    for (int step = 1; step < d.size(); step *= 2) begin
      for (int i = 0; i < d.size(); i++) begin
        if ((i & step) == 0) begin
          d[i] ^= d[i+step];
        end
      end
    end
  endfunction

endclass

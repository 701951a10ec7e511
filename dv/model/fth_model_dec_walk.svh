// PROGRAM COMPILER
class fth_dec_walk;
  fth_code code;
  bit info[];
  int info_before[];  // information bits below each u index
  bit [DCI_CRC_LEN-1:0] column[];  // generator column of each payload bit
  fth_entry_queue_t entries;
  int leaves;
  int internal_nodes;
  int split_steps;

  function new(fth_code c);
    code = c;
    if (c.n_pc != 0) $fatal(1, "fth_dec_walk: %0d parity-check bits in a DCI code", c.n_pc);
    if (c.info_pos.size() != c.k) begin
      $fatal(1, "fth_dec_walk: %0d information positions for K = %0d", c.info_pos.size(), c.k);
    end

    info = new[c.n];
    foreach (c.info_pos[i]) info[c.info_pos[i]] = 1'b1;
    foreach (info[u]) begin
      if (info[u] == flag_at(c.frozen, u))
        $fatal(1, "fth_dec_walk: frozen mask disagrees at %0d", u);
    end
    info_before = new[c.n + 1];
    for (int u = 0; u < c.n; u++) info_before[u+1] = info_before[u] + int'(info[u]);

    column = new[c.a];
    foreach (column[j]) column[j] = DCI_CRC_LEN'(fth_code::dci_crc_column(c.a, j));
  endfunction

  // Node rules in priority order. A node that matches none is internal.
  function bit leaf_op(int stage, int u_base, output fth_op_e op);
    int size;
    int count;
    size = 1 << stage;
    count = info_before[u_base+size] - info_before[u_base];
    op = OP_F;
    if (count == 0) op = OP_R0;
    else if (size == 1) op = OP_R1;
    else if (count == 1 && info[u_base+size-1] && size <= REP_MAX) op = OP_REP;
    else if (count == size && size <= R1_MAX) op = OP_R1;
    else if (count == size - 1 && !info[u_base] && size <= SPC_MAX) op = OP_SPC;
    return op != OP_F;
  endfunction

  function bit [PROG_ENTRY_W-1:0] instr(fth_op_e op, int stage, bit is_right, int u_base, int leaf);
    fth_instr_t word;
    word.op = op;
    word.stage = 4'(stage);
    word.is_right = is_right;
    word.info_base = 8'(info_before[u_base]);
    word.leaf = 6'(leaf);
    word.u_base = 9'(u_base);
    return word;
  endfunction

  function bit [PROG_ENTRY_W-1:0] crc_entry(int index);
    fth_crc_entry_t word;
    int j;
    j = code.dci_ilv[index];
    word.rsvd = '0;
    if (j < code.a) begin
      word.op = OP_CRC_PAY;
      word.value = 24'(column[j]);
    end else begin
      word.op = OP_CRC_CHK;
      word.value = 24'(j - code.a);
    end
    return word;
  endfunction

  function bit is_leaf(int stage, int u_base);
    fth_op_e op;
    return leaf_op(stage, u_base, op);
  endfunction

  function void emit(int stage, int u_base, bit is_right, bit on_spine);
    fth_op_e op;
    int size;
    size = 1 << stage;

    // Leaf and its CRC entries. The root is always split, because the engine
    // takes a leaf's LLRs from the F or G that produces it.
    if (stage < code.n_log && leaf_op(stage, u_base, op)) begin
      if (leaves >= (1 << 6)) $fatal(1, "fth_dec_walk: more than 64 leaves");
      entries.push_back(instr(op, stage, is_right, u_base, leaves));
      leaves++;
      for (int u = u_base; u < u_base + size; u++) begin
        if (info[u]) entries.push_back(crc_entry(info_before[u]));
      end
      case (op)
        OP_REP:  split_steps += 1;
        OP_R1:   split_steps += (size < LIST_SIZE - 1) ? size : LIST_SIZE - 1;
        OP_SPC:  split_steps += ((size < LIST_SIZE) ? size : LIST_SIZE) - 1;
        default: ;
      endcase
      return;
    end

    // Internal node
    internal_nodes++;
    entries.push_back(instr(OP_F, stage, is_right, u_base, 0));
    emit(stage - 1, u_base, 1'b0, 1'b0);
    entries.push_back(instr(is_leaf(stage - 1, u_base) ? OP_G : OP_GC, stage, is_right, u_base, 0));
    emit(stage - 1, u_base + size / 2, 1'b1, on_spine);
    if (is_right && !on_spine) entries.push_back(instr(OP_C, stage, is_right, u_base, 0));
  endfunction

  // Every parity bit must be decided after each payload bit that feeds it.
  function void check_crc_order();
    int position[];
    position = new[code.k];
    foreach (code.dci_ilv[i]) position[code.dci_ilv[i]] = i;
    for (int m = 0; m < DCI_CRC_LEN; m++) begin
      for (int j = 0; j < code.a; j++) begin
        if (column[j][m] && position[j] > position[code.a+m]) begin
          $fatal(1,
                 "fth_dec_walk: A = %0d, parity bit %0d at c' %0d precedes payload bit %0d at %0d",
                 code.a, m, position[code.a+m], j, position[j]);
        end
      end
    end
  endfunction

  function void run();
    fth_crc_entry_t header;
    fth_crc_entry_t last;
    check_crc_order();
    header.op = OP_HEADER;
    header.rsvd = '0;
    header.value = fth_code::dci_crc_init(code.a);
    entries = {};
    entries.push_back(header);
    emit(code.n_log, 0, 1'b0, 1'b1);
    last = '0;
    last.op = OP_END;
    entries.push_back(last);
  endfunction
endclass

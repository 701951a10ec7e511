Fathom-SCL design notes
=======================

Fathom-SCL decodes PDCCH candidates with four CRC-aided list-8 polar decoders
and encodes uplink control payloads. It runs on one 384 MHz clock with one
synchronous active-low reset. These notes describe the microarchitecture.
The ports, registers and memory formats seen by software are given in the
Fathom-SCL interface specification.

Units
-----

.. code-block:: text

    APB4 ----> fth_csr <----------------------------> fth_dma <----> AXI4 manager
                |  rings, abort, thresholds            ^  ^  ^
                v                                      |  |  |
    LLR  ---> fth_llr <--- loads ---+   fth_srch <-----+  |  |
    stream      (2 banks)           |     | dispatch      |  |
                                    |     v   ^ results   |  |
                                    +--> fth_pe x4 <--- programs --- fth_frz
                                         (fth_path, fth_crc)          |
                                                                      v
    encode ring ---------------------------------------------> fth_enc --> fth_rm --> coded bits

=========  ==============================================================
unit       role
=========  ==============================================================
fth_csr    registers, rings, interrupt, error log
fth_dma    descriptor prefetch, payload reads, result and status writes
fth_llr    LLR banks, repetition staging, rate recovery at engine load
fth_frz    frozen mask, node compiler, program store
fth_srch   validation, hypothesis expansion, dispatch, ranking
fth_pe     engine: PE array, stage memories, pointers, bit memory
fth_path   path metrics, sorter and multi-bit split loop
fth_crc    per-path CRC syndrome, RNTI masks, final choice
fth_enc    CRC attach, PC bits, frozen insertion, butterfly
fth_rm     sub-block interleaver, bit selection, coded-bit interleaver
fth_ras    ECC counters, watchdogs, scrub, quarantine
=========  ==============================================================

Decoder arithmetic
------------------

The decoder is defined here bit-exactly. The reference model and the RTL both
follow this section, and a disagreement between them is settled here.

LLRs
~~~~

Positive LLRs favour bit 0. Channel LLRs are 6-bit two's complement. Stored
and internal LLRs are 8-bit two's complement limited to the symmetric range
[-127, 127]. A hard decision is 1 when the LLR is negative and 0 otherwise.

Rate recovery gives one stored LLR per mother-code bit in natural order:

- A repeated position is the exact sum of every received copy, limited once
  to [-127, 127]. The sum is order independent.
- A punctured position reads as 0.
- A shortened position reads as +127.

Tree operations
~~~~~~~~~~~~~~~

A node at stage ``s`` covers ``M = 2^s`` consecutive u indices and holds ``M``
LLRs ``a[i]``. The root is stage ``n`` with the channel LLRs. With
``h = M/2``:

- F: ``left[i] = sgn * min(|a[i]|, |a[i+h]|)``, negative exactly when one of
  the two inputs is negative. This is min-sum.
- G: ``right[i] = sat(a[i+h] + a[i])`` when the left child's partial sum bit
  ``b[i]`` is 0, and ``sat(a[i+h] - a[i])`` when it is 1. ``sat`` limits to
  [-127, 127].
- Comb: ``beta[i] = bl[i] xor br[i]`` and ``beta[i+h] = br[i]``.

The u bits of a node follow from its partial sums by the node's own polar
transform, ``u = beta * G_M``, the same butterfly as the encoder.

Node classification
~~~~~~~~~~~~~~~~~~~

The compiler walks the tree from the root. A node becomes a leaf at the first
rule that matches, in this order, and otherwise it is split into two children:

#. every position frozen: rate-0 (R0), at any size;
#. size 1 and an information bit: rate-1 (R1);
#. only the last position an information bit, and ``M <= REP_MAX``:
   repetition (REP);
#. every position an information bit, and ``M <= R1_MAX``: R1;
#. only the first position frozen, and ``M <= SPC_MAX``: single parity check
   (SPC).

REP_MAX, R1_MAX and SPC_MAX are 32. A size-2 node with one information bit is
therefore a REP node. The root is never a leaf, because the engine takes a
leaf's LLRs from the F or G that produces it. No code of the shipped sizes has
a root that a rule would match.

Path metrics and list rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A path metric is 12-bit unsigned and every update is limited to [0, 4095].
A frame starts with one live path, path 0, at metric 0. In the rules below
``|a|`` is the magnitude of a leaf LLR of the path and ``L = 8``.

- R0: the metric grows by the sum of ``|a[i]|`` over the negative ``a[i]``.
  The partial sums are zero and there is no split.
- REP: one split. Candidate 0 is all zeros with the sum of ``|a[i]|`` over
  negative ``a[i]`` added. Candidate 1 is all ones with the sum over positive
  ``a[i]`` added.
- R1: the hard decisions are the starting point. The positions are ordered
  by ``(|a[i]|, i)`` ascending as ``q_0, q_1, ...``. For ``t`` from 0 to
  ``min(L - 1, M) - 1`` there is one split. Candidate 0 keeps the current
  decision at ``q_t`` and candidate 1 flips it and adds ``|a[q_t]|``.
- SPC: the hard decisions and the order ``q`` are formed as for R1, and
  ``p`` is the parity of the hard decisions. Before any split, ``|a[q_0]|`` is
  added when ``p`` is 1. For ``t`` from 1 to ``min(L, M) - 1`` there is one
  split. Candidate 0 keeps ``q_t``. Candidate 1 flips ``q_t``, adds
  ``|a[q_t]| + |a[q_0]|`` when the path's current parity is 0 and
  ``|a[q_t]| - |a[q_0]|`` when it is 1, in one update limited once to
  [0, 4095], and toggles the current parity.
  After the last split, bit ``q_0`` is set to its hard decision xor the
  current parity, so every survivor has even parity.

The least reliable bit of an SPC node is settled by the parity rule, so an
SPC node takes ``min(L, M) - 1`` splits.

Split selection
~~~~~~~~~~~~~~~

In a split each live path ``l`` offers candidate ``2l`` (keep) and ``2l + 1``
(flip, or all ones for REP). Candidates are ranked by ``(metric, index)``
ascending, so equal metrics are broken by the lower candidate index. The
first ``min(L, 2 * live)`` candidates survive and candidate of rank ``r``
becomes path ``r``. A survivor takes every piece of state of its parent path
(LLRs, partial sums, decisions, CRC state, RNTI mask, failed flag) and then
applies its candidate's decision.

CRC, RNTI and the final choice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The K decided bits ``c'`` of a path appear in decode order, leaf by leaf,
each leaf giving the u bits at its information positions in ascending u
order. Bit ``c'_i`` is bit ``c_j`` of the CRC-attached payload with
``j = dci_ilv[i]`` (the DCI input interleaver). ``c_j`` is payload bit
``a_j`` for ``j < A`` and parity bit ``p_m`` with ``m = j - A`` otherwise.

Each path carries a 24-bit syndrome ``S`` whose bit ``m`` stands for parity
bit ``p_m``, a failed flag and an 8-bit mask of RNTIs still consistent.

- At frame start ``S`` is the parity of an all-zero payload behind the
  24-ones prefix, the flag is clear and the mask equals the hypothesis's RNTI
  enables.
- When a leaf's decisions are final, its payload bits that are 1 add their
  generator columns to ``S``. Then each of its parity bits ``p_m`` is
  compared with ``S[m]``. For ``m < 8`` a mismatch sets the flag. For
  ``m >= 8`` each enabled RNTI ``r`` whose expected bit
  ``S[m] xor rnti_r[15 - (m - 8)]`` differs from ``p_m`` is cleared from the
  mask, and an empty mask sets the flag.
- Every parity bit follows all the payload bits that it depends on in decode
  order (this holds for every legal A, and the model checks it), so the
  immediate check is exact.
- A flagged path keeps its place and its true metric. When every live path is
  flagged after a leaf other than the last, the frame stops with outcome
  ``HYP_EARLY_STOP``.
- After the last leaf the winner is the unflagged live path of lowest
  ``(metric, path)``. With none, the outcome is ``HYP_CRC_FAIL``. A winner
  whose metric is at or below the threshold of its aggregation level is
  ``HYP_DETECTED``, and otherwise ``HYP_THRESHOLD``. The RNTI index is the
  lowest set bit of the winner's mask.
- The result carries the winner's ``c'`` bits, metric and RNTI index for
  ``HYP_DETECTED`` and ``HYP_THRESHOLD``, and zeros for every other outcome.
  fth_srch deinterleaves ``c'`` into the payload.

Programs
--------

A program is a list of 32-bit entries (``fth_instr_t`` and
``fth_crc_entry_t`` in ``fth_pkg``) packed four to a 128-bit word, entry 0 in
the low bits. It starts with one ``OP_HEADER`` entry whose value is the
initial syndrome and ends with ``OP_END``. Entries after ``OP_END`` in its
word are ignored.

Walk
~~~~

``emit(node, s, right)`` is called for the root with ``right`` clear:

- A leaf gives one instruction (``OP_R0``, ``OP_REP``, ``OP_R1`` or
  ``OP_SPC``) followed by one CRC entry for each information bit of the node
  in ascending u order: ``OP_CRC_PAY`` with the generator column of payload
  bit ``j`` or ``OP_CRC_CHK`` with the parity index ``m`` in the low five
  bits.
- An internal node at stage ``s`` gives ``OP_F(s)``, the left child's
  entries, ``OP_G(s)`` when the left child is a leaf or ``OP_GC(s)`` when it
  is internal, the right child's entries, and then ``OP_C(s)`` when the node
  is a right child and not on the right spine from the root (a right spine
  node's partial sums are never read).

Instruction semantics
~~~~~~~~~~~~~~~~~~~~~

=========  =================================================================
op         effect for every live path
=========  =================================================================
OP_F       read stage ``s`` LLRs, write the left child's stage ``s-1`` LLRs
OP_G       read stage ``s`` LLRs and the left child's partial sums, write the
           right child's stage ``s-1`` LLRs
OP_GC      as OP_G, with the left child's partial sums formed on the fly by
           Comb from its two children
OP_C       Comb of the two children into the partial sums of stage ``s``
OP_R0 ..   leaf at stage ``s`` on the LLRs written by the previous F or G
=========  =================================================================

``info_base`` counts the information bits before the node, ``leaf`` is the
leaf's ordinal (zero in F, G, GC and C entries) and ``u_base`` the node's
first u index. ``is_right`` marks a right child.

Engine interfaces
-----------------

Dispatch, load, program and result interfaces of ``fth_pe`` use the
``fth_pkg`` types.

- Dispatch: ``i_disp_valid``, ``o_disp_ready``, ``i_disp``
  (``fth_dispatch_t``). Ready while a frame is free.
- Load request: ``o_load_req_valid``, ``i_load_req_ready``, ``o_load_req``
  (``fth_load_req_t``). The load returns ``2^n_log / 16`` beats on
  ``i_load_valid``, ``i_load_data`` (``fth_llr_beat_t``), ``i_load_last`` and
  ``i_load_err`` (uncorrectable bank error in the beat) with no backpressure:
  an engine accepts one beat per cycle for every load it requested. The
  engine has at most one load outstanding.
- Program request: ``o_prog_req_valid``, ``i_prog_req_ready``,
  ``o_prog_req`` (``fth_prog_req_t``). fth_frz then sends the slot's words on
  ``i_prog_valid``, ``i_prog_frame``, ``i_prog_data``, ``i_prog_err``, one
  word moving when ``o_prog_ready[i_prog_frame]`` is high, and stops after
  the word holding ``OP_END``. ``o_prog_cancel_valid`` and
  ``o_prog_cancel_frame`` end a frame's stream early on a flush.
  A frame shows its load and program requests from dispatch until they are
  taken, however it ends. Its program use is released exactly once, by the
  word holding ``OP_END`` or by a cancel sent after the request is granted
  when the frame ends before that word arrives.
- Result: ``o_res_valid``, ``i_res_ready``, ``o_res`` (``fth_result_t``).
- Flush: ``i_flush_valid`` and ``i_flush_slot`` end every frame of that batch
  slot within 64 cycles, each with one ``HYP_ABORTED`` result.
- ``o_frame_busy``, ``o_err_corr`` (one-bit pulses) and ``o_err_uncorr``
  (one pulse bit per ``fth_pe_err_e`` kind) report state and memory errors.
  PE_ERR_STAGE covers channel and stage 0 to 6 parity errors and
  uncorrectable stage 7 and 8 words, and PE_ERR_BITS the bit memory.
  PE_ERR_CRC pulses once for every leaf update that read a CRC entry with a
  parity error.
- Restart: ``i_restart_valid`` and ``i_restart_frame`` from fth_ras,
  ``o_restart_busy`` back. ``o_frame_info`` gives the slot, hypothesis and
  ``n_log`` of each frame, meaningful while the frame is busy. Results carry
  ``requeue``, set only on the results of a restart.

Every valid is held with a stable payload until its ready. Load beats may
have idle cycles between them, and the program stream may change frame
between words.

fth_path and fth_crc sit inside fth_pe. Their ports are listed in the unit
sections below.

fth_path
~~~~~~~~

fth_path keeps the path metrics and live masks of both frames of its engine
and runs the split sequence of one leaf at a time. A node request carries
everything the sequence needs, because within one leaf a survivor's LLRs are
those of its node-start ancestor. The pointer tables and slot reference counts
of the lazy copy sit in fth_pe's pointer unit, which applies the ancestor map
at the end of each leaf.

=====================  =====  =================================================
port                   dir    meaning
=====================  =====  =================================================
i_init_valid           in     start a frame: path 0 live at metric 0
i_init_frame           in     frame of the start
i_node_valid           in     leaf request
o_node_ready           out    the frame of ``i_node_frame`` has no leaf in
                              progress
i_node_frame           in     frame of the leaf
i_node_op              in     OP_R0, OP_REP, OP_R1 or OP_SPC
i_node_stage           in     leaf stage, size ``M = 2^stage``
i_node_pen0[L]         in     R0 penalty, or REP all-zero penalty (16 bits)
i_node_pen1[L]         in     REP all-one penalty (16 bits)
i_node_mag[L][L]       in     R1 and SPC: ``|a[q_t]|`` for t = 0..7 (7 bits)
i_node_parity[L]       in     SPC: parity of the hard decisions
o_done_valid           out    leaf finished, one cycle
o_done_frame           out    frame of the leaf
o_done_live[L]         out    live mask after the leaf
o_done_anc[L]          out    node-start path of each survivor
o_done_flips[L]        out    bit t set when ``q_t`` was flipped (REP: bit 0
                              set for all ones)
o_done_parity[L]       out    SPC: current parity, the fix for ``q_0``
o_done_pm[L]           out    metrics after the leaf
o_pm[F][L], o_live[F]  out    current metrics and live masks of each frame
=====================  =====  =================================================

Index ``[L]`` is the path, sent as a packed array of eight entries with path
0 in the low bits. ``i_node_mag`` is indexed ``[path][t]``. Both units also
take ``i_clk`` and ``i_rst_n``.

We take a request when ``o_node_ready`` is high, which depends on
``i_node_frame`` alone. The R0 penalty and the SPC parity penalty are added to
the live paths as the request is taken, so they never pass the sorter. Each
split step then takes two cycles:

- Stage 1 forms the 16 candidate metrics of the frame and the 120 pairwise
  compares. The magnitude of candidate ``2l + 1`` is read from the request row
  of path ``l``'s node-start ancestor.
- Stage 2 counts, for every live candidate, the live candidates that rank
  ahead of it. The candidate of rank ``r < L`` becomes path ``r`` and takes
  its parent's ancestor, flip mask and parity, with its own decision applied.

A frame issues its next split as its previous one leaves stage 2, so the
splits of one leaf form a two-cycle loop and the other frame's splits fill
the cycles between. When both frames can issue in the same cycle, the frame
that did not issue last goes first.

A candidate metric is one update and is limited to [0, 4095] once, so the SPC
sum ``pm + |a[q_t]| ± |a[q_0]|`` is not limited part-way. The SPC parity
penalty at node start is an update of its own. Penalties above 4095 are
limited on entry, which leaves every result unchanged.

``o_done_valid`` is high for one cycle and the ``o_done_*`` fields hold in
that cycle only. They and ``o_pm`` come from the frame's registers, and the
entries of paths that are not live carry no meaning. ``o_pm`` and ``o_live``
change during a leaf. The frame is ready again in its done cycle.

============================  =========================================
event                         cycles from the request cycle
============================  =========================================
leaf with ``k`` splits        ``o_done_valid`` after ``1 + 2k``
both frames ask for a step    one frame waits one cycle
two leaves finish together    the second done waits one cycle
============================  =========================================

``make test-path`` measures 1, 3 and 15 cycles for R0, REP and a 7-split R1
leaf, and 19 cycles for the longest leaf with both frames busy. Forty 7-split
leaves take 641 cycles on one frame and 642 cycles on both.

A start (``i_init_valid``) sets path 0 live at metric 0. A start during a leaf
drops the leaf, which then gives no done. A start and a request for the same
frame must not come in the same cycle. ``o_node_ready`` is low during reset.

fth_crc
~~~~~~~

fth_crc keeps each path's syndrome, failed flag and RNTI mask for both frames.
fth_pe forwards the CRC entries of a leaf as they arrive with the program
stream, up to four a cycle, and fth_crc holds them until the leaf's decisions
are final.

=====================  =====  =================================================
port                   dir    meaning
=====================  =====  =================================================
i_init_valid           in     start a frame
i_init_frame           in     frame of the start
i_init_syndrome        in     initial syndrome from the program header
i_init_rnti_en         in     RNTI enables of the hypothesis
i_init_rnti            in     eight 16-bit RNTIs, RNTI 0 in the low bits
i_entry_valid[4]       in     CRC entries of the next leaf, lanes in order
i_entry_frame          in     frame of the entries
i_entry[4]             in     ``fth_crc_entry_t`` per lane
o_entry_ready          out    room for four entries in the buffer of
                              ``i_entry_frame``
i_node_valid           in     leaf decisions final
o_node_ready           out    the buffer of ``i_node_frame`` holds at least
                              ``i_node_count`` entries
i_node_frame           in     frame of the leaf
i_node_count           in     information bits of the leaf (0 to 32)
i_node_live[L]         in     live mask after the leaf
i_node_anc[L]          in     node-start path of each survivor
i_node_bits[L]         in     each survivor's information bits of the leaf,
                              first in bit 0 (32 bits)
o_node_done            out    update finished, one cycle
o_node_flags[L]        out    failed flags after the update
o_node_all_failed      out    every live path is flagged
o_node_err             out    the update read an entry with a parity error
i_final_valid          in     final choice request
i_final_frame          in     frame of the request
i_final_pm[L]          in     metrics
i_final_live[L]        in     live mask
i_final_threshold      in     threshold of the hypothesis
o_final_valid          out    choice ready, one cycle
o_final_code           out    HYP_DETECTED, HYP_THRESHOLD, HYP_CRC_FAIL or
                              HYP_MEM_ERROR
o_final_path           out    winning path
o_final_rnti_idx       out    RNTI index of the winner
o_final_metric         out    metric of the winner
=====================  =====  =================================================

Each frame has an entry buffer of 36 entries, with the oldest entry first.
It holds a whole leaf and one more program word, because the last word of a
32-entry leaf can also carry an entry of the next leaf. ``o_entry_ready`` is
high while the buffer of ``i_entry_frame`` holds 32 entries or fewer. The
valid lanes of a cycle are taken in lane order and need not be adjacent. A
start clears the buffer of its frame, and entries sent in the same cycle as
the start belong to the new frame.

Every entry carries an even parity bit over its check flag and value, formed
as it is written. The buffer pushes up to four entries and shifts out a whole
leaf in one cycle, which the one-port ``fth_flop_par`` cannot do, so we keep
the entries on flops and store the parity bit beside each one. An update
checks the parity of the first ``i_node_count`` entries as it takes them.
Slots past the count hold stale data and are not checked. An update that
read a bad entry raises ``o_node_err`` in its done cycle and marks its frame
until the next start. The flags and masks it writes carry no meaning. The
final choice of a marked frame is ``HYP_MEM_ERROR`` with path 0, RNTI index 0
and metric 0. Inside fth_pe this choice is never asked for, because the done
already ends the frame.

An update takes the first ``i_node_count`` entries of the buffer, so
``o_node_ready`` waits until they have arrived. It runs in two stages:

- Stage 0 captures the leaf's entries, survivors and bits, and turns each
  check entry into a one-hot column of its parity index.
- Stage 1 applies the ancestor map, XORs the columns of the payload bits
  that are 1 into each path's syndrome, compares the leaf's check bits with
  the new syndrome and writes the syndromes, flags and masks of all eight
  paths.

``o_node_done`` comes two cycles after the request cycle, so updates finish
in request order and the done carries no frame. ``o_node_flags`` holds in the
done cycle only, and flags of paths that are not live carry no meaning.

The buffer shifts out the taken entries in the cycle after the request, so
the shifter is driven from flops. Updates of different frames can be taken in
consecutive cycles, while a frame's next update waits at least one cycle.

The flag for an empty mask is set by a leaf that holds at least one masked
check and leaves the mask empty. A hypothesis with no RNTI enabled is
therefore flagged at its first masked check.

The final choice reads the flags and masks left by every update taken before
its request cycle, and ``o_final_valid`` comes two cycles after the request.
One request can be made every cycle. With no unflagged live path the code is
``HYP_CRC_FAIL`` with path 0, RNTI index 0 and metric 0.

==========================  ===================================
event                       cycles from the request cycle
==========================  ===================================
leaf update                 ``o_node_done`` after 2
final choice                ``o_final_valid`` after 2
==========================  ===================================

A start drops an update of its frame taken in the cycle before, which then
gives no done. A start must not come in the same cycle as an update
request or a final request for its frame. ``o_entry_ready`` and
``o_node_ready`` are low during reset.

fth_frz
-------

fth_frz compiles each distinct decode code once into one of 16 slots of a
shared program store, counts the hypotheses that will read each slot, and
streams programs to the eight engine frames. The same compiler also builds the
information and parity-check sets of encode jobs (N up to 1,024) for fth_enc.
It has five modules.

=============  ===============================================================
module         role
=============  ===============================================================
fth_frz        requests, arbitration, slot key table, reference counts,
               encode code size and answer buffer
fth_frz_mask   frozen mask and parity-check positions from the reliability
               sequence
fth_frz_crc    generator columns, DCI interleaver pattern, initial syndrome
fth_frz_walk   node classification, depth-first walk, word packing
fth_frz_store  program RAM, read arbiter, prefetch FIFOs, engine outputs
=============  ===============================================================

Ports
~~~~~

Per-engine ports are packed arrays with engine 0 in the low bits.

=========================  =====  ============================================
port                       dir    meaning
=========================  =====  ============================================
i_cmp_valid                in     compile request
o_cmp_ready                out    request accepted
i_cmp                      in     ``fth_compile_req_t`` (n_log, e, k, mode)
i_cmp_uses                 in     hypotheses that will read the program
o_cmp_done_valid           out    result, one cycle
o_cmp_slot                 out    program slot, meaningless with o_cmp_err
o_cmp_err                  out    request not served, retry
i_release_valid            in     release uses that will never stream
i_release_slot             in     slot of the release
i_release_count            in     uses released
i_prog_req_valid[E]        in     program request of an engine
o_prog_req_ready[E]        out    the requested frame is idle
i_prog_req[E]              in     ``fth_prog_req_t`` (frame, slot)
o_prog_valid[E]            out    a word moves in this cycle
o_prog_frame[E]            out    frame of the word
o_prog_data[E]             out    128-bit program word
o_prog_err[E]              out    uncorrectable error in the word
i_prog_ready[E][F]         in     the frame takes a word in this cycle
i_prog_cancel_valid[E]     in     end the frame's stream
i_prog_cancel_frame[E]     in     frame of the cancel
i_emask_req_valid          in     encode mask request
o_emask_req_ready          out    request taken
i_emask_req                in     ``fth_emask_req_t`` (K, E)
o_emask_valid              out    answer beat offered
i_emask_ready              in     beat taken
o_emask                    out    ``fth_emask_beat_t`` (n_log, mode, info,
                                  pc, last, err)
o_err_corr                 out    one pulse per corrected error
o_err_uncorr               out    one pulse per uncorrectable error
=========================  =====  ============================================

Compile requests
~~~~~~~~~~~~~~~~

We take one request at a time. ``o_cmp_ready`` is high while the compiler is
idle and no encode request has its turn (see "Arbitration"), and low during
reset. The request is looked up in the cycle after it is accepted. A hit or a
refusal gives ``o_cmp_done_valid`` in the second cycle after the accepting
cycle, and a miss gives it when the compile ends.

The key of a program is N, K, the mode and E, with E left out when the code
repeats. The pre-frozen set follows from these, and AL 8 and AL 16 of one
payload size share a slot.

- Hit: the matching slot is returned and ``i_cmp_uses`` is added to its
  count.
- Miss: a slot whose count is zero is compiled. A slot without a program is
  taken first, lowest index first. Otherwise the resident free slot next from
  an eviction pointer is taken, and the pointer moves past it. The count is
  set to the uses when the compile ends.
- Refusal: when every slot has uses, ``o_cmp_err`` is set and nothing
  changes. Only a release frees a slot, so the requester retries after one of
  its own hypotheses has finished its stream or been released.
- A compile that reads a parity error from its buffers, finds fewer than K
  positions left after pre-freezing, or would overflow a slot also ends with
  ``o_cmp_err``. Its slot is left without a program, so a retry compiles
  afresh.

Releases
~~~~~~~~

Every use handed out must be released exactly once, by one of these events.
A release reaches the count one cycle after its event, so a slot turns free
one cycle late.

===================================================  =====================
event                                                uses released
===================================================  =====================
the stream of a frame reads the word holding OP_END  1
cancel of a stream that still has words to read      1
cancel in the cycle that accepts the stream          1
``i_release_valid``                                  ``i_release_count``
===================================================  =====================

A hypothesis dropped before its engine requests the program must be
released through ``i_release_valid``.

Compilation
~~~~~~~~~~~

The mask and the CRC tables start together, and the walk starts when the
mask is done.

**Mask (fth_frz_mask).** One instance serves decode compiles and encode
masks, with N up to 1,024. After one setup cycle, 64 rows of 16 entries of
REL_SEQ are read from the most reliable end, one row a cycle, through a
four-stage pipeline. Each lane reads its own 64-entry table, so no table
reaches the flow's 4,096-bit limit for memories outside a macro. An entry u
is eligible when it is below N and not pre-frozen, and the first K + n_PC
eligible entries are taken. Each lane counts the eligible lanes ahead of it
on its own. The pre-frozen set follows TS 38.212 section 5.4.1.1, as the
encoder model and the vector generator apply it. J is the sub-block
interleaver pattern of length N.

- Puncturing freezes u when ``J^-1(u) < N - E``, and when ``u < T`` with
  ``T = ceil(3N/4 - E/2)`` for ``E >= 3N/4`` and ``T = ceil(9N/16 - E/4)``
  otherwise.
- Shortening freezes u when ``J^-1(u) >= E``.
- Repetition freezes nothing.

``J^-1`` takes the inverse of SUBBLOCK_PERM on the top five bits of u, so
each lane needs one shift, one 32-entry lookup and two compares. Every code
position sits at a fixed row and lane of the sequence, so its mask bit is set
from a one-hot row select and that lane's flag, with no position decoder in
the lanes. The mask takes the setup cycle, 64 read cycles and four pipeline
cycles.

Decode programs take K positions and no parity checks. Every legal DCI code
has the same frozen set under the rule above as under the count of
sionna-no-rt 2.2.0, one position lower, because that position is frozen
anyway. The sweep of the unit test checks all 589 programs against the
model.

**CRC tables (fth_frz_crc).** An LFSR over the CRC24C generator takes four
steps a cycle and gives ``x^(24 + d) mod g(x)`` for d from 0 to A + 23.
Step d below A is the column of payload bit ``a_(A-1-d)`` and goes into a
35 x 96-bit buffer. Steps A to A + 23 add up to the initial syndrome. Bit m
of a column or syndrome is the coefficient of ``x^(23-m)``, so it stands for
``p_m``. The DCI interleaver pattern for K keeps the entries of DCI_ILV_MAX
at or above 164 - K, less 164 - K, in order (TS 38.212 section 5.3.1.1).
Four entries are scanned a cycle, and a gearbox packs the kept values into a
41 x 32-bit buffer. Both buffers are fth_flop_par arrays with parity, and
both are complete after 41 scan cycles and one flush, ahead of the mask.

**Classification (fth_frz_walk).** AND trees over the mask give four flags
for every node in heap order: every position frozen, every position
information, only the last position information, and only the first
position frozen. The rules of "Node classification" pick the leaf type of
the current node from its flags and stage.

**Walk.** The walk emits one entry a cycle in the order of "Walk". The
current node is held in registers and its internal ancestors on a stack of
nine frames, one per stage from 9 to 1. Returning from a right subtree with
no Comb to emit costs one cycle without an entry. The CRC entry of
information bit i is looked up in two cycles: the pattern gives j, then
``j < A`` reads the column of ``a_j`` for ``OP_CRC_PAY`` and otherwise
``OP_CRC_CHK`` carries ``m = j - A``. Instructions pass through two matching
register stages. A packer fills 128-bit words, entry 0 in the low bits, and
zeroes the rest of the word holding OP_END. Words go to a four-word write
FIFO, and the walk pauses while fewer than two places are free in it.

In F, G, GC and C the fields ``stage``, ``is_right``, ``info_base`` and
``u_base`` describe the internal node, and ``leaf`` is zero. In a leaf
instruction ``leaf`` is the leaf's ordinal.

The compile of the longest program takes 438 cycles from acceptance to
``o_cmp_done_valid``: 337 entries, 26 Comb-less returns and 75 cycles for the
lookup, the mask and the final writes.

Encode masks
~~~~~~~~~~~~

An encode request carries K (A plus the CRC length) and E. fth_frz derives
the rest of the code from them, as TS 38.212 sections 5.3.1, 5.3.1.2 and
6.3.1.3.1 give it with n_max = 10.

- N is ``2^max(min(n1, n2, 10), 5)`` with ``n2 = ceil(log2 8K)``, and
  ``n1 = ceil(log2 E) - 1`` when ``8E <= 9 x 2^(ceil(log2 E) - 1)`` and
  ``16K < 9E``, otherwise ``ceil(log2 E)``.
- The mode is repetition when ``E >= N``, puncturing when ``16K <= 7E``, and
  shortening otherwise.
- n_PC is 3 for K of 18 to 25 and 0 otherwise. One of the three is placed on
  the minimum-weight row when ``E - K + 3 > 192``.

Every term is a shift, an add or a compare. The request is held in a register
while ``o_emask_req_ready`` is low. The terms that need only K and E are
registered in the cycle after it is taken, and N and the mode are formed in
the cycle the compiler starts the mask.

The mask then takes K + n_PC positions. Ranks below K + n_PC^wm are
information bits and the rest are parity checks, which are the least reliable
of the set. With n_PC^wm = 1, the row of fewest ones in u among the K most
reliable positions (the most reliable of them on a tie) moves from the
information set to the parity checks. A tree over the 16 lanes picks the
lightest row of each read, a register keeps the lightest so far, and the move
costs two cycles after the last read.

The finished mask is copied into the answer buffer, one beat a cycle, and the
compiler is then free, however long fth_enc takes to read the answer. The
buffer is an fth_flop_par array of 16 words of 128 bits with parity, and holds
one answer. The next request waits in its register until the last beat of the
previous answer has left the buffer.

- Beat c carries u positions 64c to 64c + 63 of the information set in
  ``info`` and of the parity checks in ``pc``, with n_log and the mode on
  every beat.
- An answer has ``max(1, N/64)`` beats (N = 32 uses bits 31:0), answers leave
  in request order, and ``last`` marks the final beat.
- When fewer than K + n_PC positions are left, every beat of the answer
  carries ``err``, with N and the mode still given.
- A parity error on a buffer read sets ``err`` on that beat and on every later
  beat of the answer, and pulses ``o_err_uncorr``. Earlier beats have already
  left, so fth_enc must fail the job on the first beat with ``err``.

With ``i_emask_ready`` high and no decode compile in the way, ``make
test-frz`` measures these latencies from the cycle the request is taken.

=========  ==========  =========
N          first beat  last beat
=========  ==========  =========
32 and 64  74          74
128        75          76
256        77          80
512        81          88
1,024      89          104
=========  ==========  =========

A code that uses the minimum-weight row takes two cycles more. At the top
level, the ``enc_vectors`` test of ``make test-top_enc`` sends all 867 UCI
vectors through fth_frz and fth_enc, and every frame matches on seed 1.

Arbitration
~~~~~~~~~~~

The compiler serves one job at a time, a decode compile or an encode mask.
An encode request may start once its terms are registered and the answer
buffer is free. When the compiler is idle and both sides wait, they take
turns: a turn bit points at the side that did not start last. While a waiting
encode request has the turn, ``o_cmp_ready`` is low. Otherwise a waiting
encode request starts in any idle cycle without a valid compile request.

A compile request therefore waits for at most one encode mask, and an encode
request for at most one decode compile, plus the mask ahead of it when it
arrives while one runs. Concurrent assertions check that neither side is
passed over twice in a row.

Program store
~~~~~~~~~~~~~

The store is one fth_ram_sp of 2,048 words of 128 bits (137 with SECDED) on
four fakeram7_2048x39 macros, and word w of slot s is at address 128 s + w.
The longest legal program has 337 entries in 85 words (A = 140 at AL 8 and
16), so a slot of 128 words holds every legal program. The last word index
of each slot is kept beside its key, and streams read no further.

The store does one access a cycle. Reads are granted round robin over the
streams with FIFO room. A compile write and a read take turns when both
wait, so neither starves.

The wrapper scrubs its 2,048 words after every reset. fth_frz_store counts
the same 2,048 cycles and grants no read or write until they have passed, so
a compile or program request taken in the first cycle after reset is safe.
Such a compile ends up to 2,048 cycles later than usual, and the encode
requests behind it wait as long.

Streams
~~~~~~~

Every engine frame has its own stream and a prefetch FIFO of four words
(129 bits with the error flag) in fth_frz, so the engine needs no program
FIFO of its own. Each FIFO is a separate array of 516 bits.

- A request is accepted when its frame is idle: no word left to read, an
  empty FIFO and no read in flight.
- The stream reads from word 0 while its FIFO count plus its read in flight
  is below four. It stops after the word holding OP_END.
- ``o_prog_valid`` offers the FIFO head of a frame whose ``i_prog_ready`` is
  high, alternating between the frames when both qualify, and the word moves
  in that cycle. The outputs therefore depend on ``i_prog_ready`` in the same
  cycle, and ``i_prog_ready`` must come from a register and must not depend
  on ``o_prog_valid``.
- A cancel flushes the frame's FIFO and ends its reads, and no word of the
  frame is offered in the cancel cycle. The cancel input is kept off the RAM
  address path, so a read granted in the cancel cycle still runs and its word
  is dropped on return.

With ``i_prog_ready`` always high, ``make test-frz`` measures 0.977 words a
cycle into one frame streaming alone (85 words in 87 cycles) and 0.997 words a
cycle in total with all eight frames streaming the longest program at once,
about 0.12 words, or half an entry, a cycle per frame.

Errors and reset
~~~~~~~~~~~~~~~~

- A corrected single error pulses ``o_err_corr``, and the word goes out
  corrected.
- An uncorrectable error sets ``o_prog_err`` with its word and pulses
  ``o_err_uncorr``. The slot's key is cleared, so the next request for the
  code compiles into another slot. The slot keeps its uses, and once they are
  released it is taken first because it holds no program.
- A parity error in the column or pattern buffer pulses ``o_err_uncorr`` and
  fails the compile. A parity error in the answer buffer is handled as in
  "Encode masks".
- Reset clears the key table, the counts, the streams, any compile, the held
  encode request, the answer and the walk's stack depth. The depth is also
  cleared at the start of every walk, but the mapped clear of one bit reads
  another, so it needs the reset for a gate-level run from X (Fathom-SCL
  verification, "Gate-level tests").
- ``o_cmp_ready``, ``o_prog_req_ready``, ``o_emask_req_ready`` and
  ``o_emask_valid`` are low while reset is asserted, and a request is
  accepted in the first cycle after it.

Unit test
~~~~~~~~~

``make test-frz`` runs ``dv/tb/frz/tb_frz.sv`` with Verilator, random
initial state, seeds 1 and 2 and assertions on. Expected programs come from
``fth_dec_model::compile``. Expected encode answers come from the model's
``fth_code`` (``frozen`` and ``pc_pos``), with N, the mode, ``last`` and
``err`` checked on every beat.

===========  ================================================================
phase        checks
===========  ================================================================
sweep        all 589 legal DCI codes (A from 12 to 140 at every AL with
             K <= E) compiled and streamed, every entry against the model,
             AL 16 on the slot of AL 8
rate         one frame alone and eight frames at once, ready always high
random       3,000 operations over 24 codes: compiles with 1 to 4 uses,
             streams with 40 to 100 % ready and 20 % cancels, releases,
             checked against a slot model, counts back to zero at the end
errors       single and double bit flips through the macro backdoor,
             recompile after the uncorrectable error, reuse of the emptied
             slot, a parity flip in the column buffer
cancel       cancels one read before, at and one read after the last read
reset        reset during six streams and a compile, then a request in the
             first cycle after reset
enc_sizes    one legal code for each of the 17 pairs of N (32 to 1,024) and
             mode that legal codes reach, one at a time with ready high,
             latency measured (puncturing at N = 32 would need K <= 13)
enc_bounds   K = 17, 18, 20, 25 and 26 (17 and 26 as plain K, which no legal
             A gives) with E - K + 3 of 191, 192 and 193 among eight values
             of E, E = 8,192 with six values of A, A = 1,012 with E = 1,023,
             1,024, 1,050 and 1,087, and two requests with too few positions
             (err on every beat)
prefreeze    the 67 punctured UCI codes that the UCI vector file lists as
             depending on the pre-freeze reading
enc_random   400 random legal (A, E), half with A up to 40, ready 40 to
             100 %
meeting      up to 40 decode compile requests on an empty store (39 and 38
             compiles on seeds 1 and 2) and 24 encode requests, both back to
             back, worst waits measured
enc_parity   a bit flip in word 2 of the answer buffer while beat 0 waits,
             err on beats 2 to 15 only, one uncorrectable pulse
enc_reset    reset during a mask, reset in the middle of an answer with the
             next request waiting, and a request held through reset and
             taken in the first cycle after it
odd_e        three shortened codes whose E is not a multiple of N / 32
             (A = 12 with E = 73, A = 140 with E = 253 and with E = 371, at
             N = 128, 256 and 512), each holding a one-bit R1 leaf at stage 0
             in the model's program, compiled and streamed
===========  ================================================================

==================================  ======================================
result (seeds 1 and 2)              value
==================================  ======================================
longest program                     337 entries, 85 words (A = 140, AL 8)
slot size                           128 words
compile of the longest program      438 cycles
first compile after a reset         up to 2,186 cycles (store scrub)
supply to one frame alone           0.977 words a cycle
supply to eight frames together     0.997 words a cycle
encode answers checked              563 per seed (4,512 and 4,461 beats)
worst compile wait, meeting         84 cycles
worst encode wait for compiles      410 and 426 cycles
worst encode wait from its request  489 and 509 cycles beyond the latency
                                    alone
==================================  ======================================

The meeting phase checks 100 cycles for a compile request, 450 cycles of
decode compiles for an encode request, and 550 cycles in all for an encode
request that also waits for the mask ahead of it.

fth_llr
-------

fth_llr takes the LLR stream, keeps each candidate's received LLRs in one of
two banks, and serves engine loads with puncture and shorten fill and
sub-block deinterleaving. A batch lands in one bank while the engines decode
from the other, and a candidate can be loaded as soon as it is complete, so
decoding also overlaps the ingest of its own batch.

==============  ==============================================================
module          role
==============  ==============================================================
fth_llr         input register, sub-bank RAMs, ECC counts
fth_llr_skid    two-entry input register
fth_llr_ingest  sequence rules, candidate checks, batch state, events, log
fth_llr_stage   staging accumulator, bank writes, candidate events
fth_llr_load    four engine load ports, sub-bank read allocation, rate
                recovery
fth_llr_pkg     search interface types, level tables, load chunk decode
==============  ==============================================================

Storage
~~~~~~~

Each bank holds 2,048 words of 128 bits in eight sub-banks. Word ``w`` of
the bank is word ``w / 8`` of sub-bank ``w mod 8``, and a sub-bank is one
``fth_ram_sp`` of 256 words on a single fakeram7_256x256 macro, so the two
banks take 16 macros. Each sub-bank has its own port, so a bank serves up
to eight accesses a cycle. Candidate ``c`` owns bank words ``32c`` to
``32c + 31``, and word ``k`` of every candidate sits in sub-bank ``k mod 8``.
We store the received buffer of ``min(E, N)`` values in transmission order,
16 to a word, so word ``w`` holds buffer positions ``16w`` to ``16w + 15``.
When E exceeds N, position ``p`` holds the sum of received LLRs ``p``,
``p + N`` and so on. Lanes past the end of the buffer are written as 0 and
never read back as data.

=====  ====  ====  =====  ==================================================
AL     E     N     beats  bank words (a beat is written to word beat mod 32)
=====  ====  ====  =====  ==================================================
1      108   128   7      7
2      216   256   14     14
4      432   512   27     27
8      864   512   54     32, beats 32 to 53 added to words 0 to 21
16     1728  512   108    32, each word the sum of three or four beats
=====  ====  ====  =====  ==================================================

Beat ``b`` of a candidate with ``B`` beats is complete when no later beat
adds to its word, that is when ``b + 32 >= B``. A complete beat writes its
word, or the sum of its word, to the bank. A beat that is not complete
writes it to the staging accumulator, one ``fth_ram_1r1w`` of 32 words on
three fakeregfile_32x46 macros, and a beat of the second or a later pass
reads its word there and adds to it. Each bank word is therefore written
once, by the last beat that reaches it.

- AL 1, 2 and 4: every beat is complete, and the accumulator is not used.
- AL 8: beats 0 to 21 are staged, beats 22 to 31 write words 22 to 31 and
  beats 32 to 53 write the sums of words 0 to 21.
- AL 16: beats 0 to 75 are staged, beats 76 to 95 write the sums of words
  12 to 31 and beats 96 to 107 those of words 0 to 11.

The word read for a beat returns in the next cycle and is added in the
cycle after, when the sum is written back or registered for the bank. The
bank write therefore comes three cycles after its beat, and a staged word
is read again 30 cycles after its write at the earliest, because a pass is
32 beats long. The last 32 beats of every candidate are complete, so the
accumulator holds nothing of a candidate once its last beat is in, and the
next candidate can start in the next cycle. At most four 6-bit values meet
in a sum, so 8 bits hold it exactly (-128 to 124). The sum is limited from
-128 to -127 on the way to the bank, which is the single limit that the
arithmetic asks for.

A bank takes at most one write a cycle, and the write always has its
sub-bank. The candidate event leaves with the write of the candidate's last
word, so every word has been written by then. A bad candidate's handover
passes through the same pipeline without a write, so events leave in the
order in which candidates end.

The sub-banks and the accumulator do not rely on the scrub. A bank word is
always written before it is read, because a load follows the candidate's
event, and a staged word is written on the first pass before any add reads
it. ``i_scrub_busy`` only keeps TREADY low.

Ingest
~~~~~~

Beats enter a two-entry input register, so TREADY comes from a flop and does
not depend on TUSER. TREADY is also low while ``i_rst_n`` or
``i_scrub_busy`` is asserted. A consequence is that up to two beats of a
batch that must wait are taken before TREADY falls, and they wait in the
register. Ingest never waits for the accumulator or the banks, so a bound
batch is taken at one beat a cycle in any order of levels.

The sequence rules of the interface specification are applied to the beat
at the head of the register. fth_srch gives the outcome of each batch in
sequence order, bound to a bank or failed before one, and we keep these in a
queue of four. The head of the queue is batch ``P``. A failed batch at the
head, or a bound one that has been closed, is passed at once, which moves
``P`` on. A beat ahead of ``P`` while ``P`` is bound ends its ingest. When
the beat belongs to the batch right after ``P`` and that batch is bound and
open, it is stored in the same cycle, so a batch change costs no cycle of
the stream. A beat ahead of ``P`` or equal to it while the queue is empty
waits.

Within a bound batch the candidate index and the beat count are checked as
each beat arrives.

=====================================  =====================================
case                                   handling
=====================================  =====================================
index at or above the count, repeat    log, beats dropped to TLAST
wrong TKEEP or TLAST on a beat         log, candidate handed over as bad,
                                       rest dropped to TLAST
new index before TLAST                 log, earlier candidate handed over as
                                       bad, new index starts next cycle
beat of a later batch before TLAST     no log, transfer abandoned, the
                                       candidate fails in the end walk
close before TLAST                     no log, transfer abandoned
=====================================  =====================================

When an ahead beat ends a batch, a walk over its candidates (one a cycle,
waiting for staging events) sends an LLR error event for each candidate
that has none. The end event follows once the staging pipeline holds
nothing of the bank. A closed batch gets no walk, and a walk that meets the
close of its bank steps over its remaining candidates without events, from
the close cycle on.

Loads
~~~~~

A load walks the 32 natural sub-blocks in order. Sub-block ``s`` covers
natural positions ``s N/32`` to ``(s + 1) N/32 - 1`` and comes from
interleaved sub-block ``k`` with ``SUBBLOCK_PERM[k] = s``. For every DCI code
N - E and E are multiples of N/32, so a punctured or shortened span is made
of whole sub-blocks, and each sub-block is either one bank word, all zeros
or all +127. The word is rotated so that its sub-block lands at its place in
the beat. A beat holds 512/N sub-blocks, so a load takes 32 sub-block
cycles at every N. This is one beat a cycle at N = 512, one every two
cycles at N = 256 and one every four at N = 128, which is the slower load
that the smaller codes are allowed.

Each load port keeps a window of its next eight sub-blocks (LOAD_WINDOW),
and two sub-blocks enter it a cycle from the cycle of the request. In every
cycle a port chooses the word that it reads in the next cycle, that of the
oldest sub-block in its window whose word is neither in nor on its way and
whose sub-bank is free. The returning word fills every sub-block of the
window that takes it, and sub-blocks leave the window in order, one a
cycle, as soon as their word is in (a filled sub-block needs none). A read
chosen in cycle ``t`` is issued from a register in ``t + 1``, fills the
window at the end of ``t + 2``, is merged into the beat in ``t + 3``, and
the beat leaves in ``t + 4``. A load alone therefore takes 37 cycles from
request to last beat at N = 512.

The staging write of the next cycle is known one cycle ahead, and its
sub-bank is left free. The ports then choose one after another, each from
the sub-banks that are still free, with the latest load first. A load is
late by the cycles since its request less the index of its oldest waiting
sub-block, which is the sub-block that a load alone would read in that
cycle. Loads that are equally late go in the order of a turn that rotates
every cycle. The order is worked out in one cycle and used in the next, so
that no comparison of lateness lies in front of the read choice, and the
choice itself is registered (see Synthesis). Each port reads for itself, so
sibling loads that ask in one cycle read the same words in turn rather than
share them, and a load never waits for siblings to gather. The words of one
code visit the sub-banks in the same order for every candidate, so four
loads asked in one cycle start on one sub-bank and spread out over the first
few cycles. Loads of one bank never meet the writes of the other.

Each sub-bank has its own SECDED check, and a load takes the data and the
error flags of the sub-bank that it read. An uncorrectable error in a bank
word sets ``o_load_err`` on every beat that takes an LLR from that word. At
N = 512 that is one beat. At N = 128 a word holds four sub-blocks, which go
to at most three beats, and at N = 256 a word feeds at most two. An uncorrectable error in the accumulator makes the
candidate's event ``CAND_MEM_ERROR``.

Load time bound
~~~~~~~~~~~~~~~

A load alone reads sub-block ``i`` in cycle ``r + 1 + i`` of a request in
cycle ``r``, and we call a read that comes later late by the difference.
Sub-blocks leave the window in order, one a cycle, and each leaves three
cycles after its read at the earliest. A load of the largest candidate
(N = 512, 32 reads) therefore ends ``37 + D`` cycles after its request,
counting both ends, where ``D`` is the lateness of its latest read. A read
ahead of the oldest waiting sub-block is never later than that sub-block, so
``D`` is at most the largest lateness that the load reaches. The budget
below is a lateness of 24.

The order guarantees the following for any mix of codes and any stream.

- The load that was latest in the previous cycle chooses first, and only
  the staging write is ahead of it. It reads its oldest waiting sub-block,
  or another sub-block of its window if the write holds that sub-bank.
- The write never holds one sub-bank in two consecutive cycles
  (``a_write_moves``). Consecutive writes go to consecutive words of a
  candidate, a candidate ends on a word that is not in sub-bank 0, and a
  candidate cut short costs a cycle of the stream before the next one
  starts at word 0. The latest load therefore reads its oldest waiting
  sub-block at least every other cycle while it stays the latest.
- A load whose oldest waiting sub-block is not read becomes one cycle later,
  so a load that loses reads while the others keep pace moves up the order
  until it chooses first.

These rules do not bound ``D`` on their own, and we derive no bound from
the RTL. The latest load keeps pace, but loads that are equally late can
fall behind together. Natural sub-blocks 8 to 15 of an N = 512 code sit in
even sub-banks and 16 to 23 in odd ones, so four loads in step want the same
four sub-banks, and in a cycle in which the write takes one of them, one
load reads nothing. A load that has read ahead of a waiting sub-block also
has fewer sub-banks left in its window to choose from. A bound would have to
count these cycles over the life of a load, and we have no short argument
that does.

``LOAD_BOUND`` in ``fth_llr_pkg`` (61 cycles) is therefore the budget and
not a derived bound. Dispatch to result must stay within 900 cycles, and
``perf_latency`` (``make test-top_perf``) measured 879 with 40-cycle loads,
so a load may take 900 - 879 + 40 = 61 cycles. ``a_load_bound`` at the end
of ``fth_llr_load`` fails any load that takes longer, in every simulation
that contains the unit, and the missing bound stands in the known issues.
No formal proof of the load time was run.

Two directed phases of the unit test drive the orders that come closest:

- Write clash. At N = 512 four windows in step want only even and then
  only odd sub-banks. Where an AL 4 candidate ends and an AL 1 candidate
  starts, the write takes sub-bank 1 twice, four cycles apart, while
  sub-block 16 (word 9) of port 1 waits.
- Turn order. Four loads in step are asked in one cycle. They are equally
  late, so the turn decides their order, and one write of an AL 1 and an
  AL 4 candidate takes sub-bank 0 in a cycle in which sub-block 8 of
  port 0 waits.

Search interface
~~~~~~~~~~~~~~~~

=====================  =====  ================================================
port                   dir    meaning
=====================  =====  ================================================
i_batch_valid          in     outcome of the next batch in sequence order
o_batch_ready          out    room in the outcome queue of four
i_batch                in     ``fth_llr_batch_t``
i_close_valid          in     close the batch bound to a bank (abort,
                              deadline, failure after binding)
i_close_bank           in     bank of the close
i_release_valid        in     the bank is free for a new batch
i_release_bank         in     bank of the release
o_cand_valid           out    candidate event, one cycle, no backpressure
o_cand                 out    ``fth_llr_cand_t``
o_end_valid            out    ingest of the bank's batch is over and every
                              event of it has been sent, one cycle
o_end_bank             out    bank of the end
i_seq_restart          in     sequence numbers start again at 0 (SRCH_EN
                              set), only with no batch queued or bound
=====================  =====  ================================================

=========================  ====================================================
``fth_llr_batch_t``        meaning
=========================  ====================================================
seq                        batch sequence number
bound                      1 bound to a bank, 0 failed before one (its beats
                           are dropped)
bank, slot                 bank and batch slot
cand_count                 candidates, 1 to 64
al[64]                     ``fth_al_e`` of each candidate, which sets E
=========================  ====================================================

``fth_llr_cand_t`` carries the bank, slot, candidate and status
(``CAND_OK``, ``CAND_LLR_ERROR`` or ``CAND_MEM_ERROR``).

- Batch outcomes must come in sequence order, and a bound batch needs a bank
  that is not bound.
- An engine may load a candidate only after its ``CAND_OK`` event.
- Every candidate of a bound batch gets exactly one event, unless the batch
  is closed. After a close, events of candidates already complete may still
  arrive until the end event.
- Every bound batch gets one end event. A bank may be released only after it,
  and with no load of the bank outstanding.

Counters and log
~~~~~~~~~~~~~~~~

=================  ===========================================================
output             counts
=================  ===========================================================
o_cnt_drop_inc     beats behind ``P``, every beat of a bad, out-of-range or
                   repeated transfer, beats of a transfer after the error.
                   A bad transfer's beats are counted when it fails, and
                   the count leaves at up to 15 a cycle.
o_cnt_err_inc      each logged LLR error, and each candidate failed by the
                   end walk
o_ecc_corr_inc     corrected reads of the banks and the accumulator
o_ecc_uncorr_inc   uncorrectable reads of the banks and the accumulator
=================  ===========================================================

A log entry (``LOG_LLR``) is made for a wrong length, a wrong TKEEP, an
out-of-range index or a repeat. It carries the batch sequence number and
slot, and the candidate index in the hypothesis field. Beats wait while an
entry is waiting for ``i_log_ready``, so no entry is lost. Uncorrectable
errors are counted here and not logged, because fth_srch logs the
hypotheses that they fail.

Unit test
~~~~~~~~~

``make test-llr`` runs ``dv/tb/llr/tb_llr.sv`` with Verilator, seed 1,
random initial state and assertions on. Four engine models load from the
unit, and expected natural LLRs come from ``rate_recover`` of the model.

========  ====================================================================
phase     checks
========  ====================================================================
recovery  12 candidates of every level with random stalls, two of them at
          -32 and one at +31 throughout, each loaded with every legal K
          (1,380 loads, both modes on either side of A = 23/24 and 70/71)
sequence  ahead beats with ``P`` unbound (held), ahead beats that end a
          bound batch and fail its missing and cut candidates, beats behind
          ``P``, wrong lengths, wrong TKEEP, a new index before TLAST, an
          out-of-range index and a repeat whose first copy stands
failed    beats of a batch that failed before a bank
close     a close in mid-candidate, with the rest of the batch dropped
queue     a bound batch closed before its turn, a full outcome queue
rate      64 candidates of each level at full rate while four engines load
          back to back, first from the same bank and then from the other
level     five batches whose levels fall and rise from one candidate to the
order     next (16, 1, 16, 2, 8, 1; 16, 1, 1, 1, 16, 2, 8, 1; 16 then eleven
          of 1; 8, 1, 4, 1, 2, 1, 16, 16, 1, 1, 2, 4; random) at full rate
          while four engines load from the bank being filled
bit flip  in each bank, single flips in one word of every sub-bank and
          double flips in another, with the error beats predicted from the
          model's rate-matching index, then flips in the accumulator during
          an AL 16 sum
latency   one load alone at each N, then four sibling loads one cycle apart
four      four loads of four AL 8 and AL 16 candidates of one bank (A = 140,
loads     N = 512), asked in consecutive cycles and in one cycle, with the
          bank idle and in 27 rounds while AL 2 and AL 4 candidates fill it
write     four AL 16 loads of bank 0 (N = 512) asked by ports 0, 3, 1 and 2
clash     in cycles 6, 6, 7 and 10, the read turn at port 2 in cycle 0, while
          an AL 4 and then an AL 1 candidate write sub-banks
          ``01234..5.67..01234567012345..670120.1........23...4........5...6``
          from cycle -4 (``.`` is no write), then the same with the writes
          up to two cycles early or late and every other turn (20 rounds)
turn      four AL 16 loads of bank 0 (N = 512) asked by ports 0 to 3 in
order     cycle 6, the read turn at port 2 in cycle 0 (port 0 in cycle 6),
          while an AL 1 and then an AL 4 candidate write sub-banks
          ``01234560123456701..2345..67.012...3..4..5.6.7...01...2`` from
          cycle -9, then shifted and turned as above (20 rounds)
random    six batches of about 30 rounds, each with four AL 8 or AL 16 loads
four      (N = 512) asked in a random port order at random offsets of 0 to
loads     16 cycles, while one to three candidates of any level stream into
          the same bank with random idle cycles between beats
reset     reset in mid-stream and mid-load, TREADY low through the scrub, a
          beat taken in the first cycle after it, a sequence restart
first     beats of a batch sent while no batch outcome is queued (held, then
beat      ending the batch bound next with its candidates failed), one-beat
          candidates at AL 1, 2 and 16 (last TKEEP right, one lane, all
          lanes), a first beat with a lane unkept followed by the rest of its
          candidate, a short first beat cut by the next index, a one-beat
          first copy followed by a good copy, a one-beat repeat of a good
          candidate and a one-beat out-of-range index, the batch ending on a
          one-beat candidate and the next batch starting on one
========  ====================================================================

The rate and level order phases fail unless every batch takes exactly one
beat a cycle from its first beat to its last. The rate, level order, four
loads, write clash, turn order and random four loads phases fail if any
load takes more than LOAD_BOUND cycles from request to last beat (see Load
time bound), and ``a_load_bound`` fails a load of any phase that does. The
write clash and turn order phases also fail unless the writes of bank 0
land in the cycles of their string.

======================================  ========================================
result                                  value
======================================  ========================================
ingest at every level and in every      1.000 beats a cycle
level order, engines loading the bank
being filled or the other bank
loads that end during a same-bank       37.0, 36.1, 36.4, 39.6 and 38.2 cycles
ingest, request to last beat, average   at AL 1, 2, 4, 8 and 16
load alone, request to last beat        37 cycles at N = 512, 34 at N = 128
                                        and 256
four sibling loads one cycle apart      37 cycles at most
four loads of four candidates of one    37 cycles at most asked in
bank, bank idle                         consecutive cycles, 40 in one cycle
the same while the bank fills, 27       42 cycles at most asked in consecutive
rounds                                  cycles, 43 in one cycle
longest load of the rate phase          41 cycles (N = 512)
longest load of the level order phase   41 cycles
write clash, ports 0 to 3               40, 41, 40 and 40 cycles, 42 at most
                                        over the 20 rounds
turn order, ports 0 to 3                41, 41, 40 and 40 cycles, 42 at most
                                        over the 20 rounds
longest load of the random four loads   40 cycles (197 rounds)
phase
======================================  ========================================

Seeds 1 to 8 pass. The longest load of any of them is 43 cycles, reached
by four loads asked in one cycle while the bank fills (every seed) and in
the level order phase (seed 7). The write clash and turn order phases reach
42 cycles with every seed, and the random four loads phase 40 or 41.

Before the sub-banks, loads took turns on one read a bank a cycle and waited
four cycles to gather siblings, and loads that ended during a same-bank ingest
took 120 to 149 cycles on average. A load alone took 40 cycles. The staging
accumulator had two halves that drained after each candidate, so a falling
level order stalled ingest, and every batch change cost one cycle of the
stream (0.999 beats a cycle at AL 2 and 4). The present testbench, run with
``make test-llr`` on a copy of that RTL, failed 19 checks: four loads of one
bank took up to 136 cycles with the bank idle and 220 while it filled, and
the level order batches went at 0.82 to 0.89 beats a cycle. The load-alone
time is the request cycle, 32 sub-block cycles and four pipeline cycles. At
N = 128 and 256 the punctured sub-blocks at the start of the walk need no
read, so the first beats leave earlier.

Mixed batch at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``perf_mixed`` of ``make test-top_perf`` (seed 1) every load takes 33 to
37 cycles from request to last beat, so fth_llr does not set the time of
the last record. The 16 compiles run one at a time, 210 to 345 cycles each
by N, and late in the batch every hypothesis goes to the second frame of a
busy engine, where its decode time depends on the other frame. The last
record is therefore set by how the final decodes pack onto the engine
frames, and a change of a few cycles upstream moves it either way. On the
RTL before the older frame was given the macros first, the test alone
(``make test-top TOP_TEST=perf_mixed TOP_SEED=<seed>``) wrote its last
record 7,390 cycles after the last LLR on average over seeds 1 to 24, and
7,517 at most.

With ``+PERF_TRACE`` in ``TOP_RUN_FLAGS`` the test prints the candidate
events, the compiles and the dispatch, load, first instruction, result and
record of every hypothesis.

Synthesis
~~~~~~~~~

``make synth DESIGN=fth_llr`` (ASAP7, 384 MHz, before placement, reset paths
left to the placed design) gives these figures.

==================================  ======================================
result                              value
==================================  ======================================
standard cells                      82,691
macros                              16 fakeram7_256x256 (sub-banks) and 3
                                    fakeregfile_32x46 (accumulator)
area                                55,280.2 um2, 10,285.7 in cells
worst setup slack, slow corner      +0.277 ns, no failing endpoint, 63
                                    endpoints under 0.3 ns
worst path                          ``u_load.head_r`` through the read
                                    choice of the four ports to
                                    ``u_load.o_rd_addr``, 43 cells
==================================  ======================================

All 63 endpoints under 0.3 ns are read addresses reached from ``head_r``
through the read choice. The choice order takes its lateness from the same
window state but ends in ``order_r``, a cycle ahead, and none of its paths
is among them.

Before the sub-banks and the single accumulator the unit had 37,913 cells,
16 fakeram7_256x256 and 6 fakeregfile_32x46 macros and 50,278.5 um2
(4,977.6 in cells). The macro area falls by the three register files, and
the cell area doubles. Most of the new cells are the SECDED decoder of each
of the 16 sub-banks, where the halves had four, and the windows of the four
load ports (eight words each, with their selects and rotators). A first
version chose the reads in the cycle of the read, and its chain of four
choices drove the sub-bank pins. It failed setup at the slow corner by
9.419 ns on 184 endpoints (95,422 cells), which is why reads are now chosen
a cycle ahead.

Each sub-bank of 256 words is one fakeram7_256x256, which pads the 137-bit
code word to 256 bits. Narrower macros waste less at the price of more
instances: fakeram7_256x32 would take five macros a sub-bank (80 in all).
We kept the macro count low for placement. The choice is a parameter
(``BANK_MACRO``) and the file lists of ``syn/config.mk``.

fth_csr
-------

fth_csr holds the register map of the interface specification, the ring indices that
the block advances, the batch sequence counter, the interrupt, and the error
counters and log. It has two modules.

=============  ===============================================================
module         role
=============  ===============================================================
fth_csr        APB decode, registers, ring indices, coalescing, counters
fth_csr_log    error log FIFO, holding register, arbitration of log sources
=============  ===============================================================

APB
~~~

A read is decoded in its setup phase. APB holds PADDR and PWRITE from the
setup phase to the end of the access, so the read word and the error
response are selected there and loaded into flops at the setup edge. PRDATA
and PSLVERR come straight from these flops in the access phase, and no input
port reaches them through logic. A path from PADDR to PRDATA would cross the
unit from port to port and get only half the period once both port delays
are taken. PREADY is the reset input, so every access completes in its first
access phase from the first cycle after reset. That path has no logic, and
the pre-placement timing leaves out the reset input.

A write is decoded in its access phase and takes effect at the edge that
ends it. PRDATA is zero for writes, for write-only registers and for
unmapped addresses, and between transfers.

A read returns the value a register had in the setup phase, one cycle before
its access phase. No register of the map changes on a read, so an event that
lands in the access phase is never lost and shows in the next read. A write
changes its register at the edge that ends its access phase, and the setup
edge of the next transfer comes at least one cycle later, so a read after a
write sees it. Two cases need more:

- The log head lags a pop by one cycle more than the count (see the error
  log below), so the read takes the RAM data on its way to the head register
  in that cycle.
- An access whose setup phase is sampled in reset completes in the first
  cycle after it. If that edge is the only one with reset low, the registers
  still hold their old values in the setup phase, so the read takes the reset
  value of every register instead. STATUS and ENGINE_STATE are inputs and
  read as they are.

The flops are loaded at every edge at which a selected transfer does not
complete, so an access phase held by reset is loaded again with the same
address.

Byte strobes are merged into the current value of an RW register. W1C bits,
CMD and ERRLOG_POP act on PWDATA whatever the strobes, because the interface
specification applies strobes to RW fields only.

Ports
~~~~~

The APB ports are those of the interface specification. Unit ports use the
types of ``fth_if_pkg``.

===============================  =====  ======================================
port                             dir    meaning
===============================  =====  ======================================
o_irq                            out    interrupt, registered
o_srch_en, o_enc_en              out    CTRL enables
o_srch_abort, o_enc_abort        out    one-cycle pulse in the cycle after a
                                        CMD write with the bit set
o_engine_en                      out    ENGINE_EN
o_restart_limit, o_good_clear    out    RESTART_CFG fields
o_wdog_base, o_wdog_scale        out    WDOG_CFG fields
o_threshold[5]                   out    THR_AL1 to THR_AL16, AL 1 in the low
                                        bits
i_scrub_busy, i_srch_idle,       in     STATUS fields
i_enc_idle, i_open_batches
i_engine_busy, i_engine_quar     in     ENGINE_STATE fields
o_sdr, o_ssr, o_edr, o_esr       out    ``fth_ring_t``: base (address bits
                                        39:4), SIZE, PROD, CONS, phase
o_srch_seq                       out    SRCH_SEQ, the number that the next
                                        consumed search descriptor takes
i_sdr_cons_inc, i_edr_cons_inc   in     a descriptor was consumed
i_ssr_prod_inc, i_esr_prod_inc   in     a status was posted
i_cnt_inc[16]                    in     events per cycle (0 to 31) for each
                                        counter, indexed by ``fth_cnt_e``
i_log_valid[P], o_log_ready[P],  both   error ports, ``fth_log_word_t`` laid
i_log_word[P]                           out as ERRLOG_DATA0 (P = LOG_PORTS,
                                        default 4)
i_slog_valid, i_slog_status      in     failed status write,
                                        ``fth_status_t`` with its phase
o_log_hold_busy                  out    a failed status waits in the holding
                                        register
===============================  =====  ======================================

Rings and sequence
~~~~~~~~~~~~~~~~~~

The block owns descriptor CONS and status PROD. Each advances by one on its
increment input, modulo ``2^SIZE``. SIZE values above 8 act as 8, and 0
gives a ring of one entry. A status ring's phase is 1 after reset and flips
when its PROD wraps to 0. Indices and phases change only on reset and on the
increment inputs. Writes to BASE, SIZE or the software index leave them
alone.

SRCH_SEQ counts consumed search descriptors. It clears when a CTRL write
sets SRCH_EN while SRCH_EN is 0, and the clear wins over a descriptor
consumed in the same cycle.

Interrupt
~~~~~~~~~

Each DONE bit counts the statuses of its job type posted while it is clear.
A status posted in the cycle of the W1C that clears the bit counts. The bit
sets at the clock edge that ends the cycle in which the count reaches
COAL_COUNT, or at the edge that ends the cycle COAL_TIMER cycles after the
first counted status. A COAL_COUNT or COAL_TIMER of 0 turns that trigger
off. Statuses posted while the bit is set are covered by it and start no new
count. ERROR sets when an entry is written into the log FIFO, which includes
a held status when it moves in. A hardware set wins over a W1C in the same
cycle. o_irq follows IRQ_STATUS and IRQ_ENABLE one cycle later.

Counters
~~~~~~~~

There are 16 counters at 0x100 to 0x13C, indexed by ``fth_cnt_e``. The
increment of one counter is 5 bits wide (``CNT_INC_W``) to hold the largest
sum of fth_top_cnt. Every counter saturates at ``2^32 - 1`` and clears on
reset only. fth_csr adds its own events to the inputs:

- a corrected read of the log RAM goes to CNT_ECC_CORR;
- an uncorrectable read of the log RAM goes to CNT_ECC_UNCORR and
  CNT_UNC_LOG;
- an entry dropped at a full log goes to CNT_LOG_DROP.

ENGINE_STATE bits 11:8 show ``i_engine_quar``, which fth_top drives from
``o_engine_quar`` of fth_ras. This input is the quarantine alone, while
fth_srch gets the hold, which also covers a restart.

``make test-csr`` checks the counters as follows: reset value and read-only access of
every counter, sums over 300 cycles with every increment at its largest
value every 50 cycles, saturation of every counter, and a log RAM entry with
a double flip and one with a single flip read by pops (CNT_UNC_LOG and
CNT_ECC_UNCORR move by one, CNT_ECC_CORR by one, the other counters not at
all). It also drives fth_top_cnt on its own for 600 cycles with random
events, all inputs at their largest value every 100 cycles and a reset in
the middle, and compares each increment with the counter table one cycle
after its events. The largest CNT_ECC_UNCORR increment seen is 20.

Error log
~~~~~~~~~

The log holds 16 entries of 160 bits in a SECDED ``fth_ram_1r1w`` on flops,
and the head entry is copied into a register for ERRLOG_DATA0 to 4. One entry
is written per cycle. The sources in priority order are the held failed
status, a new failed status, and then the error ports in turn.

- A port whose entry is not taken sees ``o_log_ready`` low and must hold its
  entry. A port entry offered to a full log is accepted and dropped.
- A failed status offered to a full log goes to the holding register, and
  ``o_log_hold_busy`` stays high until a pop makes room. The held status
  moves in at the edge of that pop. A failed status must not be offered
  while ``o_log_hold_busy`` is high, and a held status is not a drop.
- A pop of an empty log has no effect. After a pop the count drops at once,
  and the next head is read from the RAM and reaches the head register one
  cycle later. The setup phase of the next APB read falls in that cycle, so
  ERRLOG_DATA takes the RAM output while it is valid and the head register
  otherwise.

fth_dma
-------

fth_dma is the block's AXI4 manager. A read engine serves two ring fetchers,
one for search batches and one for encode jobs. A write engine serves the
result writes of fth_srch and a status writer shared by both status rings.

=============  ===============================================================
module         role
=============  ===============================================================
fth_dma        wiring, fixed AXI fields, error log sources, counts
fth_dma_fetch  descriptor prefetch, table or payload read, job delivery
fth_dma_rd     ID table, AR channel, routing of R beats
fth_dma_wr     4 KB split, AW, W and B channels
fth_dma_stat   status writer
fth_dma_fifo   small queue on flops
=============  ===============================================================

Reads
~~~~~

Each fetcher has two slots. A slot is taken when its ring is enabled, no
scrub is running, and the ring holds more descriptors than the slots already
fetching ahead of CONS. The descriptor (64 bytes for search, 32 for encode)
is read from ``BASE + size * index``. Descriptors are consumed in ring order
once they have landed. CONS then advances and a search batch takes the
current SRCH_SEQ. A descriptor whose read failed is consumed as well.

The fetcher then reads the candidate table, ``ceil(CAND_COUNT / 8)`` beats
from CAND_ADDR, or the payload, ``ceil(A / 128)`` beats from PAYLOAD_ADDR
with its bits 3:0 ignored. A table is not read when CAND_COUNT is 0 or above
64 or CAND_ADDR is not 16-byte aligned, and validation in fth_srch rejects
that batch. Jobs leave in ring order.

PROD is compared as a level, so a doorbell written during a fetch or a scrub
is acted on at the next decision and no descriptor is fetched twice.
Clearing an enable only stops new slots. Jobs already fetched are still
delivered and need their statuses.

The read engine has eight IDs with one burst on each, so at most eight reads
are outstanding. A burst takes the lowest free ID and frees it at its RLAST.
R beats of different IDs may interleave. RREADY is always high outside
reset, because every burst has room reserved in its fetcher's landing
buffer. A burst is at most eight beats and stops at a 4 KB boundary, so each
read is one or two bursts. Landing buffers are SECDED ``fth_ram_1r1w``
arrays of 16 beats on flops, eight per slot. Descriptor beats are decoded
into flops as they arrive.

Writes
~~~~~~

The write engine takes one request at a time from fth_srch and from the
status writer in turn, and splits it at 4 KB boundaries. Up to eight bursts
can wait for B on write ID 0. W bursts follow AW order, each taking its data
from the port that asked for it. B responses return in order. A request's
completion carries its job reference and the worst response of its bursts,
DECERR over SLVERR and EXOKAY taken as SLVERR.

Status writer
~~~~~~~~~~~~~

One status write is in flight at a time. A request is taken when its ring is
not full and the error log's holding register is empty, the two rings in
turn. The writer sets the phase and job type, writes one beat at
``BASE + 16 PROD``, waits for B and advances PROD. A failed write also sends
the whole status to the error log in that cycle. The post has a cycle of its
own, so the next request is tested against the new PROD and the holding
register.

Search unit interface
~~~~~~~~~~~~~~~~~~~~~

==================================  =====  ===================================
port                                dir    meaning
==================================  =====  ===================================
o_sjob_valid, i_sjob_ready, o_sjob  both   batch header ``fth_srch_job_t``:
                                           decoded descriptor, ring index,
                                           sequence number, ``axi_err``,
                                           ``cand_beats``
o_scand_valid, i_scand_ready,       both   ``fth_cand_beat_t``: eight 16-bit
o_scand                                    entries with entry 0 in the low
                                           bits, ``last``, ``mem_err``
i_swr_req_valid, o_swr_req_ready,   both   ``fth_wr_req_t``: 16-byte aligned
i_swr_req                                  address, beats minus one (up to
                                           32 beats), job reference
i_swr_data_valid,                   both   data beats of the requests, in
o_swr_data_ready, i_swr_data               request order
o_swr_done_valid, o_swr_done        out    ``fth_wr_done_t`` per request, in
                                           request order, one cycle, no
                                           backpressure
i_sstat_valid, o_sstat_ready,       both   ``fth_status_t`` of a finished
i_sstat                                    batch
==================================  =====  ===================================

- A header is followed by exactly ``cand_beats`` candidate beats, the last
  one marked. A header with ``axi_err`` has none. The next header may come
  before every beat of the previous batch has been taken, so fth_srch counts
  beats. Entries of the last beat beyond CAND_COUNT hold whatever memory
  holds.
- A write request and its data beats are separate handshakes, and data may
  be offered before its request is taken.
- A batch's status request may be made only after every write of that batch
  has completed. Every header needs exactly one status request. The ring
  index and sequence number come from the header, and the writer fills in
  the phase and job type.
- The job reference of a write (sequence number, batch slot, hypothesis) is
  returned with its completion and copied into the LOG_AXI entry of a
  failed write.

Encoder interface
~~~~~~~~~~~~~~~~~

==================================  =====  ===================================
port                                dir    meaning
==================================  =====  ===================================
o_ejob_valid, i_ejob_ready, o_ejob  both   ``fth_enc_job_t``: A, TAG, E,
                                           PAYLOAD_ADDR, ring index,
                                           ``axi_err``, ``pay_beats``
o_epay_valid, i_epay_ready, o_epay  both   ``fth_pay_beat_t``: 128 payload
                                           bits with a_0 in bit 0 of the
                                           first beat, ``last``, ``mem_err``
i_estat_valid, o_estat_ready,       both   ``fth_status_t`` of a finished
i_estat                                    job, TAG in ``seq_tag``
==================================  =====  ===================================

The payload rules follow those of the candidate beats. A job with
``axi_err`` has no payload beats, so the encoder never starts a frame for
it.

Register side
~~~~~~~~~~~~~

================================  =====  =====================================
port                              dir    meaning
================================  =====  =====================================
i_srch_en, i_enc_en               in     ring enables
i_scrub_busy                      in     no new fetch while high
i_sdr, i_ssr, i_edr, i_esr        in     ``fth_ring_t`` from fth_csr
i_srch_seq                        in     SRCH_SEQ
o_sdr_cons_inc, o_edr_cons_inc    out    a descriptor was consumed
o_ssr_prod_inc, o_esr_prod_inc    out    a status was posted
o_log_valid, i_log_ready,         both   one error port of fth_csr
o_log_word
o_slog_valid, o_slog_status       out    failed status write
i_log_hold_busy                   in     ``o_log_hold_busy`` of fth_csr
o_axi_err_inc                     out    bursts answered with an error, for
                                         CNT_AXI_ERR
o_ecc_corr_inc, o_ecc_uncorr_inc  out    landing buffer reads, for the ECC
                                         counters
o_log_drop                        out    log entry dropped, for CNT_LOG_DROP
================================  =====  =====================================

Errors and reset
~~~~~~~~~~~~~~~~

An error response fails only the job whose transfer it answered.

- A failed descriptor, table or payload read sets ``axi_err`` in the job.
  Its LOG_AXI entry is made when the job is delivered, with the batch
  sequence number, or for an encode job with the ring index in the sequence
  field.
- A failed result write completes with its response and makes a LOG_AXI
  entry with its job reference.
- A failed status write makes no LOG_AXI entry. Its status goes to the log
  whole, as described above.
- ``o_axi_err_inc`` counts each read burst and each write burst answered
  with an error.
- A log entry waits in one register per source. A second entry from a
  source whose first is still waiting is dropped and counted.

A reset abandons every transfer in flight. The VALIDs, RREADY and BREADY are
gated by the reset input, so nothing moves before the flops take their reset
values.

Unit tests
~~~~~~~~~~

``make test-csr`` and ``make test-dma`` run ``dv/tb/csr/tb_csr.sv`` and
``dv/tb/dma/tb_dma.sv`` with Verilator, seed 1, random initial state and
assertions on. Expected values are computed in the testbenches from the
register table and memory formats of the interface specification.

=========  ===================================================================
test       checks
=========  ===================================================================
tb_csr     PREADY and o_irq low in reset; reads whose access phase is the
           first cycle after reset, also after a reset of one edge; reset value and access type of every
           register; RW fields with random strobes; PSLVERR and no effect on
           every unmapped word and every read-only register; CMD pulses;
           configuration outputs and state inputs; ring wrap, phase and
           SRCH_SEQ restart; counter sums and saturation; SRCH_DONE by
           count and by timer, ENC_DONE by count; log arbitration of four
           ports, drops at a full log, a held status, its move at a pop and
           the drain order; reset in mid-traffic
tb_dma     an AXI4 memory model with random AR, AW and W backpressure, random
           read latency, R beats of ready bursts picked at random so IDs
           interleave, and SLVERR or DECERR by line. Phases: basic traffic
           (40 batches, 30 encode jobs); 4 KB splits of descriptors, tables,
           payloads and summaries; eight reads outstanding; random read and
           write errors on 45 % of the jobs; a full status ring while encode
           statuses continue; failed status writes and a held status that
           stops both rings; no fetch while disabled or scrubbing; reset in
           mid-traffic followed by a clean run
=========  ===================================================================

The memory model checks AXI attributes, alignment, 4 KB crossings, unique
outstanding ARIDs, at most eight reads outstanding, WSTRB and WLAST. The
stubs of fth_srch and the encoder check every header field, candidate and
payload beat, result data in memory, status entries in memory with their
phase, failed statuses in the log, the error log entries and the AXI error
count.

Both units are synthesized with the others (see "Synthesis").

Engine microarchitecture
------------------------

An engine holds two frames. Each frame has its own sequencer, program queue,
channel memory, stage 0 to 6 slots, partial sums, pointer table and bit
memory. The PE array, the stage 7 and 8 macros, the leaf statistics unit,
fth_path and fth_crc are shared. The older frame issues whenever it can, and
the younger one takes the cycles it leaves idle, mostly while the older one
waits on its splits.

=================  ============================================================
file               content
=================  ============================================================
fth_pe             frames, shared units and their arbitration
fth_pe_ports       dispatch, age, channel load, program requests, results
fth_pe_frame       one frame: sequencer, program queue and own memories
fth_pe_seq         instruction sequencer from dispatch to result
fth_pe_prog        program prefetch, instruction queue, CRC entry lanes
fth_pe_core        beat arbiter, operand crossbar, PE array, writes
fth_pe_array       64 processing elements
fth_pe_llr_mem     channel LLRs and stage 0 to 6 slots on parity flops
fth_pe_wide_mem    stage 7 and 8 slots of both frames in SECDED macros
fth_pe_ptr         pointer table, slot reference counts and free list
fth_pe_psum        partial sums, one fth_pe_psum_stage per stage
fth_pe_psum_stage  left sums, pointers and right sums of one stage
fth_pe_leaf        leaf sums and least-reliable positions, one
                   fth_pe_leaf_path per path and fth_pe_leaf_frame
fth_pe_leaf_path   chunk sort, sums and running leaf statistics of one path
fth_pe_leaf_frame  busy flags, statistics handshake, rate-0 queues
fth_pe_decide      survivor decisions and information bits of a leaf
fth_pe_bits        bit memory and traceback
fth_pe_fifo        flop queue with reset entries (program words, rate-0
                   penalties)
fth_pe_restart     datapath reset, scrub wait, owed handshakes and restart
                   results
=================  ============================================================

Beats
~~~~~

An F, G or GC runs as a series of beats. A beat computes one chunk of eight
child LLRs for every live path, so the op at stage ``s`` takes
``max(1, 2^(s-4))`` beats and path ``p`` uses PE group ``p``. Each beat reads
one chunk pair ``(c, c + h/8)`` of the parent. A beat goes through two or
three cycles:

- Issue. The arbiter grants one frame, older first. Flop and channel slots are
  read at once and the operands are registered.
- Macro read (stage 7 and 8 sources only). The macro word comes out, is
  corrected, and passes the slot-to-path crossbar.
- PE. F or G is computed with the left partial sums of the beat, the chunk is
  written to the child slot, and the leaf statistics unit sorts it.

Two issue rules keep the shared pipeline free of conflicts. A flop beat is
never granted in the cycle after a macro beat, because both would load the
operand register together. Macro beats of the two frames never mix, because a
stage 8 read of one frame could meet a stage 7 write of the other in the same
bank. A frame that waits on its own writes issues its next op one cycle after
the last PE cycle (two cycles after a macro read). The op after a rate-0 leaf
does not wait, since that leaf decides nothing.

Older frame first
~~~~~~~~~~~~~~~~~

The younger frame must not cost the older one a cycle, so that a decode
dispatched to an idle engine keeps its idle-engine latency. The two issue
rules above do not ensure this on their own. A macro beat of the younger
frame in a cycle the older frame leaves idle would hold the older frame's
flop beat in the next cycle, and the younger frame's next macro beat would
then take that cycle, and so on to the end of its macro run. An op that the
younger frame has opened on the macros would also hold every macro beat of
the older frame until the op ends. Three more rules therefore apply:

- A younger beat that reads or writes the macros issues only while the older
  frame is parked, which means it cannot ask for a beat in the next cycle
  (it waits on a leaf, or it is past ``OP_END``). A younger beat with a flop
  or channel source may also write the macros while the older frame's next
  op is an F, G or GC on the flops.
- The older frame takes the macros over from an open op of the younger
  frame once that op's beats have landed and its last macro word is whole.
  A younger op stopped after the first chunk of a word may finish the word
  when the older frame waits on it, so the two frames cannot block each
  other.
- fth_path issues the split steps and sends the leaf ends of the older frame
  first when both frames are ready. A frame never issues two split steps in
  a row, so each still keeps its two-cycle loop.

The younger frame's beat grant depends on the older frame's parked flag
(sequencer state and fth_path's done, about three levels from flops), on the
older frame's head op (from the head registers of the instruction queue)
and on its beat valid (two levels), all ahead of the grant multiplexer. In
fth_path the done pick has one more multiplexer level before its register.
No path through them is among the worst of the engine synthesis.

The ``older_latency`` test of ``make test-engine`` dispatches A = 140 at
AL 8 to an idle engine and a second decode 2 to 402 cycles later (A = 140 at
AL 8 or AL 16, or A = 100 at AL 4), 78 pairs in all, with the program port
alternating between the frames as fth_frz does. The older frame takes 872
to 879 cycles (873.9 on average) and the younger one 897 to 1,262 (1,111.7
on average). Probes in the testbench charge the older frame's remaining
waits to the macro takeover (136 cycles over the 78 pairs) and to fth_crc
(16 cycles).

The younger frame pays for what the older one gains, and this cost has not
been won back. It adds about 300 cycles to each engine-bound test at the
top level, where the coverage build of ``make ci`` (seed 1) gives 9,513
cycles in ``perf_engine_bound``, 4,791 in ``throughput`` and 7.9 % of frame
cycles as instruction-supply stalls. Four idle engines loading four
candidates of one bank (``perf_load_contention``, ``make test-top_load``)
take 876 cycles from dispatch to result when every LLR has landed, 880 to
882 while the bank fills and 878 to 879 with the program compiled
beforehand.

PE groups are not regrouped over fewer live paths. The cycle model meets the
target without it (see "Latency budget"), and the stage 7 and 8 banks would
need a second bank dimension to feed eight chunks of one slot per cycle.

LLR memories
~~~~~~~~~~~~

A slot of stage ``s`` holds ``2^s`` LLRs of eight bits.

- Channel LLRs: 64 chunks of eight LLRs per frame, one parity flop word each,
  written two chunks per load beat. All paths read the same chunk pair.
- Stages 0 to 6: one parity flop word per slot and chunk (``fth_flop_par``
  with one word and a combinational read), 144 words per frame.
- Stages 7 and 8: one ``fth_ram_sp`` bank per slot and stage, shared by both
  frames at address ``{frame, word}``. A word holds the chunk pair that one
  beat reads (chunks ``w`` and ``w + C/2`` of a slot with ``C`` chunks), so a
  beat reads one word per slot. The op that writes such a stage produces the
  two chunks of a word in consecutive beats and writes the word on the
  second, because the macros have no write mask.

Paths that share a slot read the same bank word, so reads select by slot and
a crossbar then hands each path the word of its slot. Writes go the other
way: each written slot takes the output of the one live path that owns it.

================  =========  ================  ===========================
memory            per        words x bits      form
================  =========  ================  ===========================
channel LLRs      frame      64 x (64 + 1)     parity flops
stage 0 to 6      frame      144 words, 8 to   parity flops
                             64 data bits
stage 8 bank      engine, 8  32 x (128 + 9)    ``fakeram7_64x256``
stage 7 bank      engine, 8  16 x (128 + 9)    ``fakeram7_64x256``
bit memory bank   frame, 2   32 x (294 + 10)   two ``fakeram7_64x256``
CRC entries       frame      36 x (25 + 1)     parity flops in fth_crc
================  =========  ================  ===========================

An engine therefore uses 24 ``fakeram7_64x256`` macros: 16 for 49,152 bits of
stage 7 and 8 data and 8 for the bit memory. The macro names are parameters
of ``fth_pe`` (``WIDE_MACRO``, ``BIT_MACRO``). A stage 7 bank (2,192 coded
bits) also fits the flop limit of the RAM wrapper.

Lazy copy
~~~~~~~~~

The pointer table of a frame maps (path, stage) to a slot for stages 0 to 8,
and each stage has a reference count per slot. The free list of a stage is
the set of slots whose count is zero.

- Frame start: path 0 points to slot 0 of every stage.
- First beat of an F, G or GC: every live path writes stage ``s-1``. A path
  that shares its slot with a lower live path takes a free slot, in
  ascending order, and the lowest sharer keeps the slot. The counts of the
  stage are recomputed from the new pointers.
- Leaf end: survivor ``r`` takes every pointer of its node-start path
  ``anc[r]``, and all counts are recomputed from the table.

Counts always equal the table's references by live paths, so no slot with a
live reference is ever free. Assertions check that every read slot has a
reference, that every written slot has exactly one, that allocations are
distinct and come from the free list, and that counts match the table.

Partial sums
~~~~~~~~~~~~

Left-child sums sit in eight slots per stage (0 to 8) with a pointer per path
and stage. Every write of a stage covers all live paths, so a path always
writes its own slot (``bptr[p][t] = p``) and no free list is needed. At a
leaf end the pointers follow ``anc`` like the LLR pointers. Right-child sums
are kept per path for stages 0 to 7 and never outlive a leaf end, so they are
not copied.

- G reads eight left-sum bits of its chunk from the child's slot.
- GC forms them from the grandchildren, ``left ^ right`` in the low half and
  ``right`` in the high half, and stores them as the child's left sums for
  the Comb that follows the right child.
- C forms ``{right, left ^ right}`` of a right child in one cycle.
- A rate-0 leaf clears its sums when the last beat of its F or G issues.

Each stage is an instance of ``fth_pe_psum_stage`` with the stage as its
parameter, and ``fth_pe_psum`` itself holds only the chain and the beat
output select. Stage ``t`` takes two inputs per path from stage ``t - 1``:
the left sums read through that stage's pointers, and the right sums. The
GC and the Comb of stage ``t`` are formed from them.

Leaves
~~~~~~

The F or G that produces a leaf carries the leaf type. The leaf statistics
unit registers the PE outputs of every beat. In the next cycle each path's
chunk is sorted by ``(|a|, i)`` and its sums of ``|a|`` over negative and over
other values are formed. In the cycle after that the chunk list is merged
with the running list of the leaf (the lowest eight of two sorted lists by a
bitonic merge) and the result is registered. fth_path and the decisions both
read that register, so the path request leaves four cycles after the last
beat is issued.

- Rate-0 penalties wait in a queue of five entries per frame and go to
  fth_path in leaf order, ahead of the next leaf with splits. The queue
  reports full at four entries. A penalty is counted four cycles after its op
  checks the flag, and the next rate-0 op can check it three cycles after the
  first, so one entry is kept for a penalty still in the pipeline.
- At fth_path's done, each survivor's decisions are formed from the hard
  decisions of its node-start path, the flipped positions and, for SPC, the
  parity fix. They are written to the partial sums, the pointers are remapped,
  and the u bits follow from the node's own polar transform. The information
  bits, ancestors and count go to fth_crc and to the bit memory, and the next
  op issues one cycle after done.
- fth_crc takes one node update at a time. A frame does not request its next
  split leaf before its previous update is done.

The unit is built from one ``fth_pe_leaf_path`` per path and one
``fth_pe_leaf_frame``, and ``fth_pe_leaf`` holds only their instances and
wiring. A path module holds the input register, sort, chunk sums, sort
register, merge, running statistics and rate-0 penalty of its path, with its
own copy of the beat fields it needs (frame, stage, chunk, first and valid).
The frame module repeats the two pipeline stages for the frame, feed and
last-beat fields, and holds the busy flags, the statistics handshake, the
rate-0 queues of both frames and the two assertions. The copies keep the
sort and the merge of a path clear of its ports, so that each module can be
laid out on its own.

The split was checked against the single module it replaced with a Yosys
miter of the two, proved equivalent by ABC ``dprove`` at list size 8 and at
the proof size. Every register started at zero, don't-care bits were fixed
to zero, and the inputs and reset were free in every cycle. Four faults
planted in copies of the new modules were each reported as not equivalent.
The miter is not kept in the repository, so no target repeats it.

Bit memory and traceback
~~~~~~~~~~~~~~~~~~~~~~~~

Every leaf with splits writes one word: for each path its 32 information bits
(first bit in bit 0) and its node-start path, then the leaf's bit count and
``info_base``. Words alternate between an even and an odd bank. After the
final choice the traceback reads both banks at one address per cycle and
follows the winner through the odd word and then the even word, placing each
leaf's bits at its ``info_base``. 34 words take 17 read cycles.

Frame end and errors
~~~~~~~~~~~~~~~~~~~~

After ``OP_END`` the frame waits for its beats, rate-0 penalties, splits and
CRC updates to finish, then asks fth_crc for the final choice. A detected or
thresholded winner is traced back. A frame stops early when fth_crc reports
every path flagged after a leaf that is not the last; the flags arrive a few
cycles after the leaf, so the stop takes effect when the frame moves past any
instruction other than ``OP_END``.

A parity error on a channel or stage 0 to 6 read is registered in
``fth_pe_llr_mem``, and the sequencer fails the frame one cycle after the
read. The check is gated by the read enable of the frame, so only reads
granted to that frame raise it. The SECDED flags of a stage 7 or 8 word are
registered in ``fth_pe_core`` in the same way, for the frame of the macro
beat, so an uncorrectable word fails the frame in the PE cycle of its beat.
The corrupt word reaches the PE array and the child slot, but the frame is
then reset in fth_path and never requests a split, a final choice or a
traceback, so its result carries ``HYP_MEM_ERROR`` and no payload.

The early stop is registered in the same way. The frame fails one cycle after
it moves past the flagged leaf, so the beat grant does not reach the fth_path
reset. In each of these cases one more beat of the failing frame can issue
before it stops (two after a macro read), and the abort drains it like any
other beat.

Every abnormal end drains the frame's beats, its load and any final choice or
traceback in progress, resets the frame in fth_path and cancels its program
stream. The other frame runs on.

A load or program request that is still waiting stays up until it is taken,
and the aborting frame holds its result until both are. The beats of a load
whose frame has ended are dropped, so the frame does not wait for them. A
grant that comes after the end, and a stream that is still open at the end,
are cancelled in the next cycle. A word with an uncorrectable error leaves the
stream open, because its ``OP_END`` cannot be trusted, so its abort always
cancels. fth_frz releases nothing for a cancel of a stream that has already
read its last word, so every dispatch releases its use once.

======================  ======================================================
outcome                 cause
======================  ======================================================
``HYP_ABORTED``         flush of the frame's batch slot, unless the frame's
                        result is on the result port in the flush cycle
``HYP_MEM_ERROR``       parity error on a channel or stage 0 to 6 read,
                        uncorrectable stage 7 or 8 word read by the frame,
                        ``i_load_err`` on a beat, an uncorrectable bit memory
                        word in the traceback, or a parity error on a CRC
                        entry read by one of the frame's leaf updates
``HYP_PROG_ERROR``      ``i_prog_err`` on a word, an unknown opcode, or a leaf
                        that no F or G produced
``HYP_EARLY_STOP``      every path flagged after a leaf other than the last
======================  ======================================================

The ``orphan_leaf`` test of ``make test-engine`` replaces one entry of a
private program with a copy of one of the program's own leaf entries: the
root F (a rate-0 leaf right after the header), an ``OP_G`` (a splitting leaf
right after a left leaf) and an ``OP_C`` (either kind). Each runs once alone
and once with the other frame decoding, and the frame must end with
``HYP_PROG_ERROR`` while the other frame matches the model. All six cases
pass with seed 1.

A corrected single error sets ``err_corr`` in the frame's result. A flush
waits at most for its load request to be taken, which can follow the rest of
the other frame's channel load (32 beats), and for a program request that
fth_frz has not yet granted.

The sequencer acts on a flush only while its frame runs. A frame can also be
busy with its result already formed, either waiting behind the other frame's
result on the port or settling an earlier abnormal end. ``fth_pe_ports``
therefore marks every busy frame of the flushed slot whose result is not on
the port in the flush cycle. A marked result leaves with ``HYP_ABORTED`` and
zero RNTI index, metric and bits, and keeps its slot, hypothesis, K and
``err_corr``. A result that is on the port in the flush cycle stands, because
a valid result must not change until it is taken. The mark is cleared when
the result is taken or the frame starts again. It adds a multiplexer to the
result path and no register, so it costs no cycle of latency.

The ``flush`` test of ``make test-engine`` flushes a slot at each point of a
frame, once with one frame busy, once with the other slot's frame running
and once with both frames in the flushed slot, twice over. Its last point,
"result behind the other frame's", holds both results of a round on the
port until the flush, so the first result to arrive stays on the port and
the other waits inside the engine. The flush comes 0 to 3 cycles after both
are ready and the hold lifts 0 to 10 cycles later. The result on the port
must stand. The waiting one must be ``HYP_ABORTED`` within 64 cycles when it
belongs to the flushed slot and must match the model when it belongs to the
other slot. The point needs two frames, so it runs with the last two shapes
only, and each run makes 46 flushes.

With seeds 1 to 6 every check of ``make test-engine`` passes.

Restart
~~~~~~~

A restart is handled by ``fth_pe_restart``, which sits between the engine
ports and the rest of the engine. Everything else runs on a local reset
``dp_rst_n``, which is low in the cycle after the pulse. The stage 7 and 8
banks and the bit memory banks take the same reset, so they scrub in the 32
cycles after it, and the engine does not take a dispatch until that scrub has
ended. The same wait follows a block reset, so ``o_disp_ready`` is low in the
first 32 cycles after reset as well.

In the pulse cycle the restart unit takes what the engine still owes at its
ports, counting the handshakes of that cycle:

- A result, one per busy frame. The named frame gets HYP_ENGINE_ERROR and the
  other busy frame a result with ``requeue`` set and HYP_ABORTED, both with the
  slot, hypothesis and K of their dispatch and a zero payload. A result that
  is on the port and not taken in the pulse cycle stands instead and is shown
  again until taken. A result of the named frame that first shows in the
  pulse cycle is kept off the port (``o_res_valid`` and the datapath's ready
  are low), so that frame owes HYP_ENGINE_ERROR like any other named frame.
  In the block a result that stands is never the named frame's, because
  fth_ras does not expire a frame whose result is offered.
- A program request not yet granted, shown or not. It is shown, a request
  already on the port keeps its frame, and once granted its stream is
  cancelled in the next cycle.
- A cancel, for a stream that is open (its OP_END word has not moved), granted
  in the pulse cycle, or already due from an earlier end. Cancels go one a
  cycle. No program word moves during a restart.
- A load request on the port and not taken, which stays up until taken. Its
  beats, and those of a load that is already running, are dropped until
  ``i_load_last``. A load request that was never shown is dropped, since
  nothing outside has seen it.

Every dispatch therefore still releases its program use once, by its OP_END
word or by a cancel. ``o_frame_busy`` stays high for a frame until its result
is taken. ``o_restart_busy`` falls once every result is taken, every request
granted, every cancel sent, the dropped load has ended and the scrub is over.

Because the restart is a reset of the datapath, it also ends a frame whose
handshakes are stuck: the engine test holds fth_path's node ready low with a
testbench force, and the restart recovers both frames.

A restart adds two more ends of a frame:

======================  ======================================================
outcome                 cause
======================  ======================================================
``HYP_ENGINE_ERROR``    restart pulse naming the frame
requeue                 restart pulse naming the other frame, no record
======================  ======================================================

A flush in a restart's pulse cycle is overtaken by the restart, and flushes
during ``o_restart_busy`` are ignored, since the frames then hold restart
results only.

The ``restart`` test of ``make test-engine`` plays the watchdog. At each
point of a frame (before its load request is granted, during its load,
before its program request is granted, before its first program word, during
its program stream, mid-decode, with its result held on the port, and stuck
at a split), once with one frame busy and once with both, twice over, it
pulses a restart naming the target frame. It checks the HYP_ENGINE_ERROR and requeue results, the program
use of every dispatch (one request, one OP_END read or cancel), no dispatch
while ``o_restart_busy`` is high, the decode of every requeued hypothesis
against the model when it is dispatched again, and a clean decode after the
restart.

With seeds 1, 2 and 3 each run makes 32 restarts and passes every check. The
first cycle with ``o_restart_busy`` low comes 35 to 71 cycles after the pulse
(35 when nothing but the scrub is owed). The restart unit adds no register to
the datapath, and only a multiplexer and the gate that holds back a named
frame's result to the ports, so it costs no cycle of decode latency.

Latency budget
--------------

``dv/scripts/cycle_model.py`` (``make cycles``) builds the instruction list
of a code by the walk above and counts the cycles of one frame on an idle
engine from the engine's cost per instruction. It takes the reliability
sequence from py3gpp and the code size, puncturing and shortening rules
(including the pre-frozen range of puncturing) from TS 38.212 sections 5.3.1
and 5.4.1.1, as fth_frz applies them. ``--check-sionna`` compares every
frozen set with ``Polar5GEncoder`` of sionna-no-rt 2.2.0 for E up to 576
(the encoder refuses larger downlink E, where nothing is pre-frozen), and
every legal DCI code agrees. The worst legal codes are A = 140 at AL 8 and
16: 50 leaves, 34 of them with splits, 49 internal nodes and 112 split
steps.

===============================================  ======
phase (A = 140, AL 8)                            cycles
===============================================  ======
dispatch to the first root F beat, channel load  34
F and G data cycles, eight PEs per path          336
dependent F and G latency                        59
leaf preparation and path grant                  136
split steps, two-cycle loop                      224
leaf end (fth_path done)                         34
Comb                                             23
final choice and traceback, two leaves a cycle   26
total (target 900)                               872
===============================================  ======

The model gives 872 cycles at AL 16, 838 for A = 140 at AL 4 and 733 for
A = 100 at AL 4. The ``latency`` test of ``make test-engine`` measures the
same four figures from dispatch to result on an idle engine without stalls,
so the model and the engine agree to the cycle on these codes.

The budget rests on these features of the engine:

- SPC nodes take ``min(L, M) - 1`` splits.
- The bit memory is split into even and odd leaves, and the traceback
  follows two leaves per cycle. One leaf per cycle would add 17 cycles.
- The op after a rate-0 leaf issues without waiting for it, and the rate-0
  penalty reaches fth_path later through its queue.
- Every leaf with splits waits four cycles from the last beat of its F or G
  to the fth_path grant, because the leaf statistics are sorted in the cycle
  after the PE output, merged in the next, and the path request leaves from
  the merge register (see "Engine timing registers").
- The instruction after a leaf issues in the cycle after the leaf end.

A trace of the frame sequencer in the ``latency`` test, made with a bind
module outside the project, matches every phase of the model on the four
codes above. The model charges no wait for the previous leaf's CRC update,
for rate-0 penalties or for the instruction supply. None of these delays a
grant or an issue on the four traced codes, and other codes have not been
traced.

Regrouping the PEs while fewer than eight paths live would give 784 cycles
on every stage and 858 on the flop stages alone in the model
(``--regroup``). It is not built.

fth_srch
--------

fth_srch takes batch headers and candidate tables from fth_dma, checks them,
expands the hypotheses of each legal batch into one of two batch slots,
dispatches them to the engines and turns their results into records, ranked
summaries and statuses. Slot ``s`` always binds LLR bank ``s``, so a slot is
free exactly when its bank has been released.

===============  =============================================================
module           role
===============  =============================================================
fth_srch         slot allocation, fth_llr outcomes, write port, status, log,
                 compile and release arbitration, bank loads
fth_srch_accept  header and table checks, staging, failed-batch statuses
fth_srch_slot    one batch slot: expansion, hypothesis masks, abort, completion
fth_srch_prog    program table of a slot: uses, compile requests, releases
fth_srch_disp    ready pick, field lookup, engine choice
fth_srch_rec     records of results and dropped hypotheses, error log entries
fth_srch_dil     DCI deinterleaver, c' bits to payload and CRC bits
fth_srch_rank    ranked detection list of a slot with duplicate marks
fth_srch_sum     summary writer
fth_srch_pkg     slot batch type, program index, record and summary helpers
===============  =============================================================

Ports
~~~~~

Per-engine ports are packed arrays with engine 0 in the low bits.

==================================  =====  ===================================
port                                dir    meaning
==================================  =====  ===================================
i_engine_en, i_engine_quar          in     ENGINE_EN and quarantine state
i_srch_abort                        in     SRCH_ABORT pulse
i_threshold[5]                      in     THR_AL1 to THR_AL16, copied into
                                           every dispatch
o_srch_idle, o_open_batches         out    STATUS fields
i_sjob, i_scand, o_swr_*,           both   search unit interface of fth_dma
i_swr_done, o_sstat
o_llr_batch, o_llr_close_*,         both   search interface of fth_llr
o_llr_release_*, i_llr_cand,
i_llr_end_*
i_load_req_valid, i_load_last,      in     engine loads as fth_llr sees them,
i_load_req_ready, i_load_req_bank          so a bank is released idle
o_cmp, o_cmp_uses, i_cmp_done_*,    both   compile requests and use releases
o_prog_release_*                           of fth_frz
o_disp_valid, i_disp_ready, o_disp  both   dispatch, one ``fth_dispatch_t``
                                           shared by the four engines
i_frame_busy                        in     busy frames of each engine
i_res_valid, o_res_ready, i_res     both   engine results
o_flush_valid, o_flush_slot         out    flush of one batch slot
o_log_valid, i_log_ready,           both   one error port of fth_csr
o_log_word
==================================  =====  ===================================

Every valid and ready output is gated by ``i_rst_n``.

Acceptance
~~~~~~~~~~

A header is taken when the intake is idle, and its candidate beats follow.
The descriptor rules are checked on the header and the candidate rules on
each beat, eight entries at once, so the verdict is ready in the cycle after
the last beat. The code rate rule compares each entry's level with the lowest
level whose E holds ``A + 24`` for each size, worked out from the header.

- A failed read (``axi_err``) gives JOB_AXI_ERROR and wins over every other
  outcome, because the fields cannot be trusted.
- An uncorrectable error on a table beat gives JOB_MEM_ERROR and a LOG_ECC
  entry with the sequence number.
- Any broken legality rule gives JOB_ILLEGAL.
- A legal batch moves to a staging register with its table.

A failed batch's status goes to a queue of four and leaves at once. Its
outcome for fth_llr (not bound) enters an outcome queue of four that keeps
sequence order. A staged batch takes the lowest free slot, and its outcome
(bound) leaves the queue once that slot has expanded its hypotheses, so no
candidate event can come before them. Failed batches behind a staged one
therefore post their statuses while it waits for a slot.

Slots
~~~~~

A slot expands one candidate a cycle, writing the candidate, size and
program index of each of its hypotheses in candidate-major order. Each
hypothesis then lives in 64-bit masks:

- pending: neither dispatched nor dropped;
- LLRs ready: its candidate's event was CAND_OK;
- program ready: its program has compiled;
- dropped: skipped, aborted or failed by a candidate event, record not yet
  written.

Candidate events and skips are matched against all 64 hypothesis entries at
once. A hypothesis that an engine takes in a cycle is never dropped in that
cycle. The slot counts resolved hypotheses, detections, error outcomes and
result writes in flight. When every hypothesis is resolved and every record
write has its response, the slot asks for its summary, waits for its
response and offers its status. The bank is closed at an abort or when the
last hypothesis resolves, and released after its end event with no engine
load on it and every program use settled.

The deadline and the status cycle count run from the cycle the batch takes
its slot.

Programs
~~~~~~~~

A batch program is a (size, level class) pair, with AL 8 and AL 16 in one
class, so a slot has 16 of them. The slot counts the hypotheses of each
during expansion and asks for the compile of the waiting program whose first
hypothesis comes earliest. One compile is in flight in the unit, older slot
first. A refused or failed compile goes back to waiting, and requests pause
for CMP_HOLDOFF cycles (64).

Every use handed out is settled once. A dispatched hypothesis is settled by
its engine's stream. A dropped one is settled when its record is taken.
Before its program's request it is left out of the uses, and from the
request cycle on it is released through ``o_prog_release_*`` once the
program has compiled.

Dispatch
~~~~~~~~

The ready masks (pending, LLRs ready, program ready, slot running and not
aborted) of the older slot are searched first for their lowest index. The
pick is registered, its fields are looked up in the next cycle, and the
dispatch is offered in the cycle after. It goes to the lowest enabled,
unquarantined engine with both frames free, and otherwise to the lowest one
with a free frame, and it is taken in the cycle it is offered. A pick moves
to the dispatch register only when a free frame will be left for it, so it
never waits there while a better hypothesis turns ready. A candidate event
reaches the engine port four cycles later when a frame is free.

A dispatch is withdrawn when its hypothesis stops pending or its slot stops.
A slot stops for an abort and for the two cycles in which a detection's skip
travels to its masks, so no sibling leaves after the detection has been
looked up.

Records
~~~~~~~

Records are written one at a time, engine results first and then dropped
hypotheses, the older slot first. A record without a payload is requested
two cycles after the record sequence takes its result. For HYP_DETECTED and
HYP_THRESHOLD the deinterleaver takes 23 cycles more.

Each engine has a result register, so its result is taken as soon as that
register is empty and its frame is freed while other records are written.
The sequence picks round robin among the engines whose register holds a
result or whose port offers one. A result that the sequence takes in the
cycle it arrives is not stored, so an uncontended result is handled in the
same cycle as without the registers.

===============  ===========================================================
register         meaning
===============  ===========================================================
held_valid_r[e]  the result of engine ``e`` is taken and not yet picked
held_r[e]        that result, ``fth_result_t``
===============  ===========================================================

``o_res_ready[e]`` is ``~held_valid_r[e]`` gated by reset, so it does not
depend on the record state. A held result is cleared when the sequence
picks it, and requeue results pass through the same registers. Because each
engine holds at most one result and the pick is round robin, a held result
is picked before four results of other engines. Assertions state these rules
(``a_held_ready``, ``a_held_kept``, ``a_held_wait``), and ``a_result_slot``
checks the code of the picked source.

The skip of a detection is made when the sequence looks the detection
up, one cycle after the pick, so siblings can be dispatched while the
detection waits in its register. At most four other records are requested
between the cycle a result is taken and its own record request, the one
being written at the time included. At the 28 cycles that a record with a
payload takes at the top level, that puts the look-up at most about 113
cycles after the take. This figure is worked out from the record time and
has not been measured.

The deinterleaver uses the fact that the pattern for K is the K = 164
pattern with the entries below ``164 - K`` dropped. It scans DCI_ILV_MAX
eight entries a cycle (21 cycles), keeps the entries at or above
``164 - K`` and places each kept c' bit at its frame position, which is a
fixed wire for each table entry. The payload is the frame shifted down by
``164 - K`` with the bits from A cleared, and the CRC bits are always frame
bits 140 to 163.

The resolution, the list insert and the error log entry of a record are made
when its write request is taken. HYP_MEM_ERROR, HYP_ENGINE_ERROR and
HYP_PROG_ERROR records make a log entry (LOG_WDOG for HYP_ENGINE_ERROR,
LOG_ECC otherwise) with the engine, or engine 0 for a candidate's staging
error. LLR errors are logged by fth_llr.

Ranking
~~~~~~~

Each slot keeps its detections sorted by ``(metric, hypothesis index)`` in
64 flop entries. An insert is placed in the cycle after it arrives. Every
entry compares itself with it, the entries after it shift by one, and an
entry with the same A, RNTI index and CRC bits marks the later of the two as
a duplicate. The summary reads four entries a beat.

Aborts and errors
~~~~~~~~~~~~~~~~~

A host abort, the deadline or a failed record or summary write ends a slot
only while it has unresolved hypotheses. Its pending hypotheses become
HYP_ABORTED, a flush for the slot goes to every engine, and fth_llr is told
to close the bank. Results taken before the flush stand, held ones
included. The status code is JOB_AXI_ERROR after any failed write, then the
abort's cause (JOB_ABORTED or JOB_DEADLINE), then JOB_HYP_ERRORS when some
outcome is HYP_ABORTED or above, and JOB_OK otherwise.

Requeued results
~~~~~~~~~~~~~~~~

A restarted engine returns its other frame with ``requeue`` set. fth_srch_rec
takes such a result in one cycle, writes no record and makes no log entry,
and a cycle later hands the hypothesis back to its slot, where it is pending
again. Everything else about it is as for a hypothesis that was never
dispatched:

- It needs a program use of its own. The engine stream of the first dispatch
  has already settled the old use, so the slot asks fth_frz for a new one
  with a compile request for the program it already holds. fth_frz answers
  it as a hit on the same slot while that slot still holds uses. If the
  slot has been freed meanwhile, the compile is a miss and the program moves
  to the slot it is given, which is safe because no other hypothesis of the
  batch holds a use of the old one.
- It is dispatched again in index order once that compile has answered, and
  it takes the same idle-engine preference as any other hypothesis.
- If its slot stops first (host abort, deadline or a failed write), it
  resolves as HYP_ABORTED. If its candidate already has a detection in a
  batch with CAND_ET, it resolves as HYP_SKIPPED, because it counts as not
  dispatched.

The program table of a slot keeps three counts per program for this: the
requeued hypotheses that have asked for no use yet, the uses asked for by the
compile in flight, and those of the latter whose hypotheses were dropped
before the answer. Each requeued hypothesis also carries a waiting or asking
flag in the slot, and its program-ready bit stays low while either is set.

================================  ============================================
event                             use of a requeued hypothesis
================================  ============================================
compile answered                  held, settled by the next engine stream
compile refused                   none, the hypothesis waits again
dropped before its compile        none
dropped while its compile runs    released through ``o_prog_release_*`` once
                                  the compile answers, nothing if refused
dropped after the answer          released as for any dropped hypothesis
================================  ============================================

Only one compile is in flight per slot, so a requeued hypothesis can wait
behind a first compile of another program, which may take up to its miss
time. The dispatch order rule of the unit test therefore leaves requeued
hypotheses out.

``i_engine_quar`` carries ``o_engine_hold`` of fth_ras (quarantined or
restarting). A held engine gets no dispatch and its free frames do not count
toward the capacity that lets a pick move to the dispatch register.

Compile pick timing
~~~~~~~~~~~~~~~~~~~

The compile pick of fth_srch_prog chooses among the programs that wait for a
first compile or for the uses of requeued hypotheses. The program whose first
hypothesis comes earliest wins, and the lower program index wins a tie.

Every pair of first hypotheses is compared at once (``ahead``, 120 6-bit
comparisons per slot). A program is picked when it waits and no other waiting
program is ahead of it. Exactly one program passes that test, so its index is
formed by an OR of the passing terms. A running minimum over the 16 programs
would give the same choice, but its 16 compare-and-select steps in series
between the program counts and ``want_prog_r`` do not meet the period at WC.
The pick lands in ``want_prog_r`` one cycle after the counts it reads.

Flush and dispatch in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

fth_pe ends only the frames that are busy when a flush arrives, so a frame
taken in the cycle of its slot's flush would run to the end and give a normal
result after the abort. fth_srch cannot produce that cycle. A slot raises
``abort_r`` and ``flush_r`` on the same edge, and ``abort_r`` stops the slot,
which withdraws its dispatch in every cycle in which its flush is offered. A
dispatch taken in the abort cycle itself becomes busy one cycle before the
flush reaches the engine. An assertion (``a_no_dispatch_at_flush``) states
the rule, the testbench engines follow fth_pe in ignoring a flush for a
frame taken in the same cycle, and the ``flush_disp`` test below checks it.

Unit test
~~~~~~~~~

``make test-srch`` runs ``dv/tb/srch/tb_srch.sv`` with Verilator, seeds 1 and
2, random initial state and assertions on. Stand-ins play fth_dma (header
and beat streams, write port with random B delays and injected errors,
status sink), fth_llr (outcomes, candidate events, end events, closes and
releases, loads), fth_frz (a 16-slot key and use model with hits, misses,
refusals and compile errors) and four two-frame engines that answer each
dispatch from a table of results. Expected records, summaries, statuses
and log entries come from the rules of the interface specification worked
out in the testbench, with its own forward DCI interleaver.

=========  ===================================================================
test       checks
=========  ===================================================================
sizes      a legal batch of every hypothesis count from 1 to 64
illegal    each legality rule alone, a failed read and a table memory error,
           each followed by a legal batch
overlap    pairs of batches whose dispatches interleave, the older one of
           the last pair reaching its deadline while the younger runs on
engines    engine enables and quarantines changed under load
cand_et    candidate-level early termination on one engine
deadline   deadlines with frames in flight, early flushed results, slow end
           events
abort      host aborts under load, and a flushed frame whose load still runs
llr_err    LLR errors, staging errors and candidates failed by the end walk
rank       equal metrics and copies that are and are not duplicates
wr_err     a failed record write and a failed summary write
frz        three program slots, refusals and compile errors
reset      reset in mid-traffic, a header taken in the first cycle after it
dup_crc    copies that differ only in p_20 to p_23, reaching the unit in a
           fixed order
=========  ===================================================================

Every dispatch is checked for its fields, its program slot and use, its
candidate's event, idle-engine preference, enables, order within and across
batches, and no dispatch after an abort or after the record request of a
sibling's detection. At most four other records may be requested between the
cycle a result is taken and its own record request. Every
hypothesis gets exactly one record, the summary follows every record request,
the status follows every write response, and every program use is settled
by the end of each test.

Requeues and the flush at dispatch have tests of their own.

The engine stand-ins answer a planned number of dispatches of a hypothesis
(one or two) with requeue results, early in the decode as a restart would.
A flush turns a planned requeue into HYP_ABORTED. Every dispatch checks that
the program slot holds a use for it, and every test ends with every use
settled.

============  ================================================================
test          checks
============  ================================================================
flush_disp    12 rounds with the host abort raised in the cycle of a dispatch,
              one or two open batches, the frame taken in that cycle ends
              HYP_ABORTED within 84 cycles with one record
requeue       a quarter of the hypotheses requeued once or twice on four
              engines, then 60 % on one engine (both frames requeued
              together), then with refused compiles and three program slots,
              each requeued hypothesis with one record
requeue_stop  one engine with slow decodes, a host abort or deadline while
              requeued hypotheses wait, each of them HYP_ABORTED
============  ================================================================

Seed 1 gives 5,376 dispatches, 263 requeue results on 192 hypotheses, 27 of
them with both frames of the engine requeued, and 10 requeued hypotheses
resolved by a stop. In 3,221 records the result had waited behind other
records, at most four of them. Seeds 1 to 6 pass all 16 tests.

The unit is synthesized with the other units (see "Synthesis"). Yosys counts
about 15,100 flop bits after ``proc`` and ``opt``.

fth_enc
-------

fth_enc is the UCI encoder core. It takes encode jobs and their payloads
from fth_dma, attaches the CRC, asks fth_frz for the information and
parity-check positions of the code, places the bits on u and computes
d = u G_N. Every job leaves as one frame header to fth_rm, in acceptance
order, and a JOB_OK header is followed by the codeword in 64-bit beats. The
core holds up to four jobs, so the next job's payload and encode overlap the
current codeword's transfer.

==============  ==============================================================
module          role
==============  ==============================================================
fth_enc         job table, legality, mask requests, insertion control,
                headers, abort, payload RAMs
fth_enc_crc     payload alignment, CRC6 or CRC11 over one 128-bit beat a
                cycle, payload writes
fth_enc_ins     six-stage pipeline that places c and the parity-check bits on
                64 positions of u a cycle
fth_enc_xform   G_64 butterfly, two banks of 16 rows, completion check, drain
fth_enc_pkg     buffer geometry and the beat tag
==============  ==============================================================

Ports
~~~~~

=======================================  ====  ===============================
port                                     dir   meaning
=======================================  ====  ===============================
i_now                                    in    cycle counter, copied to
                                               ``accept_cycle`` and
                                               ``ready_cycle``
i_enc_abort                              in    ENC_ABORT pulse
i_ejob_valid, o_ejob_ready, i_ejob       both  ``fth_enc_job_t`` from fth_dma
i_epay_valid, o_epay_ready, i_epay       both  ``fth_pay_beat_t``, a_0 in bit
                                               0 of the first beat
o_emask_req_valid, i_emask_req_ready,    both  ``fth_emask_req_t`` (K, E) to
o_emask_req                                    fth_frz
i_emask_valid, o_emask_ready, i_emask    both  ``fth_emask_beat_t``, u order,
                                               last marked
o_frame_valid, i_frame_ready, o_frame    both  ``fth_enc_frame_t`` to fth_rm
o_cw_valid, i_cw_ready, o_cw             both  ``fth_cw_beat_t`` to fth_rm
o_idle                                   out   no job held, no beat left
o_ecc_corr, o_ecc_uncorr                 out   one pulse per payload read
                                               cycle with a corrected or an
                                               uncorrectable word
=======================================  ====  ===============================

Every VALID and READY output is low while reset is asserted.
``o_frame_valid`` is raised only in a cycle in which ``i_frame_ready`` is
high, so a header is always taken in the cycle it is offered.
``i_frame_ready`` must therefore not depend on ``o_frame_valid``. We chose
this so that an ENC_ABORT never meets a header that is offered but not yet
taken, whose stable payload could no longer change to JOB_ABORTED.

Intake
~~~~~~

A header is taken when the previous job's payload and CRC are written, the
job table has a free entry and the next payload slot is free. Legality is
decided in the accepting cycle from A and E alone, as Standard sources
states it. A job with ``axi_err`` has no payload beats. Any other job has
``pay_beats`` beats. An illegal job's beats are taken and dropped.

A legal payload is stored moved up by ``z = (-A) mod 128`` bit positions, so
that ``a_(A-1)`` ends a 128-bit word. fth_enc_crc forms each aligned word from
the current and previous beats and registers it (``aligned_r``). In the next
cycle the word is written to the payload buffer and folded into CRC6 (A of 12
to 19) or CRC11 (A from 20), all 128 bits at once. The zeros ahead of a_0
leave the CRC register unchanged, and no beat needs a bit mask. The parity
bits are written one cycle after the last payload word, ``p_0`` in bit 0, as
the word after the payload. Bit t of c then sits at position ``z + t`` of the
slot.

The shift and the fold sit in separate cycles, because together they form a
path of about 55 cells from ``shift_r`` to ``crc11_state_r`` that does not
meet the period at WC. Each bit of the next CRC state is the parity of a
fixed row of state and data bits. The rows are computed at
elaboration from the bit-serial CRC step on single-bit inputs, which is valid
because the CRC is linear. Mapped as written, the serial step became a chain
of about 40 cells, while the parity trees are 11 cells deep.

The payload buffer is two ``fth_ram_1r1w`` of 18 words of 64 bits with
SECDED, one for the even and one for the odd halves of each word. A slot is
nine words (eight payload words and the CRC word), and there are two slots.
The wrappers scrub themselves for 18 cycles after reset. A header can be
taken in the first cycle after reset, but ``o_epay_ready`` stays low until
the scrub has ended.

Mask requests
~~~~~~~~~~~~~

A legal job makes its request once its payload is complete. A job that will
be encoded first reserves one of the two row banks, so the mask beats of
every request are taken at the rate fth_frz offers them and fth_frz is never
held up by the coded-bit stream. A job that has already failed or been
aborted still makes its request without a bank, and its mask beats are taken
and dropped. At most two answers are outstanding.

Insertion
~~~~~~~~~

One mask beat (64 positions of u) enters the pipeline a cycle, and the
pipeline never stalls.

=====  ======================================================================
stage  work
=====  ======================================================================
M      mask beat registered, positions at and above N cleared when N = 32
P      bit pointer of the beat (z for the first beat), reads of the even and
       odd halves that hold it, per-byte counts of information positions
D      read data registered, running count of information positions ahead
       of each position
W      64-bit window of c at the pointer from the two halves
S      each information position takes the window bit numbered by its count
C      parity-check bits
=====  ======================================================================

The 5-bit cyclic register of the parity-check rule rotates once per position
and is only added to at information positions. Position i therefore always
meets cell ``(i + 1) mod 5``, and the parity-check bit at i is the parity of
the information bits below i in the same class ``i mod 5``. Stage C keeps
five running class parities. Because ``64 mod 5 = 4``, class s of a beat
continues class ``(s + 4) mod 5`` of the beat before it, so the carry is
plain wiring.

Transform
~~~~~~~~~

With u index ``64c + k``, G_1024 is G_16 (x) G_64. fth_enc_xform applies
G_64 to each beat (six XOR levels) and adds the result v_c into every output
row r whose index is covered by c bitwise (``r & c == r``). Rows arrive in
ascending order, so row r is first written by v_r itself, and that write
replaces the old contents. After the last beat the bank holds d, and each
cycle adds at most one XOR level to any flop. Smaller codes use the low rows,
and N = 32 is one beat whose upper half stays zero.

The codeword stays in its bank until it has been sent. The banks are
datapath registers written in up to 16 rows a cycle, so they cannot sit
behind a RAM wrapper. Each row instead keeps the parity of what was added to
it (the parity of a sum is the sum of the parities), and every row of the
bank is checked in the cycle after the last beat. A failed check fails the
job before its header, as the job rules require.

Headers and codewords
~~~~~~~~~~~~~~~~~~~~~

The oldest job's header goes out once its payload is in, its mask has been
taken and, for a codeword, the check has passed. Its code is the first that
applies of JOB_AXI_ERROR, JOB_ILLEGAL, JOB_MEM_ERROR, JOB_ABORTED and
JOB_OK. After a JOB_OK header the bank is sent as ``max(1, N/64)`` beats,
row 0 first, last marked, from a register that holds its beat under
backpressure. The next JOB_OK header can be taken while the previous
codeword is still being sent, and its beats follow at once. The bank is
freed when its last beat is loaded, or at the header of a job that used a
bank and did not end JOB_OK.

Errors, abort and reset
~~~~~~~~~~~~~~~~~~~~~~~

- JOB_MEM_ERROR follows a payload beat with ``mem_err``, a mask beat with
  ``err``, an uncorrectable payload read, or a failed bank check. Reads of
  the payload buffer pulse ``o_ecc_corr`` and ``o_ecc_uncorr`` (one pulse per
  read cycle, which reads both halves).
- ENC_ABORT marks every job in the table. A header taken in the pulse cycle
  leaves the table at that edge and is fth_rm's. A job that is being encoded
  runs on and its bank is freed at its header. Beats of a codeword whose
  header was already taken are still sent.
- Reset clears the job table, the pointers, the intake, the pipeline valids,
  the drain and the row banks with their parities. The payload RAMs are not
  cleared, and every word is written before it is read. The row banks are
  cleared because synthesis may build a row's replacing write from the row's
  old value, so a gate-level run from X would read X in the bank check
  (Fathom-SCL verification, "Gate-level tests").

Timing
~~~~~~

From a header taken with every ready high and a one-cycle mask answer, the
last codeword beat of an N = 1,024 job leaves after 50 cycles. Within a frame
the codeword leaves at 64 bits a cycle. Back to back, twenty N = 1,024 jobs
give 49.8 bits a cycle, because a job waits for its row bank until the
codeword before the previous one has been sent.

Unit test
~~~~~~~~~

``make test-enc`` runs ``dv/tb/enc/tb_enc.sv`` with Verilator, seeds 1 and
2, random initial state and assertions on. Stand-ins play fth_dma (headers
and payload beats with random gaps, garbage past A in the last beat),
fth_frz (masks from the model's ``fth_code``) and fth_rm (random ready).
Expected headers and codewords come from ``fth_code::crc_bits``,
``fth_encoder::insert_bits`` and ``fth_encoder::polar_transform``.

==========  ==================================================================
phase       checks
==========  ==================================================================
directed    A of 12, 19, 20 and 1,012; every N from 32 to 1,024; K of 18 to
            25 on both sides of E − K + 3 = 192; illegal and legal (A, E) on
            each edge of the legal set; ``axi_err``, ``mem_err`` and mask
            ``err``
random      400 jobs with 8 % AXI errors, 8 % illegal, 8 % payload or mask
            errors, random gaps and backpressure re-drawn every 50 jobs
abort       a pulse mid payload, mid encode, with a header held back by
            fth_rm, and in the cycle fth_rm takes a header; then 40 pulses at
            random points of random traffic
ECC         single and double flips in the CRC word of the payload buffer
            while the mask request is held back
reset       three resets in mid-traffic, each with a header taken in the
            first cycle after reset
rate        one N = 1,024 job alone, one for the frame rate, twenty back to
            back
==========  ==================================================================

Every header is checked field by field and every codeword beat bit by bit,
and each phase must drain with no job, beat or mask left over. The table
below is from seed 1.

=============================================  ===============================
result                                         value
=============================================  ===============================
jobs accepted, headers, codewords              795, 790, 541
parity-check codewords, with the weight rule   140, 91
rate within a frame, ready high                64.0 bits of d a cycle
rate over twenty N = 1,024 jobs                49.8 bits of d a cycle
header to last beat, N = 1,024                 50 cycles
=============================================  ===============================

The bank check has no test of its own, because the testbench has no
backdoor into the row banks.

fth_rm
------

fth_rm takes the codeword d of each encode job from fth_enc and sends the E
transmitted bits on the coded-bit stream. It applies the sub-block
interleaver, bit selection (repetition, puncturing or shortening) and the
coded-bit interleaver in one pass. We walk the interleaver in transmission
order and read each bit straight out of the codeword, so the rate-matched
sequence is never stored. Up to 32 coded bits leave the walk per cycle. They
are packed into 128-bit words in a frame buffer, and a gearbox sends them as
64-bit beats.

================  ==========================================================
module            role
================  ==========================================================
fth_rm            header queue, job start, bank claims, error pulses
fth_rm_pkg        lane count, buffer geometry, job and group records
fth_rm_fifo       flop FIFO of job records with an abort mark on every entry
                  and, where asked, the cycle each entry was first marked
fth_rm_prep       triangle side T and the cut cells of the next job
fth_rm_cw_store   two codeword banks in flops with a parity bit per beat
fth_rm_walk       interleaver walk and the 32 lane indices of each group
fth_rm_select     bit selection, sub-block interleaver, codeword bit read
fth_rm_pack       packing of lane groups into 128-bit words
fth_rm_fbuf       frame buffer ring on one macro, read-ahead FIFO
fth_rm_drain      gearbox, frame cuts, job status
================  ==========================================================

Ports
~~~~~

==============================================  =====  ================  ===================================================
port                                            dir    type              meaning
==============================================  =====  ================  ===================================================
i_clk, i_rst_n                                  in                       clock, synchronous active-low reset
i_now                                           in     [31:0]            cycle counter of fth_top
i_enc_abort                                     in     1                 ENC_ABORT pulse
i_frame_valid, o_frame_ready, i_frame           in     fth_enc_frame_t   one header per job from fth_enc
i_cw_valid, o_cw_ready, i_cw                    in     fth_cw_beat_t     codeword beats of each JOB_OK header
o_cb_tvalid, i_cb_tready, o_cb_tdata,           out    64, 1, 16         coded-bit stream
o_cb_tlast, o_cb_tuser
o_estat_valid, i_estat_ready, o_estat           out    fth_status_t      one status per job, in order, to fth_dma
o_idle                                          out    1                 no job held
o_ecc_corr, o_ecc_uncorr                        out    1                 one pulse per corrected or uncorrectable read
==============================================  =====  ================  ===================================================

Operation
~~~~~~~~~

Headers enter a 4-entry queue. fth_rm_prep works out the triangle of the
next job while the current one walks, in four cycles. Codeword beats fill one
of two banks of 16 x 64 bits, in the order of the JOB_OK headers. A job
starts when its shape is ready, its bank holds a fresh codeword and the walk
can take it. Jobs with another code pass to the drain at once, so statuses
keep the header order.

- The walk issues one lane group per cycle. A group covers the rest of the
  current column of the triangle and, when that is shorter than 32, the head
  of the next column.
- Each lane turns its interleaver index k into a codeword index. Repetition
  uses k mod N, puncturing k + N - E and shortening k. The sub-block
  interleaver then replaces the top five bits of the n-bit index by
  ``SUBBLOCK_PERM`` of them (``fth_tables_pkg``).
- The 32 bits are read from the bank, which is flops because no RAM wrapper
  has 32 read ports. Every cycle that reads a bank also checks the parity of
  all its written beats.
- fth_rm_pack appends the valid lanes to a 128-bit word and writes full
  words, and the tail word of each frame, into the frame buffer.
- The drain reads the words in order and sends two beats per word. TUSER
  carries the TAG, the valid bits of the beat (64, or E - 64 (ceil(E/64) - 1)
  on the last) and the abort flag. Bits past E are zero.

The drain holds one finished status in a register for fth_dma, and the next
job can reach D_STATUS while that status still waits for ring space. The
cycle count is therefore not taken from the load into that register. A job
with a frame is offered one cycle after it enters D_STATUS. A job without a
frame is offered two cycles after the later of the previous offer and its
settle stamp, and that offer can lie well before its status shows.

The settle stamp travels with the job, because a job can wait behind a held
status anywhere from fth_enc's job table to the drain. fth_enc writes
``ready_cycle`` at acceptance, at the last dropped payload beat, when the
transform or the mask drop ends, and at the ENC_ABORT pulse for a job that
the abort ends. For a JOB_OK header fth_rm replaces it with the cycle the job
was first marked by an abort. The header queue and the output job queue keep
that cycle per entry, and the prep register keeps it in the header's own
field. A job ended in the drain before its first beat takes the cycle of
that end. Stamps are compared by their difference, which holds across a wrap
of ``i_now`` while the two are less than 2^31 cycles apart. A previous offer
that grows 2^30 cycles old with no job queued is marked old, so the next
stamp wins. A status that waits 2^31 cycles or more for ring space with a job
queued behind it can still turn the compare, which the specification's limit
on the time from acceptance to the status write excludes.

The next walk may start in the cycle that issues the last group of the
previous one, except for a frame of one group (E of 32 or less), which waits
one cycle because the packer may still be writing the previous tail word. A
walk claims its bank at the start, and the bank is released in the cycle its
last group reads it, so the next codeword can land while the frame drains.

The frame buffer is a ring of 64 words of 128 data bits, a poison bit and
SECDED check bits on one ``fakeram7_64x256``. Writes win the port, and reads
fill the free cycles into a 4-word read-ahead FIFO. The walk stops issuing
while more than 56 words are unread, which leaves room for the groups in
flight. After reset the ring is not touched for 64 cycles, the scrub time of
the wrapper, even when a header arrives in the first cycle.

Interleaver address computation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coded-bit interleaver writes E bits row by row into a triangle of side
T, with T the smallest integer with T(T+1)/2 >= E, and reads it column by
column. Cell (r, c) holds bit r T - r (r - 1)/2 + c.

fth_rm_prep finds T by comparing E with the 127 constants t(t+1)/2 at once
and walking the resulting thermometer with a 7-step binary search. The
P = T(T+1)/2 - E missing cells are the last ones in row order and number
fewer than T. They form q whole rows at the foot plus p cells at the end of
the row above, with q(q+1)/2 <= P < (q+1)(q+2)/2 and p = P - q(q+1)/2, so q
is at most 15. Column c then has

- T - c rows for c > q,
- T - q rows for c <= q and c < q + 1 - p,
- T - q - 1 rows otherwise.

Going down a column from row r, lane m has index
``base + m D - m (m - 1)/2`` with base = r T - r (r - 1)/2 + c and step
D = T - r. A lane in the next column, m - n rows down after n lanes of this
one, fits the same form with D = T + n and base = c + 1 - n T - n (n + 1)/2.
Each lane therefore needs one multiply by a constant and two adds. The
sums wrap modulo 2^14 and are exact for every issued lane. The walk loop
itself only updates the column, the row and the rows left in the column.

Errors and abort
~~~~~~~~~~~~~~~~

- A parity error in the codeword bank marks every word that the frame
  writes after it as poisoned, and raises one uncorrectable pulse.
- A frame buffer word with an uncorrectable error is poisoned on read.
  Single errors are corrected and pulse ``o_ecc_corr``.
- A poisoned word reached before the first beat of its frame was offered
  gives JOB_MEM_ERROR and no frame. Reached later, it ends the frame as an
  abort does. The next beat carries TLAST and the abort flag with zero data,
  and the job gets JOB_MEM_ERROR.
- ENC_ABORT marks every job in the header queue, the shape stage and the
  output queue. A marked job that has not started its walk frees its bank
  without reading it. A marked job with a frame buffer frame is dropped
  whole if no beat was offered by the pulse cycle. Otherwise the beat loaded
  in the pulse cycle, or the first one after it, becomes the last beat with
  the abort flag. A job whose natural last beat was already offered keeps
  JOB_OK.
- Words of a dropped or cut frame are read and discarded before its status
  is offered, so the ring always restarts at a frame boundary.

Note that a walk that has started always runs to its end, even for an
aborted job, because the drain counts the words of every started frame. This
costs at most one frame time (about 260 cycles at E = 8,192).

Unit test
~~~~~~~~~

``make test-rm`` runs ``dv/tb/rm`` on seeds 1 and 2 with random initial state
and assertions on. A stand-in for fth_enc builds each codeword with the
encoder model and sends headers and 64-bit codeword beats with random gaps.
It marks the jobs that it still holds as JOB_ABORTED on a pulse, as fth_enc
does. The sink takes beats under random TREADY and checks every beat
against the model's transmitted bits, TLAST, TUSER and stability under
backpressure. Every status is checked for code, ring index, TAG and order.

The stand-in gives every header a ``ready_cycle`` as fth_enc would: the
acceptance for a failed read, the pulse or a later cycle for a job that it
aborts, and for other failed headers a cycle anywhere from acceptance to the
header's offer, often far back. JOB_OK headers carry a random value. The
count of a whole frame must end the offer latency measured at free ports (2
cycles) after its last beat. The count of a failed header, and of a JOB_OK
job aborted before its first beat, must end exactly two cycles after the
later of the previous offer and its settle cycle, and the status must not
show before that. A buffer error before the first beat settles at a cycle
that the ports do not show, so its count and that of a cut frame are only
bounded. Each seed also runs ``+time_only``, which steps ``i_now`` over idle
stretches of up to 2^31 cycles and across its wrap.

============  ==============================================================
test          content
============  ==============================================================
first_cycle   header offered through reset, taken in the first cycle after
vectors       all 867 lines of ``uci_vectors.txt`` against the file's bits
every_n       N of 32 to 1,024 in each rate-matching mode the code allows
boundaries    E = 8,192, E = N - 1, N, N + 1, E on each side of 16K/7
short         one-group frames back to back with longer ones
failed_hdrs   JOB_ILLEGAL, JOB_AXI_ERROR, JOB_MEM_ERROR, JOB_ABORTED headers
random        300 random legal jobs, random stalls
held_status   status READY held low while two frames and one or two failed
              headers queue, eight rounds
held_chain    as held_status with two or three failed headers, four rounds
abort_wait    a pulse while the first status waits for READY, with jobs
              with and without a frame queued in the unit and upstream,
              eight rounds, some with the pulse in a header's take cycle
abort         before the first beat, in mid-frame, after the last beat and
              300 jobs under random pulses
flips         codeword parity error, single and double frame buffer flips
reset         reset in mid-frame with a header waiting through it
time          ``+time_only``: a wrap of ``i_now`` under a run of jobs, and
              idle stretches with the unit empty, with a header held
              upstream and with a status held for READY
============  ==============================================================

Measured with TREADY high and no source gaps:

=========================================================  ===============
figure                                                     measured
=========================================================  ===============
coded bits per cycle, back-to-back frames of E = 8,192     31.4
coded bits per cycle, E = 4,096                            30.8
coded bits per cycle, E = 1,024                            27.7
coded bits per cycle, E = 512                              24.5
coded bits per cycle, E = 256                              19.8
coded bits per cycle, E = 128                              16.4
header to last beat, N = 1,024, E = 8,192                  289 cycles
header to first beat, N = 1,024, E = 8,192                 31 cycles
=========================================================  ===============

Below E = 128 the rate falls under 16 bits per cycle, because a group
covers at most two columns and such triangles have columns shorter than 16.
Such a frame is at most two beats long.

fth_ras
-------

fth_ras holds the block off while the RAM wrappers scrub after reset, keeps a
watchdog on every engine frame, restarts an engine whose frame expires, and
quarantines an engine that keeps restarting. It is one module,
``rtl/ras/fth_ras.sv``, built from ``rtl/fth_ras.f``. SECDED and parity
checking sit in the wrappers themselves, and the counters sit in fth_csr, so
fth_ras only sends the watchdog and restart events.

Ports
~~~~~

=================================  ===  ==========================================
port                               dir  meaning
=================================  ===  ==========================================
o_scrub_busy                       out  STATUS.SCRUB_BUSY
i_engine_en                        in   ENGINE_EN
i_restart_limit, i_good_clear      in   RESTART_CFG
i_wdog_base, i_wdog_scale          in   WDOG_CFG
i_frame_busy, i_frame_info         in   busy frames of each engine, with slot,
                                        hypothesis and ``n_log``
i_res_valid, i_res_ready, i_res    in   result handshake of each engine
o_restart_valid, o_restart_frame   out  restart pulse and the expired frame
i_restart_busy                     in   ``o_restart_busy`` of each engine
o_engine_quar                      out  ENGINE_STATE bits 11:8
o_engine_hold                      out  no dispatch to this engine (to fth_srch)
o_wdog_event, o_restart_event      out  CNT_WDOG and CNT_RESTART events
=================================  ===  ==========================================

Scrub
~~~~~

Every ``fth_ram_sp`` and ``fth_ram_1r1w`` scrubs itself after each reset of
its own ``i_rst_n``. It writes zero data, whose SECDED check bits are zero as
well, to word 0 in the first cycle after reset, to word 1 in the next, and so
on, so the scrub takes WORDS cycles. Requests of the unit are dropped while it
runs, and an assertion fails on any request, because such an access is a
design error. The wrappers have no new ports.

fth_ras only counts. ``o_scrub_busy`` is set during reset and in the first
``SCRUB_CYCLES = 2048`` cycles after it, and fth_top keeps LLR TREADY low and
descriptor fetches off while it is set. 2,048 is the depth of the deepest
wrapper, the program store, so the first access that
fth_top lets through comes after every scrub has ended. A wrapper deeper than
2,048 words needs a larger SCRUB_CYCLES.

``fth_flop_par`` does not reset its data, because no instance reads a word
that was never written, which would give a false parity error after reset:

- The channel LLR chunks of ``fth_pe_llr_mem`` are read only in S_RUN, after
  the load has written every chunk of the frame's N.
- The stage 0 to 6 slots are read only through the pointers of live paths,
  and every such slot was written by the op that produced the stage in the
  same frame.
- The column and pattern buffers of ``fth_frz_crc`` are read only after
  ``o_ready``, for words below ``A / 4`` and ``K / 4`` rounded up, which the
  compile has written.

The engine tests run with random flop contents at start and would show a
false parity error as HYP_MEM_ERROR.

Watchdog
~~~~~~~~

Each frame of each engine has its own watchdog. Its count starts in the first
cycle B in which ``i_frame_busy`` is high and clears whenever the frame is
idle. The limit is

``L = WDOG_BASE + WDOG_SCALE * 2^n_log``

from the frame's ``n_log``, so the reset values give 2,304 cycles at
N = 512. The limit is registered from the frame information, so a limit below
2 acts as 2. If the frame is still busy in cycle ``B + max(L, 2)``, that cycle
carries the restart pulse naming the frame, one watchdog event and one restart
event, unless the engine is restarting already. A frame whose result is
offered on the engine's result port (``i_res_valid`` with the frame's slot and
hypothesis, taken or not) in cycle ``B + max(L, 2) - 1`` or earlier gets no
pulse, so the watchdog runs until the engine first offers the result. The
engine holds back a result of the named frame that first shows in the pulse
cycle. A named frame therefore always fails with HYP_ENGINE_ERROR, its
watchdog log entry and the events of the pulse, and a frame whose result
stands never counts.

The pulse is registered. It only names a frame that is busy in the pulse
cycle, because a frame whose result is offered in the cycle before is left
out. An engine gets at most one pulse per restart. When both frames
expire in the same cycle, frame 0 is named and frame 1 comes back as a
requeue. No pulse comes while ``i_restart_busy`` is high or in the cycle
after the pulse.

Restart sequence
~~~~~~~~~~~~~~~~

The engine side is ``fth_pe_restart``, described with the engine. For a pulse
in cycle p:

================  ==========================================================
cycle             event
================  ==========================================================
p                 dispatches stop (``o_disp_ready`` low), the state of both
                  frames and of the ports is taken, including the handshakes
                  of this cycle
p + 1             ``o_restart_busy`` rises, the datapath is in reset, the
                  restart unit answers on every port
p + 2 to p + 33   the stage 7 and 8 banks and the bit memory banks scrub (32
                  words at most)
p + 34            earliest last cycle of ``o_restart_busy``
p + 35            earliest dispatch
================  ==========================================================

``o_restart_busy`` stays high longer while a result is not taken, a held
request is not granted, a cancel is owed or the beats of an abandoned load are
still arriving. ``o_engine_hold`` is high from the pulse cycle until the cycle
after ``i_restart_busy`` falls.

Restart counts and quarantine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each engine keeps a restart count (0 to 256, saturating) and a streak of
consecutive good results. A pulse adds one to the count and clears the streak.
A good result is one with outcome HYP_DETECTED, HYP_CRC_FAIL, HYP_EARLY_STOP
or HYP_THRESHOLD and no requeue. It adds one to the streak, and when the
streak reaches GOOD_CLEAR (a GOOD_CLEAR of 0 acts as 1) the count and the
streak clear. Any other result clears the streak.

When the count after a pulse exceeds RESTART_LIMIT, the engine is quarantined
from the next cycle, unless no other engine is enabled and unquarantined.
Engines that cross the limit in the same cycle are taken in index order, each
only while another working engine remains. ``o_engine_quar`` stays set until
ENGINE_EN of the engine rises (software clears and then sets it). The rising
bit clears the quarantine, the count and the streak in the cycle after, and a
pulse in that same cycle is not added to the count and does not quarantine,
though its watchdog and restart events still leave. Clearing the bit
alone changes nothing. A quarantined engine still gets restarts for frames
that were running.

Unit test
~~~~~~~~~

``make test-ras`` runs ``dv/tb/ras/tb_ras.sv`` with Verilator, seed 1. The
testbench plays four two-frame engines: busy frames with their information,
results with random backpressure, and a restart behaviour that answers each
pulse with HYP_ENGINE_ERROR for the named frame and a requeue for the other
busy frame and stays restart-busy for at least 34 cycles. Like fth_pe, it
keeps the named frame's result off the port when it first shows in the pulse
cycle. A reference model in
the testbench, written from the rules above, predicts every pulse, its frame,
the events, the quarantine and the hold cycle by cycle, and every cycle is
compared.

===============  =============================================================
test             checks
===============  =============================================================
scrub            SCRUB_BUSY high for exactly 2,048 cycles from the first cycle
                 after reset, and low after
expiry           the reset values (2,304 cycles at N = 512), then every
                 n_log from 5 to 9 on every engine and frame, a result first
                 offered in the cycle before the pulse (it stands, no pulse)
                 and one first offered in the pulse cycle (pulse and
                 HYP_ENGINE_ERROR), a result held on the port across the
                 limit (no pulse), and limits of 0 and 1
both_frames      both frames expiring together, and one expiring during the
                 other's restart
quarantine       three restarts over a limit of 2, clear alone, clear and set,
                 the count cleared by the re-enable
last_engine      the last working engine never quarantined, two engines
                 crossing the limit in one cycle
good_clear       GOOD_CLEAR good results clearing the count, an error outcome
                 breaking the streak, GOOD_CLEAR of 0
late_result      an engine that ends its restart while the named frame's
                 result is held, or waits behind the other frame's held
                 requeue, which must not name the frame again
random           40,000 cycles of random frames, hangs, outcomes, enables and
                 backpressure against the model
reset            reset during a restart with a quarantined engine, then the
                 scrub again and a fresh count
===============  =============================================================

With seeds 1, 2 and 3 the run makes 345 to 381 restarts and passes every
check.
The unit is synthesized with the other units (see "Synthesis").

fth_top
-------

fth_top holds one instance of each unit and four engines, and connects
them by name. Its ports are exactly those of the interface specification. Apart from
the wiring it has a free-running cycle counter for the encode statuses, an
edge detector on SRCH_EN and a registered sum of the error counter
increments.

The engine count is the parameter ``NUM_ENGINES`` of fth_top (1 to 4,
default 4, the shipped build). fth_csr, fth_top_cnt, fth_ras, fth_llr (its
load ports), fth_frz (its program ports and prefetch streams) and fth_srch
take it from fth_top. ``MAX_ENGINES`` of ``fth_pkg`` stays 4 and sets the
register fields and the engine index of records and log entries, so
software sees one register map. The round robins over engines and frame
streams take their next index from ``index_after`` of ``fth_pkg`` and wrap
at the built count, which also holds for three engines, where the stream
count is not a power of two. ``make lint`` and ``make elab`` check
a one-engine fth_top beside the shipped build, and the gate-level tests run
one (``fth_top_e1``, see Synthesis).

=============  ===============================================================
module         role
=============  ===============================================================
fth_top        unit instances, cycle counter, sequence restart, port
               assertions
fth_top_cnt    counter increments of every unit, summed and registered
=============  ===============================================================

Connections
~~~~~~~~~~~

- fth_srch drives one dispatch to the four engines with a valid per engine,
  and its flush goes to every engine.
- Each engine loads from its own port of fth_llr and streams its programs
  from its own port of fth_frz. fth_srch sees the load requests and the last
  load beats so that it releases a bank only when no load runs on it.
- ENGINE_STATE busy is the OR of each engine's two frame-busy outputs.
- fth_llr restarts its ingest sequence in the cycle after SRCH_EN turns from
  0 to 1, the write that also clears SRCH_SEQ.
- The error log of fth_csr has three ports, in priority order fth_dma,
  fth_llr and fth_srch. The failed-status port comes from fth_dma.
- fth_ras drives STATUS.SCRUB_BUSY, which holds LLR TREADY low and stops
  descriptor fetches in fth_llr and fth_dma. Its restart pulses go to the
  engines, its hold output to fth_srch (no dispatch to a quarantined or
  restarting engine) and its quarantine output to ENGINE_STATE.
- The encode fetcher of fth_dma feeds fth_enc, fth_enc asks fth_frz for the
  mask of each job, fth_rm drives the coded-bit stream and returns each
  encode status to fth_dma. STATUS.ENC_IDLE is high while neither fth_enc nor
  fth_rm holds a job.

fth_top_cnt sums the events of each counter and registers the sums once, so
a counter moves two cycles after its event. CNT_ECC_UNCORR is the sum of the
seven CNT_UNC_* counters fed by fth_top_cnt, and fth_csr adds the log RAM.

=================  ===========================================================
counter            sources
=================  ===========================================================
CNT_ECC_CORR       fth_dma landing buffers, fth_llr banks and staging,
                   fth_frz program store, the four engines, fth_enc, fth_rm,
                   log RAM
CNT_ECC_UNCORR     every CNT_UNC_* source
CNT_AXI_ERR        fth_dma
CNT_WDOG           fth_ras watchdog events, one per engine
CNT_LLR_DROP       fth_llr
CNT_LLR_ERR        fth_llr
CNT_RESTART        fth_ras restart events, one per engine
CNT_LOG_DROP       fth_dma, and log entries dropped in fth_csr
CNT_UNC_LLR        fth_llr banks and staging accumulator
CNT_UNC_STAGE      PE_ERR_STAGE of the four engines
CNT_UNC_BITS       PE_ERR_BITS of the four engines
CNT_UNC_CRC        PE_ERR_CRC of the four engines
CNT_UNC_PROG       fth_frz
CNT_UNC_DMA        fth_dma landing buffers
CNT_UNC_ENC        fth_enc and fth_rm
CNT_UNC_LOG        log RAM of fth_csr
=================  ===========================================================

The largest sum is CNT_ECC_UNCORR. Its inputs can carry 21 events in one
cycle (3 on the fth_dma input, 3 from fth_llr, 1 from fth_frz, 12 from the
three kinds of four engines, 1 each from fth_enc and fth_rm), which needs the
5-bit increment. An assertion in fth_top_cnt checks that CNT_ECC_UNCORR
equals the sum of the kinds.

Assertions
~~~~~~~~~~

The assertions of fth_top check that nothing is accepted or started while
reset is sampled (PREADY, TREADY, every AXI VALID, RREADY, BREADY and the
coded-bit TVALID low), that TREADY stays low while SCRUB_BUSY is set, and
that AR, AW, W and the coded-bit stream hold VALID and their payload until
READY.

Top-level results
~~~~~~~~~~~~~~~~~

The search tests below are those of ``make test-top_main`` and ``make
test-top_reset`` on the build of ``rtl/fth_top.f``, and every one passes with
seed 1. The encoder and recovery groups (``make test-top_enc`` and ``make
test-top_ras``) pass on the same build, and their figures are given in
Fathom-SCL verification. The cycle figures are those of the coverage build of
``make ci``.

==============  ==============================================================
test            result with seed 1
==============  ==============================================================
al_levels       10 records and 5 detections equal to the model
dci_sizes       33 batches, 257 records, 129 detections
random          8 batches, 197 records
overlap         the deadline batch ends with JOB_DEADLINE, 17 hypotheses
                aborted
illegal         12 illegal batches, 465 beats dropped
decerr          2 batches with JOB_AXI_ERROR, the good batches after them
late_llrs       stale beats of 4 failed batches dropped
llr_errors      8 hypotheses with HYP_LLR_ERROR
llr_first_beat  malformed first beats give HYP_LLR_ERROR (10 in the first
                batch, 3 in the next two), the good candidates between them
                are detected
abort           JOB_ABORTED with 60 of 64 hypotheses aborted
ingest_rate     100 % of cycles with a beat taken in both batches at every
                level, AL 1 to 16
ingest_levels   1.000 beats a cycle in all 8 batches of falling and rising
                levels
throughput      64 hypotheses finish 4,791 cycles after the last LLR (limit
                16,000)
reset           SCRUB_BUSY for 2,048 cycles, a doorbell during the scrub
                acted on after it, then a correct batch
==============  ==============================================================

A hypothesis is dispatched once its candidate has ended with TLAST, so the
throughput batch decodes while it streams, and the figure counts only the
work left after the last LLR.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

``make test-top_perf`` runs four tests on the build of ``rtl/fth_top.f``, and
``make test-top_load`` runs ``perf_load_contention`` (see "Older frame
first"). The testbench measures them from the port handshakes, from the last
LLR beat taken and from the last record write, and reads the dispatch and
result handshakes of the engines and the program queues of their frames
through hierarchical probes that never drive. Each batch is the first after a
reset, with the LLR stream never stalled.

=================  ===========================================================
test               result with seed 1, coverage build of ``make ci``
=================  ===========================================================
perf_engine_bound  64 hypotheses of A = 140 (AL 8 and AL 16), all LLRs landed
                   with ENGINE_EN at 0, then every engine enabled. The last
                   record is written 9,513 cycles after the last LLR (limit
                   16,000).
perf_mixed         64 hypotheses of A = 81 to 84 on 16 candidates of AL 1 to
                   16, 16 programs compiled from a cold store, noiseless. The
                   last record is written 7,294 cycles after the last LLR
                   (limit 16,000).
perf_latency       A = 140 at AL 8 and at AL 16 on an idle engine, 876 cycles
                   from dispatch to result for each (limit 900)
perf_supply        in the perf_engine_bound run, 7.9 % of frame cycles are
                   instruction-supply stalls
=================  ===========================================================

A frame is counted in perf_supply from its first instruction until the last
word of its program has arrived. A run of cycles with an empty queue counts
as a stall when it ends with the frame taking the instruction in the cycle it
arrives. Other empty cycles fall while the frame waits on something else,
such as its split loop, so the empty-queue count is an upper bound.

Proof size
----------

The pointer-safety proof and the proof-size testbenches run the decoder at
list size 4 with N = 16. These sizes are set in one place, the
``FTH_PROOF_SIZE`` block at the head of ``fth_pkg``. A build selects it with
the define (``+define+FTH_PROOF_SIZE`` for Verilator, ``-D FTH_PROOF_SIZE``
for slang and ``read_slang``). Without the define the package gives the
shipped values, and no shipped build sets it.

=============  =======  ==========
constant       shipped  proof size
=============  =======  ==========
LIST_SIZE      8        4
PATH_W         3        2
DEC_LOG_N_MAX  9        4
DEC_N_MAX      512      16
DCI_A_MIN      12       1
DCI_A_MAX      140      10
DCI_CRC_LEN    24       6
DCI_K_MAX      164      16
DCI_MASK_LEN   16       6
=============  =======  ==========

Every other constant keeps its shipped value. NODE_MAX, REP_MAX, R1_MAX and
SPC_MAX stay at 32, which no node of a code of N = 16 reaches, and the
program entry formats are unchanged.

Codes
~~~~~

A 24-bit CRC does not fit in a code of 16 bits, so the proof size uses the
CRC6 generator of ``fth_tables_pkg``, and K = A + 6. The standard has no rule
below N = 32, so we build these codes as follows.

- The mother code size follows the clause of TS 38.212 (section 5.3.1) with
  n_max = 4, without its lower bound of N = 32.
- The information set is the K most reliable positions below 16 in the
  polar sequence.
- The CRC runs over six ones followed by the payload. All six parity bits are
  masked, and ``p_m`` is XORed with RNTI bit ``5 - m``, which is the shipped
  bit order applied to the low six RNTI bits.
- The input interleaver comes from the K = 164 pattern as usual and is the
  identity for K of 16 or less.
- E is either 16, with the mother code sent in natural order, or 108 x AL as
  in the shipped set. In the second case coded bit ``k`` repeats mother-code
  bit ``k mod 16``, because the sub-block interleaver needs at least 32 bits.

Units at this size
~~~~~~~~~~~~~~~~~~

fth_path needs no change. Its sorter is built from LIST_SIZE, so at L = 4
stage 1 forms 8 candidate metrics and 28 pairwise compares, and a leaf takes
at most 3 splits. In fth_crc the unmasked and masked checks work on
full-width vectors with a constant mask, because at the proof size there are
no unmasked parity bits and a slice of them would be empty. The parity index
of a check entry is taken from the low ``$clog2(DCI_CRC_LEN)`` bits of its
value, and the entry buffer keeps its 36 entries.

fth_pe takes its sizes from ``fth_pe_pkg``, which derives them from
``fth_pkg``, so the engine has no switch of its own.

==========================  ===================  ====================
item                        shipped              proof size
==========================  ===================  ====================
stored stages               0 to 8               0 to 3
stages on parity flops      0 to 6               0 to 3
stage 7 and 8 banks         16 macros            none
channel memory per frame    64 chunks            2 chunks, one beat
processing elements         64 (8 paths x 8)     32 (4 paths x 8)
bit memory words per frame  64                   16
scrub wait after reset      32 cycles            8 cycles
==========================  ===================  ====================

The root of a code of N = 16 is stage 4, so every F, G or GC reads its
operands from flops or from the channel memory and takes a single beat.
``fth_pe_wide_mem`` keeps its shipped hierarchy but builds no bank and drives
its outputs to zero. The bit memory holds one word per leaf with splits, and
such a leaf decides at least one bit, so 16 words always suffice.

Two details of the engine only show at this size, and both are handled in
the shipped RTL as well.

- The running list of least reliable positions holds L keys, and the merge
  takes eight. Below L = 8 the missing keys are filled with the largest
  value before the merge.
- The first leaf can lie right below the root, so its CRC entries may share
  a program word with the header. ``fth_pe_prog`` therefore passes the header
  on as soon as its word reaches the head of the word queue, and the word
  itself waits until fth_crc has been started and takes its entries. At the
  shipped size the header word never holds a CRC entry, and the header leaves
  in the same cycle as before.

A code of N = 16 never uses the stage 7 and 8 banks, a multi-beat operation
or the second half of a macro word, so neither the proof nor the simulation at
this size covers them.

Synthesis
---------

We synthesize each unit on its own with the stock OpenROAD flow for ASAP7.
``syn/config.mk`` picks the top module, its file list, its macros and its
hierarchy by ``DESIGN``, and every unit shares ``syn/constraint.sdc``.
``make synth DESIGN=<unit>`` runs one unit in ``build/synth/<unit>``,
``make synth DESIGN="fth_pe fth_top"`` runs the named units in turn, and
``make synth`` runs every unit. After synthesis the flow's openroad times the
netlist at the slow corner (WC), and the target prints the cell count, the
area, the macro count, the worst setup slack, the failing endpoints, the
endpoints with less than 0.3 ns of slack, the worst path and the run time. A
flow error, a missing figure or an unparsed report line fails the target, and
a unit is stopped after 150 minutes of synthesis.

============  ==============================================================
constraint    value
============  ==============================================================
i_clk         2.604 ns period, written as 2604 because the ASAP7 Liberty
              files count picoseconds
input delay   max 0.25 of the period (651 ps), min 0.05 (130 ps), on every
              input except i_clk
output delay  max 0.25 of the period, min -0.05 (each output holds for
              130 ps after the edge), on every output
============  ==============================================================

The SDC has no timing exception. A unit may use three quarters of the cycle
behind each port, so a path that crosses the ports of two units with no
register between them is covered only by the fth_top run.

Hierarchy
~~~~~~~~~

Every unit but fth_pe and fth_top is flattened before mapping. Flat mapping
of fth_pe runs past 40 minutes in ABC, after more than ten minutes in
Yosys's resource sharing pass, so fth_pe keeps its submodules
(``fth_pe_HIERARCHICAL``) and ABC maps one module at a time. The slang front
end elaborates every instance on its own, so the modules of the two frames
are mapped twice and share nothing.

fth_top names the engine as a part (``fth_top_PARTS``). The engine is a black
box while the rest of fth_top is synthesized, and ``syn/synth.sh`` then joins
the netlist of an earlier ``fth_pe`` run in the same build folder, which the
four engine instances share. The paths between units are timed through the
engine's own gates. The target refuses an engine netlist that is missing or
older than the engine sources, so fth_top is run together with the engine as
``make synth DESIGN="fth_pe fth_top"``. fth_top loads only the WC Liberty
files (``fth_top_CORNERS``), because the report reads no other corner, and
its timing step then peaks at about 12 GB.

``fth_top_e1`` is fth_top at ``NUM_ENGINES = 1`` (``fth_top_e1_PARAMS``,
passed to slang by the flow's ``VERILOG_TOP_PARAMS``). Its netlist keeps the
module name fth_top and joins the same fth_pe netlist, so it is run as
``make synth DESIGN="fth_pe fth_top_e1"`` or after an fth_pe run of the same
sources. It is the netlist of the gate-level tests, because the Icarus
compile of a four-engine netlist (3.3 million cells) would need about 30 GB
by our estimate from smaller netlists. For the gate-level tests alone,
``SYNTH_TIMING=0`` skips the timing step and prints no figures, and
``SYNTH_PART_WAIT=<minutes>`` lets the fth_top_e1 run wait that long for the
engine netlist of an fth_pe run started beside it.

Pre-placement figures
~~~~~~~~~~~~~~~~~~~~~

The figures below are pre-placement. They have no wire parasitics, an ideal
clock and no buffering of high-fanout nets, so a slack can move either way
after placement and the cell counts lack the buffers that placement adds. The
timing script sets paths from i_rst_n false, because the reset net is
unbuffered until placement. The layout times them. Cells count every
standard-cell instance, and the area is the LEF area of the standard cells
and the macros. The reports of a unit are in
``build/synth/<unit>/reports/asap7/<unit>/base``. The ten worst paths are in
``pre_place_timing.rpt``, and every failing endpoint with its slack and the
startpoint of its worst path is in ``pre_place_failing.txt`` next to it.
``pre_place_margin.txt`` lists every endpoint with less than 0.3 ns of slack
in the same form, worst first, because placement adds wire delay and buffers
that such a path may not absorb.

Every unit meets 384 MHz at WC before placement. The run times are those of
a shared machine and are longer than a unit alone would take. That of
fth_top leaves out the fth_pe run that it joins.

==========  =========  ============  ======  ========  =======  ========  ==========  =========================================
unit        cells      area (um2)    macros  WC slack  failing  ends      run time    make target
                                                       ends     under
                                                                0.3 ns
==========  =========  ============  ======  ========  =======  ========  ==========  =========================================
fth_frz     94,997     26,453        4       0.897 ns  0        not       7 min 36 s  ``make synth DESIGN=fth_frz``
                       (12,905 in                               recorded
                       cells)
fth_llr     82,691     55,280        19      0.277 ns  0        63        not         ``make synth DESIGN=fth_llr``
                       (10,286 in                                         recorded
                       cells)
fth_csr     25,131     3,463         0       0.878 ns  0        0         not         ``make synth DESIGN=fth_csr``
                                                                          recorded
fth_dma     40,685     5,679         0       0.742 ns  0        not       1 min 48 s  ``make synth DESIGN=fth_dma``
                                                                recorded
fth_srch    132,858    17,124        0       0.749 ns  0        not       15 min 9 s  ``make synth DESIGN=fth_srch``
                                                                recorded
fth_path    29,047     3,496         0       0.729 ns  0        not       1 min 6 s   ``make synth DESIGN=fth_path``
                                                                recorded
fth_crc     79,527     9,221         0       0.750 ns  0        not       4 min 22 s  ``make synth DESIGN=fth_crc``
                                                                recorded
fth_enc     60,170     7,869         0       1.140 ns  0        0         2 min 30 s  ``make synth DESIGN=fth_enc``
fth_rm      100,790    12,670        1       0.749 ns  0        0         3 min 19 s  ``make synth DESIGN=fth_rm``
                       (11,113 in
                       cells)
fth_ras     5,620      709           0       1.202 ns  0        0         27 s        ``make synth DESIGN=fth_ras``
fth_pe      758,189    128,398       24      0.095 ns  0        487       28 min      ``make synth DESIGN=fth_pe``
                       (91,052 in                                         19 s
                       cells)
fth_pbch    12,875     2,658         12      1.014 ns  0        0         1 min 28 s  ``make synth DESIGN=fth_pbch``
                       (1,841 in
                       cells)
fth_top     3,565,489  641,529       120     0.095 ns  0        1,988     29 min 7 s  ``make synth DESIGN="fth_pe fth_top"``
                       (432,045 in
                       cells)
fth_top_e1  1,196,390  245,215       48      0.414 ns  0        0         about       ``make synth DESIGN=fth_top_e1
                       (147,770 in                                        55 min      SYNTH_TIMING=0``, then its timing
                       cells)                                                         step
==========  =========  ============  ======  ========  =======  ========  ==========  =========================================

==========  ====================================================================
unit        worst path (cells of logic)
==========  ====================================================================
fth_frz     ``i_prog_cancel_valid[0]`` to ``o_prog_data[100]`` (10)
fth_llr     ``u_load.head_r`` to ``u_load.o_rd_addr`` (43)
fth_csr     ``i_paddr[2]`` to ``o_log_ready[2]`` (9)
fth_dma     ``i_esr[9]`` to ``o_sstat_ready`` (12)
fth_srch    ``i_scand[12]`` to ``u_accept.hyp_count_r[8]`` (23)
fth_path    ``i_node_frame`` to ``o_node_ready`` (12)
fth_crc     ``i_node_frame`` to ``o_node_ready`` (13)
fth_enc     ``i_ejob[77]`` to ``slot_busy_r[1]`` (20)
fth_rm      ``i_now[9]`` to ``u_drain.offer_r[31]`` (22)
fth_ras     ``i_wdog_scale[1]`` to ``limit_r[172]`` (17)
fth_pe      ``u_path/anc_r[4]`` to ``g_frame[0].u_frame.u_ptr/count_r[181]``
            (38)
fth_pbch    a store macro read of ``u_store.g_slot[2]`` to
            ``o_ecc_uncorr_inc[1]`` (16)
fth_top     the engine's own, ``u_path/anc_r[4]`` of ``g_engine[0].u_pe`` to
            ``count_r[181]`` of its frame 0 ``u_ptr`` (38)
fth_top_e1  the engine's own, from the chunk select of fth_pe_core to an LLR
            flop
==========  ====================================================================

The rows were measured on these RTL versions:

- fth_frz, fth_dma, fth_srch, fth_path and fth_crc on one snapshot, by two
  runs of ``make synth`` side by side with three cores each. Since then
  fth_frz_walk resets its stack depth, fth_dma resets WLAST, fth_srch_rec has
  a result register per engine, fth_path gives the older frame its split
  steps first and NUM_ENGINES has become a parameter of fth_top. fth_crc is
  unchanged.
- fth_enc, fth_rm and fth_ras on the current RTL. The worst path of fth_rm
  now ends at the drain's offer register, whose settle compare it adds.
- fth_llr on the current RTL, with the latest-first load order (see
  "fth_llr", "Synthesis"). Its load ports alone (``make synth
  DESIGN=fth_llr_load``, 60,791 cells) fail setup by 0.021 ns on 120
  endpoints, all from ``i_wr_next``, because of the port budget of a run of
  their own. The whole unit meets on the same paths.
- fth_csr with PRDATA and PSLVERR on flops, at the four log ports of its
  default rather than the three that fth_top gives it. Its worst path is an
  ERRLOG_POP write, which frees a log slot in the same cycle and so reaches
  the grant of the error ports.
- fth_pe on the RTL before the split of fth_pe_leaf into path and frame
  modules (see "Leaves"), which is the only change to its logic since. Of
  its 487 endpoints under 0.3 ns, 415 are the slot reference counts
  ``count_r`` of fth_pe_ptr, 36 stage LLR chunk flops of fth_pe_llr_mem and
  36 the write data of the bit-memory macros, and 451 of them start at
  ``u_path/anc_r``, the ancestor register of fth_path. The engine before
  the watchdog mend of fth_pe_restart gave 762,611 cells, 0.158 ns and 494
  endpoints under 0.3 ns on the same path group.
- fth_pbch on the current RTL. It is a unit of PBCH combining that fth_top
  does not instantiate, synthesized alone and not laid out yet.
- fth_top with four engines on the same RTL as fth_pe, joined with the
  fth_pe netlist of the row above (``make synth DESIGN="fth_pe fth_top"``,
  57 min 26 s for both on a lightly loaded machine, 13.2 GB at its peak).
  The row counts the joined netlist, four engines included. Of its 1,988
  endpoints under 0.3 ns, 1,948 lie inside the engines, the 487 of the
  fth_pe row in each of the four, and 40 are the read address and valid
  flops of the fth_llr load ports, at +0.296 ns from
  ``u_llr.u_load.head_r``.
- fth_top_e1 on the RTL with timing register H and the registered APB read,
  before the entry reset of the engine's queues. The shell synthesis took
  51 min 36 s beside the engine run, and the timing step, run on its own
  with the target's script, about 3 minutes. The netlist for the gate-level
  tests, of the RTL before the split of fth_pe_leaf, was made without the
  timing step (``make synth DESIGN=fth_top_e1 SYNTH_TIMING=0``, 21 min 36 s
  beside the fth_top run), so it gives no figures.


The flow lists only the worst path of each endpoint, so an engine endpoint
could hide a failing path from another unit. On an RTL snapshot before the
engine timing registers, we also timed the fth_top netlist with each engine
replaced by a WC timing model of its netlist (OpenSTA
``write_timing_model``), by hand and outside ``make synth``. No path between
units failed, and these were the worst. The first has since been cut by
register A.

=========  ================================================================
WC slack   path between units
=========  ================================================================
+0.082 ns  ``o_err_uncorr[0]`` of an engine to ``o_cnt_inc`` of fth_top_cnt
+0.293 ns  ``o_disp_ready`` of an engine through the dispatch of fth_srch to
           ``i_disp_valid`` of another engine
+0.303 ns  ``o_valid`` of the fth_llr load port to ``i_load_valid`` of its
           engine
+0.482 ns  ``o_frame_busy`` of an engine to ``pick_hyp_r`` of the fth_srch
           dispatch
=========  ================================================================

Engine timing registers
~~~~~~~~~~~~~~~~~~~~~~~

These registers of the engine exist to meet 384 MHz. Each cuts a path that
does not meet the period without it. None is replaced by a clock change or an
exception. The letters are used elsewhere in these notes.

=====  ====================================  ====================================  ==============
reg.   path cut                              register                              decode latency
=====  ====================================  ====================================  ==============
A      beat read of the stage 0 to 6 flops,  parity error registered in            none
       parity check, fth_pe_seq fail,        ``fth_pe_llr_mem``, the frame fails
       fth_path metrics                      one cycle after the read
B      last merge of                         decisions take the registered         none
       ``fth_pe_leaf_path`` to               statistics (``acc_r``)
       ``fth_pe_decide``, bit memory,
       partial sums
C      ``o_pe_chunk`` of ``fth_pe_core``,    PE outputs registered in each         one cycle per
       partial-sum read, PE, eight-key sort  ``fth_pe_leaf_path`` ahead of the     leaf with
                                             sort                                  splits
D      ``s1_frame_r`` of                     fth_path takes the registered         one cycle per
       ``fth_pe_leaf_path``, last merge,     statistics as well                    leaf with
       fth_path metrics and rate-0 queue                                           splits
E      ``head_r`` of ``fth_pe_prog``, beat   early stop registered in              none
       grant, early stop of fth_pe_seq,      ``fth_pe_seq``
       fth_path frame reset
F      stage 7 macro read, SECDED decoder,   SECDED flags registered in            none
       uncorrectable error, fth_pe_seq       ``fth_pe_core``, the frame fails in
       fail, fth_path metrics                the PE cycle of the beat
G      fail of fth_pe_seq (flush, load or    path unit request picked before the   none
       program error, CRC entry error,       fail checks
       early stop), request pick of
       fth_pe, fth_path metric adders
H      ``head_r`` of ``fth_pe_prog``, queue  two head entries of the queue held    none
       read, decode of the head and next     in registers, allocation formed for
       instructions, beat grant, slot        every stage ahead of the stage
       allocation of ``fth_pe_ptr``,         select
       ``count_r``
=====  ====================================  ====================================  ==============

- D: ``s1_frame_r`` selects the running list of its frame. When a single
  register did this for all eight paths, the mapped netlist drove it through
  a chain of 25 buffers (1.3 ns) before the path request reached fth_path.
  The statistics are registered, and the decisions read the same register,
  so B needs no port of its own. Each ``fth_pe_leaf_path`` now selects from
  its own copy of ``s1_frame_r``, which reaches the merge through five
  buffers (0.25 ns) in the synthesis of that module. The merge there still
  takes 1.88 ns from ``s1_frame_r`` to ``acc_r`` at WC (timed by hand with
  OpenSTA on that netlist), so D is kept. The flat synthesis of
  ``fth_pe_leaf`` merges the nine copies (eight paths and
  ``fth_pe_leaf_frame``) back into one register, which again drives a chain
  of 23 buffers (1.09 ns) and starts the worst path of that run, to
  ``o_busy[1]`` (+0.459 ns, 29 cells). The layout takes the path and frame
  modules one at a time, so there each copy drives only its own path.
- G: the fail of a frame drops it from the pick of the frame that sends the
  next path unit request, and that pick steers the metrics and penalties
  into the metric adders. The request is picked from the frames' requests
  before their fail checks, and the fail only drops it. A frame that fails
  in its pick cycle makes the other frame wait one cycle.
- H: the sequencer would otherwise decode the head and next instructions
  behind the eight-way read multiplexer of the queue, whose select ``head_r``
  fans out to every entry bit, and the child stage of the head would select
  the row of the pointer table and counts. fth_pe_prog keeps the two head
  entries in registers (``front_r``), loaded from the four entries that can
  reach the head after the cycle's writes, so the pop count, which comes from
  the beat grant, drives only a last four-way select. fth_pe_ptr forms the
  allocation and its counts for each of the nine stages from the registered
  table, counts and live mask, and the instruction's stage only picks the
  row to write. An assertion checks that ``front_r`` always equals the queue
  entries at ``head_r``. H about doubles fth_pe_ptr, which adds about 28,600
  cells to an engine.
- C and D each add one cycle to the wait of a leaf with splits for its path
  grant, which takes four cycles on every such leaf (see "Latency budget").
  The others cost no decode cycle, because a failing frame ends anyway, the
  decisions already wait for fth_path, and the head registers hold in every
  cycle what the queue read would give.

The two modules of H, each synthesized alone at list size 8 (``make synth
DESIGN="fth_pe_ptr fth_pe_prog"``), give these slacks at WC before placement.
A module alone has the port budget of a whole unit, so these figures show
the margin of each part and not the slack of the whole path through the
sequencer and the beat arbiter. The figures by start and end were taken by
hand with OpenSTA on the same netlists.

==========================================  ============
path at WC before placement                 slack
==========================================  ============
fth_pe_ptr, worst (``i_remap_anc`` to a     0.368 ns
reference count)
``i_alloc_stage`` to ``count_r``            1.521 ns
``i_alloc`` to ``count_r``                  1.612 ns
``count_r`` to ``count_r``                  0.927 ns
fth_pe_prog, flops to ``o_instr`` or        1.743 ns
``o_instr_valid``
``i_instr_pop`` to flops                    1.624 ns
``i_crc_ready`` to ``o_crc_valid``          0.912 ns
==========================================  ============

The proof-size engine (``fth_pe_proof``) has not been synthesized with H.

Engine cells by module
~~~~~~~~~~~~~~~~~~~~~~

The hierarchical run reports the cells of each kept module. The modules below
hold most of the engine, each counted for both frames where it has one per
frame. The areas are those of the standard cells, without the macros. The
figures are from the engine run of the snapshot joined into the fth_top row
above, which has no timing register F, G or H, so fth_pe_ptr is now about
twice as large. The fth_pe_leaf row is of the single module before its split
into path and frame modules, and the engine has not been synthesized with the
split. Synthesized alone and flat, the leaf gives 58,141 cells after the
split and 56,809 before it.

================  =======  ==========  ========
module            cells    area (um2)  share of
                                       cells
================  =======  ==========  ========
fth_pe_llr_mem    179,901  24,912      25.4 %
fth_pe_psum       177,862  20,334      25.1 %
fth_pe_leaf       57,288   7,079       8.1 %
fth_pe_core       56,039   5,713       7.9 %
fth_crc           44,795   5,291       6.3 %
fth_crc_buf       36,482   4,261       5.2 %
fth_pe_ptr        29,737   3,271       4.2 %
fth_path          29,221   3,511       4.1 %
fth_pe_decide     16,939   1,729       2.4 %
other modules     79,867   9,935       11.3 %
================  =======  ==========  ========

The stage 0 to 6 LLR flops with their read multiplexers and the partial sums
of both frames make up half of the engine. The flop arrays keep the F and G
reads at 1,024 bits per cycle, so their size follows from the memory layout
above and not from the mapping.

Layout
------

We place and route each unit on its own with the stock OpenROAD flow for
ASAP7, from the ``syn/config.mk`` and ``syn/constraint.sdc`` of synthesis.
``make pnr`` takes every run of ``LAYOUT_RUNS`` in the config, and ``make
pnr DESIGN=<runs>`` the named ones. Each run goes from synthesis to the
flow's final report in ``build/pnr/<run>``. It then loads the routed design
again with both corners (``syn/layout_report.tcl``) and is checked by
``syn/check_layout.py``. Its lines go to ``build/pnr/<run>.pnr.log``, which
the target prints when the run ends. The target is kept out of CI. It fails
if any run fails its flow, its corner report or its check, or stops at its
time limit (``<run>_LAYOUT_LIMIT``, 240 minutes unless set). Plain ``make
pnr`` also fails, by name, on every part of ``LAYOUT_UNCOVERED`` in the
config, the logic that no run of the list stands for (see "Runs"). It names
them when it starts and again after its runs end.

Runs go side by side. Each run has an expected peak memory
(``<run>_LAYOUT_GB``, 6 GB unless set, nearly all of it in detailed
routing), and a run starts only while the expected peaks of the running
runs and its own fit the budget, and its own fits the memory free at that
moment. The budget is ``LAYOUT_MEMORY`` (GB), or the memory available when
the target starts less 2 GB. ``LAYOUT_CORES`` sets the threads of a run (4
unless set) and ``LAYOUT_JOBS`` the most runs at once (the cores over the
threads of a run unless set). The largest runs start first. A run larger
than the budget starts when nothing else runs. An interrupted target stops
its runs. ``LAYOUT_RESUME=1`` keeps the steps that a stopped run finished,
as long as its settings and sources are those it was started with, and
always makes the parasitics and the final report again.

=================  =========================================================
setting            value
=================  =========================================================
core               square, sized for 40 % utilization
                   (``<run>_UTILIZATION``), 2 um margin
placement density  the flow's lower bound plus 0.20
routing layers     M2 to M7, the platform default
corners            WC (SS Liberty) and BC (FF Liberty), read by every step
                   and by every timing repair
hold repair        to 20 ps past zero (``HOLD_SLACK_MARGIN``), because the
                   repair after global routing sees estimated wires only
extraction         OpenRCX with the platform rules, the one SPEF annotated
                   to both corners
=================  =========================================================

Three runs have a core of their own size:

- ``fth_llr_bank`` at 30 %, because its macro is 84 um tall and a core at
  40 % is about 86 um on a side, where the flow's macro placer stops with
  MPL-0006.
- ``fth_pe_ports`` at 14 %, because it has 1,099 pins on about 1,000 cells,
  and at 40 % and 18 % the flow's pin placer finds too few places on the
  core edge and stops.
- ``fth_pe_psum_s7`` at 25 %, because its 3,544 pins would give about 10 per
  um of core edge at 40 %, about the density of ``fth_pe_ports`` at 14 %.

The flow's floorplan step, run by hand outside ``make pnr`` on the netlists
of the runs with macros, places the macros of ``fth_llr_bank``,
``fth_llr_stage``, ``fth_pe_bits``, ``fth_pe_frame_proof`` and
``fth_frz_store``.

Corners
~~~~~~~

The flow reads the Liberty files of both corners in every step, so the
repairs after placement, clock tree synthesis and global routing fix setup
and hold over WC and BC together. Its final report (``6_finish.rpt``) gives
the worst slack and worst paths over both corners together, not per corner.
``syn/layout_report.tcl`` therefore loads ``6_final.odb``, annotates the
flow's ``6_final.spef`` to each corner, propagates the clock, and prints the
worst setup and hold slack of each corner together with the cells, the area
and the unrouted nets. The five worst paths of each check and corner are
written next to the flow's reports (``layout_setup_WC.rpt``,
``layout_hold_BC.rpt`` and so on). ASAP7 has one RC rule set, so the two
corners differ in their cells and not in their wires.

A run passes ``syn/check_layout.py`` when:

- every figure of the corner report is present and every line parses;
- every signal net with two or more pins has a wire;
- every driver of such a net has parasitics from the extracted SPEF
  (``read_spef`` does not warn on a file cut short);
- ``check_setup`` finds no unclocked register, unconstrained endpoint or
  other constraint fault;
- the routed design's constraints (``6_final.sdc``) have exactly one clock,
  i_clk at 2604 ps, and every other port of the routed netlist has its own
  minimum and maximum delay at the budget below;
- the router's last DRC count (``detailedroute__route__drc_errors`` in
  ``5_2_route.json``) is 0 and ``5_route_drc.rpt`` lists no violation;
- no worst setup or hold slack at WC or BC is negative, including a slack
  that prints as -0.000;
- every step of the flow logged its run time, none logged a failed or
  killed command, and no step log is left unfinished.

The checker also reads a run folder on its own, for example
``python3 syn/check_layout.py build/pnr/fth_path fth_path``.

Reset and exceptions
~~~~~~~~~~~~~~~~~~~~

The SDC has no timing exception. ``i_rst_n`` has the input delays of every
data input, and the layout times it through the buffer tree that placement
builds, at both corners. Only the pre-placement report of ``syn/synth.sh``
sets it false. A path that fails after placement is fixed in the RTL, and
the clock is never relaxed for it.

Runs
~~~~

fth_top holds 3.3 million cells, far more than one run can hold in memory
and time, so the block is laid out unit by unit. A unit of up to about
40,000 cells is a run of its own. A larger unit is laid out by its
submodules, each a run with the SDC of a whole unit, and at a reduced size
where the unit or a submodule is still too large. The reduced sizes are the
proof size of ``fth_pkg`` (list size 4, N = 16) and, for the load ports of
fth_llr, a smaller window (``WINDOW``). fth_dma, at 40,685 cells, is taken
whole. The engine's worst paths are taken at list size 8 in runs of their
own modules: the metric update and split loop in ``fth_path``, the sort, merge and
running statistics of one path in ``fth_pe_leaf_path`` and the busy flags and
rate-0 queues of the leaf in ``fth_pe_leaf_frame``, the stage 7 and 8 macros
with their SECDED decoders in ``fth_pe_wide_mem``, stages 7 and 8 of the
partial sums of a frame in ``fth_pe_psum_stage``, and the program queue,
pointer table, sequencer and bit memory of a frame with the smaller modules
of the engine, each in a run of its own.

=====================  ===========================  ==============================
run                    stands for                   leaves out
=====================  ===========================  ==============================
fth_ras                fth_ras                      nothing
fth_top_cnt            fth_top_cnt                  nothing
fth_csr                fth_csr                      nothing
fth_dma                fth_dma                      nothing
fth_pbch               fth_pbch                     nothing
fth_llr_e1             fth_llr for one engine, its  the other three load ports
                       19 macros and one load port  and their chain of read
                                                    choices
fth_llr_ingest         ingest of fth_llr            the rest of fth_llr
fth_llr_stage          staging accumulator of       the rest of fth_llr
                       fth_llr, 3 register files
fth_llr_bank           one LLR sub-bank, its macro  the other 15 sub-banks
                       and SECDED                   (copies), the rest of fth_llr
fth_path               fth_path, list size 8        nothing of fth_path
fth_pe_leaf_path       one path of fth_pe_leaf:     the other seven paths
                       input register, sort, sums,  (copies), fth_pe_leaf_frame,
                       merge and running            the rest of the engine
                       statistics, list size 8
fth_pe_leaf_frame      busy flags, statistics       the eight paths of
                       handshake and rate-0 queues  fth_pe_leaf, the rest of the
                       of fth_pe_leaf, list size 8  engine
fth_pe_wide_mem        stage 7 and 8 banks and      the rest of the engine
                       SECDED, list size 8
fth_pe_psum_s8 to      one stage of the             the other stages and the beat
fth_pe_psum_s0         partial sums of one frame,   output select of fth_pe_psum,
                       list size 8                  the other frame, the rest of
                                                    the engine
fth_pe_prog,           these modules of one         the other frame (a copy), the
fth_pe_ptr,            frame, list size 8           stage 0 to 6 LLR flops and
fth_pe_seq,                                         partial sums of the frame, the
fth_pe_bits                                         rest of the engine
fth_pe_decide,         these modules of the         the rest of the engine
fth_pe_array,          engine, list size 8
fth_pe_ports,
fth_pe_restart
fth_pe_frame_proof     one frame at list size 4,    list size 8, codes past
                       N = 16                       N = 16, the other frame, the
                                                    rest of the engine
fth_pe_core_proof      fth_pe_core at list size 4,  list size 8, codes past
                       N = 16                       N = 16, the stage 7 and 8
                                                    macros, the rest of the engine
fth_crc_proof          fth_crc at list size 4       list size 8, CRC24
fth_crc_buf            the CRC entry buffer of one  the other frame's buffer and
                       frame, list size 8           the rest of fth_crc at list
                                                    size 8
fth_frz_mask,          the four submodules of       the requests, arbitration,
fth_frz_crc,           fth_frz                      slot key table and reference
fth_frz_walk,                                       counts of fth_frz itself
fth_frz_store
fth_srch_accept,       the submodules of fth_srch,  the second batch slot (a copy
fth_srch_slot,         one batch slot               of the first) and the logic of
fth_srch_rank,                                      fth_srch itself
fth_srch_disp,
fth_srch_rec,
fth_srch_sum
fth_enc_crc,           the submodules of fth_enc    the two RAMs and the logic of
fth_enc_ins,                                        fth_enc itself
fth_enc_xform
fth_rm_prep,           the submodules of fth_rm,    the header queue and the logic
fth_rm_cw_store,       the output job queue as      of fth_rm itself
fth_rm_walk,           ``fth_rm_queue``
fth_rm_select,
fth_rm_pack,
fth_rm_fbuf,
fth_rm_drain,
fth_rm_queue
=====================  ===========================  ==============================

These parts of the design are in no layout run at their shipped size and
are timed only before placement. Each is a name of ``LAYOUT_UNCOVERED``,
given here in parentheses, and plain ``make pnr`` fails on it:

- The own logic of fth_llr (the input register ``fth_llr_skid``, the write
  select and address multiplexers of the sub-banks and the ECC counters) at
  four engines (``fth_llr_own``). ``fth_llr_e1`` (36,562 cells) holds it for one engine.
- The own logic of fth_frz, fth_srch, fth_enc, fth_rm and fth_top
  (``fth_frz_own``, ``fth_srch_own``, ``fth_enc_own``, ``fth_rm_own``,
  ``fth_top_own``). fth_frz for one engine is 76,128 cells (55,260 at the
  proof size), fth_srch at the search proof size 48,489 (43,844 for one
  engine), fth_enc 60,170 at any size, as no size of fth_pkg reaches it.
- The load ports of fth_llr at the shipped window of eight words
  (``fth_llr_load``, 59,157 cells, ``fth_llr_load_w8``). The configuration
  ``fth_llr_load_window4`` (41,882 cells) keeps the four ports and their
  chain of read choices, but each choice looks at four words instead of
  eight, and its worst path has 34 cells of logic where the full window has
  41, so it is not a run of the list. The parameters of the load ports are the port count, the window and
  the words entered per cycle, and fewer ports would shorten that chain.
- The beat output select of the partial sums (``fth_pe_psum``, 87,144
  cells a frame, ``fth_pe_psum_select``). Every stage is a run of its own (``fth_pe_psum_s0`` to
  ``fth_pe_psum_s8``, stage 8 with 40,740 cells and stage 7 with 25,936). The worst path of the whole module, a select of 0.57 ns from
  ``i_beat_chunk`` to ``o_beta`` (16 cells), passes one stage and then the
  output select, and its part in stage 8 is 12 cells deep. Should stage 8
  not fit a run, its sums can be split into the two halves of 128 bits by a
  second parameter, each half with its own copy of the 24 pointer flops,
  because a beat reads and writes a chunk of one half only.
- At list size 8, the stage 0 to 6 LLR flops (``fth_pe_llr_mem``, about
  90,000 cells a frame) and the own logic of ``fth_pe_core`` and of
  ``fth_crc`` (56,039 and 44,795 cells in "Engine cells by module",
  ``fth_pe_llr_mem_l8``, ``fth_pe_core_l8`` and ``fth_crc_l8``). They
  are laid out at the proof size only, by ``fth_pe_frame_proof``,
  ``fth_pe_core_proof`` and ``fth_crc_proof``, which stand for
  ``fth_pe_proof`` (95,053 cells).
- The own logic of fth_pe (the frame selects, the path request pick and the
  result multiplexers), at any size (``fth_pe_own``).

fth_pe_leaf is past 40,000 cells too (58,141 flat) and is laid out by its
submodules. Each of its eight ``fth_pe_leaf_path`` instances keeps its own
copy of the beat fields (frame, stage, chunk, first and valid), so the run of
one path stands for all eight, and ``fth_pe_leaf_frame`` is the other run.
fth_pe_leaf itself holds only the instances and their wiring.

Every reduced run and every synthesis-only configuration is synthesized on
its own before placement, with the port budget below, by ``make synth
DESIGN=<run>``. The first four rows are from ``make synth
DESIGN="fth_pe_wide_mem fth_pe_leaf fth_pe_proof fth_crc_buf"`` on the engine
RTL before timing register H. The rows of ``fth_pe_ptr`` and
``fth_pe_prog`` are from ``make synth DESIGN="fth_pe_ptr fth_pe_prog"`` with
H, before the entry reset of the engine's queues. The row of
``fth_pe_psum`` is from before its split into stage modules, and that of
``fth_pe_restart`` from before it held back a result of a named frame. The
others are from runs on the RTL as it stands, in which each run was named
in turn.
There is no row for the submodules of fth_srch and fth_rm, nor for
``fth_enc_crc`` and ``fth_enc_ins``.

====================  ======  ======  ===========  =========  ===================================
run                   cells   macros  area (um2)   WC slack   worst path (cells of logic)
====================  ======  ======  ===========  =========  ===================================
fth_pe_wide_mem       17,449  16      27,083       +1.038 ns  a stage 7 macro read to
                                      (2,185 in               ``o_err_uncorr`` (14)
                                      cells)
fth_pe_leaf           56,809  0       7,080        +0.353 ns  ``s1_frame_r`` to ``o_busy[0]``
                                                              (31)
fth_pe_proof          95,053  4       18,010       +0.625 ns  ``i_flush_slot`` to a path metric
                                      (11,786 in              of ``u_path`` (29)
                                      cells)
fth_crc_buf           18,449  0       2,159        +1.216 ns  ``i_push_valid[0]`` to ``entry_r``
                                                              (14)
fth_llr_ingest        5,163   0       716          +0.322 ns  ``i_beat`` to ``o_wr`` (24)
fth_llr_stage         2,836   3       790          +1.110 ns  a register-file read to
                                      (483 in                 ``o_err_uncorr`` (15)
                                      cells)
fth_llr_load_window4  41,882  0       4,857        +0.187 ns  ``i_wr_next`` to ``o_rd_addr`` (34)
fth_llr_load          59,157  0       7,037        -0.079 ns  ``i_wr_next`` to ``o_rd_addr``
                                                              (41), 144 failing ends
fth_llr_bank          1,130   1       2,950        +1.174 ns  a macro read to ``o_err_uncorr``
                                      (157 in                 (12)
                                      cells)
fth_pe_psum           87,144  0       10,066       +0.731 ns  ``i_beat_chunk`` to ``o_beta`` (16)
fth_pe_psum_s8        40,740  0       4,380        +0.844 ns  ``i_beat_chunk`` to ``o_g_beta``
                                                              (12)
fth_pe_psum_s7        25,936  0       2,983        +0.849 ns  ``i_beat_chunk`` to ``o_g_beta``
                                                              (11)
fth_pe_prog           8,598   0       not read     +0.912 ns  ``i_crc_ready`` to
                                                              ``o_crc_valid``
fth_pe_ptr            28,974  0       not read     +0.368 ns  ``i_remap_anc`` to a reference
                                                              count
fth_pe_seq            2,677   0       362          +0.977 ns  ``i_instr`` to ``o_beat`` (9)
fth_pe_bits           7,837   4       7,194        +1.092 ns  a bit-memory macro read to
                                      (969 in                 ``bits_r`` (25)
                                      cells)
fth_pe_decide         15,394  0       1,552        +0.348 ns  ``i_anc`` to ``o_bits`` (22)
fth_pe_array          14,620  0       1,543        +0.637 ns  ``i_a`` to ``o_out`` (15)
fth_pe_ports          938     0       92           +1.060 ns  ``i_frame_res_valid[1]`` to
                                                              ``o_res`` (6)
fth_pe_restart        1,554   0       226          +1.159 ns  ``i_restart_valid`` to
                                                              ``o_dp_disp_valid`` (4)
fth_pe_frame_proof    16,869  2       5,336        +0.976 ns  ``i_done`` to ``o_leaf_end`` (8)
                                      (2,223 in
                                      cells)
fth_pe_core_proof     38,056  0       4,563        +0.379 ns  ``i_beta`` to ``o_wr_data`` (23)
fth_crc_proof         19,628  0       2,322        +0.761 ns  ``i_node_frame`` to
                                                              ``o_node_ready`` (13)
fth_frz_mask          17,857  0       2,573        +1.561 ns  ``remain_all_r`` to ``o_short`` (6)
fth_frz_crc           18,009  0       2,684        +1.350 ns  ``scan_group_r`` to
                                                              ``u_pattern.mem_r`` (24)
fth_frz_walk          11,186  0       1,330        +1.120 ns  ``i_mask`` to ``depth_r`` (16)
fth_frz_store         25,915  4       17,033       +0.807 ns  ``i_prog_cancel_frame[0]`` to
                                      (3,485 in               ``o_prog_data`` (12)
                                      cells)
fth_enc_xform         21,139  0       2,665        +1.104 ns  ``check_bank_r`` to ``o_done_err``
                                                              (14)
====================  ======  ======  ===========  =========  ===================================

Neither partial-sum stage run has an end under 0.3 ns.
``fth_llr_load_window4`` has 151 ends under 0.3 ns, all from ``i_wr_next``,
and placement may take that margin.

Port budget
~~~~~~~~~~~

Every run meets setup with 0.25 of the period (651 ps) before each input
and after each output, so each part of a path that crosses a run's ports may
take up to 0.75 of the period. A path split between two runs is covered by
them when one of its two parts takes no more than 0.25 of the period, which
holds when a run registers the port directly. A split path with logic on both
sides of the boundary is covered by neither run and is timed only before
placement, in the fth_pe, fth_llr and fth_top runs of ``make synth``. For
the engine these paths are:

- the stage 7 and 8 reads, from a macro through the data multiplexers of
  ``fth_pe_wide_mem`` into the PE array of ``fth_pe_core``;
- the leaf statistics from the registers of ``fth_pe_leaf`` through the
  frame select of ``fth_pe`` into ``i_node_*`` of ``fth_path``;
- the beat grant of ``fth_pe_core`` into the write enable (``i_alloc``) of
  the slot reference counts of ``fth_pe_ptr``, which ``fth_pe_frame_proof``
  holds whole at the proof size only;
- the partial-sum reads of ``fth_pe_psum`` into the PE array of
  ``fth_pe_core`` (register C). A GC read also starts in the stage below, at
  the slot select of its left sums.

The uncorrectable error of a stage 7 or 8 read is registered in
``fth_pe_core`` as it leaves ``fth_pe_wide_mem`` (register F), so the path
through the fail of ``fth_pe_seq`` to the metric update of ``fth_path``
starts at that register, and the wide-memory run covers the decoder part.

Between two stages of the partial sums, the right sums leave their
register directly, so the run of the receiving stage covers them. The left
sums pass the slot select of the sending stage first, and the receiving
stage feeds them through the GC or Comb into its own sums, so this path has
logic on both sides. From stage 7 to stage 8 both parts are under 0.25 of
the period before placement, so each of the two runs covers the path. We
timed the parts with OpenSTA on the netlists of the two stage runs, outside
``make synth``:

==============================================  =========================
part                                            arrival at WC
==============================================  =========================
``fth_pe_psum_s7``, a pointer to ``o_left``     0.470 ns
``fth_pe_psum_s8``, ``i_child_left`` to a left  0.343 ns after the input
sum                                             delay (0.994 ns in all)
``fth_pe_psum_s7``, ``i_child_left`` to a left  0.357 ns after the input
sum                                             delay (1.008 ns in all)
==============================================  =========================

The select of stage 6 is in no run and has not been timed on its own, so the
path from stage 6 into stage 7 is covered by the stage 7 run only if that
select stays within 0.25 of the period.

Three paths cross the boundaries of the fth_llr runs, and one run covers
each of them:

- the next staging write (``i_wr_next`` of ``fth_llr_load``), from a
  register of ``fth_llr_stage`` through one gate and the sub-bank decode of
  fth_llr into the read choice of the load ports. The stage part is a
  register and a few gates, which we take to be well under 0.25 of the
  period, so the load run covers the path. With the full window of eight
  words that run fails by 0.079 ns on 144 endpoints, all starting at
  ``i_wr_next``, and with the window of four it meets with 0.187 ns. The
  synthesis of the whole unit meets on the same paths, because there the
  stage part takes far less than the budget;
- the read of a sub-bank, from its macro through the SECDED decoder of
  ``fth_llr_bank`` and the sub-bank select of ``fth_llr_load`` into the
  load window. The bank part takes up to 0.78 ns (the uncorrectable flag)
  and the load part at most 0.25 ns, so the bank run covers the path;
- the staging write from ``fth_llr_ingest`` (``o_wr``, 24 cells of logic
  behind the input register) to the register-file read enable and address
  of ``fth_llr_stage``. The stage part takes at most 0.21 ns, so the ingest
  run covers the path.

We timed the parts of the last two by hand on the netlists of these runs,
outside ``make synth``, as the worst path from or to the named ports at WC.
The load part is from the full window of eight words.

Hold across a boundary is checked on the driving side. Every run assumes
that its inputs change no earlier than 0.05 of the period (130 ps) after the
clock edge, and its minimum output delay of -0.05 of the period makes it
show that its outputs change no earlier than that, so the two runs of a
boundary together cover its hold. A flop that drives a port directly changes
its output about 35 to 50 ps after its clock at BC, so the layout adds hold
buffers on such ports. Skew between the clock pins of two units belongs to
the clock tree of the whole block, which no run builds.

Results
~~~~~~~

Each row of the first table is from ``make pnr DESIGN=<run>`` with the
constraints and config of this release, on RTL whose logic is that of its
modules as they stand, and every row passes ``syn/check_layout.py``. Tests
ran beside the runs, with a load average of 7 to 15 on eight cores. The run
time is the sum of the flow's steps. The area is the LEF area of the cells
and macros, and the utilization is that area over the core.

==============  ======  =========  ======  ======  =========  =========  =========  =========  ===  =========
run             cells   area       util.   macros  WC setup   WC hold    BC setup   BC hold    DRC  run time
                        (um2)
==============  ======  =========  ======  ======  =========  =========  =========  =========  ===  =========
fth_pe_ports    1,700   147.0      22.6 %  0       +0.666 ns  +0.065 ns  +0.986 ns  +0.015 ns  0    5 min
fth_llr_bank    1,483   2,974.2    30.4 %  1       +0.887 ns  +0.077 ns  +1.296 ns  +0.009 ns  0    7 min
fth_pe_seq      4,083   471.6      52.9 %  0       +0.684 ns  +0.032 ns  +0.995 ns  +0.013 ns  0    6 min
fth_llr_stage   3,884   880.9      45.1 %  3       +0.846 ns  +0.036 ns  +1.285 ns  +0.010 ns  0    7 min
fth_llr_ingest  5,670   769.4      43.3 %  0       +0.066 ns  +0.031 ns  +0.689 ns  +0.009 ns  0    12 min
fth_enc_crc     5,601   713.2      41.0 %  0       +1.375 ns  +0.043 ns  +1.640 ns  +0.024 ns  0    11 min
fth_pe_restart  2,232   285.4      51.0 %  0       +1.034 ns  +0.040 ns  +1.154 ns  +0.013 ns  0    5 min
fth_ras         5,595   716.9      40.8 %  0       +1.089 ns  +0.041 ns  +1.551 ns  +0.012 ns  0    6 min
fth_rm_drain    3,134   372.0      46.0 %  0       +0.547 ns  +0.048 ns  +1.097 ns  +0.017 ns  0    4 min
fth_rm_queue    3,090   427.8      42.6 %  0       +1.160 ns  +0.036 ns  +1.553 ns  +0.019 ns  0    5 min
fth_pe_prog     8,529   1,071.4    40.9 %  0       +0.623 ns  +0.046 ns  +1.127 ns  +0.008 ns  0    13 min
fth_path        29,869  3,602.0    42.1 %  0       +0.716 ns  +0.057 ns  +1.071 ns  +0.046 ns  0    39 min
fth_pe_bits     10,249  7,368.5    41.1 %  4       +0.610 ns  +0.073 ns  +1.489 ns  +0.032 ns  0    14 min
fth_csr         25,648  3,619.0    41.9 %  0       +0.611 ns  +0.065 ns  +0.975 ns  +0.043 ns  0    28 min
==============  ======  =========  ======  ======  =========  =========  =========  =========  ===  =========

The fth_csr row is of the register block with four log ports, the default of
the module. fth_top gives it three, and the run now sets ``LOG_PORTS 3``
(its row is in the table below). The rows of the first table were
checked by the earlier form of ``syn/check_layout.py``, without the
parasitic, ``check_setup`` and port-delay checks.

The rows below are from ``make pnr DESIGN=<runs>`` on the current RTL and
config, several runs side by side with two or three threads each on a
loaded machine, and each passes every check of ``syn/check_layout.py``
above. The leaf runs are of the split leaf.

==================  ======  =========  ======  =========  =========  =========  =========  ===  =========
run                 cells   area       util.   WC setup   WC hold    BC setup   BC hold    DRC  run time
                            (um2)
==================  ======  =========  ======  =========  =========  =========  =========  ===  =========
fth_csr             25,443  3,591.9    41.8 %  +0.549 ns  +0.065 ns  +0.949 ns  +0.046 ns  0    97 min
fth_pe_ptr          27,371  3,058.1    38.9 %  +0.227 ns  +0.080 ns  +0.951 ns  +0.025 ns  0    2 h 2 min
fth_crc_proof       19,444  2,364.0    40.0 %  +0.751 ns  +0.047 ns  +1.034 ns  +0.024 ns  0    69 min
fth_enc_ins         15,933  2,059.7    41.4 %  +1.306 ns  +0.050 ns  +1.619 ns  +0.027 ns  0    37 min
fth_pe_psum_s6      13,156  1,577.4    42.1 %  +0.486 ns  +0.052 ns  +0.854 ns  +0.016 ns  0    77 min
fth_frz_walk        11,206  1,366.1    41.5 %  +0.807 ns  +0.041 ns  +1.433 ns  +0.012 ns  0    42 min
fth_pe_psum_s5      8,648   961.4      45.0 %  +0.673 ns  +0.067 ns  +0.974 ns  +0.010 ns  0    60 min
fth_pe_leaf_frame   8,194   1,211.8    39.8 %  +1.036 ns  +0.048 ns  +1.420 ns  +0.026 ns  0    44 min
fth_pe_leaf_path    7,069   858.9      43.1 %  +0.281 ns  +0.058 ns  +1.229 ns  +0.008 ns  0    36 min
fth_pe_psum_s4      4,431   513.7      44.7 %  +0.852 ns  +0.059 ns  +1.049 ns  +0.020 ns  0    18 min
fth_pe_psum_s3      2,611   287.6      45.3 %  +0.976 ns  +0.055 ns  +1.149 ns  +0.018 ns  0    16 min
fth_pe_psum_s2      1,683   172.2      44.1 %  +1.178 ns  +0.053 ns  +1.242 ns  +0.016 ns  0    8 min
fth_pe_psum_s1      1,208   118.2      43.1 %  +1.183 ns  +0.053 ns  +1.245 ns  +0.019 ns  0    6 min
fth_pe_psum_s0      847     82.9       41.8 %  +1.483 ns  +0.080 ns  +1.729 ns  +0.017 ns  0    6 min
==================  ======  =========  ======  =========  =========  =========  =========  ===  =========

The worst setup path of fth_pe_ptr runs from ``i_remap_anc`` to a slot
reference count at WC, that of fth_csr from ``i_paddr`` to
``o_log_ready`` (the ERRLOG_POP write, as before), and that of fth_pe_leaf_path from ``s1_first_r`` into
the statistics register. Peak memory was 8.1 GB for fth_csr, 7.9 GB for fth_pe_ptr, 7.1 GB for
fth_crc_proof, 5.2 GB for fth_enc_ins and 1.2 to 4.5 GB for the others.
Detailed routing took most of every run, at about 7.5 core-minutes per
thousand cells.

==============  ==========================================  ==========================================
run             worst setup path                            worst hold path at WC
==============  ==========================================  ==========================================
fth_pe_ports    ``i_frame_res_valid`` to ``o_res``          ``i_frame_disp`` to ``o_load_req``
fth_llr_bank    a macro read to ``o_rdata``                 ``i_en`` into the read valid register
fth_pe_seq      ``i_instr`` to ``o_beat``                   ``i_header_syndrome`` into its register
fth_llr_stage   a register-file read to ``o_err_uncorr``    ``i_wr`` into the first write register
fth_llr_ingest  ``i_beat`` to ``o_wr``                      ``i_batch`` into the level register
fth_enc_crc     a shift register to the aligned payload at  ``i_shift`` into ``shift_r``
                WC, ``o_done`` to ``o_wdata_even`` at BC
fth_pe_restart  ``i_restart_valid`` to ``o_res_valid``      ``i_busy`` into the owed-result register
fth_ras         ``i_wdog_scale`` to the watchdog limit      ``i_frame_busy`` into an elapsed-cycle
                registers                                   register
fth_rm_drain    ``i_job`` to ``offer_r``                    ``i_cb_tready`` into ``tvalid_r``
fth_rm_queue    a stored entry to ``o_data``                ``i_rst_n`` into ``count_r``
fth_pe_prog     the head pointer of the program word queue  ``i_start`` into the streaming flag
                to ``o_crc_valid`` at WC, ``i_rst_n`` to
                ``o_word_ready`` at BC
fth_path        an ancestor register of the split           ``i_node_pen0`` into a penalty register
                candidates to ``s1_lt_r`` at WC,
                ``i_node_frame`` to ``o_node_ready`` at BC
fth_pe_bits     a bit-memory macro read to ``bits_r``       ``i_wr`` into a word register
fth_csr         the ERRLOG_POP write from ``i_paddr`` to    ``i_slog_status`` into the error log head
                the grant of the error ports
                (``o_log_ready``)
==============  ==========================================  ==========================================

- At BC the worst hold path of every run but fth_pe_bits and fth_csr is a
  flop that drives an output port, which the minimum output delay asks to
  hold for 130 ps. The hold buffers that the flow adds meet it with 8 to
  46 ps to spare. In fth_pe_bits it is a scrub address register into a
  macro address (+0.032 ns), and in fth_csr ``i_log_valid`` to
  ``o_log_ready`` (+0.043 ns). At WC the worst hold paths start at input
  ports.
- The worst setup path of fth_llr_ingest runs through the unit from port to
  port, so it has half the period under the port budget, and placement takes
  all but 0.066 ns of its 0.322 ns. In fth_llr the beat comes from the skid
  register and the write goes to a staging register, so the path has more
  room inside the unit than in this run.
- Peak memory was 9.9 GB for fth_path, 8.7 GB for fth_csr, 6.3 GB for
  fth_pe_bits, 4.0 GB for fth_pe_prog and 1.9 to 3.2 GB for each of the
  other runs, nearly all of it in detailed routing.
- fth_pe_bits repairs hold to 10 ps instead of 20 ps
  (``fth_pe_bits_HOLD_MARGIN``), because at 20 ps the hold buffers on its
  macro write data reach the buffer limit of the repair in clock tree
  synthesis, which stops the flow.

These runs of ``LAYOUT_RUNS`` have no passing layout of the current RTL and
config, so plain ``make pnr`` does not pass yet:

- ``fth_dma`` (40,685 cells) and ``fth_enc_xform`` were ended by the kernel
  for lack of memory in detailed routing, at 14.0 GB and after 1 h 22 min
  for fth_dma, each beside other runs.
- ``fth_pbch``, ``fth_crc_buf`` (now on a
  core sized at 30 %), ``fth_pe_decide`` and ``fth_pe_array`` were started
  and then stopped before they finished, to free the machine.
- ``fth_llr_load_window4`` is a reduced run that shortens the failing path
  of the load ports, so it cannot stand for them. The load ports at their
  shipped window still fail setup before placement in a run of their own
  (see "fth_llr"), and no RTL change for that path has landed.
- ``fth_llr_e1``, ``fth_pe_wide_mem``, ``fth_pe_psum_s8``,
  ``fth_pe_psum_s7``, ``fth_pe_frame_proof``, ``fth_pe_core_proof``, the
  submodules of fth_frz but ``fth_frz_walk``, of fth_srch, and of fth_rm
  but its drain and output job queue have not finished a run under the
  current constraints.

The earlier leaf runs of the whole fth_pe_leaf never finished (about 14 GB
in detailed routing), which is why the leaf is now laid out by its
submodules.

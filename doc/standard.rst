Standard sources
================

Every rule of the polar codes comes from TS 38.212 (NR; Multiplexing and
channel coding). We take each rule from an installed package where one
implements it, and from the clause text where none does. The constant tables
in ``rtl/pkg/fth_tables_pkg.sv`` and the vector files are generated, and the
SystemVerilog model (``dv/model``) is checked against the vectors by
``tb_vectors``.

Rule sources
------------

py3gpp 0.6.0 is the primary source. sionna-no-rt 2.2.0 (CPU PyTorch) fills
the rules that py3gpp lacks. Both install from ``dv/scripts/requirements.txt``
into ``build/venv``.

.. list-table::
   :header-rows: 1

   * - Rule
     - Clause
     - Source
     - Cross-check in the generator
   * - Polar sequence (ascending reliability)
     - 5.3.1.2
     - py3gpp ``helper.frozen_pos_table``
     - sionna ``generate_5g_ranking``, all 1,024 entries
   * - DCI input interleaver
     - 5.3.1.1
     - py3gpp ``helper.polar_precode_interleave``
     - sionna ``input_interleaver``, every K up to 164
   * - CRC6, CRC11, CRC24C and the RNTI mask
     - 5.1, 7.3.2
     - py3gpp ``nrCRCEncode``
     - sionna ``CRCEncoder`` (no mask there)
   * - Polar transform
     - 5.3.1.2
     - py3gpp ``nrPolarEncode`` (called with K = N, so it returns u G_N)
     - sionna ``PolarEncoder`` and a NumPy butterfly, every vector
   * - Sub-block interleaver
     - 5.4.1.1
     - py3gpp ``nrRateMatchPolar``
     - sionna ``subblock_interleaving``, N of 32 to 1,024
   * - Repetition
     - 5.4.1.2
     - py3gpp ``nrRateMatchPolar``
     - full py3gpp chain on every repetition vector without PC bits
   * - Mother code size
     - 5.3.1
     - clause text
     - sionna ``Polar5GEncoder`` for every vector with E ≤ 1,088 except DCI repetition
   * - Puncturing and shortening with their pre-frozen sets
     - 5.4.1.1, 5.4.1.2
     - clause text, see below
     - sionna ``Polar5GEncoder``
   * - Coded-bit interleaver (UCI)
     - 5.4.1.3
     - sionna ``Polar5GEncoder.channel_interleaver``
     - none outside sionna (the model computes it in closed form)
   * - Parity-check bits (UCI, A of 12 to 19)
     - 5.3.1.2, 6.3.1.3.1
     - clause text
     - none
   * - 24-ones prefix of the DCI CRC
     - 7.3.2
     - clause text
     - none

The parity-check bits and the DCI prefix have no independent implementation.
The generator and the model both follow the clause text, so a shared
misreading of those two rules would pass every check here.

Where sionna disagrees
----------------------

sionna-no-rt 2.2.0 builds the punctured pre-frozen set differently from
clause 5.4.1.1 in two ways:

- It takes the punctured positions J(n), n < N − E, from a sub-block pattern
  of length 32 ⌈(N − E)/32⌉ instead of length N.
- It pre-freezes positions 0 to ⌈3N/4 − E/2⌉ − 2 (or ⌈9N/16 − E/4⌉ − 2),
  one fewer than the clause.

The design, the model, the vectors and the cycle model all follow the clause.
Most codes are unaffected because those positions are frozen anyway, and no
DCI code is affected. Where the information set of a UCI code does change,
the generator proves that the difference is explained by these two rules
alone (it rebuilds sionna's set with them and requires equality), and stops
on any other difference. The UCI file header lists the affected vectors.
sionna also leaves out the DCI prefix and RNTI mask and the UCI parity-check
bits, so its codewords are compared only on a plain CRC and on payloads of
20 bits and more, with E up to its limit of 1,088.

The last generator run made 325 full py3gpp chain checks, 571 sionna
codeword checks and 190 checks of the information set without the
parity-check bits (the UCI codes with parity-check bits, which sionna cannot
encode), and found 64 UCI vectors, at 55 values of E, with the known
pre-freeze difference.

Legal parameter sets
--------------------

A UCI encode job is one code block. Clause 6.3.1.2.1 segments a payload with
A ≥ 1013, or with A ≥ 360 and E ≥ 1088, so both are outside the set. The CRC
has 6 bits for A of 12 to 19 and 11 bits from A = 20 (clause 6.3.1.2.1).
Clause 6.3.1.3.1 sets n_max = 10, no input interleaver, and n_PC = 3 for
K = A + L of 18 to 25 (otherwise 0), with n_PC^wm = 1 when E − K + 3 > 192.
Clause 5.3.1 rules out K + n_PC > E.

.. list-table::
   :header-rows: 1

   * - Job
     - A
     - E
     - Further conditions
   * - UCI
     - 12 to 1,012
     - A + L + n_PC to 8,192
     - not (A ≥ 360 and E ≥ 1,088)
   * - DCI
     - 12 to 140
     - 108 × AL, AL of 1, 2, 4, 8, 16
     - K = A + 24 ≤ E

The upper bound of 8,192 on E is the specification's limit. With n_max = 10
every legal UCI code has N ≤ 1,024, and with n_max = 9 every DCI code has
N ≤ 512.

DCI puncturing turns into shortening where K/E exceeds 7/16. At AL 1 this is
between A = 23 and A = 24, and at AL 2 between A = 70 and A = 71. AL 4 always
punctures, and AL 8 and 16 repeat. The vectors cover both sides of each flip.

Vector files
------------

``dv/scripts/gen_vectors.py`` writes ``dv/tests/cases/dci_vectors.txt`` and
``uci_vectors.txt`` with a fixed NumPy seed. Each file starts with ``#``
lines naming the generator, the package versions and the field order. Each
further line is one vector of whitespace-separated fields.

.. list-table:: ``dci_vectors.txt``
   :header-rows: 1

   * - Field
     - Content
   * - id
     - vector name
   * - A, AL, E, N, K
     - decimal
   * - mode
     - ``R`` repetition, ``P`` puncturing, ``S`` shortening
   * - rnti
     - 4 hex digits
   * - payload
     - A characters ``0``/``1``, a_0 first
   * - coded
     - E characters ``0``/``1`` in transmitted order
   * - llr
     - ``-`` when noiseless, else E LLRs of two hex digits each

.. list-table:: ``uci_vectors.txt``
   :header-rows: 1

   * - Field
     - Content
   * - id
     - vector name
   * - A, E, N, K
     - decimal, K = A + L
   * - mode
     - ``R``, ``P`` or ``S``
   * - npc
     - number of parity-check bits, 0 or 3
   * - payload
     - A characters, a_0 first
   * - coded
     - E characters after the coded-bit interleaver

An LLR is a 6-bit two's-complement value sign-extended to 8 bits, and positive
means bit 0. The noisy copies send y = 1 − 2b plus Gaussian noise of variance
1/(2 Es/N0) at Es/N0 = 2 dB, and quantize llr = round(8y) clipped to
[−32, 31].

PBCH
----

The PBCH bursts for the combining work come from our own NumPy generator,
``dv/scripts/gen_pbch.py``. It builds one burst from the cell ID, L_max (4, 8
or 64), the 24 MIB bits (a-bar 0 to 23 of TS 38.212 clause 7.1.1, taken as
given, so their SFN field need not match the SFN), the SFN, the half-frame bit and the SSB index. It produces every stage
of TS 38.212 (NR; Multiplexing and channel coding) clause 7.1:

- the 32-bit payload a-bar, interleaved to a and scrambled to a',
- the 56 bits after CRC attachment,
- the 512-bit mother code word in natural order and in circular-buffer order,
- the 864 rate-matched bits,
- optionally, 6-bit LLRs of BPSK over AWGN with the quantization of the DCI
  vectors, at a given Es/N0 and NumPy seed.

The bits stop at the output of clause 7.1.5. The second scrambling and the
QPSK mapping of TS 38.211 (NR; Physical channels and modulation) clause 7.3.3
are not applied. The PBCH code is fixed (K = 56, N = 512, E = 864, repetition),
so the circular-buffer order is also the order of the first 512 rate-matched
bits, and bit k of the 864 is bit k mod 512 of the circular buffer.

PBCH rule sources
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Clause
     - Source
     - Cross-check in ``gen_pbch.py --check``
   * - MIB SFN field (a-bar 1 to 6), the four SFN LSBs and the half-frame bit
       (a-bar 24 to 28), and their interleaver slots
     - TS 38.212 7.1.1
     - py3gpp ``nrBCH``
     - whole burst against ``nrBCH``
   * - Payload interleaver pattern G(j)
     - TS 38.212 7.1.1, Table 7.1.1-1
     - clause table, the same as the one inside ``nrBCH``
     - whole burst against ``nrBCH``
   * - a-bar 29 to 31: the MSB of k_SSB and two reserved bits at L_max 4 and
       8, the 6th, 5th and 4th bits of the SSB index at L_max 64, in slots
       j = 11 to 13
     - TS 38.212 7.1.1
     - clause text
     - none (``nrBCH`` sets these bits to zero)
   * - First scrambling: offset v = 2 × (3rd SFN LSB) + (2nd SFN LSB), step
       M = A − 3 at L_max 4 and 8 or A − 6 at L_max 64, no scrambling of the
       half-frame bit, the 2nd and 3rd SFN LSBs and (L_max 64) the SSB index
       bits
     - TS 38.212 7.1.2
     - py3gpp ``nrBCH``
     - whole burst against ``nrBCH``
   * - Pseudo-random sequence, c_init = cell ID
     - TS 38.211 5.2.1
     - py3gpp ``nrPRBS`` and ``nrPBCHPRBS``
     - sionna ``generate_prng_seq``, and a jump by matrix powers to 1,600 + vM
   * - CRC24C with a zero start, no ones prefix and no RNTI mask
     - TS 38.212 7.1.3
     - py3gpp ``nrCRCEncode``
     - sionna ``CRCEncoder``
   * - Polar code: n_max = 9, input interleaver, no parity-check bits
     - TS 38.212 7.1.4
     - py3gpp ``nrPolarEncode`` as ``nrBCH`` calls it
     - sionna ``Polar5GEncoder``, and the DCI code of A = 32 at AL 8
   * - Rate matching: sub-block interleaver, repetition to E = 864, no
       coded-bit interleaver
     - TS 38.212 7.1.5
     - py3gpp ``nrRateMatchPolar``
     - sionna ``Polar5GEncoder`` (first 576 bits)

py3gpp 0.6.0 covers the SFN bits, the half-frame bit and the scrambling
offsets completely. ``nrBCH`` takes the six SFN MSBs from the MIB and the four
SFN LSBs and the half-frame bit from its arguments, and it applies all four
scrambling offsets v = 0 to 3 with the M of L_max 4, 8 and 64. It does not use
its ``idxoffset`` argument, so a-bar 29 to 31 are always zero there, and it
has no rules for other L_max values. ``nrBCHDecode`` descrambles as if L_max
were 8. sionna has no PBCH functions, and its downlink polar encoder stops at
E = 576. That code has the same N, information set and interleavers as the
PBCH code, so it is compared with the first 576 bits of each burst.

The generator computes every step itself and compares it with the packages.
The last check made these comparisons, all equal:

.. list-table::
   :header-rows: 1

   * - Comparison
     - Count
   * - Gold sequence (3,456 bits) against py3gpp and sionna
     - 20 cells
   * - Gold jump against the serial sequence
     - 240
   * - CRC, polar code and rate matching, each against py3gpp
     - 300 bursts
   * - Whole burst against ``nrBCH``
     - 216 bursts
   * - Bursts with a-bar 29 to 31 not all zero (clause text alone before the CRC)
     - 84 bursts
   * - First 576 bits against sionna
     - 300 bursts
   * - MIB, SFN LSBs and half-frame bit recovered by ``nrBCHDecode`` from a
       noiseless burst (L_max 4 and 8)
     - 20 bursts
   * - Flip patterns against the difference of two encoded bursts
     - 7,200 in 60 configurations

The payload bits a-bar 29 to 31 and their slots have no independent
implementation. Since the bursts that we combine share their SSB index and
k_SSB, these bits never appear in a flip pattern.

The PBCH code and the DCI code
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DCI code of A = 32 at AL 8 is the PBCH code. The check takes the code
of ``gen_vectors.py`` and the tables of ``rtl/pkg/fth_tables_pkg.sv`` and
finds the same N = 512 with repetition and no pre-frozen positions, the same
56 information positions, the same input interleaver for K = 56 and the same
sub-block pattern. The DCI chain of ``gen_vectors.py`` fed with a PBCH c'
returns the PBCH burst (50 payloads).

The CRCs differ. The DCI parity is computed over 24 ones and the payload and
then masked with the RNTI, while the PBCH parity is computed over the payload
alone. For A = 32 the two parities at RNTI 0 differ by the constant word
0x535DE9 (c_32 as the MSB), for every payload. This is the parity of the ones
prefix carried through 32 zero bits.

Flip patterns
~~~~~~~~~~~~~

A timing hypothesis p (0 to 15) places the newest burst at SFN mod 8 = p div
2 with half-frame bit p mod 2, and an older burst Δ half frames back at
p − Δ ≥ 0. Within one TTI the 4th SFN LSB and the MIB are fixed, so the two
payloads differ only in the three lowest SFN bits, the half-frame bit and
the scrambling offset. The CRC starts from zero, so every step from a' on is
linear over GF(2), and the older burst's bits are the newest burst's bits
XOR the code word of the payload difference. ``flip_pattern`` returns that
word in circular-buffer order (512 bits) and in transmitted order (864
bits).

The difference words are XORs of basis words, each the code word of one
payload change in circular-buffer order. Basis words depend on the cell ID
and L_max only.

.. list-table::
   :header-rows: 1

   * - Basis
     - Words
     - Words XORed per pattern
   * - By payload change
     - 8: SFN LSBs 1, 2 and 3, the half-frame bit, scrambling offsets 0 to 3
     - up to 6
   * - Folded
     - 5: SFN LSB 1, the half-frame bit, and for v = 1 to 3 the word of
       offset v XOR offset 0 XOR the SFN LSBs 2 and 3 that v sets
     - up to 4

The 2nd and 3rd SFN LSBs always change with the offset, which is why they
fold into the offset words. Over GF(2) the eight words have rank 8, while the
120 differences of one configuration span rank 5, so five words is the
smallest basis. The check builds every pattern both ways and from the two
encoded bursts, and finds them equal.

``python dv/scripts/gen_pbch.py --flip P`` prints one burst, the basis words
and the patterns of hypothesis P with the words that each one uses.

Combining vectors
~~~~~~~~~~~~~~~~~

``gen_pbch.py --vectors dv/tests/cases`` writes ``pbch_vectors.txt``, 40
combining cases from a fixed NumPy seed. Each case is one job of the
combiner: a cell ID (0 and 1,007 among them), L_max of 4, 8 and 64 in turn,
a MIB, the reference position, a new burst or none, up to four stored bursts
with their distances (some of them zero or equal) and the selected
hypotheses (every legal one in every seventh case). A burst's stored LLRs are
an AL 8 candidate of a noisy burst at Es/N0 of −3, 0 or 6 dB, each position
plus its repetition, or in every fourth case uniform values over [−127, 127].
For each hypothesis the file gives the flip pattern of each burst, taken from
``flip_pattern`` and compared with the difference of the two encoded bursts
before it is written, the combined candidate summed at full width and limited
once to [−127, 127], and the payload that the reference burst's a' gives when
descrambled under that hypothesis, with the position read from it. Each case
also gives that a' and the burst's 512 coded bits in stored order. The file
header lists the line kinds. ``tb_vectors`` checks the model's masks, flips,
candidates and post-processing against every line.

Regenerating
------------

``make vectors`` runs ``gen_tables.py`` and ``gen_vectors.py`` in
``build/venv`` outside CI, and the outputs are committed with their
generator. It then runs ``gen_pbch.py --check``, which takes about a minute
and writes no file, and ``gen_pbch.py --vectors``, which writes
``pbch_vectors.txt`` in about ten seconds. The tables script needs only py3gpp and Verible. The
vector and PBCH scripts stop with a message on any mismatch between their
sources.

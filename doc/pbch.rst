PBCH combining
==============

This specification of PBCH jobs comes ahead of their RTL. Release 1.0 does
not build them, so software must not write KIND 1 to it.

A PBCH job decodes the MIB of one SSB index from up to four received bursts
of one 80 ms TTI. The payload of each burst carries its own SFN bits and
half-frame bit, and its scrambling depends on the SFN, so the bursts are not
copies of one codeword. The code is linear, though, and two bursts of one MIB
differ by the codeword of a payload difference that depends only on their
positions in the TTI, the cell ID and L_max. We keep recent bursts in a
burst store of four slots, and for each timing hypothesis we flip the signs
of each older burst where that difference codeword has a one, add the
bursts and decode the sum as one candidate of the existing decoder.

A timing hypothesis ``p`` (0 to 15) is the position of the reference burst
in its TTI in half-frames, so its SFN mod 8 is ``p / 2`` and its half-frame
bit is ``p mod 2``. The reference is the new burst of the job when it has
one. Software gives each older burst's distance back from the reference in
half-frames, which it knows from the receive times. Under ``p`` a burst
``D`` half-frames back sits at ``p - D``, which must not be negative because
we combine within one TTI. The decoded payload is the reference burst's, and
a hypothesis is detected only if its decoded SFN mod 8 and half-frame bit
equal ``p``.

A PBCH job is a search batch of kind PBCH on the search descriptor ring. It
takes a batch sequence number, a batch slot and an LLR bank like any batch,
and writes records, a ranked summary and one status in the formats of the
search path. The new unit fth_pbch sits beside fth_llr. It holds the burst
store, the scrambling masks of the job and the combiner, which writes one
combined candidate per hypothesis into the job's bank. From there the
hypotheses load, dispatch and decode as PDCCH hypotheses of the DCI code of
A = 32 at AL 8, which is the PBCH code.

Interface
---------

Operation
~~~~~~~~~

Software writes a search descriptor with KIND 1 and rings SDR_PROD, and the
demodulator sends the new burst, if the job has one, as candidate 0 of the
job's sequence number. Once no other PBCH job is active, the block validates
the descriptor against the store, accepts the job into a batch slot and
clears the valid bit of the slot that the new burst will overwrite. The
burst is rate recovered as an AL 8 candidate and lands in its store slot,
not in the bank. Once it has landed, the combiner writes the combined
candidate of each selected hypothesis into the job's bank, one hypothesis
after another in ascending ``p``. Each hypothesis is dispatched as soon as
its candidate is complete and its program has compiled. Records are written
as hypotheses resolve, then the summary, then the status.

Two batches can be open at once, as before, and at most one of them is a
PBCH job. PDCCH batches run in the other slot beside it.

Search batch descriptor
~~~~~~~~~~~~~~~~~~~~~~~

The descriptor keeps its 64 bytes. Beat 0 gains KIND, and the PBCH fields
take beat 3, which is reserved for PDCCH batches.

====  =======  ===============================================================
beat  bits     field
====  =======  ===============================================================
0     31:24    KIND, 0 PDCCH batch, 1 PBCH job
3     9:0      CELL_ID, physical cell ID, 0 to 1007
3     17:16    LMAX, 0 for L_max = 4, 1 for 8, 2 for 64
3     24       NEW_BURST, a new burst comes on the LLR stream
3     29:28    NEW_SLOT, store slot that the new burst overwrites
3     35:32    OLD_MASK, bit ``s`` names slot ``s`` as an older burst
3     63:48    DIST, distance of each older slot in half-frames (0 to 15),
               slot ``s`` in bits ``51 + 4s`` to ``48 + 4s``
3     79:64    HYP_MASK, bit ``p`` selects hypothesis ``p``
====  =======  ===============================================================

Of the PDCCH fields, a PBCH job uses these:

- CAND_ET (beat 0 bit 7) applies to the whole job as one candidate. Once a
  hypothesis is detected after the timing compare (see "Hypotheses"),
  hypotheses not yet dispatched resolve as HYP_SKIPPED. A CRC pass with the
  wrong timing skips nothing.
- DEADLINE and RESULT_ADDR keep their meaning.

CAND_COUNT, SIZE_VALID, RNTI_VALID, the sizes, the RNTI masks, the RNTIs and
CAND_ADDR are ignored, and no candidate table is read. DIST of a slot that
OLD_MASK does not name, NEW_SLOT when NEW_BURST is 0, and every other bit of
beat 3 are ignored. A PDCCH batch ignores beat 3 as before.

The number of hypotheses ``H`` is the number of bits set in HYP_MASK. The
reference of a job without a new burst is the time at distance 0, whether or
not a stored burst lies there.

PBCH job legality
~~~~~~~~~~~~~~~~~

A descriptor with KIND above 1 is illegal. A PBCH job is illegal when any of
these holds:

- CELL_ID is above 1007, or LMAX is 3;
- HYP_MASK is zero;
- NEW_BURST is 0 and OLD_MASK is zero;
- NEW_BURST is 1 and OLD_MASK names NEW_SLOT;
- OLD_MASK names a slot whose valid bit is clear;
- HYP_MASK selects a ``p`` and OLD_MASK names a slot ``s`` with
  ``p < DIST[s]``;
- RESULT_ADDR is not 16-byte aligned.

Every case gives one status with JOB_ILLEGAL and nothing else, as for an
illegal PDCCH batch. No record or summary is written, the store and its
valid bits are left as they were, and the job's LLR beats are dropped. The
status shows the valid bits that the descriptor was checked against.

Ordering
~~~~~~~~

At most one PBCH job is active at a time. A PBCH job is active from the
cycle in which its descriptor is found legal until its status is handed to
the status writer, which is before the status is written. A legal batch can
wait for a free batch slot after its verdict, so a PBCH job is active before
it is accepted. The verdict on a descriptor with KIND 1 waits while a PBCH
job is active, and its store rules are then checked against the store as
that job left it. Descriptors are judged in ring order, so every descriptor
behind a waiting one waits too, and LLR beats of the waiting job and of
later batches are held with TREADY low under the ingest rules. The deadline
of a PBCH job runs from its acceptance, as for any batch. A descriptor whose
read failed is not treated as a PBCH job and does not wait for an active
one.

While a PBCH job holds a batch slot, PDCCH batches have the other one, so the
next PDCCH batch lands only once the one beside the PBCH job has ended.
Software that needs PDCCH throughput should not queue PBCH jobs back to
back.

SRCH_ABORT applies to an accepted PBCH job as to any open batch. A PBCH job
that waits for its verdict or for a slot has not been accepted and runs
later as a new job.

The new burst
~~~~~~~~~~~~~

The new burst is sent as candidate 0 of the job's batch sequence number, 864
LLRs in 54 full beats, under the stream rules of the search path. It is rate
recovered as an AL 8 candidate into 512 stored LLRs and written to NEW_SLOT.

The stream carries the LLRs as the demodulator delivers them, with the bit
scrambling of TS 38.211 (NR; Physical channels and modulation), clause
7.3.3.1 (Scrambling), already removed. The phase of that scrambling comes
from the SS/PBCH block index, which the demodulator knows because it found
the block, and which the descriptor does not carry. The search path already
takes PDCCH LLRs this way, since its descriptor carries no scrambling
identity either. The block removes only the payload scrambling of TS 38.212
(NR; Multiplexing and channel coding), clause 7.1.2, which depends on the
SFN and differs between the bursts of one TTI. The vector generator and the
testbench's demodulator model leave the TS 38.211 scrambling out.

Ingest of a PBCH job takes candidate 0 only, and it ends once, in the first
of these cycles:

- the cycle in which candidate 0 ends, whole or malformed (its TLAST, a
  wrong TKEEP or length, or a beat with another candidate index before its
  TLAST);
- the cycle in which a beat of a later batch ends it under the ingest rules
  of the search path;
- the cycle in which the job is closed (host abort, deadline or failed
  write).

A later trigger changes nothing. The burst then has one of these outcomes:

- A whole candidate 0 of the right length and TKEEP is stored, and the
  valid bit of NEW_SLOT is set, unless the staging accumulator fails it
  (last case below).
- A wrong length or TKEEP (a missing TLAST included), or a beat with another
  candidate index before the TLAST, fails the burst as an LLR error with one
  LOG_LLR entry, counted in CNT_LLR_ERR. The beat with the other index is
  dropped and counted in CNT_LLR_DROP without a log entry.
- A beat of a later batch that ends ingest before candidate 0 is complete
  fails the burst as an LLR error without a log entry, counted in
  CNT_LLR_ERR, as the end of ingest fails an incomplete PDCCH candidate.
- An uncorrectable error in the staging accumulator fails the burst as a
  memory error, and every hypothesis resolves as HYP_MEM_ERROR with a
  LOG_ECC entry, as for a candidate's staging error.

After an LLR error every hypothesis of the job resolves as HYP_LLR_ERROR. A
corrected read of the staging accumulator is counted in CNT_ECC_CORR and
sets no record's corrected bit, as for a PDCCH candidate.

Before the first beat of candidate 0, a beat with another candidate index is
out of range. Its beats are dropped to its TLAST and logged once, as for
PDCCH, and the burst can still follow. Once ingest of the job has ended,
beats with its sequence number are behind the ingest pointer and are
dropped and counted in CNT_LLR_DROP without a log entry. Ingest of a job
without a new burst ends as soon as the ingest pointer reaches it, so its
beats are dropped and counted in the same way.

Each store slot has a valid bit, and only reset and the active PBCH job
change it.

==============================================  ==========================
event                                           valid bit
==============================================  ==========================
reset                                           every slot cleared
start of a job with NEW_BURST set, after its    NEW_SLOT cleared
acceptance and before any LLR of its burst is
stored
fth_llr gives BURST_STORED (whole burst, no     NEW_SLOT set
ingest or staging error, last write ahead of
any close), also after a stop
uncorrectable store error while combining       that slot cleared
==============================================  ==========================

Nothing else changes a valid bit. The slots that a job names as older bursts
were valid at its verdict, and no other job can change them before it
starts, so combining reads only valid slots and a torn or corrupt burst is
never used. Only the job's own uncorrectable store error can clear one of
them later, and that error ends combining.

The status bit NEW_STORED tells whether the new burst was stored. A host
abort or a deadline that comes before the burst ends leaves NEW_SLOT clear.
One that meets the burst's end may fall on either side of it, and NEW_STORED
and SLOT_VALID in the status say which. A PBCH_STATE read between the job's
acceptance and the storing of its first beat may show NEW_SLOT valid or
clear.

Hypotheses
~~~~~~~~~~

Each selected ``p`` is one hypothesis. Its index ``h`` is the number of
selected hypotheses below ``p``, so hypotheses are numbered in ascending
``p`` from 0 to ``H - 1``. Hypothesis ``h`` has its record at
``RESULT_ADDR + 32 h``, and its combined candidate is candidate ``h`` of the
job's bank.

A hypothesis is ready when the combiner has written its whole candidate and
the program of its code has compiled. The combiner starts once the new burst
has been stored, or right after the job starts for a job without a new
burst, and writes the hypotheses in index order. Ready hypotheses are
dispatched as PDCCH hypotheses are, older slot first and in index order,
with these fields:

==============  ==========================================================
field           value
==============  ==========================================================
cand            ``h``
al, n_log, e    AL 8, 9 (N = 512), 864
mode, a, k      RM_REPEAT, 32, 56
prog            the program compiled for N = 512, E = 864, K = 56, the
                same as for a DCI of A = 32 at AL 8
rnti_en, rnti   RNTI 0 only, value 0x0000
threshold       THR_PBCH
pbch            1
==============  ==========================================================

For a PBCH frame the CRC syndrome starts at zero instead of the program
header's value, because TS 38.212 (NR; Multiplexing and channel coding)
attaches the PBCH CRC24C in clause 7.1.3 without a ones prefix. Clauses
cited without a document below are of TS 38.212. With one RNTI of value zero
each masked check is a plain parity check, so all 24 CRC bits are checked
against the syndrome and the winner's RNTI index is 0. The decoder then
gives HYP_DETECTED or HYP_THRESHOLD against THR_PBCH, HYP_CRC_FAIL or
HYP_EARLY_STOP as for PDCCH.

A CRC-passing winner is post-processed before its record is written:

#. The 32 payload bits are deinterleaved from the decoded bits as for a DCI
   of A = 32. They are the payload as it entered CRC attachment (clause
   7.1.3), and the record carries them as RAW.
#. They are descrambled with the mask ``m[v(p)]`` of the job, the scrambling
   of clause 7.1.2 for the SFN of hypothesis ``p`` (see "Scrambling masks").
#. The interleaving of clause 7.1.1 is undone, which gives the PBCH payload
   in the order of that clause, the MIB bits followed by the additional
   timing bits. The record carries it as PAYLOAD.
#. The decoded position, twice the SFN mod 8 plus the half-frame bit, is
   read from the bits of PAYLOAD where clause 7.1.1 places them. If it
   differs from ``p`` the outcome becomes HYP_TIMING, whatever the threshold
   gave.

Hypotheses whose combined candidates coincide decode to the same payload,
and only the one whose ``p`` matches the decoded timing is detected.

Under CAND_ET the search unit looks a PBCH result up after the timing
compare, in the cycle in which its record's write request is first offered,
and only HYP_DETECTED skips. Hypotheses not dispatched by that cycle resolve
as HYP_SKIPPED, and those dispatched before it are decoded and keep their
own outcome. At most four records of other hypotheses are requested between
the cycle a result is taken and its own record request, as for PDCCH. A PBCH
record with a payload takes two cycles more than a DCI record, so at the
record times of the top level the look-up comes at most about 147 cycles
after the take (4 x 30 + 27). This figure is worked out and has not been
measured.

The outcome codes gain one value:

=====  ================  =====================================================
code   name              meaning
=====  ================  =====================================================
10     HYP_TIMING        CRC passed, decoded SFN mod 8 and half-frame bit
                         differ from ``p`` (PBCH only)
=====  ================  =====================================================

HYP_TIMING is not an error outcome. The error outcomes stay codes 5 to 9,
so HYP_TIMING counts neither in the status's error count nor toward
JOB_HYP_ERRORS.

Result record
~~~~~~~~~~~~~

A PBCH hypothesis's record keeps the 32-byte layout of the search path.

====  =======  ===============================================================
beat  bits     field
====  =======  ===============================================================
0     3:0      outcome, ``fth_hyp_code_e``
0     4        a single memory error was corrected on this hypothesis
0     13:8     hypothesis index ``h``
0     19:14    candidate index, equal to ``h``
0     21:20    size index, 0
0     24:22    aggregation level code, 3 (AL 8)
0     27:25    RNTI index, 0
0     39:32    A, 32
0     51:40    path metric
0     55:52    ``p``
0     95:64    PAYLOAD, PBCH payload in the order of clause 7.1.1, its first
               bit in bit 64
0     127:96   RAW, payload bits as they entered CRC attachment, the first
               in bit 96
1     127:0    zero
====  =======  ===============================================================

PAYLOAD, RAW and the metric are zero unless the outcome is HYP_DETECTED,
HYP_THRESHOLD or HYP_TIMING. Bit 4 is also set when a corrected read of the
burst store went into the hypothesis's candidate, but not for a corrected
read of the staging accumulator while the burst was stored. ``p`` is written
for every outcome.

Ranked summary
~~~~~~~~~~~~~~

The summary of a PBCH job has the layout of the search path, with ``H`` as
the hypothesis count and HYP_DETECTED hypotheses as its detections, ranked
by ``(metric, hypothesis index)``. Each detection entry carries ``p`` in
bits 27:24, which are zero for PDCCH batches. The duplicate bit is always 0,
because detections of one job differ in ``p``.

Status entry
~~~~~~~~~~~~

The search status gains three fields. They are zero unless the descriptor was
read with KIND 1, so a PDCCH batch and a failed descriptor read leave them
zero.

=======  =====================================================================
bits     field
=======  =====================================================================
14       PBCH, the descriptor was read with KIND 1
15       NEW_STORED, the new burst was stored and its slot set valid
51:48    SLOT_VALID, the store's valid bits when the status was formed
=======  =====================================================================

For JOB_ILLEGAL, SLOT_VALID holds the valid bits that the descriptor was
checked against. The job codes are those of the search path. A PBCH job
whose new burst failed completes with JOB_HYP_ERRORS.

Registers
~~~~~~~~~

=======  ===============  ====  ==========  =================================
offset   name             type  reset       fields
=======  ===============  ====  ==========  =================================
0x004    VERSION          RO    0x00010100  minor 0x0100, PBCH jobs
0x0D4    THR_PBCH         RW    0xFFF       11:0 false-alarm threshold of
                                            PBCH hypotheses
0x160    PBCH_STATE       RO    0           3:0 SLOT_VALID, 4 PBCH_ACTIVE
0x164    CNT_UNC_STORE    RO    0           uncorrectable, burst store
=======  ===============  ====  ==========  =================================

PBCH_ACTIVE reads 1 while a PBCH job is active, and STATUS.SRCH_IDLE reads
0 meanwhile. CNT_UNC_STORE counts store reads with an uncorrectable error and
saturates like the other counters. Store reads also count in CNT_ECC_CORR and
CNT_ECC_UNCORR. THR_PBCH resets to 4095, which no metric exceeds, and the
false-alarm study on the model sets its shipped value.

Error log entry
~~~~~~~~~~~~~~~

A new kind, 6 (LOG_STORE), is made for each store slot in which a combiner
read finds an uncorrectable error. In ERRLOG_DATA0 its bits 5:4 give the
store slot (in the engine field), bits 11:6 the index ``h`` (not ``p``) of
the hypothesis whose candidate was being formed, bit 12 the batch slot and
bits 31:16 the batch sequence number.

Aborts and errors
~~~~~~~~~~~~~~~~~

A host abort, the deadline and a failed record or summary write end a PBCH
job as they end a PDCCH batch, and the combiner is running work of the job.
It stops at a word boundary, and the job's status and the release of its
bank wait until it has stopped, so a later batch never finds combiner writes
in its bank. Hypotheses not yet dispatched resolve as HYP_ABORTED, whether or
not their candidate was complete. This holds from the cycle of acceptance
on, even before the combiner has started.

An uncorrectable error in a store read stops the combiner in the same way. The
hypothesis whose candidate the failing read was forming and all later ones
resolve as HYP_LLR_ERROR. Hypotheses whose candidates were read in full before
the failing read are decoded normally, because their words passed the check.
The valid bit of each slot with the error is cleared, each slot read with the
error counts once in CNT_UNC_STORE and CNT_ECC_UNCORR, and each such slot
makes one LOG_STORE entry, which also sets the interrupt's ERROR bit. The
status is not written before these entries are in the log. The job's remaining
decodes and the next job are correct without a reset, and a descriptor that
names the cleared slot as an older burst is illegal until a burst has been
stored there again. The failed records and the LOG_STORE entries fall under
the recovery bound of the search path.

The combiner reads every word of every combined burst once for each
hypothesis that it forms, and the counters count reads. A single error in a
stored word therefore adds one to CNT_ECC_CORR for each hypothesis formed
after it appeared. No store read after a failing one is counted. A stop
ends the reads at a word boundary, so the read counts of a stopped job
depend on when the stop came.

A reset ends all jobs with no status, as on the search path. It clears
all valid bits and PBCH_ACTIVE, and the store scrubs itself with the other
memories within the 2,048 cycles of STATUS.SCRUB_BUSY. After a reset every
job that names an older slot is illegal until bursts have been stored again.

Requests that meet
~~~~~~~~~~~~~~~~~~

- A stop (host abort, deadline or failed write) that meets the new burst's
  end may fall on either side of it, and NEW_STORED says which.
- A stop and an uncorrectable store error that meet may fall on either
  side. When the failure comes first, the hypotheses from the failing one on
  resolve as HYP_LLR_ERROR, and otherwise as HYP_ABORTED. The error clears
  its slot, counts and logs in both cases.
- A hypothesis whose candidate is completed in the cycle of a stop resolves
  as HYP_ABORTED.
- A detection under CAND_ET does not stop the combiner. The skipped
  hypotheses' candidates are written but not loaded.
- Two slots with an uncorrectable error in one read are both cleared and
  counted, and their entries enter the log in slot order.
- A PBCH job and a PDCCH batch do not share the store or the combiner. Their
  hypotheses, records and statuses interleave as for two batches.

Register header
~~~~~~~~~~~~~~~

``sw/fth_regs.h`` takes these names when the feature lands:

=============================  ==============================================
name                           value
=============================  ==============================================
FTH_THR_PBCH                   0x0D4u
FTH_PBCH_STATE                 0x160u
FTH_CNT_UNC_STORE              0x164u
FTH_PBCH_SLOT_VALID(v)         ``(v) & 0xFu``
FTH_PBCH_ACTIVE                ``1u << 4``
FTH_KIND_PDCCH, FTH_KIND_PBCH  0, 1 (descriptor byte 3)
FTH_LMAX_4, _8, _64            0, 1, 2
struct fth_pbch_fields         beat 3: ``uint16_t cell_id``, ``uint8_t
                               lmax``, ``uint8_t burst`` (bit 0 NEW_BURST,
                               bits 5:4 NEW_SLOT), ``uint8_t old_mask``,
                               ``uint8_t reserved0``, ``uint16_t dist``,
                               ``uint16_t hyp_mask``, ``uint8_t
                               reserved1[6]``
FTH_HYP_TIMING                 10
FTH_LOG_STORE                  6
FTH_STATUS_PBCH(w0)            ``((w0) >> 14) & 0x1u``
FTH_STATUS_NEW_STORED(w0)      ``((w0) >> 15) & 0x1u``
FTH_STATUS_SLOT_VALID(w1)      ``((w1) >> 16) & 0xFu``
FTH_RESULT_P(w1)               ``((w1) >> 20) & 0xFu``
FTH_SUMMARY_P(e)               ``((e) >> 24) & 0xFu``
=============================  ==============================================

``reserved0`` of ``struct fth_search_desc`` becomes ``kind``, and
``reserved1`` becomes ``struct fth_pbch_fields``.

Design
------

Combining arithmetic
~~~~~~~~~~~~~~~~~~~~

The combiner is defined here bit-exactly. The model and the RTL both follow
this section.

**Stored order.** A burst in the store and a candidate in the bank are 512
stored LLRs in 32 words of 16, word ``w`` holding stored positions ``16w`` to
``16w + 15`` with position ``16w + k`` in lane ``k``. This is the layout that
fth_llr gives an AL 8 candidate, where position ``j`` holds received LLR
``j`` plus received LLR ``j + 512`` when ``j < 352``. Each value is 8-bit two's
complement in [-127, 127]. Bit ``j`` of a codeword in stored order is the
coded bit that position ``j`` carries.

**Encoding.** For a 32-bit vector ``x`` in the order of the payload entering
CRC attachment, ``enc(x)`` is its PBCH codeword in stored order: CRC24C from
a zero start (clause 7.1.3), then the channel coding and rate matching of
clauses 7.1.4 and 7.1.5. ``enc`` is linear over GF(2), so ``enc(x)`` is the
XOR of ``U[i] = enc(e_i)`` over the ones of ``x``, where ``e_i`` has a single
one at bit ``i``.

**Basis.** ``TPOS[k]`` is the position, after the interleaving of clause
7.1.1, of the timing bit with weight ``2^k`` in ``p``, which is the
half-frame bit for ``k = 0`` and the SFN bit of weight ``2^(k-1)``
otherwise. ``v(x)`` is the scrambling offset that clause 7.1.2 gives a burst
at position ``x``, which is bits 3:2 of ``x``, so SFN bits 1 and 2 change
only together with the offset. Per job the generator gives, for each word
``w``, five 16-bit basis words:

- ``B_half`` and ``B_sfn`` are word ``w`` of ``U[TPOS[0]]`` and
  ``U[TPOS[1]]``, the half-frame bit and SFN bit 0. They do not depend on
  the job.
- ``O[v]`` for ``v`` of 1 to 3 is word ``w`` of ``enc(m[v] xor m[0] xor
  t[v])``, where ``t[v]`` has a one at ``TPOS[2]`` when bit 0 of ``v`` is
  set and at ``TPOS[3]`` when bit 1 of ``v`` is set. ``O[0]`` is zero.

**Flips.** For hypothesis ``p`` and a burst at distance ``D`` (0 for the new
burst), let ``q = p - D``. Its flip word is

``F = (p[0] xor q[0]) B_half xor (p[1] xor q[1]) B_sfn xor O[v(p)] xor O[v(q)]``

``F`` is word ``w`` of the codeword difference between a burst at ``q`` and
a burst at ``p`` of the same MIB, because the payloads of the two differ only
in the timing bits that ``p`` and ``q`` change and in the scrambling masks of
their offsets. It equals the XOR of ``U[TPOS[k]]`` over the bits ``k`` set in
``p xor q`` and of ``enc(m[v(p)])`` and ``enc(m[v(q)])``, because SFN bits 1
and 2 are folded into the offset words and ``enc(m[0])`` cancels. ``F`` is
zero when ``D`` is 0.

**Sum.** Lane ``k`` of combined word ``w`` of hypothesis ``p`` is

``sat( sum over bursts b of (F_b[k] ? -L_b[k] : L_b[k]) )``

where ``L_b[k]`` is the stored value, the sum is exact (10 bits hold four
terms), and ``sat`` limits once to [-127, 127]. The order of the bursts
therefore does not matter. A value of -127 negates to 127, so no negation
overflows.

**Order and layout.** The combiner forms hypotheses in index order. For
hypothesis ``h`` it reads word ``w`` of each combined slot in one cycle, for
``w`` from 0 to 31, and writes combined word ``w`` to bank word
``32 h + w``. Every word of the candidate is written once, and no other word
of the bank is written. The candidate then has the layout of a stored AL 8
candidate, so an engine load of N = 512, E = 864 and RM_REPEAT reads it,
applies no puncturing or shortening and sub-block deinterleaves it into
natural order as for a PDCCH candidate.

Scrambling masks
~~~~~~~~~~~~~~~~

``m[v]`` for ``v`` of 0 to 3 is the 32-bit vector by which clause 7.1.2
scrambles the payload of a burst with scrambling offset ``v``, for the job's
CELL_ID and L_max, in the order of the payload entering CRC attachment, with
zeros at the positions that the clause leaves unscrambled. Bit ``i`` of
``m[v]`` is added to ``a'_i``, bit ``i`` of the payload entering CRC
attachment (clause 7.1.3). It is built from
the pseudo-random sequence of clause 5.2.1 of TS 38.211 (NR; Physical
channels and modulation), with its initial value from the cell ID as clause
7.1.2 gives. The sequence is linear in the 10 bits of the cell ID, so
fth_pbch forms the 116 sequence bits that the masks use in one step, as
PBCH_JUMP_BASE xor PBCH_JUMP times the cell ID, with the 1,600 steps of the
initial offset folded into these constants. fth_srch descrambles a decoded
payload with the same masks.

Constant table
~~~~~~~~~~~~~~

The PBCH code is fixed, so everything of it except the cell-dependent masks
is a generated constant package, ``fth_pbch_tables_pkg``
(``rtl/pkg/fth_pbch_tables_pkg.sv``), committed with its generator.
``dv/scripts/gen_tables.py`` writes it from the rules of ``gen_pbch.py``,
checks it against them, and is run by ``make vectors``.

=====================  ======================================================
constant               content
=====================  ======================================================
PBCH_UNIT[32][32]      ``U[i]`` for each payload position ``i``, as 32 words
                       of 16 bits in stored order, position ``16w + k`` in
                       bit ``k`` of word ``w`` (16,384 bits)
PBCH_TPOS[4]           ``TPOS[k]``
PBCH_V[16]             ``v(x)`` for each position ``x``
PBCH_ILV[32]           the interleaver of clause 7.1.1, the position after
                       interleaving of each payload bit
PBCH_SCR[3][32]        for each LMAX code and payload position, its index in
                       the run of sequence bits of one offset, or
                       PBCH_SCR_SKIP (31) where the position is not scrambled
PBCH_SCR_STEP[3]       the run length ``M`` per LMAX code (29, 29, 26), so
                       offset ``v`` starts at sequence bit ``v M``
PBCH_JUMP[116],        sequence bits 0 to 115 after the initial offset of
PBCH_JUMP_BASE         1,600: bit ``n`` is bit ``n`` of PBCH_JUMP_BASE xor the
                       parity of PBCH_JUMP[n] and the cell ID
=====================  ======================================================

The decoder does not use this table. It runs the program that fth_frz
compiles for N = 512, E = 864, K = 56, so two sources describe one code. A
check in the fth_frz unit test compiles that program, rebuilds every
``U[i]`` from the program's information positions and CRC entries with the
model's polar transform and sub-block interleaver, and compares each with
PBCH_UNIT. It also checks that the program's generator columns are those of
the PBCH CRC, so that a zero start syndrome is the only change that a PBCH
frame needs.

fth_pbch
~~~~~~~~

fth_pbch holds the burst store, builds the scrambling masks of the job and
runs the combiner. It has one PBCH job at a time.

==================  ==========================================================
module              role
==================  ==========================================================
fth_pbch            job state, valid bits, events to fth_srch, counts and log
fth_pbch_store      four store slots
fth_pbch_scramble   scrambling masks of the job
fth_pbch_combine    basis words, flips, sums and bank writes
==================  ==========================================================

**Store.** Each slot is one ``fth_ram_sp`` of 32 words of 128 bits with
SECDED (137 bits), on three fakeram_32x46 macros, twelve macros in all. A
slot is written only by the new burst of the active job and read only by the
combiner, which starts after that burst's outcome, so one port serves both.
A slot of its own for each burst lets the combiner read word ``w`` of all
bursts in one cycle. The wrappers scrub themselves in 32 cycles after
reset. The store does not rely on the scrub, because a slot is read only
while valid and is valid only after all 32 of its words have been written.

**Masks.** The masks of a job are ready two cycles after its start, and
``o_scramble_valid`` pulses once per job when they are, before any
hypothesis event. fth_srch keeps its own copy for the records of the job,
which can be written long after the unit has finished. A job without a new
burst starts combining once the masks are ready, and ``o_done_valid`` waits
for them even after a stop.

**Combiner pipeline.** A word read in cycle ``t`` is checked and corrected in
``t + 1``, flipped and summed in ``t + 2``, limited in ``t + 3`` and presented
to fth_llr in ``t + 4``, which writes it in ``t + 5``. The basis words of word
``w`` are formed from PBCH_UNIT and the masks alongside the read, 48 XOR trees
of 32 inputs for ``O[1]`` to ``O[3]`` and two table rows for ``B_half`` and
``B_sfn``, and the flip selects of each burst are fixed for a whole
hypothesis. Hypotheses follow each other without a gap, so a job of ``H``
hypotheses reads for ``32 H`` cycles, and hypothesis ``h`` is ready
``32 h + 37`` cycles after the first read. Its event comes in ``t + 6`` for
the read of its last word in ``t``, so two cycles after that word is
presented and one after fth_llr writes it.

**Ports to fth_srch.** Every event is a one-cycle pulse without
backpressure.

===============================  ====  =========================================
port                             dir   meaning
===============================  ====  =========================================
i_job_valid                      in    a PBCH job starts, in the cycle in
                                       which fth_llr takes the slot's bound
                                       outcome, only while ``o_idle`` is high
i_job                            in    ``fth_pbch_job_t``: batch slot, bank,
                                       sequence number, CELL_ID, LMAX,
                                       NEW_BURST, NEW_SLOT, OLD_MASK, DIST,
                                       HYP_MASK
o_idle                           out   no job in the unit
o_slot_valid[4]                  out   valid bits of the store slots
o_scramble_valid, o_scramble[4]  out   masks ``m[0]`` to ``m[3]`` of the job,
                                       32 bits each, ``m[0]`` in the low bits,
                                       once per job
o_burst_valid, o_burst_code      out   outcome of the new burst,
                                       ``fth_burst_code_e``
o_hyp_valid, o_hyp_index,        out   candidate of hypothesis ``h`` written,
o_hyp_corr                             and whether a corrected store read
                                       went into it
o_fail_valid, o_fail_index       out   uncorrectable store read while
                                       forming hypothesis ``h``, six cycles
                                       after the read, ``h`` and every later
                                       hypothesis fail
i_stop_valid                     in    the job's slot has stopped (host abort,
                                       deadline, failed write), ignored while
                                       no job is in the unit
o_done_valid                     out   the job has ended in the unit
===============================  ====  =========================================

**Ports to fth_llr.** Neither direction has backpressure.

===============================  ====  =========================================
port                             dir   meaning
===============================  ====  =========================================
i_store_wr_valid, i_store_wr     in    ``fth_store_wr_t``: slot, word and 16
                                       stored LLRs of a new burst, at most one
                                       a cycle
i_burst_valid, i_burst_code      in    outcome of the new burst, after its
                                       last store write
o_bank_wr_valid, o_bank_wr       out   ``fth_bank_wr_t``: bank, bank word
                                       ``32 h + w`` and 16 combined LLRs,
                                       written in the next cycle
===============================  ====  =========================================

**Ports to fth_csr, fth_top_cnt and fth_ras.**

===============================  ====  =========================================
port                             dir   meaning
===============================  ====  =========================================
o_ecc_corr_inc                   out   corrected store reads (0 to 4)
o_ecc_uncorr_inc                 out   uncorrectable store reads (0 to 4),
                                       for CNT_ECC_UNCORR and CNT_UNC_STORE
o_log_valid, i_log_ready,        both  one error port of fth_csr, LOG_STORE
o_log_word                             entries
o_slot_valid                     out   the port above, also read for
                                       PBCH_STATE.SLOT_VALID
i_scrub_busy                     in    STATUS.SCRUB_BUSY, checked by an
                                       assertion only
===============================  ====  =========================================

``fth_burst_code_e`` is BURST_STORED (0), BURST_LLR_ERROR (1),
BURST_MEM_ERROR (2) or BURST_CLOSED (3, the batch was closed before the
burst ended).

The types are in ``fth_pbch_pkg`` (``rtl/pbch/fth_pbch_pkg.sv``), and the
store macro is the parameter STORE_MACRO (fakeram_32x46). Packed structs are
listed from their most significant field.

==========================  ==================================================
type or port                layout
==========================  ==================================================
``fth_pbch_job_t``          ``slot`` (SLOT_W), ``bank`` (BANK_W), ``seq``
                            (16), ``cell_id`` (10), ``lmax`` (2),
                            ``new_burst``, ``new_slot`` (2), ``old_mask``
                            (4), ``distance`` (4 x 4, slot ``s`` in
                            ``distance[s]``), ``hyp_mask`` (16)
``fth_store_wr_t``          ``slot`` (2), ``word`` (5), ``data``
                            (``fth_llr_beat_t``, position ``16 word + k`` in
                            lane ``k``)
``fth_bank_wr_t``           ``bank`` (BANK_W), ``word`` (11, ``32 h + w``),
                            ``data`` (``fth_llr_beat_t``)
o_scramble                  4 x 32 bits, ``m[v]`` in ``o_scramble[v]``,
                            payload position ``i`` in bit ``i``
o_slot_valid                4 bits, slot ``s`` in bit ``s``
o_hyp_index, o_fail_index   HYP_W (6) bits
o_ecc_corr_inc              CNT_INC_W (5) bits, as is o_ecc_uncorr_inc
o_log_word                  ``fth_log_word_t`` of kind 6, as in "Error log
                            entry"
==========================  ==================================================

**Job sequence.** A job starts at ``i_job_valid``. fth_srch sends it in the
cycle in which fth_llr takes the slot's bound outcome, which comes after the
slot has expanded its hypotheses, and the valid bit of NEW_SLOT clears at
the end of that cycle. fth_llr can store a beat of the burst in the next
cycle at the earliest, and its store write comes three cycles after the
beat, so the clear always comes first. Because the job starts only once
fth_llr has bound its bank, the combiner never writes an unbound bank.
Every slot named in
OLD_MASK is valid at the start, because only the active job changes valid
bits.

With a new burst the unit waits for ``i_burst_valid``, which comes after the
cycle of ``i_job_valid``, and passes the outcome on to fth_srch on
``o_burst_valid`` in the next cycle. BURST_STORED sets the valid bit at the
end of the cycle of ``i_burst_valid``, also after a stop. Unless a stop came
first, the first read comes in the cycle after the later of
``i_burst_valid`` with BURST_STORED and ``o_scramble_valid``, or after
``o_scramble_valid`` alone for a job without a new burst. Any other code ends
the job, and fth_srch fails or has aborted its hypotheses. Combining runs to
the last hypothesis unless a stop or a store error ends it.
Without a stop, ``o_done_valid`` comes in the cycle after the last of these:
``o_scramble_valid``, ``o_burst_valid``, the last hypothesis event or
``o_fail_valid``, and the cycle in which the last LOG_STORE entry is taken.
It is therefore at most three cycles after the last bank write is presented
and never in the cycle of a presented bank write. ``o_idle`` rises in the
next cycle.

**Stop.** ``i_stop_valid`` acts from the cycle of ``i_job_valid`` to the
cycle before ``o_done_valid`` and is ignored at other times. fth_srch sends
it in the cycle after its slot stops, or together with ``i_job_valid`` when
the slot stopped before the job started. The store read of the stop cycle is
still made, and no read starts after it. Words already read are checked,
counted and written, but no hypothesis event and no ``o_fail_valid`` is sent
from the cycle after the stop. An uncorrectable error in one of those words
still clears its slot, counts and makes its LOG_STORE entry.
``o_done_valid`` follows within 6 cycles, or later while the masks, a burst
outcome or a log entry are still owed. fth_llr sends BURST_CLOSED for a
burst cut by the close. A job stopped in its start cycle still clears the
valid bit of NEW_SLOT, and its burst outcome is BURST_CLOSED.

**Store error.** A word read in cycle ``t`` with an uncorrectable error is
found in ``t + 1``, where its corrected slots count in CNT_ECC_CORR beside its
failing ones. The read of ``t + 1`` is still made and is discarded
without being counted, and no read starts from ``t + 2``. The failing word
and the discarded one are not written. The words read before ``t`` are
written by ``t + 4``, and a candidate that they complete has its hypothesis
event by ``t + 5``. The valid bits of the failing slots clear and the counts
leave in ``t + 1``. ``o_fail_valid`` follows in ``t + 6``, after every
hypothesis event of the job, and names the hypothesis that the failing read
was forming. One LOG_STORE entry per failing slot waits on the log port in
slot order. Words of the failed hypothesis already written stay in the bank,
where nothing loads them.

What can meet in the unit:

- A store slot's write and read cannot meet, so one port per slot
  suffices. Only the active job's burst is written, and combining starts
  after its outcome, which follows its last store write. The scrub ends
  before any job can start.
- The changes of a valid bit come in job order, one at a time.
- A combiner bank write and a staging write cannot meet in one bank, because
  a PBCH batch's staging writes go to the store and no other batch is bound
  to the job's bank. fth_llr asserts this.
- A combiner bank write and engine loads of the same bank meet on a
  sub-bank. The write wins and the loads read other sub-banks in that
  cycle, as for a staging write, because the write is presented a cycle
  ahead.
- A stop and a store error that meet both take effect. Whichever of
  ``i_stop_valid`` and ``o_fail_valid`` comes first decides how fth_srch
  resolves the hypotheses from the failing one on.
- A stop in the cycle of ``i_job_valid`` is taken with the start.

Assertions: ``i_job_valid`` only while idle and not scrubbing, every slot of
OLD_MASK valid at ``i_job_valid``, no store read and write of one slot in a
cycle, at most one store write and one bank write a cycle, a bank word
inside candidates 0 to ``H - 1`` of the job's bank, exactly one
``o_scramble_valid`` per job and before any hypothesis event, hypothesis
events in index order and none after a stop or in or after the cycle of
``o_fail_valid``, at most one ``o_fail_valid`` per job, one burst outcome per
job with a new burst, exactly one ``o_done_valid`` per job, and no bank
write presented in its cycle or after it.

Changes to other units
~~~~~~~~~~~~~~~~~~~~~~

**fth_srch.**

- The intake decodes KIND. The verdict on a KIND 1 descriptor waits in the
  decide state while a PBCH job is active, and its store rules are checked
  against ``o_slot_valid`` of fth_pbch in the verdict cycle, not when the
  header is taken. A failed read takes no part in this.
- A PBCH job is active from its legal verdict, through its wait in the
  staging register, until its status is handed to the status writer.
  PBCH_STATE.PBCH_ACTIVE shows this, and SRCH_IDLE also waits for it.
- A legal PBCH job becomes a slot batch of ``H`` candidates at AL 8, each
  enabling size 0 with A = 32, and one valid RNTI of value 0 with mask 1. So
  expansion, the program table and dispatch are unchanged. The slot keeps
  ``p`` for each hypothesis and the kind, and the dispatch carries
  ``pbch`` and THR_PBCH.
- The LLRs-ready bits of a PBCH slot are set by ``o_hyp_valid`` and not by
  candidate events. BURST_LLR_ERROR drops all hypotheses as
  HYP_LLR_ERROR, BURST_MEM_ERROR as HYP_MEM_ERROR with LOG_ECC entries of
  engine 0, and ``o_fail_valid`` drops the hypotheses from ``o_fail_index``
  on as HYP_LLR_ERROR. Drops meet aborts as they do today.
- For a PBCH slot the CAND_ET look-up moves from the cycle after the pick to
  the first cycle of the record's write state, after the timing compare, so
  only a HYP_DETECTED outcome after that compare skips. The skip covers all
  hypotheses of the slot, although each has a candidate of its own, and the
  slot still stops for the two cycles in which the skip travels.
- A requeued PBCH hypothesis loads its candidate again, which stays in the
  bank until the job ends.
- The fth_llr outcome of a PBCH job is always bound, with ``pbch``,
  NEW_BURST, NEW_SLOT and AL 8.
- ``i_job_valid`` goes to fth_pbch in the cycle in which fth_llr takes the
  slot's bound outcome, and is sent for every PBCH slot. A slot that has
  stopped before then sends ``i_stop_valid`` in the same cycle. A later
  abort of the slot (host abort, deadline, failed write) sends
  ``i_stop_valid`` in the cycle after it starts.
- The summary and the status of a PBCH slot wait for ``o_done_valid``. The
  bank release waits for it as well as for the end event, for no engine load
  on the bank and for every program use to settle, as for any slot.
- The slot copies ``m[0]`` to ``m[3]`` when ``o_scramble_valid`` pulses, and
  the post-processing of its records reads the copy.
- Records of PBCH hypotheses pass a post-processing stage after the DCI
  deinterleaver: XOR with the mask of ``v(p)``, the fixed wiring of PBCH_ILV,
  and the timing compare. It adds two cycles to a record with a payload.
- The ranking sets no duplicate for a PBCH slot and gives ``p`` to the
  summary.
- ``is_error_code`` covers codes 5 to 9 only. In release 1.0 it takes every
  code from HYP_ABORTED up, which would count HYP_TIMING (10) in the slot's
  error count and give JOB_HYP_ERRORS.
- New ports: ``i_threshold[6]`` (THR_PBCH last), the fth_pbch job port and
  PBCH_STATE.PBCH_ACTIVE.

**fth_pe and fth_crc.** ``fth_dispatch_t`` gains ``pbch``, and fth_pe drives
``i_init_syndrome`` of fth_crc with zero for a PBCH frame instead of the
program header. fth_crc has no new port. Its PBCH mode is the start of a
frame with a zero syndrome, RNTI enables 0x01 and RNTI 0 of value 0, and the
rules of fth_crc then check each CRC bit as a parity bit. The engine returns
HYP_DETECTED or HYP_THRESHOLD and not HYP_TIMING, so the good-result streak of
fth_ras is unchanged.

**fth_llr.**

- ``fth_llr_batch_t`` gains ``pbch``, ``burst`` and the store slot. A PBCH
  batch with a burst has one stream candidate at AL 8, and one without a
  burst has none.
- The staging writes of a PBCH batch go to the store port instead of the
  bank, in the same order and cycles. Its candidate event goes to fth_pbch
  as the burst outcome instead of to fth_srch. A close before the burst
  ends gives BURST_CLOSED, at once for a batch whose ingest has not begun
  and otherwise once the staging pipeline holds nothing of the burst.
- Ingest of a PBCH batch ends once. The ingest pointer moves on in the
  cycle in which candidate 0 is handed to staging, whole or bad, unless an
  ahead beat or a close has moved it already, and a later trigger does
  nothing. The end event follows once the staging pipeline holds nothing of
  the burst, so it comes after the burst outcome. The next batch's beats
  need not wait for a close.
- A beat with another candidate index before the TLAST of candidate 0 hands
  candidate 0 over as bad with its log entry, as today, and that ends
  ingest. The beat is then behind the pointer and is dropped without a log
  entry.
- A PBCH batch without a burst is passed as soon as it is at the head of
  the outcome queue, as a closed batch is, without a walk, and its end
  event follows. Its bank is closed and released by the rules of any bound
  batch.
- The candidate checks of the stream use a count of 1 for a PBCH batch with
  a burst. Candidates 0 to ``H - 1`` of its bank are written by fth_pbch,
  and engines load them once the slot's LLRs-ready bits are set by
  ``o_hyp_valid``. The rule that an engine loads a candidate only after its
  ``CAND_OK`` event reads, for a PBCH batch, only after its ``o_hyp_valid``.
- A write port from fth_pbch into the banks. A write presented in cycle
  ``t`` is written in ``t + 1``, and the loads leave its sub-bank free as
  they do for the staging write of the next cycle. The existing assertion
  that a bank is written only while bound holds for these writes, because
  the job starts only once its bank is bound.

**fth_dma.** ``srch_desc_merge`` decodes KIND from beat 0 and the PBCH fields
from beat 3 into ``fth_srch_desc_t``. ``srch_cand_beats`` is zero for a KIND
other than 0, so no table is read. Records, summaries and statuses keep
their sizes.

**fth_csr.** The unit gains THR_PBCH (an ``o_threshold`` of six entries),
PBCH_STATE, CNT_UNC_STORE (``fth_cnt_e`` grows to five bits and 17
counters), VERSION minor 0x0100 and the log kind LOG_STORE. fth_top gives
fth_pbch a log port of its own (``LOG_PORTS`` of 4). The largest
CNT_ECC_UNCORR increment grows by 4 and still fits ``CNT_INC_W``.

**fth_ras.** No change. The store wrappers scrub themselves in 32 cycles,
well inside ``SCRUB_CYCLES``, and their ECC events go to fth_top_cnt like
those of the other units.

**Packages.** ``fth_pkg`` gains HYP_TIMING and ``pbch`` in
``fth_dispatch_t``. The PBCH constants (A of 32, K of 56, E of 864, 16
hypotheses, 4 store slots of 32 words, cell ID limit 1007),
``fth_pbch_job_t``, ``fth_store_wr_t``, ``fth_bank_wr_t`` and
``fth_burst_code_e`` are in ``fth_pbch_pkg``, which fth_srch and fth_llr
import. ``fth_if_pkg`` gains KIND and the PBCH fields in ``fth_srch_desc_t``,
the status fields, LOG_STORE and CNT_UNC_STORE. Until its log kinds gain
LOG_STORE, ``fth_pbch_pkg`` names the value 6 itself.

Memories
~~~~~~~~

=============  =====  ===========================  ============================
memory         count  size each                    form
=============  =====  ===========================  ============================
burst store    4      32 x 128 bits                one-port RAMs, SECDED,
                                                   3 fakeram_32x46 each
unit table     1      32 x 512 bits                constant table in logic
=============  =====  ===========================  ============================

fakeram_32x46 joins the macros of the top level in the synthesis
configuration.

Cycle budget
~~~~~~~~~~~~

The design target is a status within 5,000 cycles of the last LLR for a job
of four bursts 20 ms apart with every legal hypothesis on idle engines. The
older bursts are then 4, 8 and 12 half-frames back, so ``p`` of 12 to 15 are
legal and the job has four hypotheses. We count from the cycle in which the
last beat of the new burst is taken, with no other batch open, the program
compiled before that beat, and the memory model answering a write in about
20 cycles. The engine's cycle model (``dv/scripts/cycle_model.py``), run on
A = 32 at AL 8, gives 539 cycles from dispatch to result on an idle engine,
with 27 leaves, 19 of them with splits, and 48 split steps. This figure is
not measured. We also give each figure at 880 cycles, about the measured
decode of the largest DCI, as a margin for the model.

================================================  ==========  ==========
step                                              at 539      at 880
================================================  ==========  ==========
last store write, 3 cycles after its beat         3           3
burst outcome registered, combining starts        5           5
hypothesis 3 written (``5 + 32 x 3 + 37``)        138         138
hypothesis 3 dispatched to an idle engine         142         142
its result                                        681         1,022
record with payload, including the timing check   708         1,049
record, summary and status writes with B          about 780   about 1,120
================================================  ==========  ==========

The target is met with 3,880 to 4,220 cycles to spare, and the plan needs no
change for it. Two cases are slower:

- If the descriptor is accepted just before the burst, the compile of the
  N = 512 program (up to about 345 cycles) ends about 290 cycles after the
  last LLR, and all dispatches wait for it. The status then comes at about
  935 or 1,275 cycles.
- The largest job has 16 hypotheses, for example one new burst with every
  ``p`` selected. Hypothesis ``h`` is ready at ``42 + 32 h``, the last at
  522. Counting one frame per engine only, each engine decodes four
  hypotheses back to back from its first dispatch at 142 at the latest, and
  the last result comes at ``142 + 3 x 544 + 539 = 2,313`` (3,677 at 880).
  The status follows at about 2,420 (3,780), or about 2,570 (3,930) with the
  late compile. The second frames only shorten this.

In the plan's word-major order the combiner reads word ``w`` of every burst
once and writes it to all ``H`` candidates before it moves to word
``w + 1``. Candidate ``h`` is then complete at write ``31 H + h``, which is
write 127 for hypothesis 3 of the target case, as in hypothesis order, so
the target case posts at the same cycle in both orders. The order matters
for the 16-hypothesis job. Its candidates all complete between writes 496
and 511, the first dispatch on the last engine moves from 142 to 514, and
the last result comes at 2,685 (4,049 at 880), with the status at about
2,790 (4,150). Both orders meet the target. The mask generator runs at the
job's start, before the burst ends, and is not on the path.

Unit test
~~~~~~~~~

``make test-pbch`` runs ``dv/tb/pbch/tb_pbch.sv`` with Verilator, seeds 1
and 2, random initial state and assertions on. The testbench drives only the
ports of the tables above. Stand-ins take the place of fth_srch (job starts,
stops, and stray stops while the unit is idle), of fth_llr (the store writes
of the new burst in order or shuffled, with gaps, then its outcome) and of
the log port of fth_csr (READY from 0 to 100 %). Each job is drawn legal
against the valid bits that the jobs before it left, with a random cell ID,
L_max, distances (0, 15, multiples of 4 and equal ones among them) and
hypothesis mask (one, every legal one or a random set). A new burst is a
noisy PBCH burst of the job's cell or uniform values over [-127, 127].
Fields that the job ignores carry noise.

When a job ends, the scoreboard works out every expectation from the model
and from the cycles of the first bank write, the stop and each flip, taking
read ``i`` of the combiner four cycles before bank write ``i``. It checks:

- each bank write, one a cycle in order without a gap: bank, word
  ``32 h + w`` and the 16 combined LLRs of the model's candidate
- each hypothesis event two cycles after the last write of its candidate is
  presented, in index order, with ``o_hyp_corr``, and none after a stop or
  ``o_fail_valid``
- one mask pulse two cycles after the start, before any event, and one
  burst outcome passed on with the code that came in
- the first read in the cycle after the burst outcome or the masks, as
  "Job sequence" gives it
- after an uncorrectable read, ``o_fail_valid`` six cycles later with its
  hypothesis, the count in the cycle after the read, the valid bits, and the
  LOG_STORE entries in slot order, held steady while READY is low
- corrected reads counted once per slot and read, the failing read's
  included, and none for the read discarded after a failing one
- ``o_slot_valid`` against the model at every start and while no job is in
  the unit, with NEW_SLOT clear in the cycle after the start
- one ``o_done_valid`` after the last write and every owed item, within 3
  cycles of the last of them without a stop and within 6 cycles of a stop,
  with ``o_idle`` low through the job, and no output while no job is in the
  unit

============  ===============================================================
phase         jobs
============  ===============================================================
single        16 of one new burst each, from an empty store
multi         80 of up to four bursts, a fifth of them without a new burst,
              back to back or with gaps
burst errors  24, two thirds with an LLR or staging error in the burst, so
              that later jobs must not find its slot valid
stops         80, three in four stopped at the start, in the burst, at its
              end, after a number of bank writes or of cycles, with fth_llr
              closing the burst a cycle ahead of the stop in 30 %
single flips  30 with single flips in older slots before the start and in
              any combined slot while combining
store errors  52, four in five with double flips before the start, ahead of
              the reads, in one word of two slots, or in words 0 to 4 of a
              hypothesis above 0 or words 27 to 31 of any (half of them word
              31), and the fifth a new burst that refills a slot, the last
              12 with log READY at 3 %. A double flip ahead of the reads or at
              the edges has, in half the cases each, a single flip in the
              next word and one in another slot of its own word.
meeting       30, three in four with a stop and a double flip that meet
resets        8 resets in mid-job, each followed by the scrub, a stop in the
              first cycle after reset and a job in the first cycle after the
              scrub
one-edge      40 jobs of one new burst and all 16 hypotheses, each cut by
              a reset of one edge at one of the 40 edges after its burst
              outcome, so the reset meets the combiner's store reads from
              the first one on. Each reset is followed by the scrub and two
              jobs, which the scoreboard checks as usual
random        120 mixing all of the above, log READY at 40 %
============  ===============================================================

The testbench flips code bits through the backdoor of the macro models of
store slot ``s`` at
``dut.u_store.g_slot[s].u_ram.g_macro.g_row[0].g_col[c].u_cell.g_macro.u_macro``,
code bit ``k`` of a word in column ``c = k / 46``. A change of that
hierarchy in fth_pbch_store or the RAM wrapper must be made in the testbench
too.

The test passes on the unit with seeds 1 and 2. Built alone with the flags
of the coverage build and without the one-edge phase, it reaches every line
and branch point of fth_pbch, fth_pbch_combine, fth_pbch_scramble and
fth_pbch_store (13, 40, 10 and 0 line points, 42, 40, 12 and 2 branch
points), so the unit needs no exclusion.

Decisions
~~~~~~~~~

Where the plan was silent or wrong we decided as follows.

- Hypothesis ``h`` is the rank of ``p`` among the selected ones, and it
  names the record and the bank candidate, because records, counts and the
  summary then stay dense as for PDCCH.
- The combiner writes hypothesis by hypothesis instead of reading each word
  index once for all hypotheses, because a job of 16 hypotheses then posts
  its status about 370 cycles sooner. The target case of four hypotheses
  posts at the same cycle in either order. The cost is that each store word
  is read once per hypothesis, so a single error in it is corrected and
  counted once per hypothesis.
- The constant table holds the 32 unit codewords in stored order instead of
  the information positions and interleavers, because the generator then
  needs only XORs per word and keeps no basis memory that would need
  protection.
- The flips use five basis words instead of eight. SFN bits 1 and 2 change
  only with the scrambling offset, so their words fold into three offset
  words taken relative to offset 0, and the five words span every
  difference of a job. This takes 48 XOR trees per word instead of 64.
- The masks come from one constant matrix of the 10 cell ID bits rather
  than from a generator state that is jumped and then stepped, because all
  116 sequence bits are then ready in one cycle with no generator state.
- The valid bit of NEW_SLOT clears as the job starts rather than at the
  first store write, so that a clear valid bit and NEW_STORED of 0 always go
  together, whatever the stream timing.
- A PBCH job starts when fth_llr takes its bound outcome rather than at the
  end of expansion, because the valid bit then clears before any store
  write and the combiner never writes a bank that fth_llr has not bound.
  Every slot reaches that cycle, stopped or not, so ``i_job_valid`` is
  always sent, and a stop that came earlier is sent with it.
- A burst whose clean end meets an abort stays stored, and BURST_STORED sets
  the valid bit even after a stop, because fth_llr sends it only after the
  last write and ahead of any close, so the slot holds a whole burst and
  fth_pbch needs no second rule.
- Ingest of a PBCH job ends once, in the cycle in which candidate 0 ends,
  whole or malformed, unless a later batch's beat or a close ended it
  first. Without this, ingest of a batch ends only at the next batch's
  first beat or at a close, and the combiner would wait for the demodulator.
  A single trigger keeps the pointer from moving twice and leaves no window
  in which a stray beat of the job is logged.
- A beat with another candidate index during candidate 0 fails the burst as
  malformed and ends ingest, as the PDCCH rule ends the earlier candidate.
  The beat itself is then behind the pointer and is not logged, because a
  PBCH job has no other candidate that it could start.
- A job without a new burst needs at least one older slot and decodes the
  payload at distance 0, which need not hold a burst, because the arithmetic
  only needs one reference. Every ``p`` at or above the largest distance is
  then legal.
- Without a new burst OLD_MASK may name all four slots, because the limit
  is the four bursts that the store holds.
- A job without a new burst is bound in fth_llr like any PBCH job and ends
  its ingest as soon as the pointer reaches it. As an unbound batch it
  would get no end event, and its slot could never be released. Its beats
  are dropped and counted like those of a failed batch. Its release can
  wait for the ingest of earlier batches to end, which delays only the
  reuse of its slot.
- Distance 0 and equal distances are legal for older slots, because such
  bursts combine without flips and need no rule of their own.
- A CRC pass with the wrong timing gets its own outcome, HYP_TIMING, with
  its payload and metric, and the timing compare comes before the
  threshold, because a wrong timing is not a detection and its payload
  shows software the timing that was found.
- The duplicate bit is always 0 for PBCH, because detections of one job
  differ in ``p``.
- CAND_ET treats the job as one candidate, because at most one hypothesis
  of a job can be right. The look-up uses the outcome after the timing
  compare, because several hypotheses can pass the CRC with one payload and
  only the one whose ``p`` matches is right. Ignoring CAND_ET for PBCH was
  the alternative, and it would decode every hypothesis of a job whose
  answer was already found.
- A store error is reported six cycles after its read, once every word read
  before it has been written and its hypothesis event sent. Reported at the
  check, it could come before the event of the hypothesis in front, which
  would then never be ready and would hang the slot.
- A store error fails only the hypotheses whose candidates were not read in
  full before the failing read, because the others were formed from words
  that passed their check.
- A PBCH job is active from its legal verdict, not from its acceptance,
  because a legal batch can wait in the staging register for a slot, and a
  second job judged meanwhile would be checked against a store that the
  first has not yet changed. Checking the store when the job takes its slot
  was not chosen, because a job that failed there would need a failure path
  after its outcome has gone to fth_llr.
- A PBCH descriptor whose verdict waits holds the intake in ring order,
  because acceptance and the outcome queue of fth_llr keep sequence order.
- KIND takes the reserved byte 31:24 of beat 0, because software already
  sees it as a byte and it leaves room for more kinds.
- fth_crc keeps its ports, because a masked check against one all-zero RNTI
  is a plain parity check.
- A descriptor whose read failed does not wait for an active PBCH job,
  because its kind cannot be trusted and it touches nothing in the store.
- The status carries SLOT_VALID and the register map PBCH_STATE, because
  software must see slots that a store error cleared.
- VERSION moves to minor 0x0100 (0x00010100), so software can tell a build with PBCH jobs.
- The status waits for the LOG_STORE entries, so it does not post ahead of the
  log entry of the error that it reports.
- The store is four one-port slots, because a slot's write and the
  combiner's reads never meet, and the one-port macro is two thirds of the
  area of the register file. One slot per burst lets the combiner read a
  word of every burst in each cycle.
- fth_srch keeps its own copy of the masks, because records of a job can be
  written long after fth_pbch has finished it.
- The error outcomes stay codes 5 to 9, so HYP_TIMING is neither an error
  nor a detection.
- The stream carries PBCH LLRs with the TS 38.211 bit scrambling removed,
  because the phase of that scrambling comes from the SS/PBCH block index,
  which the demodulator has and the descriptor does not.
- A corrected read of the staging accumulator sets no record's corrected
  bit, because a PDCCH candidate does not set it either, and the stored
  burst may serve later jobs. Corrected store reads set it, because they
  belong to the forming of that hypothesis's candidate.
- ``i_stop_valid`` is ignored while no job is in the unit, because a slot
  can still stop after fth_pbch has finished its part, and the stop then
  has nothing to act on.
- The read that fails counts its corrected slots, because all counts of a
  read leave together in the cycle after it, and only the read behind it is
  dropped.
- Bit ``i`` of a mask scrambles ``a'_i``, because the CRC input and RAW are
  in that order, so neither side reverses a mask.
- The hypothesis event comes two cycles after its last word is presented,
  one after fth_llr writes it, so a load started on the event never reads
  ahead of that write.
- LOG_STORE carries the index ``h`` rather than ``p``, because ``h`` names
  the record and the bank candidate as the log's hypothesis field does for
  PDCCH.
- The first read follows the trigger by one cycle and ``o_done_valid`` the
  last owed item by one, because both are single registered decisions.

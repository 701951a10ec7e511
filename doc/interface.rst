Fathom-SCL interface specification
==================================

Fathom-SCL is one synchronous block. Software drives it through APB registers
and through descriptor and status rings in memory. LLRs of PDCCH candidates
arrive on an AXI4-Stream port, coded UCI bits leave on a second stream, and
every memory access goes through one AXI4 manager. This document gives what
is seen at the ports, in the registers and in memory, fully enough to verify
the block from. Units, pipelines and the decoder arithmetic are in
``design.rst``.

Ports
-----

All signals belong to ``i_clk``. Widths come from ``fth_pkg``.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

===========  ===  =====  =====================================================
port         dir  width  meaning
===========  ===  =====  =====================================================
i_clk        in   1      384 MHz clock
i_rst_n      in   1      synchronous active-low reset
o_irq        out  1      level interrupt, see IRQ_STATUS
===========  ===  =====  =====================================================

APB4 subordinate
~~~~~~~~~~~~~~~~

===========  ===  =====  =====================================================
port         dir  width  meaning
===========  ===  =====  =====================================================
i_psel       in   1      select
i_penable    in   1      access phase
i_pwrite     in   1      write
i_paddr      in   12     byte address, bits 1:0 ignored
i_pwdata     in   32     write data
i_pstrb      in   4      byte strobes, applied to RW fields
i_pprot      in   3      ignored
o_prdata     out  32     read data
o_pready     out  1      high in every access phase except during reset
o_pslverr    out  1      unmapped address, or a write to a read-only register
===========  ===  =====  =====================================================

Every access completes in its first access phase. A write to a read-only
register or an unmapped address has no effect. A read returns the value that
the register held in the setup phase, and a write takes effect at the edge
that ends its access phase, so a read that follows a write sees it. PRDATA is
zero for writes, for WO registers and for unmapped addresses.

AXI4 manager
~~~~~~~~~~~~

The manager issues INCR bursts of 128-bit beats (``AxSIZE`` 4) that never
cross a 4 KB boundary, with ``AxCACHE`` 0011, ``AxPROT`` 000 and ``AxLOCK``
0. It has up to eight reads outstanding on eight IDs, each read burst at most
eight beats, and uses one write ID. Read data of different IDs may
interleave. Write data follows its address in order.

==============  ===  =====  ==================================================
port            dir  width  meaning
==============  ===  =====  ==================================================
o_axi_awvalid   out  1      write address valid
i_axi_awready   in   1
o_axi_awid      out  3      always 0
o_axi_awaddr    out  40     16-byte aligned
o_axi_awlen     out  8      beats minus one
o_axi_awsize    out  3      4
o_axi_awburst   out  2      INCR
o_axi_awlock    out  1      0
o_axi_awcache   out  4      0011
o_axi_awprot    out  3      000
o_axi_wvalid    out  1
i_axi_wready    in   1
o_axi_wdata     out  128
o_axi_wstrb     out  16     all ones
o_axi_wlast     out  1
i_axi_bvalid    in   1
o_axi_bready    out  1
i_axi_bid       in   3
i_axi_bresp     in   2      OKAY, SLVERR or DECERR
o_axi_arvalid   out  1
i_axi_arready   in   1
o_axi_arid      out  3      one of eight IDs
o_axi_araddr    out  40     16-byte aligned
o_axi_arlen     out  8
o_axi_arsize    out  3      4
o_axi_arburst   out  2      INCR
o_axi_arlock    out  1      0
o_axi_arcache   out  4      0011
o_axi_arprot    out  3      000
i_axi_rvalid    in   1
o_axi_rready    out  1
i_axi_rid       in   3
i_axi_rdata     in   128
i_axi_rresp     in   2
i_axi_rlast     in   1
==============  ===  =====  ==================================================

An EXOKAY response is treated as SLVERR.

LLR stream (subordinate)
~~~~~~~~~~~~~~~~~~~~~~~~

==============  ===  =====  ==================================================
port            dir  width  meaning
==============  ===  =====  ==================================================
i_llr_tvalid    in   1
o_llr_tready    out  1
i_llr_tdata     in   128    16 lanes of 8 bits, lane 0 in bits 7:0
i_llr_tkeep     in   16     lane valid
i_llr_tlast     in   1      last beat of a candidate
i_llr_tuser     in   22     bits 5:0 candidate index, bits 21:6 batch
                            sequence number
==============  ===  =====  ==================================================

Each lane holds one 6-bit two's-complement LLR in its low bits (bits 7:6 are
ignored). Positive means bit 0. A candidate at aggregation level AL carries
``E = 108 AL`` LLRs in transmission order, lane 0 first, in ``ceil(E / 16)``
beats. Every beat but the last has all lanes kept. The last beat keeps lanes
0 to ``(E - 1) mod 16`` and has TLAST. TKEEP must be contiguous from lane 0.

The batch sequence number is the count of search descriptors consumed since
reset or since a CTRL write last set SRCH_EN from 0, modulo 2^16. The first
descriptor consumed has number 0. Such a CTRL write clears SRCH_SEQ and
takes ingest back to sequence number 0, and the clear wins over a descriptor
consumed in the same cycle. Writing CTRL with SRCH_EN already set changes
neither. The demodulator sends batches in sequence order.

The restart does not check for batches in the block, which is a limitation
of this release. Software must set SRCH_EN from 0 only while no search batch
is in the block: every consumed search descriptor has its status in the
ring, SRCH_IDLE reads 1, and no descriptor read is in flight. A descriptor
read started before SRCH_EN was cleared can still land and be consumed, so
software can rely on the last condition only once SDR_CONS has been seen
equal to SDR_PROD with SRCH_EN clear, or when SRCH_EN has not been set since
reset. A restart while a consumed batch has not ended its ingest drops that
batch from the ingest order. Its batch slot can then stay busy until the next reset, and
batches queued behind it can be paired with the beats of other batches.

Coded-bit stream (manager)
~~~~~~~~~~~~~~~~~~~~~~~~~~

==============  ===  =====  ==================================================
port            dir  width  meaning
==============  ===  =====  ==================================================
o_cb_tvalid     out  1
i_cb_tready     in   1
o_cb_tdata      out  64     coded bits, the earliest in bit 0
o_cb_tlast      out  1      last beat of an encode job
o_cb_tuser      out  16     bits 7:0 job tag, bits 14:8 valid bits in this
                            beat (1 to 64, only on the last beat; 64 on every
                            other beat), bit 15 abort flag
==============  ===  =====  ==================================================

A frame carries ``E`` coded bits in ``ceil(E / 64)`` beats, and the bits of
its last beat past ``E`` are zero. The abort flag is set on the last beat of
a frame that was cut short by ENC_ABORT or by a memory error. Such a frame
still ends with TLAST. A frame cut by ENC_ABORT carries the first coded bits
of the job's whole frame. A frame cut by a memory error carries them in
every beat but the last, whose data is zero. The valid-bit count of that
last beat is the one of the beat it replaces, 64, or ``(E - 1) mod 64 + 1``
when the cut falls on the frame's own last beat.

Reset
-----

``i_rst_n`` is the only reset, so the block has one reset domain. In every
cycle in which ``i_rst_n`` is low, no port accepts or starts a transfer:
``o_pready`` and ``o_llr_tready`` are low, the AXI manager holds every VALID
and ``o_axi_rready`` and ``o_axi_bready`` low, and ``o_cb_tvalid`` is low.
The other outputs take their reset values at the first edge at which
``i_rst_n`` is sampled low, and ``o_irq`` is then low. Every register takes
its reset value, every ring index is zero and every status ring phase is 1.

A reset abandons every job and every transfer. No job accepted or read
before it posts a status. AXI transfers in flight are abandoned, so the
memory model must be reset with the block. A coded-bit frame in progress
ends without TLAST, and the modulator must drop it. Beats held in the LLR
input register are lost, and the demodulator starts again with batch
sequence number 0.

APB accesses complete normally from the first cycle after reset. An access
whose setup phase is sampled at the first edge with ``i_rst_n`` high
completes at the next edge. An access whose setup phase falls in reset, or
whose access phase is held by it, completes in the first cycle after reset.
A read made this way returns the reset value of its register, except that
STATUS and ENGINE_STATE show their live state in the last cycle of reset, so
a STATUS read across a one-edge reset returns the state before that edge
with ENC_IDLE 0 (0x2 on an idle block after its scrub).

The block then scrubs every SECDED memory, writing zero data with valid
check bits to every word, and STATUS.SCRUB_BUSY reads 1 for exactly 2,048
cycles from the first cycle after reset, the depth of the deepest memory.
During the scrub ``o_llr_tready`` stays low and no descriptor is fetched, so
the AXI manager is idle. Doorbells written during the scrub are kept and
acted on when it ends.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses. Reserved bits read 0.
RW fields take byte strobes. W1C bits clear when written with 1. WO registers
read 0.

=======  ===============  ====  ==========  =================================
offset   name             type  reset       fields
=======  ===============  ====  ==========  =================================
0x000    ID               RO    0x46534C31  block identifier
0x004    VERSION          RO    0x00010000  major 31:16, minor 15:0
0x008    CTRL             RW    0           0 SRCH_EN, 1 ENC_EN
0x00C    CMD              WO    0           0 SRCH_ABORT, 1 ENC_ABORT
0x010    STATUS           RO    0x7         0 SCRUB_BUSY, 1 SRCH_IDLE,
                                            2 ENC_IDLE, 5:4 batch slots held
0x014    ENGINE_EN        RW    0xF         3:0 engine enables
0x018    ENGINE_STATE     RO    0           3:0 busy, 11:8 quarantined
0x01C    RESTART_CFG      RW    0x00100004  7:0 RESTART_LIMIT,
                                            23:16 GOOD_CLEAR
0x020    WDOG_CFG         RW    0x00040100  15:0 WDOG_BASE,
                                            23:16 WDOG_SCALE
0x040    SDR_BASE_LO      RW    0           search descriptor ring, 31:4
0x044    SDR_BASE_HI      RW    0           7:0 address bits 39:32
0x048    SDR_SIZE         RW    0           3:0 log2 of entries, 1 to 8
0x04C    SDR_PROD         RW    0           7:0 producer index (doorbell)
0x050    SDR_CONS         RO    0           7:0 consumer index
0x054    SRCH_SEQ         RO    0           15:0 next batch sequence number
0x060    SSR_BASE_LO      RW    0           search status ring, 31:4
0x064    SSR_BASE_HI      RW    0           7:0 address bits 39:32
0x068    SSR_SIZE         RW    0           3:0 log2 of entries, 1 to 8
0x06C    SSR_PROD         RO    0           7:0 producer index
0x070    SSR_CONS         RW    0           7:0 consumer index
0x080    EDR_BASE_LO      RW    0           encode descriptor ring, 31:4
0x084    EDR_BASE_HI      RW    0           7:0
0x088    EDR_SIZE         RW    0           3:0
0x08C    EDR_PROD         RW    0           7:0 producer index (doorbell)
0x090    EDR_CONS         RO    0           7:0 consumer index
0x0A0    ESR_BASE_LO      RW    0           encode status ring, 31:4
0x0A4    ESR_BASE_HI      RW    0           7:0
0x0A8    ESR_SIZE         RW    0           3:0
0x0AC    ESR_PROD         RO    0           7:0 producer index
0x0B0    ESR_CONS         RW    0           7:0 consumer index
0x0C0    THR_AL1          RW    0xFFF       11:0 false-alarm threshold
0x0C4    THR_AL2          RW    0xFFF       11:0
0x0C8    THR_AL4          RW    0xFFF       11:0
0x0CC    THR_AL8          RW    0xFFF       11:0
0x0D0    THR_AL16         RW    0xFFF       11:0
0x0E0    IRQ_STATUS       W1C   0           0 SRCH_DONE, 1 ENC_DONE,
                                            2 ERROR
0x0E4    IRQ_ENABLE       RW    0           same bits
0x0E8    COAL_COUNT       RW    1           7:0 statuses per interrupt
0x0EC    COAL_TIMER       RW    0           15:0 cycles, 0 for none
0x100    CNT_ECC_CORR     RO    0           corrected single errors
0x104    CNT_ECC_UNCORR   RO    0           uncorrectable errors
0x108    CNT_AXI_ERR      RO    0           SLVERR and DECERR responses
0x10C    CNT_WDOG         RO    0           watchdog expiries
0x110    CNT_LLR_DROP     RO    0           LLR beats dropped
0x114    CNT_LLR_ERR      RO    0           candidates with an LLR error
0x118    CNT_RESTART      RO    0           engine restarts
0x11C    CNT_LOG_DROP     RO    0           error log entries dropped
0x120    CNT_UNC_LLR      RO    0           uncorrectable, LLR banks and
                                            staging accumulator
0x124    CNT_UNC_STAGE    RO    0           uncorrectable, engine channel
                                            and stage LLR memories
0x128    CNT_UNC_BITS     RO    0           uncorrectable, engine bit
                                            memories
0x12C    CNT_UNC_CRC      RO    0           uncorrectable, engine CRC state
0x130    CNT_UNC_PROG     RO    0           uncorrectable, program store
                                            and compiler buffers
0x134    CNT_UNC_DMA      RO    0           uncorrectable, DMA landing
                                            buffers
0x138    CNT_UNC_ENC      RO    0           uncorrectable, encoder and rate
                                            matcher buffers
0x13C    CNT_UNC_LOG      RO    0           uncorrectable, error log RAM
0x140    ERRLOG_STAT      RO    0           4:0 entries held, 8 status held
0x144    ERRLOG_DATA0     RO    0           head entry word 0
0x148    ERRLOG_DATA1     RO    0           head entry word 1
0x14C    ERRLOG_DATA2     RO    0           head entry word 2
0x150    ERRLOG_DATA3     RO    0           head entry word 3
0x154    ERRLOG_DATA4     RO    0           head entry word 4
0x158    ERRLOG_POP       WO    0           0 POP, drop the head entry
=======  ===============  ====  ==========  =================================

W1C and WO bits act on PWDATA whatever PSTRB. Counters saturate at
2^32 - 1 and clear on reset only. CNT_AXI_ERR counts each read burst with an
error in any beat and each error B response. CNT_ECC_UNCORR counts every
uncorrectable error (a double error of a SECDED memory or a parity error of a
flop array), and the CNT_UNC registers split the same events by memory.
They count reads, not words. An engine load reads each LLR bank word it needs
for itself, and at N = 128 and 256 it reads some words twice, so one bad word
adds to CNT_UNC_LLR once for every read of it by every load.

The thresholds reset to 4095, which is also the shipped value of every
level. No metric exceeds it, so every CRC pass is reported and the
false-detection rate rests on the CRC alone. The false-alarm study on the
model found no lower value that halves the expected false-detection rate of
any level without missing the block error rate target (Fathom-SCL
verification, "False alarm"). Software may write a lower value, and the
study gives the metrics of correct decodes that it would reject.

A ring of ``2^SIZE`` entries has indices 0 to ``2^SIZE - 1``. A SIZE above 8
acts as 8. Software must program SIZE 1 to 8. A SIZE of 0 gives a ring whose
only index is 0, so a descriptor ring of that size never holds work and a
status ring of that size is always full, and its jobs never post. Ring indices
and phases are cleared only by reset, and writes to BASE, SIZE or the software
index leave them alone. A ring starts at the address whose bits 39:32 are
BASE_HI and bits 31:4 are BASE_LO, with bits 3:0 zero. Descriptor ``i`` is
read from ``BASE + 64 i`` on the search ring and ``BASE + 32 i`` on the encode
ring.

A descriptor ring holds work while PROD differs from CONS. A status ring is
full when ``(SSR_PROD + 1) mod 2^SIZE`` equals SSR_CONS. Only the low SIZE
bits of PROD and CONS take part in these comparisons. CONS of a descriptor
ring advances, and a search descriptor takes its sequence number, when the
descriptor has been read into the block, and a descriptor whose read failed
is consumed in the same way. Up to two descriptors of each ring are read
ahead. Clearing SRCH_EN or ENC_EN stops the reading of new descriptors only,
and every descriptor already read runs to its status. Ring registers must
not be changed while the ring's enable is set.

The watchdog limit of a frame is ``WDOG_BASE + WDOG_SCALE * N`` cycles from
dispatch, at least twice the worst legal decode at the reset values. A limit
below 2 acts as 2.

SRCH_IDLE reads 1 while the search unit holds no batch: both batch slots are
free, no descriptor is being checked or waits for a slot, and no status
waits to be handed to the status writer. STATUS 5:4 counts the batch slots
held. A batch holds its slot after its status is written until its LLR
ingest has ended and no engine load or program compile of it is left, which
after SRCH_ABORT or a deadline can be a few hundred cycles. ENC_IDLE reads 1
while neither the encoder nor the rate matcher holds a job. Neither bit
covers the AXI manager, so both can read 1 while a descriptor, candidate
table or payload read is in flight, or while a status is being written to
its ring. STATUS reads 0x7 from the first cycle after reset until the scrub
ends, because no job starts before then. ENC_IDLE is held at 0 while
``i_rst_n`` is low, so a STATUS read whose setup phase falls in a reset of
two or more edges returns 0x3.

An engine shows busy in ENGINE_STATE while either of its two frames holds a
hypothesis. Clearing an ENGINE_EN bit stops dispatches to that engine from
the first cycle after the access phase of the write. Frames already running
on it finish and get their records as usual, its watchdog and restarts still
apply to them, and its busy bit falls once both frames are done.

The shipped build has four engines. A build with fewer engines
(``NUM_ENGINES`` of fth_top, 1 to 4) keeps the same register map. ENGINE_EN
then resets to ``2^NUM_ENGINES - 1``, its bits of absent engines read 0 and
ignore writes, and the busy and quarantined bits of absent engines in
ENGINE_STATE read 0. The error log names only engines that exist.

The interrupt is ``|(IRQ_STATUS & IRQ_ENABLE)``. SRCH_DONE (ENC_DONE) sets
when COAL_COUNT statuses of that job type have been posted since the bit was
last clear, or when COAL_TIMER cycles have passed since the first unsignalled
status. A COAL_COUNT of 0 turns the count trigger off. Statuses posted while
the bit is set are covered by it, and a status posted in the cycle of its W1C
counts toward the next interrupt. A hardware set wins over a W1C of the same
bit in the same cycle. ERROR sets whenever an entry enters the error log, for
a held status when it moves into the log. A dropped entry does not set it.
``o_irq`` is registered and follows IRQ_STATUS and IRQ_ENABLE one cycle later.

Memory formats
--------------

Memory is little-endian. Bit ``b`` of a 128-bit beat is bit ``b mod 8`` of
byte ``b / 8``. Every structure is 16-byte aligned. Fields below give bit
ranges within their beat. Bits that the tables leave out are reserved. The
block writes them as zero and ignores them when it reads. It reads only
descriptors, candidate tables and payloads, and writes only result records,
summaries and status entries.

Search batch descriptor
~~~~~~~~~~~~~~~~~~~~~~~

64 bytes, four beats.

====  =======  ===============================================================
beat  bits     field
====  =======  ===============================================================
0     6:0      CAND_COUNT, candidates in the table, 1 to 64
0     7        CAND_ET, candidate-level early termination
0     11:8     SIZE_VALID, one bit per DCI size
0     23:16    RNTI_VALID, one bit per RNTI
0     63:32    DEADLINE, cycles from acceptance, 0 for none
0     95:64    A of sizes 0 to 3, 8 bits each, size 0 in 71:64
0     127:96   RNTI mask of sizes 0 to 3, 8 bits each (bit r selects RNTI r)
1     127:0    RNTI 0 to 7, 16 bits each, RNTI 0 in 15:0
2     39:0     CAND_ADDR, candidate table address
2     103:64   RESULT_ADDR, result buffer address
3     127:0    reserved
====  =======  ===============================================================

The A and RNTI mask of a size that SIZE_VALID leaves out, and an RNTI that
RNTI_VALID leaves out, are ignored.

The candidate table holds CAND_COUNT entries of 16 bits, entry ``c`` in bytes
``2c`` and ``2c + 1``: bits 2:0 aggregation level code (0 to 4 for AL 1 to
16), bits 9:3 start CCE (reported only), bits 13:10 enabled sizes. It is read
as ``ceil(CAND_COUNT / 8)`` beats from CAND_ADDR, and entries of the last beat
past CAND_COUNT are ignored. The table is not read when CAND_COUNT is 0 or
above 64 or CAND_ADDR is not 16-byte aligned.

Hypotheses are numbered in candidate-major order: for each candidate in table
order, each enabled size in ascending size index.

Search batch legality
~~~~~~~~~~~~~~~~~~~~~

A batch is illegal when any of these holds:

- CAND_COUNT is 0 or above 64;
- the hypothesis count is 0 or above 64;
- a valid size has A below 12 or above 140;
- a candidate enables a size that is not valid, or has an aggregation level
  code above 4;
- an enabled pair has ``A + 24 > 108 AL`` (a code rate above one);
- two valid RNTIs are equal;
- a valid size's RNTI mask is zero or selects an RNTI that is not valid;
- CAND_ADDR or RESULT_ADDR is not 16-byte aligned.

An illegal batch yields one status with JOB_ILLEGAL and zero counts, and
nothing else: no result record, no summary and no decode. It still takes its
sequence number, and its LLR beats are dropped. A failed descriptor or table
read gives JOB_AXI_ERROR whatever the fields hold, and an uncorrectable error
in the table gives JOB_MEM_ERROR. Both are decided ahead of the legality
rules.

Result record
~~~~~~~~~~~~~

Each hypothesis ``h`` has a 32-byte record at ``RESULT_ADDR + 32 h``.

====  =======  ===============================================================
beat  bits     field
====  =======  ===============================================================
0     3:0      outcome, ``fth_hyp_code_e``
0     4        a single memory error was corrected on this hypothesis
0     13:8     hypothesis index
0     19:14    candidate index
0     21:20    size index
0     24:22    aggregation level code
0     27:25    RNTI index
0     39:32    A
0     51:40    path metric
0     127:64   payload bits a_0 to a_63, a_0 in bit 64
1     75:0     payload bits a_64 to a_139, a_64 in bit 0
====  =======  ===============================================================

Payload bits at and above A are zero. The payload, metric and RNTI index are
zero unless the outcome is HYP_DETECTED or HYP_THRESHOLD. Outcomes 5 to 9 are
error outcomes. Each record of an accepted batch is written exactly once, and
apart from its records and the summary the block writes nothing in the
result buffer.

Hypothesis outcomes:

=====  ================  =====================================================
code   name              meaning
=====  ================  =====================================================
0      HYP_DETECTED      CRC passed and metric at or below the threshold
1      HYP_CRC_FAIL      no path passed the CRC at the end
2      HYP_EARLY_STOP    every path failed the CRC before the end
3      HYP_THRESHOLD     CRC passed, metric above the threshold
4      HYP_SKIPPED       skipped by candidate-level early termination
5      HYP_ABORTED       deadline, host abort or AXI error of the batch
6      HYP_LLR_ERROR     the candidate's LLRs were missing or malformed
7      HYP_MEM_ERROR     uncorrectable memory error
8      HYP_ENGINE_ERROR  watchdog expiry
9      HYP_PROG_ERROR    uncorrectable error in the program store
=====  ================  =====================================================

Ranked summary
~~~~~~~~~~~~~~

The summary starts at ``RESULT_ADDR + 2048``. Beat 0 holds the detection
count in bits 6:0, the hypothesis count in bits 14:8 and the batch sequence
number in bits 31:16. Detections follow, four 32-bit entries per beat, ranked
by ``(metric, hypothesis index)``, starting in beat 1: bits 5:0 hypothesis
index, bit 6 duplicate, bits 19:8 metric, bits 22:20 RNTI index. Only
HYP_DETECTED hypotheses are detections. Beat 0 and the beats that hold
entries are written, each once, and unused entries and bits 127:32 of beat 0
are written as zero. A detection is a duplicate when a better-ranked
detection has the same A, RNTI index and CRC bits. The CRC bits are the 24
decoded bits that follow the payload.

Encode descriptor
~~~~~~~~~~~~~~~~~

32 bytes, two beats.

====  =======  ===============================================================
beat  bits     field
====  =======  ===============================================================
0     9:0      A, payload bits
0     23:16    TAG, copied to the stream's TUSER
0     45:32    E, coded bits
0     103:64   PAYLOAD_ADDR, a_0 in bit 0 of the first byte, bits 3:0
               ignored
1     127:0    reserved
====  =======  ===============================================================

The payload is read as ``ceil(A / 128)`` beats from PAYLOAD_ADDR with bits
3:0 taken as zero, and payload bits from A on are ignored. The legal (A, E)
set is given in ``standard.rst``. An encode descriptor outside it yields one
status with JOB_ILLEGAL and no stream frame.

Status entry
~~~~~~~~~~~~

16 bytes, written at ``SSR_BASE + 16 SSR_PROD`` (encode: ESR).

=======  =====================================================================
bits     field
=======  =====================================================================
7:0      descriptor ring index of the job
8        phase, 1 on the first lap of the status ring, flipping every lap
9        job type, 0 search and 1 encode
13:10    job code, ``fth_job_code_e``
22:16    detections (search)
30:24    hypotheses with an error outcome (search)
47:32    batch sequence number (search) or TAG in 39:32 (encode)
95:64    cycles from acceptance to completion
=======  =====================================================================

The detection and error counts are zero in encode statuses and in the status
of a batch that was not accepted. When the descriptor read of an encode job
fails, the TAG field of its status is not defined.

The cycle count of an accepted batch runs from its acceptance cycle up to and
including the cycle of the B response that completes its summary write, and
it saturates at 2^32 - 1. A wait for the status writer or for ring space is
not counted. A batch that fails before it takes a slot has no acceptance.
Its count is the number of cycles between the search unit taking its
descriptor, after the descriptor and table reads, and the verdict, so it is
0 for a failed read unless the verdict waits for queue space. The count of
an encode job is given under "Encode jobs".

Job codes:

=====  ==============  =======================================================
code   name            meaning
=====  ==============  =======================================================
0      JOB_OK          completed, no hypothesis with an error outcome
1      JOB_HYP_ERRORS  completed, at least one error outcome
2      JOB_ILLEGAL     descriptor failed validation
3      JOB_AXI_ERROR   SLVERR or DECERR on the job's reads or writes
4      JOB_ABORTED     host abort
5      JOB_DEADLINE    deadline passed
6      JOB_MEM_ERROR   uncorrectable memory error in an encode job or in a
                       candidate table
=====  ==============  =======================================================

A batch with a HYP_ABORTED outcome always carries JOB_AXI_ERROR,
JOB_ABORTED or JOB_DEADLINE.

Error log entry
~~~~~~~~~~~~~~~

The error log is a FIFO of 16 entries. ERRLOG_DATA0 to ERRLOG_DATA4 show
the head entry, and a write to ERRLOG_POP with bit 0 set drops it.
ERRLOG_DATA reads 0 while the log is empty, and a pop of an empty log has no
effect. One entry enters per cycle, and a failed status goes ahead of the
other kinds. A pop frees its place in the access phase of its write, so one
entry can enter a full log in that cycle, and a held status takes the place
before any other entry.

ERRLOG_DATA0 bits 3:0 give the kind (1 ECC, 2 watchdog, 3 AXI, 4 LLR, 5
status write), bits 5:4 the engine, bits 11:6 the hypothesis, bit 12 the
batch slot and bits 31:16 the batch sequence number. DATA1 to DATA4 read 0
except for a failed status write.

- ECC entries are made for HYP_MEM_ERROR and HYP_PROG_ERROR, one for each
  failed hypothesis, with the engine that ran it, or engine 0 for an error in
  the staging accumulator. An uncorrectable error in a candidate table logs
  an ECC entry with the batch sequence number and zero engine, slot and
  hypothesis, because the batch never had a slot.
- A watchdog entry is made for each HYP_ENGINE_ERROR, with its engine.
- AXI entries have engine 0. The entry of a failed read holds the batch
  sequence number with zero slot and hypothesis, and for an encode job bits
  31:16 hold the descriptor ring index instead. A failed record write logs
  the sequence number, slot and hypothesis of the record. A failed summary
  write logs the sequence number and slot with hypothesis 0, so it cannot be
  told from a failed record write of hypothesis 0. This is a limitation of
  this release, and software that finds such an entry must treat both that
  record and the summary as not written.
- An LLR entry holds the batch sequence number and slot, the candidate
  index in the hypothesis field and engine 0.
- For a failed status write, DATA0 holds only the kind, and DATA1 to DATA4
  hold the whole status entry, DATA1 its low word.

AXI entries wait for the log in three registers, one for search descriptor
and table reads, one for encode descriptor and payload reads and one for
record and summary writes. An AXI entry that arrives while the previous
entry of its register has not yet been taken by the log is dropped and
counted in CNT_LOG_DROP, even when the log has room. This is a limitation of
this release. It can happen when record writes fail in consecutive cycles
while other entries compete for the log, so software cannot count on one
entry for every failed record write.

Operation
---------

Search batches
~~~~~~~~~~~~~~

Software writes descriptors, advances SDR_PROD and streams the candidates'
LLRs. A batch is accepted when it takes one of the two batch slots (the lower
one when both are free), and its DEADLINE and the status cycle count run from
that cycle. The block fetches each descriptor and its candidate table,
validates the batch, binds it to a free LLR bank and expands its hypotheses. A
hypothesis runs when its candidate's LLRs have ended with TLAST and its
program is compiled. Decoding follows the arithmetic in ``design.rst``. Each
hypothesis's record is written when it resolves, the summary when every
hypothesis has resolved, and then the status. Two batches can be open at once.

With CAND_ET set, once a hypothesis of a candidate is detected, its
hypotheses that have not been dispatched by the cycle in which the search
unit looks the detection up resolve as HYP_SKIPPED. The search unit holds
one taken result per engine and looks a result up when it starts its
record, which is before the record's write request. At most four
records of other hypotheses are requested between the cycle a result is
taken and its own record request. Siblings dispatched before the look-up
are decoded and keep their own outcome.

SRCH_ABORT applies to open batches only, those accepted whose status has not
been written, and has no effect when none is open. Descriptors already read
ahead run as new batches. At the deadline, or on SRCH_ABORT, hypotheses that
have not been dispatched resolve as HYP_ABORTED, running frames are flushed
within 64 cycles, the records and summary are written, and the status carries
JOB_DEADLINE or JOB_ABORTED. A result that the search unit takes before its
flush stands, even if its record is written after the flush.

LLR ingest
~~~~~~~~~~

The block keeps an ingest sequence number ``P``, the batch being filled or the
next to fill. A beat with sequence ``q`` is handled as follows, ``q - P``
taken modulo 2^16 and read as signed:

- ``q`` behind ``P``: dropped and counted in CNT_LLR_DROP. This covers
  batches that failed validation, failed a read or were aborted, because
  ``P`` moves past a batch as soon as it closes.
- ``q`` equal to ``P``: stored when batch ``P`` is bound to a bank; held
  while batch ``P`` is not yet fetched, validated or bound.
- ``q`` ahead of ``P``: held while batch ``P`` is not yet bound. Once it is
  bound, ingest of batch ``P`` ends, its candidates without TLAST get
  HYP_LLR_ERROR, and ``P`` advances.

A held beat is never dropped. The port has a two-beat input register, so up
to two beats of a batch that must wait are accepted before TREADY falls.

A candidate whose beat count or last TKEEP does not match its E, that has a
lane not kept in a beat before its last, or whose index is at or above
CAND_COUNT, has its beats dropped and one LLR error logged. Its hypotheses
resolve as HYP_LLR_ERROR. A repeated candidate index in one batch drops the
repeat's beats and logs an LLR error, and the first copy decides the
candidate's outcome, malformed or not. A change of candidate index without
TLAST ends the earlier candidate as malformed. CNT_LLR_DROP counts every beat
that is not stored, which is every beat of a logged candidate. The beats of a
candidate whose ingest ends without its TLAST were stored and are not counted,
and that candidate is not logged. CNT_LLR_ERR counts every candidate that is
logged and every candidate that the end of ingest reports in error. Reports of
a batch stop when the search unit closes its bank (abort, deadline or
completion), so a candidate not yet reported by then is not counted and its
hypotheses resolve as HYP_ABORTED. A candidate reported in the few cycles
between an abort and the close is counted, while its hypotheses resolve as
HYP_ABORTED.

Ingest sustains one beat per cycle while engines load, at every aggregation
level and in any order of levels within a batch. The first beat of the next
batch follows the last beat of a batch without a gap when the next batch is
already bound.

A batch of 64 hypotheses of A = 140 at AL 8 or 16 (N = 512, K = 164) whose
decodes do not stop early writes its last record within 16,000 cycles of
its last LLR beat, with four engines enabled. One such hypothesis takes at
most 900 cycles from dispatch to result on an idle engine, which the ports
do not show.

Encode jobs
~~~~~~~~~~~

Software writes an encode descriptor and advances EDR_PROD. The block reads
the payload whole before it encodes, so an AXI error never cuts a frame short.
An encode job is accepted when the encoder takes it from the fetcher, which is
after its descriptor has been consumed, and the status cycle count runs from
that cycle. Frames leave in job order. The next job's fetch and encode overlap
the current frame's output. A job's status is offered for posting after its
last beat is accepted. A job without a frame is offered two cycles after the
later of the offer of the status of the job before it and the cycle in which
its outcome was settled. That cycle is its acceptance for a failed read, the
end of its dropped payload for an illegal descriptor, the end of the
encoder's work on it for a memory error found there, the cycle ENC_ABORT
takes effect for an abort (or the end of the encoder's work on the job, if
that is later), and, for an error in the rate matcher's buffer before the
first beat, the cycle before that beat would have been offered. The
encoder's work on a job ends when its transform is done, or for a job that
is not encoded, when its frozen mask has been dropped. The transfer of the
codeword to the rate matcher is not part of it. The status cycle count ends
in the cycle of the offer, so a wait for status ring space after the offer,
its own or that of an earlier status, is not counted. A job whose frame is
held back until an earlier status finds space counts that time. Cycle stamps
are 32 bits wide, so these rules hold only while every encode status is
written within 2^31 cycles (about 5.6 s) of its job's acceptance.

The job's code is decided by the first of these that applies:

- a failed descriptor or payload read gives JOB_AXI_ERROR and no frame;
- an (A, E) outside the legal set of ``standard.rst`` gives JOB_ILLEGAL and no
  frame, and the job's payload is read and dropped;
- an uncorrectable error in the payload landing buffer, in the frozen mask or
  in an encoder buffer before the frame's first beat gives JOB_MEM_ERROR and
  no frame;
- ENC_ABORT gives JOB_ABORTED, as below.

An uncorrectable error in the rate matcher's buffer after the frame's first
beat has been offered ends the frame as an abort does, with the abort flag,
and gives JOB_MEM_ERROR. Otherwise the code is JOB_OK. Encode jobs make no
error log entry of their own beyond the LOG_AXI entry of a failed read.

ENC_ABORT applies to every accepted encode job whose status has not been
offered, except a job whose last beat was offered before the CMD write took
effect, which completes as JOB_OK. A job with no beat offered yet gets no frame
and JOB_ABORTED. A frame that has started is cut short. Its next beat offered
after the abort (a beat held under backpressure does not change) is its last,
with TLAST, the abort flag and the valid-bit count of the coded bits that it
carries, and the job gets JOB_ABORTED. Descriptors already read ahead are not
affected and run as new jobs. A descriptor already read when ENC_EN is
cleared runs to its status, its payload read included.

Statuses and ordering
~~~~~~~~~~~~~~~~~~~~~

- Every accepted descriptor yields exactly one status, aborted and failed jobs
  included. Statuses of one ring post in completion order.
- A batch status is written only after every record and summary write of the
  batch has its B response, so software that sees the status sees the
  results. Record writes of one batch complete in any order.
- When a status ring is full, the completed job waits. Later completions of
  that ring queue behind it, and statuses of the other ring go on.
- A status write that fails still advances the producer index, and the whole
  status enters the error log. The slot keeps what it held, the status of two
  laps back, whose phase is the one that the next lap expects. Software must
  write the logged status into the slot, or clear the slot, before it reads
  that slot again. When the log is full, the failed status waits
  in a holding register (ERRLOG_STAT bit 8) until an entry is popped, and no
  later status of either ring is written meanwhile. Other error kinds
  arriving at a full log are dropped and counted in CNT_LOG_DROP.

Requests that meet
~~~~~~~~~~~~~~~~~~

- A doorbell written while a descriptor fetch is in flight is seen by the
  next fetch decision. No descriptor is lost or fetched twice.
- Two open batches hold separate batch slots. Dispatch serves the older
  batch's ready hypotheses first, each batch in hypothesis index order. A
  hypothesis goes to the lowest-numbered engine that is enabled, not
  quarantined or restarting, and has both frames free, and otherwise to the
  lowest such engine with one free frame.
- Record writes of one batch and the status write of another may interleave
  in any order.
- An abort or deadline that meets a completing frame: the result stands if it
  reached the search unit first, and otherwise the hypothesis is HYP_ABORTED.
  Each hypothesis gets exactly one record either way.
- A watchdog expiry that meets a completing frame: a frame expires when its
  limit is reached while its engine offers no result of it to the search
  unit, so a frame whose result waits to be taken does not expire. A result
  first offered in the cycle after the expiry is withheld, and the frame
  fails with the whole of a watchdog expiry. Either way the frame has one
  outcome, its result with no count and no restart, or the expiry.
- A search and an encode job complete in either order. Their rings are
  independent.

Errors
~~~~~~

Within 2,000 cycles of an uncorrectable memory error, a watchdog expiry or an
AXI error, the failed work's error is posted: the job's status for a failed
job, and the hypothesis's record, an error log entry and the interrupt for a
failed hypothesis, whose batch runs on. For a status that must wait for
space in a full status ring, or behind a held failed status, the 2,000
cycles run from the first cycle with space and no held status. For an encode
status that waits for a frame on the coded-bit stream, its own or that of
the job before it, the 2,000 cycles run from the acceptance of that frame's
last beat. The next job
and hypothesis are correct without a reset.

- An AXI error on a descriptor, candidate table or payload read fails that
  job, with the abort treatment for a batch (JOB_AXI_ERROR). A batch whose
  descriptor or candidate-table read fails writes no record and no summary,
  its status has zero counts, and it still takes its sequence number. When an
  AXI error, a host abort and the deadline all apply to one batch, its status
  carries JOB_AXI_ERROR, and otherwise the first of abort and deadline
  decides. SRCH_ABORT acts in the cycle after the access phase of its CMD
  write, and the deadline passes DEADLINE + 1 cycles after the acceptance
  cycle. When both fall in the same cycle, the status carries JOB_ABORTED.
  An abort or deadline after every hypothesis has resolved leaves the job
  code unchanged. An uncorrectable error in a candidate table gives
  JOB_MEM_ERROR and an ECC log entry, and is otherwise handled as a failed
  table read. A record or
  summary write error gives the batch the abort treatment and JOB_AXI_ERROR
  after its other writes complete.
- A watchdog expiry fails only the expired frame (HYP_ENGINE_ERROR), counts
  once in CNT_WDOG and once in CNT_RESTART, and restarts the engine: a local
  reset of the engine and a scrub of its memories. The hypothesis of the
  engine's other frame, if it had one, gets no record from that run and is
  dispatched again, on any engine, in hypothesis index order. If its batch
  stops first, it resolves as an undispatched hypothesis does. No dispatch
  goes to a restarting engine.
- An engine that restarts more than RESTART_LIMIT times is quarantined until
  software clears and sets its ENGINE_EN bit, which also clears its restart
  count. The last enabled engine that is not quarantined is never
  quarantined, and engines that cross the limit in the same cycle are taken
  in index order. An engine's restart count clears after GOOD_CLEAR
  consecutive good decodes, which are results with HYP_DETECTED,
  HYP_CRC_FAIL, HYP_EARLY_STOP or HYP_THRESHOLD. Any other result ends the
  run, and a GOOD_CLEAR of 0 acts as 1. The rising bit acts in the first
  cycle after the access phase of its ENGINE_EN write, and the quarantine
  bit of ENGINE_STATE reads 0 from the cycle after. A watchdog expiry of
  that engine handled in the cycle in which the bit acts still fails its
  frame, restarts the engine and counts in CNT_WDOG and CNT_RESTART, but it
  is not added to the restart count and cannot quarantine the engine.
- An uncorrectable error in the compiler's own buffers (generator columns
  and interleaver pattern) fails that compile, which is tried again. No
  hypothesis fails and nothing is logged, but the error is counted in
  CNT_UNC_PROG and CNT_ECC_UNCORR. An uncorrectable error in a program store
  word fails the hypotheses that read it with HYP_PROG_ERROR, and the program
  is compiled again into another slot for later hypotheses.
- An uncorrectable read of an LLR bank fails, with HYP_MEM_ERROR, every
  hypothesis whose engine load reads that word. An uncorrectable error in
  the staging accumulator fails the hypotheses of its candidate.
- Within an encode job, the errors of the "Encode jobs" section apply. An
  uncorrectable error fails only the job or hypothesis that owns the data. A
  single error is corrected, counted and reported in the record's corrected
  bit for a hypothesis.

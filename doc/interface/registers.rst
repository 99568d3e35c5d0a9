Registers and counters
----------------------

The configuration port is an APB4 slave in ``sit_regs``. It holds the
descriptor shadow registers, one pending descriptor, two applied descriptor
slots, the interrupt logic and the status registers. The event counters are
kept in ``sit_mon`` and read through the same port. Every register is 32 bits
wide, and bits that are not listed for a register read as zero and ignore
writes.

APB access
~~~~~~~~~~

An access has a setup cycle, in which PSEL is high and PENABLE is low, and
one or more access cycles. Every access except a commit completes with zero
wait states, that is PREADY is high in the first access cycle. PADDR[1:0] and
PPROT are ignored. PREADY and PSLVERR are low while the block is in reset.

The cycles of an access with its setup cycle in cycle s are listed in the
following table.

============================  =================================================
Event                         Cycle
============================  =================================================
read data sampled             register contents of cycle s
write takes effect            at the clock edge that ends cycle s
commit check evaluated        cycle s + 1
apply index checked again     cycle s + 2
pending descriptor loaded     at the edge that ends cycle s + 2
PREADY high, normal access    cycle s + 1
PREADY high, failed commit    cycle s + 2, or s + 3 after the second check
PREADY high, accepted commit  cycle s + 85
============================  =================================================

A read therefore returns a counter that includes every event up to cycle
s - 1 and none of cycle s. A written value is seen by the rest of the block
from cycle s + 1.

Byte strobes are honoured on every write. A read-write register changes only
in the bytes whose PSTRB bit is set. A W1C write clears only bits in bytes
whose strobe is set, and COUNTER_CLEAR acts only if PSTRB[0] is set. A commit
write must have PSTRB[2:0] all set, otherwise the commit fails with status
code 1.

PSLVERR is asserted with PREADY in the cases of the following table. In
every other case PSLVERR is low.

=========================================  ===================================
Access                                     Result
=========================================  ===================================
read or write of an unmapped address       PSLVERR, read data zero, no effect
write to a read-only register              PSLVERR, no effect
commit that fails a check                  PSLVERR, status code recorded
read of a write-only register              read data zero, no error
=========================================  ===================================

Register map
~~~~~~~~~~~~

The registers are listed in the following table. Offsets are relative to the
base address of the port, and every address not listed is unmapped. Access
types are RO (read only), RW (read and write), WO (write only, reads zero)
and W1C (read, write one to clear).

=======  ================  ======  ===========  ==================================
Offset   Name              Access  Reset        Description
=======  ================  ======  ===========  ==================================
0x000    ID                RO      0x53495453   block identifier
0x004    VERSION           RO      0x00030000   major version [31:16], minor [15:0], release 3.0
0x008    PARAMS            RO      see below    build configuration
0x010    STATUS            RO      0x00000000   descriptor state
0x014    IRQ_STATUS        W1C     0x00000000   interrupt sources
0x018    IRQ_ENABLE        RW      0x00000000   interrupt enables
0x01C    SYMBOL            RO      0x00000000   index of the next symbol
0x020    BANK              RO      0x00000100   channel bank states
0x024    COMMIT            WO      0x00000000   commit the shadow descriptor
0x028    COMMIT_STATUS     RO      0x00000000   status code of the last commit
0x02C    COUNTER_CLEAR     WO      0x00000000   clear every counter
0x030    KB_PARAMS         RO      see below    K-best lanes and timing
0x034    PARAMS2           RO      0x00000088   largest stream and antenna counts
0x040    CFG               RW      0x00002000   descriptor shape and modes
0x044    MOD               RW      0x00000000   modulation of streams 0 to 3
0x048    SIGMA2_0          RW      0x00000000   noise variance of stream 0
0x04C    SIGMA2_1          RW      0x00000000   noise variance of stream 1
0x050    SIGMA2_2          RW      0x00000000   noise variance of stream 2
0x054    SIGMA2_3          RW      0x00000000   noise variance of stream 3
0x058    LLR               RW      0x00000000   LLR scale and clip
0x05C    LATENCY           RW      0x00000000   latency D
0x060    CADENCE           RW      0x00000000   cadence C and vector count
0x064    CAP               RW      0x0000FFFF   passes per vector
0x068    POOL              RW      0x00019000   passes per symbol
0x06C    KBEST             RW      0x00000010   K of the K-best policy
0x080    LABEL_I_0 to 20   RW      0x00000000   I-axis label table, 21 words
0x0E0    MOD_HI            RW      0x00000000   modulation of streams 4 to 7
0x0E4    SIGMA2_4          RW      0x00000000   noise variance of stream 4
0x0E8    SIGMA2_5          RW      0x00000000   noise variance of stream 5
0x0EC    SIGMA2_6          RW      0x00000000   noise variance of stream 6
0x0F0    SIGMA2_7          RW      0x00000000   noise variance of stream 7
0x100    LABEL_Q_0 to 20   RW      0x00000000   Q-axis label table, 21 words
0x200    COUNTER_0 to 15   RO      see below    event counters, 16 words
=======  ================  ======  ===========  ==================================

Word w of a label table (offset 0x080 + 4w or 0x100 + 4w) holds bits
32w + 31 to 32w of the 642-bit table, so word 20 holds only bits 641 and 640
in its bits 1:0. Counter i is at offset 0x200 + 4i.

PARAMS2 and the registers of streams 4 to 7 came with release 2.0, and
KB_PARAMS and KBEST with the K-best mode. They take offsets that the
earlier releases left unmapped, so every earlier register keeps its offset
and format. The unmapped offsets below 0x240 are 0x00C, 0x038 to 0x03C,
0x070 to 0x07C, 0x0D4 to 0x0DC, 0x0F4 to 0x0FC and 0x154 to 0x1FC.

Register fields
~~~~~~~~~~~~~~~

The fields of the status and control registers are listed in the following
table.

==============  ======  ===========  =========================================
Register        Bits    Field        Meaning
==============  ======  ===========  =========================================
PARAMS          7:0     ENGINES      number of search engines
PARAMS          15:8    CONTEXTS     contexts per engine
PARAMS          31:16   SUBCARRIERS  largest vector count N_vec
PARAMS2         3:0     STREAMS      largest stream count N_s
PARAMS2         7:4     ANTENNAS     largest antenna count
KB_PARAMS       3:0     LANES        number of K-best lanes
KB_PARAMS       15:8    CADENCE_MIN  shortest cadence of a K-best descriptor
KB_PARAMS       31:16   LATENCY      lane latency :math:`L_{KB}` in cycles
STATUS          0       PENDING      a derived descriptor is pending
STATUS          1       APPLIED      a descriptor was applied since reset
STATUS          2       SLOT         applied slot written by the last apply
STATUS          11:8    CODE         status code of the last commit
SYMBOL          15:0    INDEX        index the next admitted symbol takes
BANK            2:0     BANK0        state of bank 0
BANK            6:4     BANK1        state of bank 1
BANK            8       ACTIVE       active bank
COMMIT          15:0    APPLY        apply symbol index
COMMIT          16      NEW_CHANNEL  the descriptor flips the channel bank
COMMIT_STATUS   3:0     CODE         status code of the last commit
COUNTER_CLEAR   0       CLEAR        1 clears every counter
==============  ======  ===========  =========================================

PARAMS reads 0x04000410 in the default build (16 engines, 4 contexts, 1,024
subcarriers) and 0x00400402 in the reduced build. PARAMS2 reads 0x00000088
(8 streams, 8 antennas) in both builds. KB_PARAMS reads 0x05400603 in the
default build (3 lanes, a shortest cadence of 6, :math:`L_{KB}` = 1,344) and
0x05401001 in the reduced build (1 lane, a shortest cadence of 16). The
shortest cadence is :math:`\lceil 16 / \mathit{LANES} \rceil`, the rate at
which the lanes together take vectors. The bank states are coded
as free 0, loading 1, loaded 2, active 3 and draining 4. BANK shows the live
state of the channel memory, which after reset is both banks free with
bank 1 active.

The fields of the descriptor shadow are listed in the following table.
Reserved codes are accepted by the write and rejected by the commit check.

==========  ======  ===========  ============================================
Register    Bits    Field        Meaning
==========  ======  ===========  ============================================
CFG         3:0     STREAMS      stream count N_s, 1 to 8
CFG         7:4     ANTENNAS     antenna count, 1 to 8
CFG         8       MMSE         MMSE-augmented QR decomposition
CFG         9       SOFT         soft output (0 is hard output)
CFG         10      EARLY_KEEP   early-stop mode (0 gives ±clip with the
                                 best leaf's signs, 1 keeps the metrics found)
CFG         13:12   BUDGET       budget policy: 0 unlimited, 1 cap, 2 pooled,
                                 3 K-best
MOD         2:0     MOD0         modulation code of stream 0
MOD         6:4     MOD1         modulation code of stream 1
MOD         10:8    MOD2         modulation code of stream 2
MOD         14:12   MOD3         modulation code of stream 3
MOD_HI      2:0     MOD4         modulation code of stream 4
MOD_HI      6:4     MOD5         modulation code of stream 5
MOD_HI      10:8    MOD6         modulation code of stream 6
MOD_HI      14:12   MOD7         modulation code of stream 7
SIGMA2_k    19:0    SIGMA2       noise variance σ²_k, unsigned Q4.16
LLR         15:0    SCALE        LLR scale, unsigned Q8.8
LLR         22:16   CLIP         LLR clip, 1 to 127
LATENCY     15:0    D            latency D in cycles, at least 160
CADENCE     7:0     C            cadence C in cycles, at least 4
CADENCE     26:16   NVEC         vector count N_vec, 1 to SUBCARRIERS
CAP         15:0    CAP          passes per vector
POOL        23:0    POOL         passes per symbol
KBEST       4:0     K            survivors per level of the K-best policy,
                                 1 to 16
==========  ======  ===========  ============================================

The modulation codes are those of the constellation table, 0 (BPSK) to 6
(4096-QAM). Code 7 is reserved. SIGMA2_k stands for SIGMA2_0 to SIGMA2_7.

The budget fields reset to the pooled policy with a pool of 102,400 passes
and a cap of 65,535 passes. The pool is the number of passes that the 16
engines can issue in one symbol period of 6,400 cycles at one pass per engine
and cycle, so the default pool never limits a symbol below the engines'
capacity at the throughput target, and it exceeds the largest first-leaf
reserve (16 levels × 1,024 vectors = 16,384 passes). The cap is the largest
value of the field, so that a descriptor with the default budget passes the
commit check for any stream count.

Commit
~~~~~~

A write to COMMIT commits the shadow registers, with the apply index and the
new-channel flag taken from the written data. The commit is checked in the
cycle after the setup cycle. The checks are made in the order of the
following table, and the first that fails sets its status code. A used
stream is a stream k below the stream count. Code 10 came with release 2.0
and is checked right after code 4. Codes 11 and 12 came with the K-best mode
and are checked right after code 8.

====  ==========  ===========================================================
Code  Name        Commit fails if
====  ==========  ===========================================================
0     OK          (no check failed)
1     STROBE      PSTRB[2:0] of the commit write is not all set
2     PENDING     a descriptor is already pending
3     SHAPE       streams is 0 or above 8, antennas is 0 or above 8, or
                  streams is above antennas
4     MODULATION  a used stream has modulation code 7
10    WIDE_MOD    streams is above 4 and a used stream has a modulation
                  code above 3 (above 64-QAM)
5     NOISE       SOFT or MMSE is set and a used stream has σ² = 0
6     TIMING      D < 160, C < 4, N_vec = 0 or N_vec above SUBCARRIERS
7     CLIP        the clip is 0
8     BUDGET      the policy is cap or pooled and CAP is below 2 N_s, or
                  the policy is pooled and POOL is below 2 N_s N_vec
11    KBEST_K     the policy is K-best and K is 0 or above 16
12    KBEST_RATE  the policy is K-best and C is below the shortest cadence
                  of KB_PARAMS, or D is below 1,504 (:math:`L_{KB}` + 160)
9     APPLY       (apply index − SYMBOL) modulo :math:`2^{16}` is at least
                  :math:`2^{15}`
====  ==========  ===========================================================

The checks use the values of the pending flag and of SYMBOL in cycle s + 1.
At the edge that ends cycle s + 1 a failed commit writes its code into
COMMIT_STATUS and raises the commit-error interrupt source, and the access
completes in cycle s + 2 with PSLVERR. A failed commit changes nothing else,
and the descriptor that was pending before stays pending.

A commit that passes is checked once more in cycle s + 2, for code 9 alone
and against SYMBOL in cycle s + 2, because a symbol admitted in cycle s + 1
moves SYMBOL on. If this check fails, the code is written at the edge that
ends cycle s + 2, the commit-error interrupt source is raised and the access
completes in cycle s + 3 with PSLVERR. Nothing else changes.

A commit that passes both checks copies the shadow registers, the apply index and the
new-channel flag into the pending descriptor at the edge that ends cycle
s + 2, and starts the derivation. At the edge that ends cycle s + 84 the
derived values are complete, the pending flag is set, COMMIT_STATUS is
written with code 0 and the channel-path parameters are updated. PREADY is
high in cycle s + 85, where the access completes without error. The pending
flag is therefore never seen before the derivation has finished.

The input unit learns of a commit in progress from ``commit_o`` (type
``sit_commit_t``). ``commit_o.busy`` is high from cycle s + 1 to the cycle
before PREADY rises, that is in cycles s + 1 to s + 84 of an accepted
commit, and ``commit_o.apply_idx`` holds the apply index of the commit in
those cycles. Both are registers. The input unit holds back a symbol start
to which the commit would apply (Input, section Admission, rule descriptor
ready), so the descriptor applies at exactly its symbol.

The channel-path parameters (stream and antenna counts, MMSE enable, σ² and
σ of every stream) are those of the most recently accepted commit. They are
zero after reset, and a channel upload takes them at its first beat.

Derivation
~~~~~~~~~~

The derivation computes three values for every used stream k from σ²_k, the
LLR scale s and the clip c. Unused streams derive zero. All quantities below
are the unsigned integers held in the registers, and the results are in the
formats of the number format table.

===================  =======================================================
Value                Integer result
===================  =======================================================
σ_k (Q4.16)          :math:`\lfloor \sqrt{2^{16} \sigma^2_k} \rceil`
m_k (Q20.12)         :math:`\lfloor 2^{20} s / \sigma^2_k \rceil`,
                     saturated to :math:`2^{32} - 1`
clip_k (Q20.20)      :math:`\lceil 2^{32} c / m_k \rceil`
===================  =======================================================

Here :math:`\lfloor x \rceil` denotes rounding to the nearest integer and
:math:`\lceil x \rceil` rounding up. Neither the square root nor the
multiplier quotient can lie exactly halfway between two integers, because
σ²_k is below :math:`2^{20}`. With r the integer square root, σ_k is r plus
one when the remainder :math:`2^{16}\sigma^2_k - r^2` exceeds r. The
multiplier adds one to the quotient when twice the remainder is at least
σ²_k. The clip radius is computed from the rounded multiplier and rounded
up, so a metric difference of clip_k always gives an LLR magnitude of at
least c.

Two divisions by zero are defined. A stream with σ²_k = 0 gets
:math:`m_k = 2^{32} - 1`, and a stream with :math:`m_k = 0` (a zero scale)
gets :math:`clip_k = 2^{40} - 1`. Apart from these, only m_k can saturate,
because σ_k is at most :math:`2^{18}` and clip_k is below :math:`2^{39}`.

The eight streams are derived in parallel by eight units. Each unit has a
restoring divider that produces one quotient bit per cycle and a square-root
unit that produces one root bit per cycle. The divider has a 40-bit
dividend. The multiplier takes 40 divider cycles and one rounding cycle, and
the clip radius takes another 40 and one, while the square root runs beside
the first division. The derivation therefore takes 82 cycles whatever the
values and the stream count, from the edge that ends cycle s + 2 to the
edge that ends cycle s + 84.

Applied descriptors
~~~~~~~~~~~~~~~~~~~

In the cycle in which the input applies the pending descriptor to a symbol,
it names one of the two applied slots. At the edge that ends that cycle the
pending descriptor and its derived values are copied into that slot, the
pending flag is cleared and the APPLIED interrupt source is raised. STATUS
shows the slot in its SLOT field. Applied slots are zero after reset.

Interrupts
~~~~~~~~~~

The ``irq`` output is high while any bit of IRQ_STATUS & IRQ_ENABLE is set.
A source bit is set at the edge that ends the cycle of its event, so ``irq``
rises in the next cycle. The bits 0 to 12 have the index of the counter of
the same event. The sources are listed in the following table.

====  ==============  ==================================================
Bit   Name            Set by
====  ==============  ==================================================
0     FRAMING         framing error
1     BANK            bank error
2     CHAN_NOT_READY  vector erased because its channel is not ready
6     LATE_DISPATCH   vector not dispatched by its latest dispatch time
7     DEADLINE        search stopped at its deadline
8     BUDGET          search stopped by the budget or a yield
9     NO_LEAF         search stopped before any leaf
10    LATE_RESULT     result arrived after its slot
11    MISSING         missing output beat
12    DROP            output beats of a symbol dropped
16    APPLIED         pending descriptor applied to a symbol
17    COMMIT_ERROR    commit failed a check
====  ==============  ==================================================

Counters
~~~~~~~~

Every event of the following table increments its 32-bit counter by one at
the edge that ends the cycle of the event. The counters saturate at
:math:`2^{32} - 1` and are zero after reset. Counter 14 holds the smallest margin, in cycles, between
the write of a result into the reorder buffer and the slot of that result.
It is all ones after reset and after a clear.

=====  ==============  ==================================================
Index  Name            Event
=====  ==============  ==================================================
0      FRAMING         framing error
1      BANK            bank error
2      CHAN_NOT_READY  vector erased because its channel is not ready
3      HOLD            cycle in which a symbol's first beat is held
4      SYMBOLS         symbol admitted
5      VECTORS_IN      data vector accepted
6      LATE_DISPATCH   vector not dispatched by its latest dispatch time
7      DEADLINE        stop issued at a deadline
8      BUDGET          result stopped by the budget or a yield
9      NO_LEAF         result without any leaf
10     LATE_RESULT     result arrived after its slot
11     MISSING         missing output beat
12     DROP            symbol dropped at the output
13     VECTORS_OUT     output beat shown
14     MIN_MARGIN      smallest margin, in cycles
15     POOL_EXHAUSTED  budget pool exhausted (``pool_exhausted`` of the
                       dispatch unit)
=====  ==============  ==================================================

A write of 1 to COUNTER_CLEAR with its setup cycle in cycle s clears every
counter at the edge that ends cycle s + 1. Events of cycle s + 1 are lost,
and counters read zero from cycle s + 2 until the next event.

Simultaneous requests
~~~~~~~~~~~~~~~~~~~~~

The outcome of every pair of requests that can meet in one cycle is listed
in the following table.

===============================================  ===========================
Requests in the same cycle                       Outcome
===============================================  ===========================
IRQ_STATUS clear and a new event of that bit     the bit stays set
counter clear and an event or a margin update    the counter is cleared, the
                                                 event is lost
apply of the pending descriptor and the check    the check fails with code 2
of a commit
symbol admitted in the setup cycle s of a        SYMBOL counts the symbol in
commit                                           s + 1, so a commit with the
                                                 apply index of that symbol
                                                 fails with code 9 in s + 1
symbol admitted in the check cycle s + 1 of a    the symbol takes the
commit                                           descriptor applied before, and
                                                 a commit with the apply index
                                                 of that symbol fails with
                                                 code 9 in its second check
symbol start offered in cycles s + 2 to s + 84   held while the commit's
of a commit                                      descriptor would apply to it,
                                                 then admitted with it (rule
                                                 descriptor ready)
shadow write and a commit                        cannot meet, because the
                                                 port has one access at a time
===============================================  ===========================

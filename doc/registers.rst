The registers are 32 bits wide and are placed at word addresses in a 64 KiB
byte address space. Bits 1 and 0 of PADDR are ignored. Every access completes
in two cycles without wait states. A read returns the register as it was at the
end of the setup phase, and a write takes effect at the end of the access phase.
A write updates only the bytes selected by PSTRB. Reserved bits read as zero and
ignore writes, and a write to a read-only register is accepted without effect.
An access to an address that is not in the map gets PSLVERR, its write has no
effect and its read returns zero.

Most units read the register itself when they sample a field, so they see a
write from the first cycle after the access phase. eu_seq and eu_rec hold
copies of their registers instead, loaded every cycle, and see a write from the
cycle that the following table gives, where cycle 1 is the first cycle after
the access phase. No register has a shadow copy that waits for an event to
apply.

================ ============================================================= =====
Unit             Registers                                                     Cycle
================ ============================================================= =====
eu_seq           RETRY_COUNT, RETRY_Pp_LO and _HI, SOFT_DELTA, BREAK_EVEN,     2
                 HOST_LIMIT, PATROL_CAP, DIE_CREDITS
eu_seq           DEADLINE_DEFAULT, DEADLINE_GUARD                              3
eu_rec           REC_BASE_LO, REC_BASE_HI, REC_BLOCK_BITS                      2
Other units      Every field they sample                                       1
================ ============================================================= =====

The access codes are RW (read and write), RO (read only), W1C (read, and
write one to clear) and WO (write only, reads as zero).

4.1 Register Map
~~~~~~~~~~~~~~~~

The registers are listed in the following table. Offsets are byte offsets in
hexadecimal. A reset value of "build" depends on the build parameters (section
4.2), and "input" marks a register that reflects a status level of a unit.

====== ================= ====== ========== ===========================================================
Offset Name              Access Reset      Description
====== ================= ====== ========== ===========================================================
0x0000 ID                RO     0x45554C44 Identity word
0x0004 BUILD_UNITS       RO     build      Decoder, accumulator and section counts
0x0008 BUILD_JOBS        RO     build      Job table entries and dies addressed
0x000C BUILD_SLOTS       RO     build      Hard slots of each pool
0x0010 BUILD_RECORDS     RO     build      Record cache entries
0x0100 IRQ_STATUS        W1C    0x00000000 Interrupt status
0x0104 IRQ_ENABLE        RW     0x00000000 Interrupt enable
0x0200 RETRY_COUNT       RW     0x00000008 Retry reads of the ladder
0x0204 SOFT_DELTA        RW     0x00000004 Soft sensing delta
0x0208 BREAK_EVEN        RW     0x00000000 Break-even threshold
0x020C ERASED_ZEROS      RW     0x00000200 Erased zero-count threshold
0x0220 RETRY_P0_LO       RW     0xF0F4F8FC Retry offsets 0 to 3 of page type 0
0x0224 RETRY_P0_HI       RW     0xE0E4E8EC Retry offsets 4 to 7 of page type 0
0x0228 RETRY_P1_LO       RW     0xF0F4F8FC Retry offsets 0 to 3 of page type 1
0x022C RETRY_P1_HI       RW     0xE0E4E8EC Retry offsets 4 to 7 of page type 1
0x0230 RETRY_P2_LO       RW     0xF0F4F8FC Retry offsets 0 to 3 of page type 2
0x0234 RETRY_P2_HI       RW     0xE0E4E8EC Retry offsets 4 to 7 of page type 2
0x0238 RETRY_P3_LO       RW     0xF0F4F8FC Retry offsets 0 to 3 of page type 3
0x023C RETRY_P3_HI       RW     0xE0E4E8EC Retry offsets 4 to 7 of page type 3
0x0300 BF_LIMITS         RW     0x00000428 Iteration and stall limits
0x0304 BF_BOUND0         RW     0x00000020 Syndrome weight bound 0
0x0308 BF_BOUND1         RW     0x00000100 Syndrome weight bound 1
0x030C BF_BOUND2         RW     0x00000400 Syndrome weight bound 2
0x0310 BF_THRESH0        RW     0x00020203 Flip thresholds of level 0
0x0314 BF_THRESH1        RW     0x00020203 Flip thresholds of level 1
0x0318 BF_THRESH2        RW     0x00020304 Flip thresholds of level 2
0x031C BF_THRESH3        RW     0x00020304 Flip thresholds of level 3
0x0320 MS_LIMITS         RW     0x00000014 Min-sum iteration limit and offset
0x0400 TICK_PRESCALE     RW     0x00000190 Clock cycles a microsecond
0x0404 DEADLINE_DEFAULT  RW     0x000186A0 Default deadline in microseconds
0x0408 DEADLINE_GUARD    RW     0x00000000 Deadline guard in microseconds
0x040C TIME_US           RO     0x00000000 Microsecond counter
0x0500 HOST_LIMIT        RW     build      Host share of the job table
0x0504 PATROL_CAP        RW     0x00000008 Patrol jobs at most
0x0508 DIE_CREDITS       RW     0x00000002 Descriptor credits a die
0x0600 REC_BASE_LO       RW     0x00000000 Record table base, address bits 31 to 0
0x0604 REC_BASE_HI       RW     0x00000000 Record table base, address bits 39 to 32
0x0608 REC_BLOCK_BITS    RW     0x0000000C Block field width of the record address
0x0610 REC_CMD           RW     0x00000000 Firmware record command
0x0614 REC_WDATA         RW     0x00000000 Record for a firmware write
0x0618 REC_STATUS        RO     0x00000000 Firmware record command status
0x061C REC_RDATA         RO     0x00000000 Record of the last firmware read
0x0620 REC_ERR_ADDR      RO     0x00000000 Block of the most recent record error response
0x0700 FREE_SLOTS        RO     input      Free hard slots of each pool
0x0704 JOBS              RO     input      Job table occupancy
0x0708 SECTIONS_FREE     RO     input      Free result buffer sections
0x070C REC_STATE         RO     input      Record cache activity
0x0710 DIE_IDLE_LO       RO     input      Idle dies 0 to 31
0x0714 DIE_IDLE_HI       RO     input      Idle dies 32 to 63
0x0718 DIE_CREDITS_OUT   RO     input      Die credits outstanding
0x071C REBUILD_STATE     RO     input      Number of stripe accumulators held by a rebuild
0x0800 STAT_CTRL         WO     0x00000000 Statistics control
0x0840 STAT_n            RO     0x00000000 Statistics counters, n = 0 to 28 at 0x0840 + 4n
0x0900 PATROL_CTRL       RW     0x00000000 Patrol pass control and list length
0x0904 PATROL_PAGES      RW     0x00000100 Pages of a patrolled block
0x0908 PATROL_STATUS     RO     0x00000000 Patrol pass status
0x0A00 STRIPE_Gg_LO      RW     0x00000000 Member dies 0 to 31 of group g, g = 0 to 15 at 0x0A00 + 16g
0x0A04 STRIPE_Gg_HI      RW     0x00000000 Member dies 32 to 63 of group g at 0x0A04 + 16g
0x0A08 STRIPE_Gg_PARITY  RW     0x00000000 Parity die of group g at 0x0A08 + 16g
0x1000 LLR_Tt_LO         RW     0x1C041C0C LLR table t, codes 0 to 3, t = 0 to 63 at 0x1000 + 8t
0x1004 LLR_Tt_HI         RW     0x14041C04 LLR table t, codes 4 to 7, t = 0 to 63 at 0x1004 + 8t
0x1800 PATROL_LIST_i     RW     0x00000000 Patrol list entry i, i = 0 to 63 at 0x1800 + 4i
====== ================= ====== ========== ===========================================================

4.2 Identity and Build
~~~~~~~~~~~~~~~~~~~~~~

ID reads 0x45554C44 in every build. The build registers report the parameters
of the functional specification (section 1), and their fields are listed in
the following table with the values of both builds.

============= ============= ===== ===== ===== ============================
Register      Field         Bits  Large Small Description
============= ============= ===== ===== ===== ============================
BUILD_UNITS   NUM_BF        7:0   4     1     Bit-flipping decoders
BUILD_UNITS   NUM_MS        15:8  2     1     Min-sum decoders
BUILD_UNITS   NUM_ACC       23:16 2     1     Stripe accumulators
BUILD_UNITS   NUM_SECTIONS  31:24 4     2     Result buffer sections
BUILD_JOBS    NUM_JOBS      15:0  256   64    Job table entries
BUILD_JOBS    NUM_DIES      31:16 64    32    Dies addressed
BUILD_SLOTS   NORMAL        7:0   48    10    Normal pool hard slots
BUILD_SLOTS   SOFT          15:8  8     2     Soft pool hard slots
BUILD_SLOTS   REBUILD       23:16 8     4     Rebuild pool hard slots
BUILD_RECORDS ENTRIES       31:0  2048  512   Record cache entries
============= ============= ===== ===== ===== ============================

4.3 Interrupts
~~~~~~~~~~~~~~

A status bit is set by its event and stays set until software writes one to
it. An event in the same cycle as the clear of its bit leaves the bit set. The
``irq`` output is high while any status bit is set together with its bit in
IRQ_ENABLE. IRQ_ENABLE has the same layout as IRQ_STATUS, and the status bits
are listed in the following table.

=== ============== ==================================================================
Bit Field          Set by
=== ============== ==================================================================
0   PROTOCOL_ERROR A plane for a job that expects none, or a plane not expected
1   READ_FAIL      A plane with the read-error flag or a wrong beat count
2   LATE_PLANE     A plane drained because its job had ended
3   MISCORRECTION  A CRC guard failure after a decoder reported success
4   DUP_CLAIM      A completion claim dropped because its job had completed
5   UNCORRECTABLE  An uncorrectable completion
6   DEADLINE       A deadline completion
7   RECORD_ERROR   A record fetch or write-back error response
8   ENC_LENGTH     An encoder input of the wrong length
9   FW_DONE        The end of a firmware record command (section 4.8)
10  PATROL_DONE    The end of a patrol pass (section 4.11)
11  REBUILD_GUARD  A CRC guard failure of a rebuilt codeword
=== ============== ==================================================================

4.4 Ladder
~~~~~~~~~~

The ladder registers control the retry, soft and break-even behaviour of the
recovery ladder. Their fields are listed in the following table.

============= ========= ===== ===== =========================================================
Register      Field     Bits  Reset Description
============= ========= ===== ===== =========================================================
RETRY_COUNT   COUNT     3:0   8     Retry reads R before the soft rung, a value over 8 is stored as 8
SOFT_DELTA    DELTA     7:0   4     Soft sensing delta d in DAC steps
BREAK_EVEN    PAGES     11:0  0     Page error count at which reads start with two sensings, 0 is off
ERASED_ZEROS  ZEROS     15:0  512   Zero count at or below which a plane is erased
============= ========= ===== ===== =========================================================

The retry table holds 8 offsets for each of the 4 page types, one byte each in
two's complement DAC steps. Entry e of page type p is byte e mod 4 of
RETRY_Pp_LO (e = 0 to 3) or RETRY_Pp_HI (e = 4 to 7), so the register of the
entry is at offset 0x0220 + 8p + 4 (e / 4) and the entry occupies bits
8 (e mod 4) + 7 to 8 (e mod 4). Every entry resets to -4 (e + 1), which is -4,
-8 and so on down to -32. The fields are listed in the following table.

============= ======= ===== ===== ============================
Register      Field   Bits  Reset Description
============= ======= ===== ===== ============================
RETRY_Pp_LO   ENTRY0  7:0   0xFC  Offset of retry 1
RETRY_Pp_LO   ENTRY1  15:8  0xF8  Offset of retry 2
RETRY_Pp_LO   ENTRY2  23:16 0xF4  Offset of retry 3
RETRY_Pp_LO   ENTRY3  31:24 0xF0  Offset of retry 4
RETRY_Pp_HI   ENTRY4  7:0   0xEC  Offset of retry 5
RETRY_Pp_HI   ENTRY5  15:8  0xE8  Offset of retry 6
RETRY_Pp_HI   ENTRY6  23:16 0xE4  Offset of retry 7
RETRY_Pp_HI   ENTRY7  31:24 0xE0  Offset of retry 8
============= ======= ===== ===== ============================

4.5 Bit-Flipping Decoder
~~~~~~~~~~~~~~~~~~~~~~~~

The decoder registers set the limits, weight bounds and threshold table of the
functional specification (section 6). Level l of the threshold table is
BF_THRESHl, and its fields give the threshold of each column class. The fields
are listed in the following table.

============= =========== ===== ======= ========================================================
Register      Field       Bits  Reset   Description
============= =========== ===== ======= ========================================================
BF_LIMITS     MAX_ITER    5:0   40      Iteration limit, values over 40 act as 40
BF_LIMITS     STALL_LIMIT 13:8  4       Iterations without a new lowest weight before a stall, 0 is off
BF_BOUND0     WEIGHT      12:0  32      Weight bound 0
BF_BOUND1     WEIGHT      12:0  256     Weight bound 1
BF_BOUND2     WEIGHT      12:0  1024    Weight bound 2
BF_THRESHl    CLASS0      2:0   3 3 4 4 Threshold of weight-4 columns, levels 0 to 3
BF_THRESHl    CLASS1      10:8  2 2 3 3 Threshold of column 129, levels 0 to 3
BF_THRESHl    CLASS2      18:16 2 2 2 2 Threshold of columns 130 to 144, levels 0 to 3
============= =========== ===== ======= ========================================================

4.5.1 Min-Sum Decoder and LLR Tables
''''''''''''''''''''''''''''''''''''

MS_LIMITS sets the iteration limit and the offset of the min-sum decoder
(functional specification, section 7). Its fields are listed in the following
table.

========= ======== ===== ===== ================================================
Register  Field    Bits  Reset Description
========= ======== ===== ===== ================================================
MS_LIMITS MAX_ITER 5:0   20    Iteration limit, values over 20 act as 20
MS_LIMITS OFFSET   12:8  0     Offset subtracted from the log-sum magnitudes
========= ======== ===== ===== ================================================

Each of the 64 LLR tables maps the 8 soft codes to signed 5-bit LLRs, one
byte a code. Code c of table t is held in bits 8 (c mod 4) + 4 to 8 (c mod 4)
of LLR_Tt_LO (c = 0 to 3) or LLR_Tt_HI (c = 4 to 7), in two's complement, and
the upper three bits of each byte read as zero. Every table resets to the
entries of the following table, which give the strong values to the codes
whose three sensings agree and take the sign from the hard bit.

==== ========================== =====
Code Planes 2, 1, 0             Reset
==== ========================== =====
0    0 0 0                      +12
1    0 0 1                      -4
2    0 1 0                      +4
3    0 1 1                      -4
4    1 0 0                      +4
5    1 0 1                      -4
6    1 1 0                      +4
7    1 1 1                      -12
==== ========================== =====

4.6 Deadlines
~~~~~~~~~~~~~

TIME_US counts microseconds from reset and wraps at 2^32. It advances by one
every TICK_PRESCALE clock cycles, and a prescaler of 0 acts as 1. A write to
TICK_PRESCALE applies to the tick in progress. The fields are listed in the
following table.

================ ======== ===== ====== ======================================
Register         Field    Bits  Reset  Description
================ ======== ===== ====== ======================================
TICK_PRESCALE    CYCLES   15:0  400    Clock cycles a microsecond tick
DEADLINE_DEFAULT DEFAULT  31:0  100000 Deadline of a request whose field is 0
DEADLINE_GUARD   GUARD    31:0  0      Microseconds before a deadline at which a job ends
TIME_US          TIME     31:0  0      Microseconds since reset
================ ======== ===== ====== ======================================

4.7 Job Table
~~~~~~~~~~~~~

The job table registers share the table and the dies between requesters. The
reset value of HOST_LIMIT is NUM_JOBS minus 4 entries for each stripe
accumulator. The fields are listed in the following table.

============ ======= ===== ====================== =====================================================================
Register     Field   Bits  Reset                  Description
============ ======= ===== ====================== =====================================================================
HOST_LIMIT   LIMIT   8:0   248 large, 60 small    Host jobs at most, values over the reset value act as the reset value
PATROL_CAP   CAP     8:0   8                      Patrol jobs at most
DIE_CREDITS  CREDITS 2:0   2                      Descriptors outstanding on a die at most
============ ======= ===== ====================== =====================================================================

4.8 Record Table
~~~~~~~~~~~~~~~~

The record table registers give the placement of the block records in DRAM
(functional specification, section 9), and the command registers let software
read, write and reset a record and flush the cache.

A write to REC_CMD starts a command and sets REC_STATUS.BUSY. The command uses
the die and block of REC_CMD, and a write takes the record that REC_WDATA holds
when REC_CMD is written. A read and a flush end when the record cache answers,
and a write and a reset end when the cache itself takes them at its firmware
port. Until then a command can wait in the arbiter that the firmware shares
with patrol, for example while the cache clears its tags after reset. Every
record operation that the sequencer hands to the cache after BUSY reads clear
therefore takes effect after the write or reset. At the end BUSY is cleared, ERR is
updated and IRQ_STATUS.FW_DONE is set, and a read also loads REC_RDATA. A
write to REC_CMD while BUSY is set is ignored.

REC_ERR_ADDR is loaded at every record error response, the event that also sets
IRQ_STATUS.RECORD_ERROR and counts STAT_RECORD_ERROR. It holds the die and
block of that record, split from the table row with the REC_BLOCK_BITS value
of the time, so BLOCK keeps only the low REC_BLOCK_BITS bits. A fetch error
leaves the default record in the cache. A write-back error loses the update,
and firmware can rewrite the record with a REC_CMD write. The fields are
listed in the following table.

============== =========== ===== ===== ===================================================================
Register       Field       Bits  Reset Description
============== =========== ===== ===== ===================================================================
REC_BASE_LO    ADDR        31:0  0     Table base byte address, bits 31 to 0
REC_BASE_HI    ADDR        7:0   0     Table base byte address, bits 39 to 32
REC_BLOCK_BITS BITS        4:0   12    Low block bits kept in the record address, values over 16 act as 16
REC_CMD        OP          1:0   0     0 read, 1 write, 2 reset to the default record, 3 flush
REC_CMD        DIE         13:8  0     Die of the record
REC_CMD        BLOCK       31:16 0     Block of the record
REC_STATUS     BUSY        0     0     A command is running
REC_STATUS     ERR         1     0     Error flag of the last response, 0 after a write or reset
REC_ERR_ADDR   WRITE       0     0     1 for a write-back error, 0 for a fetch error
REC_ERR_ADDR   DIE         13:8  0     Die of the record
REC_ERR_ADDR   BLOCK       31:16 0     Block of the record
============== =========== ===== ===== ===================================================================

REC_WDATA and REC_RDATA hold a record in the layout of the following table.

=========== ===== ==============================================================
Field       Bits  Description
=========== ===== ==============================================================
BEST_RETRY  3:0   Best retry index, 0 to 8, 0 for offset 0. 9 to 15 are reserved
LLR_FIELD   7:4   LLR table field
ERROR_PAGES 19:8  Pages with errors in the last patrol pass
DETECTED    20    Detected flag
RESERVED    31:21 Kept with the record
=========== ===== ==============================================================

4.9 Status
~~~~~~~~~~

The status registers show levels of the units at the time of the read. Bit d
of DIE_IDLE_LO is die d and bit d of DIE_IDLE_HI is die 32 + d. The fields are
listed in the following table.

=============== ============= ===== ===============================================
Register        Field         Bits  Description
=============== ============= ===== ===============================================
FREE_SLOTS      NORMAL        6:0   Free normal pool hard slots
FREE_SLOTS      SOFT          14:8  Free soft pool hard slots
FREE_SLOTS      REBUILD       22:16 Free rebuild pool hard slots
JOBS            USED          8:0   Job table entries in use
JOBS            RECOVERING    24:16 Jobs past the hard rung
SECTIONS_FREE   SECTIONS      2:0   Free result buffer sections
REC_STATE       MSHRS         4:0   Record misses outstanding
REC_STATE       BUSY          8     Record cache busy, also during the reset sweep
REC_STATE       FLUSH_BUSY    9     Record flush in progress
DIE_IDLE_LO     IDLE          31:0  Dies 0 to 31 idle
DIE_IDLE_HI     IDLE          31:0  Dies 32 to 63 idle
DIE_CREDITS_OUT CREDITS       8:0   Die credits held by the channel sequencer
REBUILD_STATE   ACC_BUSY      1:0   Number of stripe accumulators held by a rebuild
=============== ============= ===== ===============================================

4.10 Statistics
~~~~~~~~~~~~~~~

Each counter counts the cycles in which its event is reported and holds at
0xFFFFFFFF instead of wrapping. Writing one to STAT_CTRL.CLEAR sets every
counter to zero, and an event in the cycle of the clear is not counted. The
control field is given in the following table.

========= ===== ===== ====== =======================================
Register  Field Bits  Access Description
========= ===== ===== ====== =======================================
STAT_CTRL CLEAR 0     WO     Write one to clear every counter
========= ===== ===== ====== =======================================

The counters are listed in the following table.

====== === ===================== ==================================================================================================================
Offset n   Name                  Event
====== === ===================== ==================================================================================================================
0x0840 0   STAT_PROTOCOL_ERROR   Protocol error (as IRQ_STATUS.PROTOCOL_ERROR)
0x0844 1   STAT_READ_FAIL        Failed read (as IRQ_STATUS.READ_FAIL)
0x0848 2   STAT_LATE_PLANE       Late plane drained (as IRQ_STATUS.LATE_PLANE)
0x084C 3   STAT_PLANE_STORED     Plane stored in a slot, hard or sensing. A failed plane is not counted
0x0850 4   STAT_CPL_CLEAN        Clean bypass completion
0x0854 5   STAT_CPL_CORRECTED    Decoded completion
0x0858 6   STAT_CPL_STATUS       Status completion
0x085C 7   STAT_MISCORRECTION    Miscorrection (as IRQ_STATUS.MISCORRECTION)
0x0860 8   STAT_DUP_CLAIM        Dropped duplicate claim (as IRQ_STATUS.DUP_CLAIM)
0x0864 9   STAT_DEC_FAIL         Decoder failure
0x0868 10  STAT_ACCEPTED         Request accepted
0x086C 11  STAT_RETRY            Retry read issued
0x0870 12  STAT_UNCORRECTABLE    Uncorrectable completion
0x0874 13  STAT_DEADLINE         Deadline completion
0x0878 14  STAT_ERASED           Erased completion
0x087C 15  STAT_REC_HIT          Record operation other than a flush that finds its block in a cache way
0x0880 16  STAT_REC_MISS         Record operation other than a flush that finds its block in no cache way, one that joins a miss in flight included
0x0884 17  STAT_REC_WRITEBACK    Record write-back
0x0888 18  STAT_RECORD_ERROR     Record error response (as IRQ_STATUS.RECORD_ERROR)
0x088C 19  STAT_ENC_DONE         Codeword encoded
0x0890 20  STAT_ENC_LENGTH_ERROR Encoder length error (as IRQ_STATUS.ENC_LENGTH)
0x0894 21  STAT_REBUILD_START    Accumulator taken by a rebuild
0x0898 22  STAT_REBUILT          Rebuilt codeword sent to the guard
0x089C 23  STAT_REBUILD_FAIL     Rebuild ended without a rebuilt codeword
0x08A0 24  STAT_MEMBER           Member job requested
0x08A4 25  STAT_PATROL_READ      Patrol job admitted, a skipped block's lookup included
0x08A8 26  STAT_PATROL_BLOCK     Patrol result written for a block
0x08AC 27  STAT_PATROL_PASS      Patrol pass ended
0x08B0 28  STAT_REBUILD_GUARD    Rebuild guard failure (as IRQ_STATUS.REBUILD_GUARD)
====== === ===================== ==================================================================================================================

4.11 Patrol and Stripe Groups
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The patrol registers hold the list of blocks that patrol reads and control its
passes (functional specification, section 10.1). A write of one to START
begins a pass at list entry 0 when PATROL_STATUS.BUSY is clear and is ignored
otherwise. A write of one to STOP ends a running pass: no further patrol read is
requested, reads in flight finish, and blocks not yet covered get no record
write. Both read as zero. Each write of one reaches eu_patrol as a pulse of
one cycle, in the cycle after the access phase, and START while a pass runs is
dropped there. START and STOP take effect only when byte 0 is written, so a
write of byte 1 alone changes LENGTH without a pulse.

A LENGTH above 64 is stored as 64, and a PAGES value above 4,096 is stored as
4,096. A PATROL_PAGES value of zero reads back as zero and is given to patrol
as one. The list and the page count are sampled when a cursor takes an entry.
The fields are listed in the following table.

================ ======= ===== ====== ================================================
Register         Field   Bits  Access Description
================ ======= ===== ====== ================================================
PATROL_CTRL      START   0     W      Write one to begin a pass
PATROL_CTRL      STOP    1     W      Write one to end the running pass
PATROL_CTRL      LENGTH  14:8  RW     List entries in use, 0 to 64
PATROL_PAGES     PAGES   12:0  RW     Pages of every listed block, 1 to 4,096
PATROL_STATUS    BUSY    0     RO     A pass runs
PATROL_STATUS    NEXT    14:8  RO     Next list entry to be taken, LENGTH after a pass
PATROL_STATUS    PASSES  31:16 RO     Passes ended since reset, wrapping
PATROL_LIST_i    BLOCK   15:0  RW     Block of entry i
PATROL_LIST_i    DIE     21:16 RW     Die of entry i
================ ======= ===== ====== ================================================

The stripe-group registers give the member dies of each of the 16 stripe
groups (functional specification, section 10.2). Bit d of STRIPE_Gg_LO is die
d and bit d of STRIPE_Gg_HI is die 32 + d. A group has at most 32 members, and
a rebuild samples its group when it takes an accumulator, as the registers
stood one cycle before. The fourth word of a group (0x0A0C + 16g) is not
mapped. The fields are listed in the following table.

================ ======= ===== ====== ================================================
Register         Field   Bits  Access Description
================ ======= ===== ====== ================================================
STRIPE_Gg_LO     MEMBERS 31:0  RW     Dies 0 to 31 that are members of group g
STRIPE_Gg_HI     MEMBERS 31:0  RW     Dies 32 to 63 that are members of group g
STRIPE_Gg_PARITY DIE     5:0   RW     Die of group g that holds parity
================ ======= ===== ====== ================================================

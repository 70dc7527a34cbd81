=============================================
Eupheme-LDPC Read-Recovery Subsystem
=============================================

Functional Specification
========================

1 Design
--------

Eupheme-LDPC sits between the flash channel sequencer and the host DMA of an
NVMe controller. Every 4 KiB codeword is screened by syndrome and two CRC-16
checks while it streams in. A clean codeword leaves for the host straight from
its input slot. A codeword with errors climbs a recovery ladder of hard
decoding, re-reads at retry offsets, soft sensing with min-sum decoding and
die-parity rebuild, and every job ends with exactly one completion. A
write-path encoder produces the codewords that the dies store.

The detect-first method follows "CDF-LDPC: A New Error Correction Method for
SSD to Improve the Read Performance" (sections 3.1 to 3.3). The code itself,
the CRC placement and the recovery ladder are the project's own.

The design has one clock (400 MHz) and one synchronous active-low reset. The
two shipped builds differ only in parameters of ``eu_top``, as the following
table shows.

============================== =========== ===========
Parameter                      Large build Small build
============================== =========== ===========
Bit-flipping decoders          4           1
Min-sum decoders               2           1
Job table entries              256         64
Normal hard slots              48          10
Soft slots (with hard slots)   8           2
Rebuild hard slots             8           4
Stripe accumulators            2           1
Record cache entries (4-way)   2,048       512
Record misses outstanding      16          16
Dies addressed                 64          32
Result buffer sections         4           2
============================== =========== ===========

2 Code and Data Format
----------------------

2.1 Code
~~~~~~~~

The code is quasi-cyclic with circulant size Z = 256 and a base matrix of 16
rows and 145 columns, giving n = 37,120 and k = 33,024 bits. The base matrix is
the constant table of ``eu_code_pkg``. Columns 0 to 127 hold user data,
column 128 holds metadata and both CRCs, and columns 129 to 144 hold parity.
Systematic columns have weight 4. Column 129 has weight 3 with shift 1 in rows
0 and 15 and shift 0 in row 7. Column 130 + j (j = 0 to 14) has shift 0 in rows
j and j + 1. Row weights differ by at most one, and the matrix has no cycle of
length four.

A circulant of shift s is the matrix P^s with a one at row m and column
(m + s) mod 256. Check m of base row r therefore covers bit (m + s) mod 256 of
each column c with a circulant of shift s in row r, and the syndrome is

    S[r][m] = XOR over circulants (r, c, s) of x[c][(m + s) mod 256]

where x[c][k] is bit k of column c.

2.2 Beat layout
~~~~~~~~~~~~~~~

Codeword bit i = 256 c + k travels in beat i / 512 and lane i mod 512, so beat
b carries column 2b in lanes 0 to 255 and column 2b + 1 in lanes 256 to 511. A
codeword is 73 beats. Beat 72 carries column 144 in lanes 0 to 255; its upper
half is zero on every output and is ignored on every input.

User byte j (0 to 4,095) occupies codeword bits 8j to 8j + 7 with its least
significant bit at the lower index. Column 128 (beat 64, lanes 0 to 255) is laid
out as the following table shows.

=========== ==================================
Lanes       Contents
=========== ==================================
0 to 111    Metadata bytes 0 to 13
112 to 223  Metadata bytes 14 to 27
224 to 239  CRC-A, register bit q in lane 224 + q
240 to 255  CRC-B, register bit q in lane 240 + q
=========== ==================================

Metadata byte j occupies lanes 8j to 8j + 7 of beat 64, least significant bit
first.

2.3 CRC
~~~~~~~

Both CRCs use the polynomial 0xd175 in Koopman's notation, which is
x^16 + x^15 + x^13 + x^9 + x^7 + x^6 + x^5 + x^3 + x + 1 (0xA2EB with the x^16
term implied). The polynomial holds Hamming distance 4 up to 32,751 data bits
(the reference paper, section 3.1). The register is 16 bits, starts at 0xFFFF,
is not reflected and has no final inversion. Message bits are taken in
increasing codeword bit index, and one message bit d updates the register c as

    f = c[15] XOR d;  c = (c << 1) XOR (f ? 0xA2EB : 0)

CRC-A covers codeword bits 0 to 16,383 (user bytes 0 to 2,047) followed by
bits 32,768 to 32,879 (metadata bytes 0 to 13). CRC-B covers bits 16,384 to
32,767 (user bytes 2,048 to 4,095) followed by bits 32,880 to 32,991 (metadata
bytes 14 to 27). Each covers 16,496 bits. In beat terms CRC-A covers beats 0 to
31 and lanes 0 to 111 of beat 64, and CRC-B covers beats 32 to 63 and lanes 112
to 223 of beat 64.

The check values in the following table are computed by the bit-serial rule
above.

========================================== ==========
Message                                    CRC
========================================== ==========
Empty                                      0xFFFF
Byte 0x31 (bits 1, 0, 0, 0, 1, 1, 0, 0)    0xC99B
16,496 zero bits (the constant K)          0x4178
========================================== ==========

2.3.1 Linearity and the constant K
''''''''''''''''''''''''''''''''''

Because the initial value is not zero, the CRC is affine rather than linear.
For messages a and b of equal length, CRC(a XOR b) = CRC(a) XOR CRC(b) XOR K,
where K is the CRC of the all-zero message of that length. The XOR of two valid
codewords therefore fails both CRCs by exactly K, so an error pattern equal to
a valid codeword is caught even though its syndrome is zero, and so is a read
of all zeros. The XOR of an even number of valid codewords has both CRC
fields off by K, and the XOR of an odd number has them right, so a rebuild
that XORs an even number of members XORs K into both fields (section 10.2).

2.4 Host and encoder formats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A host completion with data is 65 beats: beats 0 to 63 carry user bytes 0 to
4,095 in codeword order, and beat 64 carries the 28 metadata bytes in lanes 0
to 223 with zero above. A completion without data (erased, uncorrectable,
deadline) is a single status beat with zero data. The encoder takes the same
65-beat format and produces the 73-beat codeword, inserting both CRCs and the
parity.

2.5 Encoding
~~~~~~~~~~~~

Let lambda[r] be the syndrome contribution of the systematic columns 0 to 128
to row r. The parity columns follow from the dual-diagonal structure:

* p[129] = XOR of lambda[0] to lambda[15]
* p[130] = lambda[0] XOR P^1 p[129]
* p[130 + i] = lambda[i] XOR p[129 + i] XOR (i = 7 ? p[129] : 0), for i = 1 to 14

The generator of ``eu_code_pkg`` checks this solution on random messages.

2.6 Circulant size and layout tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The circulant size Z is the one size constant of the RTL. The beat width (2Z
lanes), the lane count of every datapath, the shift fields (log2 Z bits), the
syndrome (16Z bits) and its weight, and the field positions of column 128
follow from it. The base matrix shape, the 73 beats of a codeword, the 65-beat
host format, every pipeline stage and the job, slot and status fields stay
the same at every size.

Column 128 holds Z - 32 bits of metadata in two halves of (Z - 32) / 2 bits,
then CRC-A and CRC-B in its top 32 bits. Each CRC covers 32 beats and one
metadata half, which is 64Z + (Z - 32) / 2 bits, and K is the CRC of that many
zero bits. The generator of ``eu_code_pkg`` gives K with the table of each
size, as the following table shows.

===== ============= =========== ===========
Z     Metadata bits CRC message K
===== ============= =========== ===========
256   224           16,496 bits 0x4178
128   96            8,240 bits  0xE3C4
64    32            4,112 bits  0x78C0
===== ============= =========== ===========

The shipped builds use Z = 256. A build at a smaller size is a layout build,
which is used to lay out the lane datapaths of one unit within the cell limit
of a layout run. The define ``EU_LAYOUT_Z`` (for example
``EU_LAYOUT_Z=32``) sets Z and selects the layout code table of that size in
both ``eu_code_pkg`` and ``eu_edge_pkg``. Only the full-size tables are
committed. A make target given a reduced size first generates its two tables
into ``build/layout``, which every tool takes as an include folder, and ``make
code-check`` generates and checks the tables of Z = 128, 64, 32, 16 and 8. The
make variable ``LAYOUT_Z`` passes the define to unit lint,
synthesis, layout and the unit benches (for example
``make synth UNIT=eu_bf LAYOUT_Z=32``). The RTL has no other layout path.

A layout table is the base matrix of section 2.1 with every shift taken modulo
Z. The parity part keeps its shifts of 0 and 1, so the encoding of section 2.5
still holds and the generator checks it on random messages at each size. The
absence of length-four cycles is not kept at a reduced size. A layout build
therefore serves layout and gate runs only, and no accuracy or throughput
figure is taken from it.

The codeword format fits a column down to Z = 64, so eu_ingress, eu_precheck,
eu_out, eu_enc and eu_xor are built at Z = 64 or more. eu_bf, eu_llr and eu_ms
never read the fields of column 128 and are built down to Z = 8. The tables
below Z = 64 carry K = 0, which no unit built at those sizes reads.

3 Jobs and the Recovery Ladder
------------------------------

3.1 Admission
~~~~~~~~~~~~~

A job is one codeword read and takes one job table entry. A host request is
accepted when the number of host jobs is below the host limit register and an
entry is free. On admission the block record is looked up (section 9) and the
job waits for it. The first read descriptor is then linked onto the die's
queue. Descriptors of one die leave in queue order, and the descriptor arbiter
serves dies round-robin among those holding a die credit. A die credit is
consumed by each descriptor and returned by the channel sequencer after the
last plane of that descriptor has been delivered.

When a descriptor is issued, its job context (pool, planes expected,
destination, host tag, rung, retries used) is written to ``eu_ingress`` and
``eu_out``, so neither the clean path nor a completion consults ``eu_seq``.
The context is written in the first cycle in which the descriptor is offered
on ``desc_*``, which can precede its handshake, so the context port does not
depend on ``desc_ready``. An offered descriptor is always taken (section 11),
so no context is written for a read that is not made.

3.2 Ladder
~~~~~~~~~~

A job moves down the ladder only on failure, and only when it has received
exactly one outcome for its current step, as the following table shows.

======= ============================================ ===================== =============
Rung    Read                                         Decoder               On failure
======= ============================================ ===================== =============
Hard    Hard plane at offset 0, or at the stored     Bypass if clean, else Retry 1
        best offset with two sensings for a block at eu_bf (then eu_ms on
        or over the break-even threshold             sensings)
Retry i Hard plane at retry table entry i            Bypass if clean, else Retry i + 1,
        (i = 1 to R, R up to 8)                      eu_bf                 then Soft
Soft    Hard plane with sensings at +d and -d around eu_bf, then eu_ms     Rebuild
        the offset of lowest syndrome weight seen
Rebuild Every other stripe member, a job each        eu_xor                Uncorrectable
======= ============================================ ===================== =============

The offset of a read at Retry i is entry i - 1 of the retry table row of the
request's page type. The offset of lowest syndrome weight is tracked over the
Hard and Retry reads of the job (the first lowest wins a tie). A job that
fails its Soft rung goes on to Rebuild only when its request named a stripe
group, and otherwise completes as uncorrectable with the min-sum path
(section 10.2).

The outcome of a read is the verdict of ``eu_precheck`` (clean, erased or
needs decoding) or a failed read from ``eu_ingress``. The outcome of a decode
is reported by ``eu_out`` (released, guard failure, or decoder failure). A
release or a clean bypass completes the job. When the successful read was not
at the record's best offset, the record's best offset is set to the offset of
that read (entry 0 meaning offset 0). A guard failure, a decoder failure or a
failed read releases the slot and issues the next rung. An erased verdict
completes the job as erased with the bypass path. An uncorrectable or deadline
completion carries the path of the job's current rung (bit-flipping for the
Hard and Retry rungs, min-sum for the Soft rung, rebuild for the Rebuild
rung). Member and patrol jobs never send a completion to the host (section 10).

3.2.1 Reads with sensings
'''''''''''''''''''''''''

A read with sensings is issued from the soft pool with ``desc_sensings`` set
and the soft delta register on ``desc_soft_delta``. It is the first read of a
host request whose block is at or over the break-even threshold (offset of the
record's best retry index), and the read of the Soft rung (offset of lowest
syndrome weight). Such a read has two outcomes: the verdict of its hard plane
(or its failure) and a planes-delivered event from ``eu_ingress`` once both
sensing planes have arrived, which says whether either failed. Its step ends
only when both are in and any decode that they started has reported, as the
following rules give.

* A clean hard plane completes the job through the bypass at once. An erased
  hard plane completes it as erased.
* A hard plane that needs decoding goes to ``eu_bf`` first, and the slot is
  kept for the sensings. A release completes the job with the bit-flipping
  path.
* When ``eu_bf`` fails (decoder or guard failure) and both sensings arrived
  without error, the job is queued for ``eu_ms``. A release completes it with
  the min-sum path.
* A failed hard plane, a failed sensing with ``eu_bf`` failing, or an
  ``eu_ms`` failure fails the step, and the next rung is issued only after the
  planes-delivered event. A failed sensing is a failure of its own step, never
  an outcome of the next one.

After a failed first read with sensings the ladder goes on at Retry 1 (at the
Soft rung when the retry count is zero), and after the Soft rung at Rebuild.

The hard slot of a read with sensings stays bound until the second sensing
plane has been written, and a release that reaches ``eu_ingress`` earlier
takes effect then. ``eu_bf`` loads such a slot with ``keep`` set and leaves it
bound. ``eu_seq`` releases it after the ``eu_bf`` outcome unless the job is
queued for ``eu_ms``, and ``eu_llr`` releases it after reading the planes for
``eu_ms``. A job that has ended has its slot released wherever it waits.

3.3 Break-even threshold
~~~~~~~~~~~~~~~~~~~~~~~~

The record's error count is the number of pages found with errors by the last
complete patrol pass over the block. It is compared with the break-even
threshold register, which firmware computes in the form of equation 10 of the
reference paper (the page error rate below which detect-first beats always
decoding, from the measured CRC and LDPC step costs) scaled to a page count. A
host or member read of a block whose count is at or over the threshold starts
at the stored best offset with two sensings. Patrol reads never do. Such reads
move 219 input beats, so their rate is bounded by the read input at about 1.8
million codewords a second, which is that mode's own figure.

4 Slots and Credits
-------------------

A slot holds one hard plane of 73 beats. Slots are bound when a plane
transfer starts, not when its descriptor is issued. They are split into the
pools of the following table.

======== ============================ ============================ ==============================
Pool     Large                        Small                        Used by
======== ============================ ============================ ==============================
Normal   48 hard slots (0 to 47)      10 hard slots (0 to 9)       Host, retry and patrol reads
Soft     8 hard slots (48 to 55) with 2 hard slots (10 to 11) with Every read with sensings
         8 two-plane soft slots       2 two-plane soft slots
Rebuild  8 hard slots (56 to 63)      4 hard slots (12 to 15)      Rebuild member hard reads
======== ============================ ============================ ==============================

``eu_ingress`` grants the channel sequencer one transfer credit of a pool for
every free slot of that pool, as a one-cycle pulse on ``slot_credit``. After
reset it grants one credit of each pool a cycle until every slot has been
granted. The sequencer spends one credit of the descriptor's pool before it
starts the transfer of a descriptor's planes, and one soft credit covers all
three planes of a soft read. Descriptors therefore never wait for a slot.

A slot is freed when its contents have been consumed: after the last clean
beat has been read for the host, after the last beat has been loaded into a
decoder, or when the job's verdict or failure makes the contents useless
(patrol, erased, failed read, ended job). Every slot is freed exactly once,
and the number of credits granted minus those spent equals the number of free
slots of each pool at all times.

The hard slot store serves one write and two reads every cycle. A slot's beats
are spread over four single-port banks by beat index mod 4. Reads win a bank
(the clean port first, then the bulk port), and ingress writes wait in a
two-beat queue for each bank. The bulk port yields a bank to a clean request
even when that request cannot yet be read. A plane becomes readable only when
every beat is in its bank.

4.1 Read ports
~~~~~~~~~~~~~~

``eu_out`` reads clean codewords through the clean port (``clean_rd``), and
``eu_bf``, ``eu_llr`` and ``eu_xor`` share the bulk port (``bulk_rd``) through
``eu_bulk_share``. Both ports carry the signals of the following table.

======== ====== ===== ===========================================================
Signal   Driver Width Description
======== ====== ===== ===========================================================
req      reader 1     Read request
slot     reader 6     Slot to read
plane    reader 2     Plane (hard, soft high or soft low); the clean port reads
                      only the hard plane
beat     reader 7     Beat index, 0 to 72
last     reader 1     Last read of a transfer
rel      reader 1     Free the slot with this read, set only together with last
gnt      store  1     Ready, from a register; a read is taken in a cycle where
                      req and gnt are both high
rvalid   store  1     Read data valid, one cycle for every read taken
rdata    store  512   Beat read
======== ====== ===== ===========================================================

The store takes each request into a two-entry skid slice, so gnt never waits
on the request of its own cycle, and the read is issued to its bank from the
slice. Data returns in the order the reads were taken, SLOT_RD_LAT + 1 = 3
cycles after a read is taken when its bank is free and its plane readable,
and later otherwise. A read held in the slice for its plane or bank lowers gnt
only once both entries are full, so an uncontended port takes a read every
cycle. At most SLOT_RD_LAT + 2 = 4 reads are open on a port of the store. A
slot is freed when its read marked rel is issued to its bank.

``eu_bulk_share`` takes the requests of each client into a slice of its own
and passes the slice heads to ``eu_bulk_core``. The core grants the store port
to one client from its first read to the read marked last, and returns the
data one registered cycle after the store. A bulk read therefore returns 5 or
more cycles after the reader's transfer, with at most 7 reads open for a
reader. ``eu_bf_array`` shares its own client port among the ``eu_bf``
instances through a second ``eu_bulk_core`` without slices, with a return
queue of those 7 reads. That core returns each beat one registered cycle
after the array's own port, so an ``eu_bf`` instance sees a beat in the cycle
after it returns at ``bulk_rd`` of ``eu_bf_array``. Read data cannot be stalled, so a reader requests only
with room for the data, and a request that has not been taken may be withdrawn
or changed.

5 Precheck
----------

``eu_precheck`` folds each hard-plane beat into the syndrome (two columns a
beat, 16 x 256 bits), both CRCs and the zero count. The zero count is the
number of zero bits among the 37,120 codeword bits (the upper half of beat 72
is not counted). The CRC check compares the register of each CRC with the
field read from beat 64. The verdict of a plane is:

* erased, when the zero count is at most the erased threshold register
* clean, when not erased, the syndrome is zero and both CRCs match
* needs decoding, otherwise (including a zero syndrome with a CRC mismatch)

The verdict also carries the syndrome weight (number of ones among the 4,096
syndrome bits), the zero count and the CRC result. It is given within 8 cycles
of the last beat, and by cycle 4 for the clean budget of section 11. A plane
that ``eu_ingress`` marks failed gets no verdict.

6 Bit-Flipping Decoder
----------------------

This section defines ``eu_bf`` exactly, and the reference model follows it bit
for bit.

6.1 State
~~~~~~~~~

A decode starts from the loaded hard plane h (37,120 bits). It keeps the
decisions d (initially h), the changed bits d XOR h, and the syndrome S = H d.

6.2 Steps
~~~~~~~~~

The decoder runs steps t = 0, 1, 2 and so on. Step t belongs to iteration
i = t / 73 and processes beat j = t mod 73, that is columns 2j and 2j + 1 (only
column 144 for j = 72). The syndrome seen by step t is H d after the flips of
steps 0 to t - L, where L = 4 (``BF_LAG``). The flips of steps t - L + 1 to
t - 1 are not seen.

For each bit k of each column c of the step, the unsatisfied count is

    u = sum over circulants (r, c, s) of column c of Sseen[r][(k - s) mod 256]

and the bit flips when u >= T, where T = max(1, thresh[level][class(c)]).
class(c) is 0 for columns of weight 4, 1 for column 129 (weight 3) and 2 for
columns 130 to 144 (weight 2). The flips of the step are then applied to d and
to the changed bits, and the step's syndrome update is S ^= H f.

6.3 Threshold level
~~~~~~~~~~~~~~~~~~~

Every step of iteration i uses one level, chosen from the weight W'(i):
W'(0) = W'(1) = the weight of the loaded syndrome, and W'(i) = W(i - 2) for
i >= 2, where W(i) is the syndrome weight after every step of iteration i. The
level is the number of weight bounds (registers ``weight_bound[0..2]``) that
W'(i) reaches or exceeds, so a low weight selects level 0. Sampling two
iterations back lets the pipeline deliver the level without a bubble.

6.4 Stop rules
~~~~~~~~~~~~~~

The rules are evaluated before each step t, in this order:

1. Converged: the syndrome seen by step t is zero and steps t - L + 1 to t - 1
   made no flips. The decode succeeds with ceil(t / 73) iterations. A codeword
   loaded with a zero syndrome therefore takes zero iterations.
2. Limit: t = 73 M, where M = min(max_iter, 40). The decode succeeds with M
   iterations if the syndrome after every step is zero, and fails otherwise.
3. Stall: t = 73 (i + 1) + 8 (``BF_STALL_DELAY``) for some iteration i >= 0,
   and W(i) has not fallen below the lowest weight seen before it (the loaded
   weight and W(0) to W(i - 1)) for ``stall_limit`` iterations in a row. The
   decode fails with i + 1 iterations. A stall limit of zero turns the rule
   off.

6.5 Result
~~~~~~~~~~

The corrected-bit count is the number of ones among the changed bits at the
end (bits that differ from the loaded plane, parity included). A successful
decode sends a header (job, success, iterations, corrected bits) and the 65
systematic beats: beats 0 to 63 carry columns 0 to 127 of d, and beat 64
carries column 128 in lanes 0 to 255 with zero above. A failed decode sends a
failure header and no beats.

The decoder configuration is sampled when a decode starts, so a register
write reaches the decodes that start after it.

6.6 Throughput and buffers
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each eu_bf instance must finish a codeword in at most 457 cycles on average in
the large build and 400 in the small build at five iterations on average. This
applies to any mix with that average, for example half the codewords at one
iteration and half at nine.

An instance has one decoding core and two codeword buffers. Each buffer is
loaded from the bulk port, decoded and unloaded in turn, and the next
codeword loads into the other buffer while the current one decodes, so
iterations follow each other with no bubble. A load takes 73 cycles and the
unload of a success 66 (header and 65 beats).

A buffer being unloaded takes its next job once 4 of its beats have been
read. By then the header and the first beat have left the output FIFO, so
the result link is already carrying the result. The load then follows the
unload word by word: word w of the new codeword is requested from the slot
store only after the unload has read word w of the result, so the load never
overtakes the unload. A buffer therefore turns round in about 85 cycles (4
reads, 73 loads, the bulk read latency and the syndrome accumulator) instead
of about 140 for an unload followed by a load. If the result link
stalls, the load stalls with it while it owns the bulk port. A failed decode
unloads only its header, and its buffer is free once the header is queued.

6.7 Decode cycles
~~~~~~~~~~~~~~~~~

The cycles of a decode are counted at the ports of its eu_bf instance, and
the core runs one step a cycle. The result header of a decode is offered
17 + t cycles after the last beat of its codeword is returned, where t is the
step before which the decode stops (section 6.4). When the core is still busy
with the decode of the other buffer, the header is offered 12 + t cycles after
that of the decode before it, if that is later. A decode that stops at its
limit takes BF_LAG - 1 = 3 cycles more, because the flips of its last three
steps must reach the syndrome before the final check. A header is never
offered before the cycle after the last beat of the previous result of the
instance is taken. The intervals are given in the following table.

================================================== ======
Interval                                           Cycles
================================================== ======
Last returned beat of a codeword to its header      17 + t
Header of a decode to the header of the next one    12 + t
Final check of a decode that stops at its limit     3
Last beat of a result taken to the next header      1
================================================== ======

7 Soft Read and Min-Sum Decoder
-------------------------------

7.1 Soft codes
~~~~~~~~~~~~~~

A read with sensings delivers three planes of one codeword: plane 0 at the
read offset, plane 1 at the offset plus the soft delta and plane 2 at the
offset minus the soft delta. The soft code of a codeword bit is the 3-bit
value {plane 2 bit, plane 1 bit, plane 0 bit}, so bit 0 of the code is the
hard bit. ``eu_llr`` reads the three planes from the slot store and maps every
code through one of 64 tables to a signed 5-bit channel LLR, positive for a
zero, 512 LLRs a beat. The table of a job is number 16 p + f, where p is the
page type of the request and f the LLR field of the block record read at
admission. A table entry is 5-bit two's complement, and an entry of -16 is
used as -15. ``eu_llr`` copies the selected table when it starts the LLR
stream of a codeword, so a table write reaches the codewords whose stream
starts after the write. Lanes 256 to 511 of beat 72 carry LLR zero.

``eu_llr`` reads beat b of planes 0, 1 and 2 in turn and forms LLR beat b when
plane 2 returns, since data returns in request order. LLR beat b is offered on
the LLR link two cycles after plane 2 of beat b returns at ``bulk_rd``, or in
the cycle after LLR beat b - 1 is taken if that is later, and it is held until
the decoder takes it. While the link is not ready, at most three beats can
have plane 2 read and their LLR beat not yet taken, and the read of plane 2
of a further beat waits.

7.2 Decoding
~~~~~~~~~~~~

This section defines ``eu_ms`` exactly, and the reference model follows it bit
for bit. The channel LLR L of a bit lies in -15 to 15. Check messages R are
sign and 5-bit magnitude (-31 to 31), and posteriors are 8-bit two's
complement saturated to -127 to 127. Check messages start at zero and
posteriors P at L. An iteration is one pass over all layers, and the layers
are decoded in the order of the table ``LAYER_ORDER`` of ``eu_code_pkg``,
which gives the base row taken at each layer position. The order is rows 0,
8, 1, 7, 6, 9, 10, 4, 12, 5, 11, 14, 2, 3, 13 and 15, which starts at row 0
and takes next the unused row that shares the most columns with the last one.
It was adopted by the layer-order screening of the Eupheme-LDPC Verification
Plan (Schedule and table screening on seed 500).

For every circulant (r, c, s) of the layer and check m, the extrinsic value is
x = sat127(P[c][(m + s) mod 256] - R[r][c][m]) and the variable message is
q = sat31(x), whose magnitude is a. The edges of a check are numbered in ascending column order.
The first edge is the edge of smallest a, the lower-numbered one of equal
values, and the second edge is the edge of smallest a among the others,
chosen the same way. Their magnitudes are m1 and m2. Every input adds the
weight T(a) = floor(2^((39 - a) / 2) + 1/2) to the check sum S, whose
values are listed in the table below. A sum is 25 bits at most (35 x 741,455).

=========== ======================================================================
a           T(a)
=========== ======================================================================
0 to 7      741,455  524,288  370,728  262,144  185,364  131,072  92,682  65,536
8 to 15     46,341   32,768   23,170   16,384   11,585   8,192    5,793   4,096
16 to 23    2,896    2,048    1,448    1,024    724      512      362     256
24 to 31    181      128      91       64       45       32       23      16
=========== ======================================================================

For a sum v >= 1, let p be the position of its leading one and f the four
bits below it (bits p - 1 to p - 4, zero below bit 0). The half log of v is
H(v) = 2 p + [f >= 3] + [f >= 11], close to 2 log2 v, and the magnitude of v
is G(v) = min(max(39 - H(v) - offset, 0), 31). The first edge receives
G(S - T(m1)), the second edge G(S - T(m2)), and every other edge G(S). The
sign of a new message is the product of the signs of the other edges' q, a q
of zero counting as positive. The posterior becomes P = sat127(x + R_new).
The offset is the register field ``MS_LIMITS.OFFSET`` (reset 0).

The magnitude is thus a log-sum of the check's weights in steps of half a
bit, in which only the first and second edges leave their own weight out. G
never exceeds 21, because every check has at least 34 edges, so S - T(m) is
at least 33 x 16. Because equal magnitudes go to the lower column, the order
in which circulants are read within a layer does not change the result.
Between the updates of its layer, a check keeps three magnitudes, the first
and second edge numbers and the signs.

The hard decision of a bit is 1 when its posterior is negative. After each
iteration the hard decisions are checked against every parity check. The
decode succeeds after the first iteration whose decisions satisfy every check,
with that number of iterations. Otherwise it fails after M = min(MAX_ITER, 20)
iterations with M iterations, and M = 0 fails at once with zero iterations.

7.3 Result
~~~~~~~~~~

The corrected-bit count of a successful decode is the number of the 37,120
codeword bits whose final hard decision differs from the sign of its channel
LLR (a negative LLR as a one, zero or positive as a zero). A successful decode
sends a header with path min-sum, the iterations and the corrected bits, then
the 65 systematic beats of the hard decisions in the layout of section 6.5. A
failed decode sends a failure header with its iterations, zero corrected bits
and no beats. The decoder configuration is sampled when a decode starts.

The decode of a job that has ended stops after the iteration in progress and
fails with the iterations done, as it would at the limit, unless that iteration
satisfies every check. A codeword whose job has ended before its decode starts
fails at once with zero iterations.

Soft decodes are dispatched from their own queue in ``eu_seq`` to ``eu_llr``,
which streams each codeword to the first idle ``eu_ms`` in arrival order. An
ended job at the head of the queue is discarded and its slot released.

7.4 Pipeline and cycles
~~~~~~~~~~~~~~~~~~~~~~~

``eu_ms`` processes one circulant a cycle on 256 lanes. A read engine walks the
layered schedule of ``eu_code_pkg`` (``SCHED_*``), forms the variable messages
of each layer and keeps the sum of their terms and the two least term keys
(section 7.2). When a layer has been read, its
check state is handed to a write engine, which walks the same layer in the
write order (``WRITE_*``) and forms the new check messages and posteriors. The
generator may order the circulants differently within a layer for the two
engines, but never moves one to another layer. At most three layers are open
at once, because the message buffer holds three layers and the write engine
holds the check state of two. The read engine gives the hand-over of a layer
to the write engine one cycle before it takes effect, and eu_ms does the same
with the release of the next iteration after a zero test. The write engine
registers both, so none of its inputs reaches an output in the same cycle.

In this section the next layer, the layer before and the layers two and three
back are counted in the decode order of ``LAYER_ORDER``, and the first layer of
an iteration follows the last layer of the iteration before. The generator
orders the reads and writes of each layer for its own neighbours in that order
and derives the stall figures from it, so the forwarding rules below hold for
any order that passes the schedule checks of ``make code-check``. The
scoreboard, the write tags, the check state and the syndrome know a layer by
its base row, which is unique among the three open layers because every row is
decoded once an iteration. The message signs are addressed by schedule entry.
Only the iteration end is taken from the position, at the last entry of the
schedule and the last layer of the write order.

The decoder keeps its state in the following memories, each behind
``eu_ram_1r1w``. Each enable and address of the posterior, message sign and
check state memories is driven from a register of its own, or for a posterior
write port from a two-way select of registers, and none reaches more than 32
macros. The check state is therefore held in five lane groups of 52 lanes
(48 in the last), each with its own port registers.

================ ================== ==================================================
Memory           Words x bits       Contents
================ ================== ==================================================
Posteriors       2 x 73 x 2,048     8-bit posteriors, even columns in bank 0, odd in 1
Channel signs    73 x 512           hard decisions of the channel LLRs, beat layout
Message signs    549 x 256          sign of every check message, one word a circulant
Check state      16 x 6,912         per check: three magnitudes, two positions
Message buffer   105 x 2,304        extrinsic values and decisions of three layers
Result           65 x 512           systematic decisions of the last success
================ ================== ==================================================

The read engine holds the schedule entry at its index and the entry after it
in registers and reads the table two entries ahead, so the table lookup is
never on the issue path. In every cycle it looks up the scoreboard for both
entries and registers the results, the entry at the index in case it stalls
and the next entry in case it issues. The issue decision of the next cycle
then uses registers only. The stages are counted from the cycle in which an
engine issues a circulant, and a scoreboard lookup takes place in the cycle
before the issue.

===== ============================================ ==========================================
Cycle Read engine                                  Write engine
===== ============================================ ==========================================
-1    scoreboard lookup, table read two ahead
0     issue, memory port registers loaded          message buffer read
1     posterior, message sign and check state read new check message and posterior
2     posterior source, old check message,         sign write, syndrome change, rotation back
      rotation to check order
3     rotation                                     syndrome update of every row of the
                                                   column, posterior port registers loaded
4     extrinsic value and variable message         posterior write
5     message buffer write, term sum, least two
      keys
6     sums without the least two terms,
      magnitudes
7     check state write, hand-over
===== ============================================ ==========================================

The scoreboard holds, for each of the 145 columns, the number of posterior
writes owed to the column and the base row of its newest reader. A read adds
one to the count of its column and becomes the newest reader, and the
posterior write of that read subtracts one in write cycle 4. The read must see the write
of the newest reader before it, which is the last write of the column in
stream order. A read is issued when no write is owed to its column, once the
write of the lookup cycle has been counted, or when the write of the newest
reader was issued two cycles or more before the read. Otherwise it stalls. A
read of the column of the read issued one cycle before always stalls, because
that reservation is not yet in the scoreboard at the lookup. In read cycle 2
the posterior is taken from one of three sources, as the following table shows,
where d is the number of cycles from the issue of the newest reader's write to
the issue of the read.

======================= =====================================================
Newest write            Posterior source in read cycle 2
======================= =====================================================
none owed, or d >= 4    posterior RAM, read in cycle 1
d = 3                   copy of the last posterior written, landed one cycle
                        before
d = 2                   the write port, in the cycle the write lands
d <= 1, or not issued   none, the read stalls
======================= =====================================================

A forwarded read leaves the posterior RAM unread. Only the newest write is
ever forwarded. A read can leave two writes owed to its column, when it takes
the posterior forwarded from the write of the layer before it, and the count
never exceeds two, because the older write always lands before the next read
of the column is issued. The first write of a layer follows its last read by
7 cycles. The first read of a layer waits for the last write of the layer
three back to be issued, and its last read for that of the layer two back. The
generator orders each layer so that it writes first the columns that the next
two layers read, and reads last the columns that the two layers before it
write. ``make code-check`` fails a schedule in which a read would find the
write before the newest one of its column still in flight.

The hard decisions are checked by a syndrome that starts from the channel
decisions and is updated from the decision changes of every posterior write,
rotated to each row of the column. After the last write of an iteration, the
write engine waits 8 cycles for the zero test before it issues the first write
of the next iteration, so no write of a further iteration reaches the
posteriors of a decode that stops. The reads of the next iteration go on
during the wait, and those that need the delayed writes of the first layer
take them forwarded or stall. Every stall and every forwarded read of the table below
comes from this wait. A decode that stops, reaches its limit or is ended
finishes at a zero test with no posterior write in flight, and it clears the
scoreboard and drops the reads in flight. A decode that has reached its limit
owes no write at that point.

``scripts/gen_code.py`` models these rules and prints the expected figures for
decodes without early stop (``make code-check``), as the following table
shows. The same figures are kept in ``eu_code_pkg`` (``MS_STALLS_n``,
``MS_HAZARDS_n``, ``MS_FORWARDS_n``, ``MS_CYCLES_n``), and the last write of
iteration n is issued MS_CYCLES_n - 1 cycles after the first read. The
stalls are counted from the first read to the last read of iteration n.
``make test-ms_unit`` compares the read stalls and forwarded reads of every
decode of 1, 5 or 20 iterations with these figures.

========== =========== ================= =============== =====================
Iterations Read stalls Stalls on columns Forwarded reads Write stream (cycles)
========== =========== ================= =============== =====================
1          0           0                 0               590
5          16          16                81              2,814
20         121         121               486             11,154
========== =========== ================= =============== =====================

A codeword is loaded in 73 cycles into the posterior banks, the channel signs
and the syndrome, and each beat is written to the memories one cycle after it
is taken. The decode starts one cycle after the last beat, with the
configuration sampled in that cycle. After a success, the final decisions are
read out in 73 cycles into the result buffer while the corrected bits are
counted, and the header and the 65 beats are sent from the result buffer.
The next codeword can load from the second cycle of the read-out, so the
unload overlaps the next load and decode. The next codeword cannot load during
a decode, because the posteriors have one copy.

8 Completion and Ordering
-------------------------

``eu_out`` owns completion. Every completion (clean bypass, decoded release,
rebuild, or a status beat requested by ``eu_seq``) passes one gate that holds a
completed bit for each job. The first claim wins. A later claim for the same
job is dropped and counted (``dup_claim``), and a decode result whose claim is
dropped is discarded with its section.

A decoded result is written to a result buffer section while both CRCs are
recomputed over its systematic beats. The section is released to the host
only when both CRCs match the fields of beat 64, so no data leaves as good
unless both CRCs pass. A CRC mismatch after a decoder reported success is a
miscorrection: the section is dropped, the counter is raised, and the job moves
to its next rung. Exactly one decode outcome (released, guard failure or
decoder failure) is reported to ``eu_seq`` for each decode.

A released section of a member job is sent to ``eu_xor`` on the member port
instead of the host output. Beat 64 carries column 128 in lanes 0 to 255 and
zero above, and the section is freed when ``eu_xor`` takes its last beat. The
host and member readers share the read port of the result buffer and take
turns beat by beat while both read. A member section therefore delays a host
section by at most its own 65 reads, and a stalled member port holds only its
own section.

A job that has ended (completed, or marked ended by its deadline) may still be
referenced by a die queue, the decoder FIFO, a decoder, a pending record
lookup or outstanding planes. Each of these discards an ended job when it
reaches it and returns its slot or credit. The entry and its gate bit are freed
only when nothing references the job. Late planes of an ended job are drained
by ``eu_ingress`` and counted.

The host output carries one completion beat stream per job, tagged by TID.
Clean completions normally win every beat and other completions (decoded,
rebuilt or status) fill the remaining cycles, so at most two completions (one
clean, one other) are open at a time and their beats interleave by TID. When a
clean completion ends while another clean one waits and an other completion
is waiting, the oldest other completion is sent whole before the next clean
one. With a ready host two clean completions never wait at once, so the bypass
latency of section 12 is unchanged, and under backpressure no completion can
starve. Completions carry no order between jobs.

9 Block Records
---------------

A record is 32 bits and holds the best retry index, the LLR table field, the
page error count and the detected flag. The DRAM table holds one record a
block at table base + ({die, block} x 4), where block keeps its low
``block_bits`` bits. A cache entry holds one record. A miss reads the 16-byte
word that contains the record, and a write-back writes the record's four bytes
with WSTRB.

The operations are lookup, set best offset, write patrol result (count and
detected flag together), reset (block erased), and firmware read, write and
flush. Operations on one block take effect in arrival order. An operation on a
block that has a miss in flight is merged into that miss as a composed update,
and every lookup waiting on the miss receives the record with all earlier
operations applied. A miss to a block whose write-back is not yet acknowledged
waits for the B response. The table base must be a multiple of 4, so a record
never straddles two 16-byte words.

After reset the cache clears its tags one set a cycle, for 512 cycles in the
large build and 128 in the small build. Operations wait at the record ports
during the sweep, and REC_STATE.BUSY is set until it ends.

A DRAM error response to a fetch leaves the default record (all fields zero)
in the cache. An error response to a write-back frees the miss register and
the update it carried is lost, which is acceptable because records are only
hints. Both raise the record error status and load REC_ERR_ADDR with the die
and block of the record, so firmware can rewrite a lost record.

.. include:: records.rst

10 Patrol and Rebuild
---------------------

Patrol (``eu_patrol``) reads every codeword of the blocks on a firmware list
while their dies have nothing else to do, and counts the pages with errors.
Die-parity rebuild (``eu_xor``) recovers a codeword that fails its Soft rung
from the other members of its stripe.

10.1 Patrol
~~~~~~~~~~~

The patrol list holds up to 64 entries of a die and a block (PATROL_LIST_i),
and PATROL_CTRL.LENGTH gives the number in use. A write of one to
PATROL_CTRL.START begins a pass at entry 0 when no pass runs, and a write of
one to PATROL_CTRL.STOP ends the pass, after which only the request already
offered to ``eu_seq`` can still become a patrol read.
The build has a number of cursors (8 large, 2 small). A free cursor takes the
next list entry in list order and reads the codewords of its block one at a
time, page 0 codeword 0 first, codewords 0 to 3 of each page and PATROL_PAGES
pages. The pass ends when every entry has been taken and every cursor is free.
PATROL_STATUS.PASSES then counts up and IRQ_STATUS.PATROL_DONE is set.

A cursor requests a read only when its die is idle (die queue empty and no
descriptor outstanding, as DIE_IDLE shows) and no other patrol job of that die
is in flight. ``eu_seq`` admits a patrol request while its die is idle, the
patrol jobs number fewer than PATROL_CAP and the host and patrol jobs together
fewer than NUM_JOBS - 4 x NUM_ACC, so the member entries stay reserved.
Otherwise it refuses the request, and the cursor asks for the same codeword
again later. A patrol job looks
its record up like every job. When the detected flag is set, no read is made
and the cursor gives up the block without a record write. Otherwise the read is
one hard sensing at offset 0 from the normal pool with ``desc_patrol`` set,
never with sensings, whatever the error count of the block. When the die is
no longer idle at the end of the lookup, the read waits in ``eu_seq`` until
the deadline sweep finds the die idle again, so a host read that arrived in
between is never queued behind it. Its deadline is the time of admission plus
DEADLINE_DEFAULT.

Patrol jobs are checked by ``eu_precheck`` only. The slot is released at the
verdict, nothing is sent to the host and ``eu_seq`` updates no record. The
result of each patrol job is one of the following.

========== ======================================================== ======================
Result     Cause                                                    Cursor
========== ======================================================== ======================
Clean      Clean verdict                                            Next codeword
Errors     Verdict needs decoding or erased, or the read failed     Page marked, next codeword
Skip       Detected flag set in the record                          Block given up
Lost       The patrol job ended by its deadline                     Same codeword again
========== ======================================================== ======================

A page with at least one codeword of result Errors counts once. After the last
codeword of the last page the cursor writes the count (held at 4,095) and a
set detected flag together to the record (operation write patrol result), and
the cursor is free. A later pass therefore skips the block until firmware
resets its record. Host reads never change the count. A host read that arrives
while a patrol read is in flight on its die is queued and issued at once, so
it waits in the die behind that one sensing only, and the cursor waits until
the die is idle again before it resumes at its next codeword.

10.1.1 Cursors and ports
''''''''''''''''''''''''

Each cursor of ``eu_patrol`` is in one of the states of the following table.
The lowest free cursor takes the next entry, at most one entry a cycle, and
samples the die, the block and PATROL_PAGES at that moment.

====== ================================================================
State  Meaning
====== ================================================================
Free   No block
Ready  Its next codeword is due and waits for the die and the port
Held   Its request is in the request register
Wait   Its read is in flight, until the result arrives
Write  Its block is finished and its record write waits for the port
====== ================================================================

A die is claimed when a request for it enters the request register and is
released when the result of that read arrives, so a second cursor on the same
die never has a read in flight with the first. Among the Ready cursors whose
die is idle and unclaimed, one is chosen round-robin each cycle and loaded into
the request register. The register drives ``req_valid``, which stays high with
unchanged request fields until ``req_ready``. DIE_IDLE reaches only the select,
so no input of ``eu_patrol`` has a path to ``req_valid``.

``eu_seq`` owns the die state and decides at the handshake. It looks the die up
in the cycle before and uses that lookup only while the same request is still
held, so a request is never taken in its first cycle. With ``req_refused`` low
the request is admitted and its cursor goes to Wait. With ``req_refused`` high
(die busy, or no patrol entry free) nothing is admitted, the claim of the die
is released and the cursor returns to Ready, or to Free when the pass has
stopped. A die that turns busy between the lookup and the handshake is caught
at the end of the record lookup, as section 10.1 describes. Results are
registered before they reach the cursors.

The patrol port of ``eu_patrol`` is given in the following table.

=========== === ===== ===============================================
Port        Dir Width Description
=========== === ===== ===============================================
req_valid   out 1     Request register full
req_ready   in  1     Handshake, the request is taken or refused
req_refused in  1     With the handshake, the request is not admitted
req_cursor  out 3     Cursor of the request, returned with its result
req_die     out 6     Die of the codeword
req_block   out 16    Block of the codeword
req_page    out 12    Page of the codeword
req_cw      out 2     Codeword index within the page
rpt_valid   in  1     One result pulse an admitted request
rpt_cursor  in  3     Cursor of the result
rpt_result  in  2     Clean, Errors, Skip or Lost
die_idle    in  64    DIE_IDLE, used by the select only
=========== === ===== ===============================================

A finished block queues one write patrol result operation on the second
client port of ``eu_rec_arb``, with ``req_id`` zero. ``eu_rec`` answers only
lookups, firmware reads and flushes, so patrol receives no response. Each
client port of the arbiter ends in a two-entry slice whose ready comes from a
register. The older of the two slice heads is loaded into a request register
that drives the server port, and the register block counts as the earlier
client when both hand over in the same cycle. Requests therefore reach
``eu_rec`` in the order of the client handshakes, and a waiting request is
passed over at most twice. The arbiter sets the top bit of ``req_id`` to the
client number on the way in and clears it on the way out, so responses return
in any order to the right client. Responses are registered and reach the
client one cycle after ``eu_rec`` gives them. A record write leaves its
cursor when the arbiter takes it, so a pass can end while its last writes
are still held in the arbiter, and a firmware read issued after PATROL_DONE
is ordered behind them. Both clients must keep the top
bit at zero, which the register block does.

The following rules cover a stopped pass and firmware settings outside the
normal range.

* A STOP while a pass runs frees every Ready cursor. The request in the
  request register stays offered until ``eu_seq`` takes or refuses it, so at
  most one patrol read is admitted after the STOP. Reads in flight finish, a
  read that ends a block still leads to its record write, and any other cursor
  is freed at its result. The pass then ends as a normal pass does, with PASSES counting up
  and PATROL_DONE set.
* A START and a STOP in the same cycle while no pass runs begin a pass.
* A LENGTH over 64 is taken as 64, and PATROL_PAGES over 4,096 as 4,096.
* An entry whose die is not in the build (die 32 or above in the small build)
  is taken and passed over without a read or a record write.
* PATROL_STATUS.NEXT is loaded with LENGTH when a pass ends, a stopped pass
  included.

10.2 Rebuild
~~~~~~~~~~~~

The stripe-group table holds 16 groups (STRIPE_Gg), each a set of member dies
given as a 64-bit mask and the die that holds parity. The members of a stripe
share the block, page and codeword index. The parity member is the normal
encoding of the XOR of the user data and metadata of the data members, so the
XOR of the systematic columns of every member but one gives the missing one.
The parity field is kept for firmware, because the rebuild XORs every member
but the failed one whichever die holds parity.

A host job that fails its Soft rung moves to the Rebuild rung when its request
named a stripe group (``req_stripe_en``), and otherwise completes as
uncorrectable with the min-sum path. ``eu_xor`` takes rebuild requests in
arrival order and gives each a free accumulator (2 large, 1 small). A request
waits for one with its deadline running, and a request whose job has ended is
dropped when it reaches the head. The stripe size N is the number of dies in
the group mask. When the failed die is not in the mask, or no other member is,
the job completes as uncorrectable with the rebuild path at once.

Every other member of the stripe is read as a member job, in increasing die
order and with at most 4 member jobs of an accumulator in flight. A member job
has the parent's block, page, codeword index, page type and deadline, and runs
the normal ladder through the Soft rung, but never rebuilds. Its Hard and
Retry reads come from the rebuild pool and its reads with sensings from the
soft pool, and a member read of a block at or over the threshold starts with
sensings as a host read does. A member success updates the record's best
offset as a host success does. A member job ends in one of these results.

========= ======================================================================
Result    Cause and data
========= ======================================================================
Clean     Clean verdict. ``eu_xor`` reads beats 0 to 64 of the hard plane from
          the slot over the bulk port and releases the slot.
Released  Decoded and guarded. ``eu_out`` sends the 65 systematic beats (beat
          64 lanes 0 to 255, zero above) to ``eu_xor`` instead of the host.
Failed    Ladder failed, erased verdict, or the member job ended.
========= ======================================================================

An accumulator is 65 beats of 512 bits. Each member's 65 beats enter it at one
beat a cycle, the first member's beats are stored and later ones are XORed in.
Data enters only while its parent owns the accumulator and the rebuild has not
aborted, and is discarded otherwise. When every member has arrived, K (0x4178)
is XORed into both CRC fields of beat 64 if the number of members XORed is
even, which is when the stripe size N is odd (section 2.3.1). The rebuilt
codeword is sent to ``eu_out`` like a decoder result with the rebuild path, 0
iterations and 0 corrected bits, and the guard checks it. A release completes
the job as corrected with the rebuild path. A guard failure completes it as
uncorrectable with the rebuild path.

The following rules keep a rebuild from producing wrong data that passes both
CRCs.

* A member that fails its ladder, or completes as erased, is a failed member.
  It aborts the rebuild and no further member is read. An erased member never
  counts as an arrival.
* Every member job carries its parent's job number, and its data enters the
  accumulator only while that parent owns it.
* When a parent ends (deadline) or its rebuild aborts, ``eu_seq`` marks the
  parent's members ended when the deadline sweep next visits them, so within
  one sweep pass, and each is discarded wherever it waits. The accumulator is
  returned only when every member job has reported its result and the beats of
  every released member have arrived. An aborted rebuild then completes its job
  as uncorrectable with the rebuild path, and the entry of an ended parent is
  freed.

These rules cannot catch a stripe whose parity no longer matches its members,
such as a member page written again after its stripe parity. The XOR of
codewords that each pass both CRCs, with K added for an even count, passes
both CRCs too, so the guard passes and the rebuilt data is wrong. Firmware
must therefore write the parity page again whenever a member of its stripe
is written. The interface description (section 2.3) states a current stripe
parity as the precondition of a rebuild request, with its outcome when the
precondition is not met.

11 Deadlines and Errors
-----------------------

Each job carries an absolute deadline in microsecond ticks of the ``time_us``
counter (the request field, or ``time_us`` plus the default register when the
field is zero). A sweep checks the job entries in turn and is given at least
one job table cycle in every four, so a pass over the table takes at most
4 x NUM_JOBS cycles (1,024 on the large build and 256 on the small). A job
whose deadline minus the guard register has passed is marked ended and given a
deadline completion through the gate. The deadline completion leaves within
one sweep pass and one microsecond tick after the deadline minus the guard,
plus the time to reach the host output, so firmware sets the guard to cover
that margin when every job must complete before its deadline.

The deadline completion never waits for a resource that the job holds. A
descriptor already offered on ``desc_*`` stays offered until the channel takes
it, the planes of that read are drained by ``eu_ingress``, and the entry is
freed only after them.

Error cases are handled as the following table shows. Each sets a status bit
and a counter in ``eu_regs``.

============================================================ ==================================================
Case                                                         Action
============================================================ ==================================================
Plane for a job that expects none, or a plane not expected   Plane drained, protocol error
Plane with a wrong beat count or the read-error flag         Data dropped, read failed, next rung
CRC guard failure after a decoder reported success           Section dropped, miscorrection, next rung
CRC guard failure of a rebuilt codeword                      Uncorrectable completion, rebuild guard failure
Record fetch error response                                  Default record used, record error, block captured
Record write-back error response                             Update lost, record error, block captured
Failed job with no further rung                              Uncorrectable completion
Job table full                                               Request port backpressure
Encoder input of the wrong length                            Codeword flagged bad, encoder error
APB access to an unmapped address                            PSLVERR
============================================================ ==================================================

Reset is synchronous and clears every table. The neighbours are reset with the
block, so no plane from before the reset arrives after it.

12 Budgets and Targets
----------------------

The clean path from the last input beat (cycle 0) meets the following budget,
with every decoder busy, 32 jobs in recovery and bursty input.

=================================================== ============
Step                                                Done by cycle
=================================================== ============
Last beat folded into syndrome, CRCs and zero count 2
Verdict                                             4
Gate claim and first clean-port read taken          6
First clean-port bank access                        7
First output beat valid                             11 (target 12)
Last output beat (65 beats, host ready)             76 (target 80)
=================================================== ============

The large build must sustain 3.5 million codewords a second (14.3 GB/s of user
data) and the small build 1 million, when every codeword has errors and the
bit-flipping model averages at most five iterations, on blocks below the
break-even threshold.

The features not yet built are listed with the known issues in the
verification plan.

13 Implementation
-----------------

The block is implemented in the ASAP7 PDK with the OpenROAD flow scripts
(Yosys with the slang front end, OpenSTA and OpenROAD) at one clock of
2500 ps. Neither build fits a flat synthesis or a single layout run on the
24 GB build machine. Every unit is therefore synthesized out of context, each
build is timed as assembled from its own unit netlists, and layout goes unit
by unit, with the lane datapaths at a reduced circulant size (section 2.6).

13.1 Constraints
~~~~~~~~~~~~~~~~

Every run takes its flow settings from ``syn/config.mk`` and its clock and
port delays from ``syn/constraint.sdc``. The clock is 2500 ps, and the port
delays are given in the following table. Both are measured from the clock
edge at the unit's clock pin.

======================= ======= ==============================================
Delay                   Value   Rule
======================= ======= ==============================================
Input and output, max   1500 ps 60 % of the cycle
Input, min              75 ps   Clock-to-Q of 25 ps and a 50 ps latency floor
Output, min             -75 ps  Negative of the input minimum
======================= ======= ==============================================

The logic between a port and a register gets 40 % of the cycle on each side
of a unit-to-unit link for setup and 20 % is left for the wire, so a link
meets at the top when both of its units meet on their own. Paths from a unit
input straight to a unit output are timed in a group of their own, because
they chain across units at the top.

For hold, an input is taken to change no sooner than the fastest launch from
another unit. The clock reaches the launching flop through the clock tree of
its own unit, at least 50 ps after that unit's pin at the fast corner (the
latency floor), and the flop switches at least 25 ps later. The 25 ps is
the clock-to-Q of DFFHQNx1_ASAP7_75t_R, the fastest flop the flow maps to,
which takes 27.1 ps from a 5 ps clock edge into no load at the fast corner.
An output must not change sooner than the input minimum of the unit it
drives, so its minimum is the negative of that value. The two budgets sum to
zero, so a link meets hold at the top when both of its units meet on their
own and the following two assumptions hold:

* The top clock reaches the clock pins of every unit at the same time.
* The sinks of every unit see the clock at least 50 ps after its pin at the
  fast corner.

The assembled-top run (section 13.6) checks the second assumption with the
clock latencies of the unit layouts. The first is a requirement on the clock
tree of the top, and the hold slack that the run gives at a unit input is
the skew that the top clock may have between the two clock pins. The same
minimum applies at the slow corner, where it is pessimistic, because the
launching tree is slower there too. The hold repair of the layout pads the
inputs of a unit by the amount that its capture clock latency exceeds the
floor, at the slow corner by its slow-corner latency less 50 ps.

Synthesis leaves the reset untimed, because it is buffered only after
placement. Layout gives the reset the input delays of a data input
(``EU_RESET_TIMED``).

13.2 Unit synthesis
~~~~~~~~~~~~~~~~~~~

``make synth UNIT=<unit>`` synthesizes one unit of the large build with the
flow's Yosys (slang front end, ABC area script, hierarchy kept above the
platform's keep size) and times it with OpenSTA and the slow-corner libraries
before placement. It leaves the netlist, the cell statistics and ``sta.log``
in ``build/syn/<unit>``, and ``sta.log`` lists the input-to-output paths one
line a port pair.

The following table gives the cells after synthesis, the macros and the worst
setup slack of the register-bounded paths, each from one run of the target
named in its row. Every row but that of eu_ms was measured on the present
sources. The eu_seq row is of the design whose per-die credit counts are
loaded every cycle under the reset, with no enable. With an enable, synthesis
folded the reset into a next-state cone that fed back on the count, and the
count stayed unknown through the reset in a gate-level run from X.

.. list-table::
   :header-rows: 1
   :widths: 10 9 16 9 26 16 14

   * - Unit
     - Cells
     - Macros
     - Worst slack
     - Worst path
     - Input-to-output paths
     - Measured by
   * - eu_bf
     - 349,605
     - 32 fakeregfile_128x64
     - +598.4 ps
     - ``rd_rvalid`` to the write enable of a buffer macro, 3 cells
     - none
     - ``make synth UNIT=eu_bf``
   * - eu_precheck
     - 149,575
     - none
     - +441.4 ps
     - ``beat.data[53]`` to ``u_crc.stage_beat_contrib[12]``, 13 cells
     - none
     - ``make synth UNIT=eu_precheck``
   * - eu_ingress
     - 115,964
     - 56 fakeram7_256x256
     - +370.9 ps
     - ``new_plane[0]`` to the ``rd_tready`` output, 12 cells
     - none
     - ``make synth UNIT=eu_ingress``
   * - eu_enc
     - 188,213
     - 12 fakeregfile_32x46
     - +154.3 ps
     - ``enc_in_tvalid`` to the write enable of a staging macro of
       ``u_stage``, 11 cells
     - none
     - ``make synth UNIT=eu_enc``
   * - eu_out
     - 84,657
     - 28 fakeregfile_128x64
     - +215.0 ps
     - ``gate_clr.valid`` to ``mem[15][10]`` of the clean queue, 19 cells
     - none
     - ``make synth UNIT=eu_out``
   * - eu_rec
     - 51,717
     - 16 fakeregfile_128x64
     - +420.3 ps
     - ``m_axi_rid[0]`` to the ``evt.error_die[1]`` register, 17 cells
     - none
     - ``make synth UNIT=eu_rec``
   * - eu_seq
     - 116,042
     - 14 fakeregfile_128x64
     - +3.6 ps
     - ``patrol.req_valid`` to the job table macro through ``u_arb``, 20
       cells
     - none
     - ``make synth UNIT=eu_seq``
   * - eu_regs
     - 43,353
     - none
     - +262.5 ps
     - ``paddr[9]`` to ``u_apb.pslverr``, 15 cells
     - none
     - ``make synth UNIT=eu_regs``
   * - eu_ms
     - 1,172,153
     - 136 fakeregfile_128x64 and 153 fakeregfile_32x46
     - +110.8 ps
     - ``u_read/s4`` term column bit 6 (1,282 loads, unbuffered) to ``acc``
       of lane 9, 14 cells
     - none
     - ``make synth UNIT=eu_ms``
   * - eu_xor
     - 34,759
     - 20 fakeregfile_128x64
     - +123.4 ps
     - ``stripes[734]`` to a register of the request queue, 31 cells
     - none
     - ``make synth UNIT=eu_xor``
   * - eu_llr
     - 72,045
     - none
     - +510.1 ps
     - ``llr[0].ready`` to ``u_code_fifo.mem[0][1455]``, 14 cells
     - none
     - ``make synth UNIT=eu_llr``
   * - eu_patrol
     - 10,995
     - none
     - +275.7 ps
     - ``seq.die_idle[6]`` to a die claim flop, 22 cells
     - none
     - ``make synth UNIT=eu_patrol``
   * - eu_rec_arb
     - 1,889
     - none
     - +708.1 ps
     - ``server.req_ready`` to the skid register of client slice 1, 8 cells
     - none
     - ``make synth UNIT=eu_rec_arb``

The eu_ms row was measured before the layer order of section 7.4, the lane
group copies of section 13.5 and the registered hand-over of eu_ms_write
(section 13.8), and it may be stale. eu_ms has not been synthesized again at
the large build's size. The eu_enc, eu_out, eu_regs and eu_patrol figures
changed with the registered outputs and the held patrol request of section
13.8, and eu_bf gained 724 cells and lost 13.2 ps. The other units
gave the figures of their earlier runs, except eu_llr with three cells fewer.

13.3 Registered links
~~~~~~~~~~~~~~~~~~~~~

No unit has a path from an input straight to an output, so no path chains
across units at the top. The one exception is eu_res_merge, the multiplexer
that takes the results of the decoders to eu_out with an owner lock. Its
paths from a source valid to the selected data, and from the ready of eu_out
to the source readies, are timed whole in the assembled top, where they run
from the result FIFOs of the decoders and meet with the worst path between
units (section 13.6). It is not laid out on its own. The stages placed on links for this, or for a late
input, are given in the following table with the latency each adds.

.. list-table::
   :header-rows: 1
   :widths: 12 36 30 22

   * - Unit
     - Registered stage
     - Reason
     - Latency added
   * - eu_precheck
     - The input beat, before the syndrome rotation and the zero count
     - The beat arrives late in the cycle
     - None
   * - eu_out
     - The clear input of the completion gate meets each claim in an
       equality compare instead of the completed-bit lookup
     - The clear arrives late in the cycle
     - None
   * - eu_out
     - Each decoder header, before the notice room and the free sections
       are looked at
     - ``dec.ready`` and ``status_req.ready`` depend on registers only
     - The first data beat of a decoded result waits one cycle more. The
       clean path is unchanged
   * - eu_regs
     - PREADY, PSLVERR and PRDATA, from flops loaded in the setup phase,
       which APB always follows with the access phase
     - No input-to-output path
     - None, every access still completes in two cycles
   * - eu_seq
     - The configuration and the default deadline, on entry
     - No path starts at eu_regs
     - A register write takes effect two cycles later
   * - eu_seq
     - The choice of the source that takes the next job table slot (host,
       member and patrol requests, completion notices and rebuild events),
       made from registered wait and turn flags instead of the other ports'
       valids
     - None of these readies depends on an input
     - A new request source, a rebuild event and a notice that meets an
       admission turn wait one cycle more
   * - eu_seq
     - The context pulse, sent in the first cycle of a descriptor offer
       instead of at its handshake
     - The pulse does not depend on ``desc_ready``
     - None
   * - eu_xor
     - The event pulses, a cycle after the step they count. The ready of the
       member-section input is low only while a slot beat that came back
       beside a member beat is held, and it can fall only in the cycle after
       a slot beat returns at ``bulk_rd`` while a member beat is taken
     - No path from ``bulk_rd.rvalid`` to ``member_beat.ready`` or from
       ``member.req_ready`` and ``stripes`` to ``evt``
     - Events one cycle later
   * - eu_llr
     - ``dispatch.ready`` is raised only while the dispatch FIFO has room
     - No input-to-output path
     - None. An LLR beat leaves at the cycle of section 7.1
   * - eu_ingress
     - The read stream, before the job lookup. The slot frees, before the
       pools
     - The job lookup starts from a register. The read-port frees follow
       the grants, which depend on late inputs
     - Slot credits, arrival results and events one cycle later
   * - eu_ingress
     - Each read port takes its requests into a two-entry skid slice whose
       registered ready is the grant, and the read is issued from the slice
     - No port input reaches an output
     - One cycle on the clean path, whose first beat leaves at cycle 11 of
       12
   * - eu_bulk_share
     - A skid slice on each bulk client, and the returned data
     - A client grant is a registered ready, and the store sees requests
       from flops only. eu_out, eu_bf, eu_llr and eu_xor take read data in
       request order (section 4.1)
     - One cycle on the request and one on the returned data
   * - eu_rec, eu_rec_arb
     - The record ports of eu_rec and the client ports of eu_rec_arb end in
       a pair of two-entry skid slices (``eu_slice_pair``) with ready from a
       flop. The pair keeps the handshake order of its two ports, port 0
       first in a shared cycle
     - Ready from a flop, and no reordering of operations on one set
       (record cache case 5)
     - One cycle on each record port
   * - eu_rec_arb
     - The older slice head, into a request register, and the responses
     - No input-to-output path
     - Responses one cycle later
   * - eu_rec
     - The tag and record arrays are read from the set in the P1 register
       (section 9.1)
     - The acceptance decision does not drive the array addresses of all 16
       macros
     - A hit is answered one cycle later, and the set hold follows the new
       stages
   * - eu_rec
     - A pending fill holds the ports whether or not its set is free
     - No set compare on the path from the MSHR states through the fill
       pick to ``req_ready``
     - The ports are held while any fill is pending

13.4 RAM tiling
~~~~~~~~~~~~~~~

The RAM wrappers tile an array over 4,096 bits with the macro kind of least
placed area, counted as the LEF footprint with the 2 um placement halo. Kinds
within 10 % of that least area are taken as equal, and the one with the fewest
macros is used. A hard slot-store bank of eu_ingress (1,216 x 512 bits) is
therefore 10 fakeram7_256x256 macros, and a soft bank is 4.

A FIFO over 4,096 bits is held in an ``eu_ram_1r1w`` behind a two-entry output
register (``eu_fifo_ram``), with the handshake, count and first-word
fall-through of the flop form. This applies to ``u_stage`` of eu_enc
(8 x 529 bits) and ``u_status_q`` of eu_seq (256 x 19 bits).

An instance can set ``ALWAYS_MACRO`` on ``eu_ram_1r1w`` or ``eu_fifo`` to be
held in macros below 4,096 bits as well. A FIFO with it set takes the
``eu_fifo_ram`` form at any size, also in simulation without the macros. Only
three instances of eu_seq set it (section 13.7), and every other instance
elaborates as before.

13.5 Min-sum decoder
~~~~~~~~~~~~~~~~~~~~

eu_ms reads its schedule table two entries ahead and looks up the scoreboard
one cycle before the issue, so the issue decision depends on registers only.
Each enable and address of the posterior, message sign and check state
memories comes from a register of its own that reaches at most 32 macros.
The check state is split into five lane groups for this, and the load beats
are registered before they are written. A read reaches its macros one cycle
after the issue, and a read of a column whose new posterior is still in the
write engine takes it from there (section 7.4).

The check-node datapath of the read stages is a lane module, eu_ms_check,
placed 256 times. The flow keeps each instance and maps it in an ABC run of
its own, because eu_ms_read with the 256 lanes written as loops needs about
10.6 GB in Yosys and as much again in ABC. ``make synth UNIT=eu_ms`` takes
33 min at a peak of 5.0 GB.

Synthesis does not buffer a net across the kept lane boundaries, so a field
that the read stages give every lane is registered once for each lane group
of ``BROADCAST_LANES`` (16) lanes of ``eu_ms_pkg``. The copied fields are the
position and zero-message flag of stage 1, the valid and first flags, column
and position of stage 4, the stage-5 load of the hand-over registers and the
offset, 29 bits a group. The copies are kept registers, so that Yosys does not
merge them. Each is loaded from the same stage as the register it stands for,
with the same reset and abort, and the offset copies are loaded in eu_ms at
the decode start. Every lane thus sees the same value in the same cycle as
with one register, and no cycle count changes. The bound checker of eu_ms
asserts in every cycle that each copy equals its field. The following table
gives the group count, ``LANE_GROUPS`` = ceil(Z / 16), at the sizes in use.

===== =========== ==============
Z     Lane groups Lanes a group
===== =========== ==============
256   16          16
64    4           16
16    1           16
===== =========== ==============

The other inputs of a lane come from its own bits of the rotator and of the
message sign and check state macros.

The engines are also synthesized on their own. Their RAM and
engine-to-engine signals are unit ports in these runs and get the 1500 ps
boundary budget, which is tighter than a register or a macro pin in context.
The following table gives the engine runs.

.. list-table::
   :header-rows: 1
   :widths: 16 22 9 9 26 18

   * - Engine
     - Measured by
     - Cells
     - Worst slack
     - Worst path
     - Input-to-output paths
   * - eu_ms_check, one check-node lane
     - ``make synth UNIT=eu_ms_check``
     - 2,472
     - +384.1 ps
     - ``term_col[1]`` to ``acc[13]`` (stage 4), 17 cells
     - none
   * - eu_ms_syn
     - ``make synth UNIT=eu_ms_syn``
     - 170,130
     - +252.7 ps
     - ``load_beat[5]`` to a register of the ``u_contrib`` rotator, 20 cells
     - none
   * - eu_ms_write
     - ``SYNTH_MEMORY_MAX_BITS=8704 make synth UNIT=eu_ms_write``
     - 136,044
     - +227.4 ps
     - ``slot[0]`` to ``msg_raddr[5]``, 18 cells
     - 4 engine-to-engine pairs (``release_iter`` and ``token`` to
       ``layer_done`` and ``msg_re``), on the sources before the registered
       hand-over of section 13.8
   * - eu_ms_read
     - ``make synth UNIT=eu_ms_read``
     - not run
     - not run
     - Not synthesized alone at Z = 256 on the present design
     -

Every register-bounded path of the engines that were run meets. The
``offset`` input reaches only the magnitude registers of the lanes, and
``offset`` is a register of eu_ms, so these paths are register-bounded in
context. ``SYNTH_MEMORY_MAX_BITS`` lets the two hold
registers of eu_ms_write (2 x 4,352 bits) pass the flow's memory check in the
engine run.

``make timing UNIT=<unit>`` takes the netlist of ``make synth UNIT=<unit>``
(or the file given as ``NETLIST=``) into OpenROAD on an unplaced floorplan at
40 % utilization and runs ``repair_design -pre_placement -buffer_gain 4``,
which builds a buffer tree on every high-fanout net and then fixes the
library's slew and load limits. It times the register-to-register paths at
the slow corner at 2500 ps, with macro pins counted as register pins, and
prints the worst slack, the failing endpoints with their total negative slack
and the 20 worst endpoints one line each, in
``build/timing/<unit>/timing.log``. The repair sees pin loads and no wires,
so the figure holds the logic and fanout delay only and leaves out the wire
delay that placement adds. The target fails when OpenROAD fails or a figure
cannot be read, and it does not fail on a negative slack. The following table
gives its run on the eu_ms netlist of section 13.2.

.. list-table::
   :header-rows: 1
   :widths: 16 16 12 30 12 14

   * - Buffers inserted
     - Cells
     - Worst slack
     - Worst path
     - Run
     - Measured by
   * - 116,902
     - 1,172,153 to 1,289,055
     - +1,364.3 ps
     - ``u_write/w1[46]`` to ``u_write/p2[1681]``, 32 cells
     - 9 min 43 s, 6.0 GB
     - ``make timing UNIT=eu_ms``

13.6 Assembled builds
~~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=eu_top_large`` (``UNIT=eu_top_small`` for the small build,
no UNIT for both) synthesizes every unit that eu_top places once for every
parameter set the build gives it, eu_bf once on its own, and the glue of the
build with every unit as a black box. OpenSTA then links the build's own
netlists and times setup of the top at the slow corner at 2500 ps, with the
port delays of section 13.1 on the top ports. No placement or wire is
modelled, and no optimization crosses a unit boundary.

A second OpenSTA run times hold at the fast corner. The sinks of each unit
instance get the clock latency range of the layout of its unit at the same
parameters, from ``syn/clock_latency.txt``, which ``make clock-latency``
writes from the layout summaries. The sinks of a unit without such a layout
get the 50 ps latency floor of section 13.1, which the summary lists as
such. The netlists carry no hold buffers, so hold between the registers of
two units is not timed directly. The run checks instead that the earliest
change at every input pin of every unit comes no sooner than the 75 ps input
minimum that the unit's own layout met, and times hold to the top outputs
against their -75 ps minimum. A negative slack at a unit input is a negative
hold slack of the top, and a margin there is the skew that the top clock may
have between the two units.

A unit netlist is kept in ``build/syn/units`` and reused while its sources,
parameters and settings are unchanged. The settings are ``syn/config.mk``,
``syn/constraint.sdc``, the synthesis hooks ``syn/rom.tcl`` and
``syn/boxes.tcl``, ``syn/unit.sh``, ``syn/flow.sh`` and the Yosys and flow
versions. A netlist made elsewhere can be taken with
``EU_NETLIST_<unit>=<file>`` once its sources are found equal to the tree's.
A netlist of a unit folder of this flow is matched by the parameters, black
boxes and source digests in the ``stamp.json`` beside it, and a netlist of
``make synth UNIT=<unit>`` (only for a unit without parameters) by the
sources of the tree it was built in.

The run fails on any of the following, and a netlist that does not link is
not timed:

* a missing netlist or an unresolved cell
* a unit pin that does not match its netlist
* a module defined twice
* an unconstrained endpoint
* a timing report that cannot be read
* a negative setup or hold slack

Otherwise the run writes ``build/syn/top_<build>/summary.txt``, which lists
the failed checks first, then the worst register-to-register paths, the worst
paths between units, the worst path of every unit link and one line a top
port bus. Its hold part gives the clock latency of every unit instance, the
worst hold slack at the inputs of each unit, the worst unit input pins with
the start of their earliest path and the worst hold paths to the top
outputs. The reset is not timed, so the ``load_open`` register of eu_ms,
which only the reset drives, is listed as untimed.

The following table gives the figures of one run of each build on the same
sources, with the lane group copies of section 13.5 and the registered
hand-over of eu_ms_write (section 13.8). Both builds took their unit netlists
from one folder. eu_ms, which is the same in both builds, was synthesized once
in 4,096 s at 4.74 GB, beside other jobs, and every other unit in 749 s or
less at 0.98 GB or less. The timing step of the large build ran with three
OpenSTA threads and the small build's with one.

.. list-table::
   :header-rows: 1
   :widths: 11 19 14 21 9 12 14

   * - Build
     - Worst slack
     - Worst register-to-register
     - Worst between units
     - Failing endpoints
     - Timing step
     - Measured by
   * - eu_top_large
     - +34.4 ps, ``req_valid`` port to a job table macro of eu_seq
     - +463.4 ps, inside eu_seq (``u_table/c_valid`` to the issue queue
       read register of ``u_dies``)
     - +1,270.4 ps, eu_bf_array to eu_out
     - 0
     - 20 min 33 s, 15.14 GB
     - ``make synth UNIT=eu_top_large``
   * - eu_top_small
     - +154.3 ps, ``enc_in_tvalid`` port to a staging macro enable of eu_enc
     - +493.2 ps, inside eu_ms (``u_write/slot[0]`` to the read address of
       the message buffer macros)
     - +1,407.6 ps, eu_xor result FIFO to the result CRC of eu_out
     - 0
     - 9 min 11 s, 7.62 GB
     - ``make synth UNIT=eu_top_small``

The earlier run of the small build, with the magnitudes registered in the
lanes and one stage-5 load register for all 256 lanes, failed at
-2,200.2 ps on 7,173 endpoints, every one from that register to the
``hold`` registers of the lanes. With one copy of each broadcast field for 16
lanes the worst path inside eu_ms meets by +493.2 ps, and no path from the
read stages to the lanes is among the worst register-to-register paths of
either build.

The worst path of the large build runs from the ``req_valid`` port to the
read enable of row 1 of the job table (``u_table/u_jobs``) of eu_seq. The
glue places no cell on this net, so the path is the one eu_seq has out of
context, through the host handshake and the event arbiter (``u_arb``). The
patrol request takes the same route through the arbiter and has +3.6 ps out
of context (section 13.2). In the assembled top ``patrol.req_valid`` is
driven by a flop of eu_patrol, so that path is register-bounded and is
covered by the worst path between units.

Every top port with a timed path meets. In the large build ``req_valid``
(+34.4 ps) comes first, then ``enc_in_tvalid`` (+154.3 ps), the
``req_ready`` output (+181.0 ps) and ``paddr`` (+262.5 ps). In the small
build ``enc_in_tvalid`` (+154.3 ps) comes first, then ``req_valid``
(+245.7 ps), ``paddr`` (+246.2 ps) and the ``req_ready`` output
(+331.4 ps). ``req_valid`` and ``enc_in_tvalid`` reach a macro enable within
the 1000 ps left after the input delay. The large build has 56 unit links
with timed paths, and the small build has 54. The AXI burst, length and size fields,
``bready``, ``rready``, ``wlast``, ``rlast`` and ``pprot`` have no timed
path, because those outputs are driven by constants and those inputs reach
no register. The large build lists the ``load_open`` register of each of
its two eu_ms instances as untimed.

The present script gives the same figures for the small build as the earlier
one did on its sources. Each failure listed above was shown on a deliberate
case in a copy (the unconstrained endpoint on a small hand-written netlist
only).

The hold run of the small build, on the same netlists with the port minimums
of section 13.1, meets at every timed unit input pin and top output. Of the
units of the small build only eu_rec_arb has a layout at its parameters
(61.0 to 73.3 ps at BC), so the sinks of every other unit take the 50 ps
floor. The following table gives the figures of ``make synth
UNIT=eu_top_small``. The hold run of the large build has not been made.

================================== =================================================
Figure                             Value
================================== =================================================
Worst hold slack                   +4.9 ps, ``m_axi_rdata`` port to eu_rec
Worst from another unit            +19.1 ps, a ``beat.slot`` register of eu_ingress
                                   to eu_precheck, every other unit +23.8 ps
                                   or more
Worst to a top output              +21.9 ps, ``prdata`` and ``irq`` of eu_regs
Failing                            0 of 17,066 timed unit input pins and 1,425 top
                                   outputs
Untimed unit input pins            833, with no load or driven by constants or the reset
Timing step                        427 s, 7.15 GB, after the 271 s setup run
================================== =================================================

The worst pins are inputs that a top port reaches through the glue, whose
slack is the delay of the input driving cell over the 75 ps minimum. A margin
at a unit input driven from another unit is the skew that the top clock may
have between the two clock pins.

13.7 Reduced sizes
~~~~~~~~~~~~~~~~~~

One layout run on the 24 GB build machine reaches about 60,000 cells after
synthesis. Each lane unit is therefore built at the largest circulant size of
section 2.6 at which it fits, and eu_ms, which does not fit whole even at
Z = 8 (84,188 cells), is split into its engines. The following table gives
the cells after synthesis at the chosen size, from one run of the target
named in each row.

========================= === ====== ===================== =========== ======================================================================
Unit or engine            Z   Cells  Macros                Worst slack Measured by
========================= === ====== ===================== =========== ======================================================================
eu_ingress                64  51,058 104 fakeram7_128x64   +398.4 ps   ``make synth UNIT=eu_ingress LAYOUT_Z=64``
eu_precheck               64  34,628 none                  +553.6 ps   ``make synth UNIT=eu_precheck LAYOUT_Z=64``
eu_out                    64  40,536 10 fakeregfile_128x64 +212.5 ps   ``make synth UNIT=eu_out LAYOUT_Z=64``
eu_enc                    64  49,408 none                  +444.4 ps   ``make synth UNIT=eu_enc LAYOUT_Z=64``
eu_bf                     32  42,971 4 fakeregfile_128x64  +640.2 ps   ``make synth UNIT=eu_bf LAYOUT_Z=32``
eu_llr                    128 39,678 none                  +526.7 ps   ``make synth UNIT=eu_llr LAYOUT_Z=128``
eu_ms_read with its lanes 16  52,269 none                  +409.8 ps   ``make synth UNIT=eu_ms_read LAYOUT_Z=16``
eu_ms_syn                 64  40,045 none                  +404.0 ps   ``make synth UNIT=eu_ms_syn LAYOUT_Z=64``
eu_ms_write               64  46,032 none                  +130.9 ps   ``SYNTH_MEMORY_MAX_BITS=8704 make synth UNIT=eu_ms_write LAYOUT_Z=64``
eu_ms_unload              256 15,635 8 fakeregfile_128x64  +467.0 ps   ``make synth UNIT=eu_ms_unload``
========================= === ====== ===================== =========== ======================================================================

Every row was measured on the present sources. Only eu_out and eu_enc
changed from their earlier runs, with their registered outputs (section 13.8).

eu_bf is shown to be at its largest size by a measured miss one size up
(87,761 cells at Z = 64), and eu_llr by its full-size run of section 13.2.
eu_ms_unload fits at full size and is laid out whole.
The next size up of the other units has not been synthesized. The units that
place or check the codeword fields stop at Z = 64 (section 2.6).

Each check-node lane registers its magnitudes, so ``token_state`` and
``state_wdata`` leave eu_ms_read from registers and the run has no
input-to-output path. The worst path of the run is from the ``offset`` input
to the magnitude registers of a lane (10 cells). It gets the 1500 ps boundary
budget only in an engine run, because ``offset`` is a register of eu_ms. At
Z = 16 the read engine has one lane group (section 13.5), so this run holds
one copy of each broadcast field.

The eu_ms_read and eu_ms_write rows were measured on the sources with the
lane group copies and the registered hand-over. Neither run has an
input-to-output path, and every path meets. The worst path of eu_ms_write
runs from ``slot[0]`` to ``msg_raddr[4]`` (19 cells) within its 1500 ps
output budget. The same run on the sources before the registered
hand-over gave +172.1 ps on the same route (20 cells). The logic of the route
is unchanged and none of its cells drives the new token and release flops,
but ABC, which maps the module in one run, mapped the position lookup and
address sum to a different chain of cells (987 cells in the cone of
``msg_raddr`` against 974).

eu_seq is laid out with the parameters of its instance in the small build
(32 dies, 64 jobs, one accumulator). At 64 jobs its request fields
(``u_dies/u_static``, 64 x 54 bits), sweep fields (``u_table/u_sweep_info``,
64 x 40 bits) and status queue (``u_end/u_status_q``, 64 x 19 bits) fall
below 4,096 bits, and in flops they took 39,543 of its 84,924 cells. These
three arrays are in macros at 256 jobs, so their instances set
``ALWAYS_MACRO`` and take one fakeregfile_64x64 each at 64 jobs too. The
macro wrapper registers the read in the same cycle as the flop array and holds
the word until the next read, and the status queue keeps the handshake and
count of the flop form, so eu_seq is cycle for cycle unchanged. The large
build's eu_seq netlist is the same as before apart from source-line
attributes. The following table gives eu_seq at 64 jobs from one run on the
sources before the change and one after it.

=============== ====== =================== =========== ========================================================================
Three arrays    Cells  Macros              Worst slack Measured by
=============== ====== =================== =========== ========================================================================
In flops        84,924 4 fakeregfile_64x64 +262.5 ps   ``EU_PARAMS='NUM_ACC 1 NUM_DIES 32 NUM_JOBS 64' make synth UNIT=eu_seq``
In macros       46,192 7 fakeregfile_64x64 +245.7 ps   ``EU_PARAMS='NUM_ACC 1 NUM_DIES 32 NUM_JOBS 64' make synth UNIT=eu_seq``
=============== ====== =================== =========== ========================================================================

The run with the arrays in macros gave the same figures again on the present
sources. Neither run has an input-to-output path. With the arrays in macros
the worst path runs from ``req_valid`` through the event arbiter (``u_arb``)
to the read enable of the job table macro (``u_table/u_jobs``), 15 cells. At
256 jobs the worst path takes the same route from ``patrol.req_valid``
(section 13.2).

13.8 Layout
~~~~~~~~~~~

``make pnr UNIT=<unit>`` runs the stock OpenROAD flow scripts on one unit with
the configuration and constraints of ``make synth``, through floorplan,
placement, clock tree synthesis, global and detailed routing and the final
report. The layout settings are in ``syn/pnr.mk``, each with its reason.
``LAYOUT_Z=<z>`` lays a lane unit out at a reduced size. The run leaves the
routed design and ``summary.txt`` in ``build/pnr/<unit>`` (``<unit>_z<z>`` at
a reduced size). ``EU_PNR_UNTIL=<step>`` stops a run after a step of the
flow (``place``, ``cts`` or ``grt``), and ``EU_PNR_RESUME=1`` takes a stopped
run up at its first unfinished step. Timing is read from the RCX parasitics of the routed design
at the slow (WC) and fast (BC) corners. The summary fails when a figure cannot
be read from the reports or when a net is unrouted, the router reports a DRC
violation, any setup or hold slack is negative, a port has no delay or the
clock is not the 2500 ps of the constraints. It also gives at each corner the
worst hold slack from the inputs and to the outputs and the earliest and
latest clock arrival at the unit's sinks, which ``make clock-latency``
collects into ``syn/clock_latency.txt`` for the assembled-top hold run
(section 13.6). The hold repair of the flow runs after clock tree synthesis
and after global routing, with the port minimums of section 13.1.

The block is far past the reach of one run (section 13.7), so it is laid out
unit by unit. eu_rec, eu_regs, eu_xor, eu_patrol and eu_rec_arb fit one run
and are laid out whole at the large build's size. eu_seq is past the reach
with 256 jobs (section 13.2) and is laid out at the small build's 64 jobs
(section 13.7). The lane units are laid out at the sizes of section 13.7, and
eu_ms by its engines. The results are given in the Place and Route table of
the README.

eu_rec_arb takes its client requests into slices and registers the request to
the server and the responses, so it has no input-to-output path. Its core is
set to 30 % utilization, because its 338 ports do not fit around a 40 % core.
For the same reason the core of eu_regs (6,089 pins) is set to 28 % and that
of eu_llr at Z = 128 (5,458 pins) to 24 %, since the pin placement of eu_regs
failed at 40 % with 5,200 positions on a 505 um perimeter.
eu_patrol holds a request until it is taken, and eu_seq refuses one for a
busy die at the handshake (section 10.1.1), so no input of eu_patrol reaches
an output. The reset paths meet at +948.3 ps setup at WC in ``make pnr
UNIT=eu_rec_arb`` and at +627.0 ps in ``make pnr UNIT=eu_patrol``.
``make gate UNIT=<unit>`` runs each of these routed netlists in Icarus from
unknown state through reset and a short stimulus, with every control output
checked for X or Z every cycle after reset (2,367 checks for eu_rec_arb and
1,231 for eu_patrol).

The hold repair pads the inputs of a unit by as much as its own clock tree
exceeds the 50 ps latency floor of section 13.1, and more at the slow corner.
The following table gives the clock latency and the hold repair of the
layouts with the port minimums, each from the ``make pnr`` run of its unit.
The latencies of the routed units are those of ``syn/clock_latency.txt``, and
those of eu_ms_unload are after clock tree synthesis.

============ =========== ============ ============= ==========================
Unit         BC latency  WC latency   Hold buffers  Result
============ =========== ============ ============= ==========================
eu_rec_arb   61.0-73.3   120.9-141.4  275           +7.1 ps WC, +38.0 ps BC
eu_patrol    60.1-72.2   109.3-127.9  15            +32.8 ps WC, +43.0 ps BC
eu_precheck  113.5-135.8 193.3-226.1  1,305         +68.9 ps WC, +36.3 ps BC
eu_ms_unload 187.4-244.7 290.3-341.7  3,746, limit  -158.9 ps WC at the limit
eu_xor       not reached not reached  8,347, limit  -163.0 ps at the limit
============ =========== ============ ============= ==========================

eu_precheck is laid out at Z = 64. The worst hold path of eu_rec_arb and of
eu_patrol runs from an input, and that of eu_precheck is an internal path at
BC and from an input at WC. Its setup slack at WC is +429.6 ps, against
+628.8 ps with the earlier constraints. The
input ``drain_hard`` of eu_ms_unload goes straight to the write data of its 8
fakeregfile_128x64 macros, which need 50 ps of hold after their clock pin.
Clock tree synthesis builds one tree for the 16 macro clock pins and one for
the 2,530 registers and balances them with two delay buffers ahead of the
macro tree, so the macros see the clock up to 244.7 ps after the unit pin at
BC, and 970 endpoints miss hold by up to 253.4 ps at WC before repair. The repair after clock tree synthesis stops at its limit of 20 % of
the instances with -158.9 ps left, and the run ends there. A register on
``drain_hard`` would not remove the miss, because every register of the unit
sees the clock at least 187.4 ps after its pin at BC. With the earlier
constraints, in which 1500 ps was also the minimum port delay, eu_ms_unload
passed (hold +6.5 ps at BC, reset setup +757.8 ps at WC, 346 checks from
unknown state).

eu_xor fails the same way. Before its hold repair after clock tree synthesis
3,690 endpoints miss hold by up to 345.0 ps, the worst at the write data of
a queue macro, and the repair stops at its limit with -163.0 ps left.

eu_xor is laid out whole with its 20 fakeregfile_128x64 macros. Its detailed
route is the largest of the block, 70 min at a peak of 16.0 GB in ``make pnr
UNIT=eu_xor``, so it needs the build machine nearly to itself. eu_llr at
Z = 128 is routed on the 24 % core that its pins need, and its detailed route
reaches 15.5 GB. The following figures of eu_xor and eu_llr at Z = 128 are
of the earlier constraints. eu_llr has not yet been laid out again with the
port minimums, and eu_xor fails with them. The repair after global routing
of eu_xor inserted
995 hold buffers, and the routed design met hold by +14.0 ps at BC. The reset
paths met at +722.5 ps setup at WC in ``make pnr UNIT=eu_xor`` and at
+902.7 ps in ``make pnr UNIT=eu_llr LAYOUT_Z=128``, and the runs from unknown
state passed on the routed netlists with 503 checks for eu_xor and 1,534 for
eu_llr. In ``make pnr UNIT=eu_precheck LAYOUT_Z=64`` the reset paths meet at
+701.5 ps setup at WC, and the run from unknown state passes on its routed
netlist with 323 checks.

The summary takes a port name of the routed design with the escapes of an
interface array (``llr\[0\].beat[0]``) and matches it to the plain name of
the written SDC. The eu_llr run first failed its summary on 2,598 such ports,
each of which has its delay in the SDC, and its summary was made again from
the same reports once the names were matched.

The 104 fakeram7_128x64 macros of eu_ingress at Z = 64 take 55,165 um2 of
its 110,344 um2 core with their 2 um halos. The macro placer puts them in four
blocks along the die edge, the largest 203 x 150 um, and the 4 um channels
between them hold no row, because rows keep 2 um from a macro. Without the
pin rule below, the pin placer put 597 of the 680 signal pins, ``clk`` among
them, on the bottom edge, where the macros stand two to six deep along its
whole length. The long-wire buffers of the nets that crossed these macros and the
clock buffers of the inner macros were put up to 84 um from a row, and
detailed placement with its default reach of 500 sites by 100 rows (27 um
each way) left 24 buffers unplaced after placement and 6 clock cells after
clock tree synthesis. ``syn/pnr.mk`` therefore gives every legalization of
eu_ingress a reach of 1000 x 200 um, the call of the placement step through
``DETAIL_PLACEMENT_ARGS`` and the calls that the flow makes without arguments
after clock tree synthesis and global routing through the hook
``syn/dpl_reach.tcl``. Rows in the channels are no remedy. A run with a 1 um
row halo (``MACRO_ROWS_HALO_X=1 MACRO_ROWS_HALO_Y=1``) stopped in the power
grid, which keeps 2 um from every macro and could not connect the rows of 104
channels (PDN-0179).

The following table gives the legalizations of the run of ``make pnr
UNIT=eu_ingress LAYOUT_Z=64`` without the pin rule, first with ``EU_PNR_UNTIL=place`` and then
with ``EU_PNR_UNTIL=grt EU_PNR_RESUME=1``.

================================= ====== ======== ============
Legalization                      Cells  Unplaced Largest move
================================= ====== ======== ============
Detailed placement                55,751 0        115.7 um
After clock tree synthesis        56,625 0        107.2 um
After the repair of clock tree    60,869 0        71.1 um
================================= ====== ======== ============

That run placed every cell, but the floorplan did not meet timing. Setup at
WC was -31.6 ps after placement, on a register path into the slot pool, and
-446.1 ps after the repair of clock tree synthesis (TNS -6,599.9 ps, 171
endpoints). The ``clk`` pin stood about 140 um of wire from the nearest row,
and its net reached the first clock buffer 219 ps after the pin through two
long-wire buffers. Clock tree synthesis added two delay buffers there to
balance the registers against the macro tree, so the registers saw the clock
740 to 850 ps after the pin (310 ps of setup skew). This latency comes out of
the 1000 ps that an output gets. The worst endpoint was ``rd_tready``, which
the input stage forms in the same cycle from the store space flags through 13
cells. Hold was met with 2,871 hold buffers.

``syn/pnr.mk`` therefore keeps the pins of eu_ingress off the edges behind its
macros. Before pin placement the hook ``syn/pin_clear.tcl`` closes to the pin
placer every span of a die edge that a macro comes within 12 um of
(``EU_PIN_REACH``, which covers the 2 um halo and the 1 um core margin). A gap
narrower than that, between two spans or at the end of an edge, is closed
with them, because it is a channel between macros. The rule is set for
eu_ingress alone, so the units already laid out keep their pins. On this
floorplan it closes the whole bottom edge and 288, 280 and 152 um of the top,
left and right edges. The open spans are 46 um of the top edge, 54 um of the
left edge and 183 um of the right edge, with 2,950 pin positions for the 680
signal pins. Each span leads into the standard-cell area between the macro
blocks. The macro placement and the earlier steps of the flow are the same
with and without the rule.

The following table gives the signal pins on each edge after the pin
placement of ``make pnr UNIT=eu_ingress LAYOUT_Z=64``, without and with the
rule.

============ ================= ===============
Edge         Without the rule  With the rule
============ ================= ===============
Bottom       597               0
Top          0                 8
Left         39                295
Right        44                377
``clk``      Bottom, x = 20 um Top, x = 127 um
============ ================= ===============

With the rule every pin stands in an opening that leads into the
standard-cell area, and ``clk`` stands at the right end of the 46 um opening
of the top edge.
Placement and clock tree synthesis of this floorplan have not finished, so
its timing and clock latency are not known. A ``rd_tready`` loaded into a
flop has not been made.

The status outputs of eu_rec (``stat``, busy and MSHRs used) were formed in
the same cycle from the free counts of the waiters and the MSHRs, and missed
setup at WC by up to 302.7 ps at global route in ``make pnr UNIT=eu_rec``.
They are now driven from registers (section 9.1). Every other output of
eu_rec is a register, a fixed AXI field or a port ready, which is the
inverted skid flag of its slice. The worst path to an output in ``make synth
UNIT=eu_rec`` runs from that flag to ``fw_port.req_ready`` through 3 cells,
with +766.1 ps of slack before placement. With these outputs the run meets
at global route (+309.3 ps at WC), and its detailed route has not been run.

Every output of eu_enc leaves a flop. ``enc_in_tready`` is loaded with the
ready of the next cycle, formed from the next state of the source, the
staging FIFO, the output beat and the output slice, because the ready of the
present state ran from the output beat counter through its compares and
would leave too little of the output budget behind the clock tree. The ready
is the same in every cycle.

Every output of eu_regs leaves a flop. PRDATA and PSLVERR are loaded in the
setup phase from the read data and the address decode of the register groups,
which give their read data without a register of their own. The interrupt
line is loaded from the next status and enable, the patrol page count is held
with a zero already given as one, and the record request valid and operation
are flags loaded with the command. These ports were formed behind their flops
by ORs, compares and lookups, which would add to the long wires of a core
with 6,089 pins. Every port keeps its cycle.

The member beat buffer and the two notice queues of eu_out hold their heads
in registers (``eu_fifo_head``). The member port therefore leaves flops, and
the notice port is loaded with the choice between the next heads of the clean
and the other notice queue. The clean reader loads its read request with the
next credit and its last and release flags with the next beat. The notice
room and the status queue room are flops loaded from the next counts, which
leaves ``dec.ready`` and ``status_req.ready`` two gates from their flops.
These ports were formed from queue heads selected by a read pointer or by the
other queue's valid, or from sums of counts. Every port keeps its cycle.

The following table gives the runs of ``make pnr`` that stopped at or after
global routing (``EU_PNR_UNTIL=grt`` stops a run there), with the worst setup
slack at WC after global routing. None of them is a layout result.

=========================== ====== =========== ===============================================================
Run                         Cells  Setup (GRT) State
=========================== ====== =========== ===============================================================
eu_bf at Z = 32             42,971 +97.3 ps    Detailed route stopped in its third iteration (989 violations left after the second)
eu_ms_syn at Z = 64         40,045 +266.5 ps   Detailed route in its second iteration (1,483 violations at 80 %) when this was written
eu_ms_write at Z = 64       45,868 -728.5 ps   Earlier sources, see below
eu_ms_write at Z = 64       46,032 -133.9 ps   Present sources, -150.6 ps after clock tree synthesis, detailed route not run
eu_rec whole                51,717 +309.3 ps   Detailed route not run
=========================== ====== =========== ===============================================================

The cells are those after synthesis. The negative slack of eu_ms_write lay
on its four paths from input to output (``token`` and ``release_iter`` to
``layer_done`` and ``msg_re``), which passed through the engine and got both
1500 ps boundary budgets in an engine run. The hand-over and release flops
have since moved into eu_ms_write. The read engine gives ``token_next``, which
marks the last read of a layer at stage 5, and eu_ms gives ``release_next``,
which is set by a zero test that lets the decode go on. The engine registers
``token_next`` with the abort and reset of the stage register it replaces and
``release_next`` with the reset, so both flags keep their cycle and the
engine has no path from an input to an output. The engine runs of eu_ms_read
and eu_ms_syn list none either (sections 13.5 and 13.7). Every output of
eu_ms_unload is driven from its registers or from the head of its output
FIFO, which is a register array read at a registered pointer.

On the present sources the engine run fails at the output ``msg_raddr``,
which is formed from the ``slot`` and ``bank`` flops through the write-position
lookup and the bank address sum (about 19 cells). Out of context it meets at
+130.9 ps with an ideal clock, but in the layout the launch clock arrives
about 320 ps after the clock pin and comes out of the 1,000 ps output budget,
so setup fails by 150.6 ps at WC after clock tree synthesis (seven endpoints)
and by 133.9 ps after global routing. The fix is to drive ``msg_raddr`` from a
register loaded one cycle ahead with the address of the next slot and bank,
so that every address keeps its cycle. It has not been made yet.

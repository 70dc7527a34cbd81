==================================
Eupheme-LDPC Interface Description
==================================

1 Top Level
-----------

The block is delivered as ``eu_top_large`` and ``eu_top_small``, which
instantiate ``eu_top`` with the parameters of the functional specification
(section 1) and have identical flat ports. All ports are synchronous to
``clk``. Every valid and ready pair follows the AXI rule: a transfer happens
in a cycle where both are high, and a source that raises valid keeps it and its
payload unchanged until the transfer. Widths are fixed for both builds, so
fields such as the job number are 8 bits wide in the small build too, where
only jobs 0 to 63 occur.

2 Ports
-------

2.1 Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The clock and reset ports are listed in the following table.

========= === ===== ==================================================
Port      Dir Width Description
========= === ===== ==================================================
clk       in  1     Clock, 400 MHz
rst_n     in  1     Synchronous reset, active low, held for 4 cycles or more
irq       out 1     Interrupt, OR of the enabled status bits (level)
========= === ===== ==================================================

2.2 Configuration
~~~~~~~~~~~~~~~~~

The configuration port is an APB4 slave with 32-bit data and a 16-bit byte
address. PREADY is high in the access phase of every transfer (no wait
states). PSLVERR is raised with PREADY for an access to an unmapped address,
and such a write has no effect. PSTRB selects the bytes of a write. PPROT is
ignored. The registers are listed in section 4.

========= === ===== ===========================
Port      Dir Width Description
========= === ===== ===========================
paddr     in  16    Byte address
psel      in  1     Select
penable   in  1     Access phase
pwrite    in  1     Write
pwdata    in  32    Write data
pstrb     in  4     Write byte strobes
pprot     in  3     Protection (ignored)
prdata    out 32    Read data
pready    out 1     Ready
pslverr   out 1     Error
========= === ===== ===========================

2.3 Read requests
~~~~~~~~~~~~~~~~~

A read request asks for one codeword. ``req_ready`` is low while the host
share of the job table is full. ``req_die`` and the stripe masks name dies
below NUM_DIES (64 large, 32 small) only, and other dies are forbidden.

================= === ===== ====================================================
Port              Dir Width Description
================= === ===== ====================================================
req_valid         in  1     Request valid
req_ready         out 1     Request accepted
req_tag           in  16    Host tag, returned on ``host_tid``
req_die           in  6     Die
req_block         in  16    Block
req_page          in  12    Page
req_cw            in  2     Codeword index in the page
req_ptype         in  2     Page type (selects the retry table row)
req_stripe_en     in  1     The request names a stripe group
req_stripe_group  in  4     Stripe group
req_deadline      in  32    Absolute deadline in microseconds, 0 for the default
================= === ===== ====================================================

A request with ``req_stripe_en`` set may be rebuilt from the other members of
its stripe group (functional specification, section 10.2). Its precondition
is a current stripe parity: the parity member of the stripe must hold the
encoding of the XOR of the user data and metadata that the data members hold
at the time of the request, so firmware writes the parity page again whenever
a member page of the stripe is written. The block cannot detect a parity that
is not current, because the XOR of CRC-valid codewords (with K added for an
even count) is itself CRC-valid. When the precondition is not met and the
request reaches the Rebuild rung, the rebuilt codeword passes the CRC guard
and is released as corrected with the rebuild path, and its data are the XOR
of the stored members, not the data last written to the failed member.

2.4 Read descriptors and credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A descriptor asks the channel sequencer for one sensing of one codeword, with
two extra sensings when ``desc_sensings`` is set. The sequencer must deliver
every plane of every descriptor that it accepts, returning a die credit on
``die_credit_valid`` when it has delivered the last plane. Before the transfer
of a descriptor's planes it must hold a slot credit of ``desc_pool``, and
every pulse of ``slot_credit[p]`` grants one credit of pool p. For a
descriptor with sensings the die performs all three sensings before the
transfer, and the sequencer then spends one soft credit and delivers planes 0,
1 and 2 back to back, with no other plane between them. The block holds a
descriptor with sensings back while the soft slots spoken for leave no room
(functional specification, section 4), so that the die waits for this credit
without waiting for ``eu_ms``.

================= === ===== ==========================================================
Port              Dir Width Description
================= === ===== ==========================================================
desc_valid        out 1     Descriptor valid
desc_ready        in  1     Descriptor accepted
desc_job          out 8     Job number, returned on ``rd_tuser_job``
desc_die          out 6     Die
desc_block        out 16    Block
desc_page         out 12    Page
desc_cw           out 2     Codeword index
desc_offset       out 8     Read offset in DAC steps, two's complement
desc_sensings     out 1     Two extra sensings at offset + delta and offset - delta
desc_soft_delta   out 8     Soft delta in DAC steps
desc_pool         out 2     Slot pool (0 normal, 1 soft, 2 rebuild)
desc_patrol       out 1     Patrol read (always one hard sensing at offset 0)
die_credit_valid  in  1     One die credit returned
die_credit_die    in  6     Die of the returned credit
slot_credit       out 3     One slot credit granted, a bit a pool
================= === ===== ==========================================================

2.5 Read data
~~~~~~~~~~~~~

Read data is a 512-bit AXI4-Stream. A plane is 73 contiguous beats with
``rd_tlast`` on the last, in the beat layout of the functional specification
(section 2.2), and planes of different jobs interleave only at plane
boundaries. A plane whose beats carry ``rd_tuser_error`` on any beat, or whose
length is not 73 beats, is a failed read. ``rd_tready`` drops only when a bank
write queue is full.

================= === ===== ==============================================
Port              Dir Width Description
================= === ===== ==============================================
rd_tvalid         in  1     Beat valid
rd_tready         out 1     Beat accepted
rd_tdata          in  512   Beat data
rd_tuser_job      in  8     Job number of the descriptor
rd_tuser_plane    in  2     Plane (0 hard, 1 sensing at +delta, 2 at -delta)
rd_tuser_error    in  1     Read error
rd_tlast          in  1     Last beat of a plane
================= === ===== ==============================================

2.6 Host data
~~~~~~~~~~~~~

Host data is a 512-bit AXI4-Stream with the host tag on TID. A completion is
65 data beats or one status beat, with ``host_tlast`` and the status on
``host_tuser`` in its last beat (``host_tuser`` is zero on other beats). At
most two completions are open at a time and their beats interleave by TID.

================= === ===== ==============================================
Port              Dir Width Description
================= === ===== ==============================================
host_tvalid       out 1     Beat valid
host_tready       in  1     Beat accepted
host_tdata        out 512   Beat data
host_tid          out 16    Host tag of the request
host_tuser        out 31    Status (below), valid with ``host_tlast``
host_tlast        out 1     Last beat of a completion, low while host_tvalid is low
================= === ===== ==============================================

The status fields on ``host_tuser`` are listed in the following table.

=========== ====== ================================================================
Field       Bits   Description
=========== ====== ================================================================
outcome     2:0    0 clean, 1 corrected, 2 erased, 3 uncorrectable, 4 deadline
path        4:3    0 bypass, 1 bit-flipping, 2 min-sum, 3 rebuild
retries     8:5    Retry reads issued for the job, the completing read included
iterations  14:9   Decoder iterations of the completing decode (0 for bypass)
corrected   30:15  Bits corrected by the completing decode (0 for bypass)
=========== ====== ================================================================

An uncorrectable completion has the min-sum or the rebuild path. With the
min-sum path it carries the iterations of the job's last decode (0 if it had
none), and with the rebuild path 0. A deadline completion carries 0
iterations.

2.7 Record memory
~~~~~~~~~~~~~~~~~

The record memory port is an AXI4 master with 128-bit data, 40-bit addresses
and 4-bit IDs. Every burst is a single beat (``awlen`` and ``arlen`` are 0,
size 16 bytes, INCR). Reads and writes may complete out of order between IDs.
Write data may be presented before, with or after its address. A SLVERR or
DECERR response is a record error.

2.8 Encoder
~~~~~~~~~~~

The encoder input and output are 512-bit AXI4-Streams with a 16-bit write tag
on TID. An input codeword is 65 beats (section 2.4 of the functional
specification) with ``enc_in_tlast`` on the last. The output is 73 beats with
``enc_out_tlast`` on the last and ``enc_out_tuser`` set on the last beat when
the input had the wrong length. An input that ends early is padded with zero
beats, and one that runs past 65 beats is cut at its ``enc_in_tlast``.

3 Requests That Meet
--------------------

The outcome where two requests meet on one job, address or resource is given
in the following table.

===================================================== ================================================================
Meeting                                               Outcome
===================================================== ================================================================
Two completion claims for one job                     The first claim wins; the other is dropped and counted
Deadline against a decode result or a clean bypass    Whichever claims the gate first completes the job
Record update against a miss to the same block        Applied in arrival order; later lookups see the update
Miss to a block with an unacknowledged write-back     The miss waits for the B response
Fetch and write-back error responses in one cycle     One record error, REC_ERR_ADDR takes the write-back
Firmware record reset against jobs in flight          Ordered with their record operations by arrival at the cache
APB write to a table in use                           Reaches the operations that sample it after the write
LLR table write during a codeword's LLR stream        Reaches the codewords whose stream starts after the write
Slot credit against a transfer in the same cycle      Independent; credits are counted, never lost
Two completions ready in one cycle                    Clean beats first, except for a turn (specification, section 8)
Host read and a patrol read on one die                The host descriptor issues at once and waits behind that one sensing
Two rebuild requests and one free accumulator         Arrival order; the later request waits with its deadline running
Member data after its parent ended or aborted         Discarded; the accumulator returns once every member has drained
Patrol write and a set best offset on one block       Applied in arrival order; each changes only its own fields
===================================================== ================================================================

4 Registers
-----------

.. include:: registers.rst

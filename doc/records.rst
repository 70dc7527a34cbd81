9.1 Record cache
~~~~~~~~~~~~~~~~

``eu_rec`` holds ENTRIES records (2,048 in the large build, 512 in the small
build) in ENTRIES/4 sets of four ways with tree pseudo-LRU replacement and
write-back. A block is identified by its table row {die, block[block_bits-1:0]},
and the set index is the XOR of the row's bits folded to the index width.
The tag array, the record array and the LRU bits are 1R1W RAMs.

Each port ends in a two-entry slice whose ready comes from a register, so a
port takes an operation in every cycle in which its slice is not full. Each
handshake is reported on the port's ``req_taken`` one cycle later. The
handshake order of the two ports is the order in which operations on a block
take effect, and an operation of the sequencer port counts as the earlier of
two handed over in the same cycle. Each slice entry counts the operations of
the other slice that arrived before it. A slice head waits while the one
older head of the other port is on its set, and while the other slice holds
two older operations, because only its head is compared. A head behind a
flush that waits for a running walk and one more older operation of the other
port therefore waits for the rest of the walk. A flush waits while any older
operation of the other port is held. The slice heads are served
round-robin with the flush walker. The pipeline has four stages after the
slices, as the following table shows.

===== ======================================================================
Stage Work
===== ======================================================================
P0    Order hold, arbitration, set hazard check, resource check
P1    Tag and record read from the registered set
P2    Tag compare of four ways, LRU read, search of the 16 MSHRs
P3    Victim, array writes, MSHR allocation or merge, waiter allocation
===== ======================================================================

The array address is taken from the P1 register, so the acceptance decision
does not reach the RAM address pins. An operation is held at P0 while an
older operation on the same set is in P1 or P2. The arrays are read at the
end of P1 and written at the end of P3. An older operation in P3 has
therefore written the set before the read and is not waited for, while one in
P2 would write the set on the edge of the read, which the RAM wrappers do not
allow. The same hold keeps every LRU write to the set
ahead of the LRU read in P2, and every MSHR allocation for the set ahead of
the search in P2. A client or walker operation is taken only when a free MSHR
remains for it and for every such operation already in P1 to P3, and a lookup
only when a waiter is free on the same terms, so P3 never stalls. The free
counts used are those of the previous cycle, with the allocation of that
cycle reserved. Fills have priority over the ports and the flush walker. A
fill that is held on its set holds them as well, for at most the two cycles
in which P1 and P2 drain, so the choice at P0 does not wait for the set
compare of the fill.

Each of the 16 MSHRs owns one AXI ID for reads and writes. A miss allocates
an MSHR, which reads the 16-byte word that contains the record. Later
operations on the block merge into the MSHR as a field mask and value, and a
lookup that waits on the MSHR is given a waiter that keeps the mask and value
of the moment it arrived. When the fill is installed, every waiter of the
MSHR applies its own mask and value to the fill data, so it sees every
earlier operation and no later one. A dirty victim takes over the MSHR of the
fill for its write-back, which writes four bytes with WSTRB. A miss to a
block whose write-back is in flight joins that MSHR and reads the DRAM only
after the B response.

A block is held in exactly one place: a valid way, an MSHR, or the DRAM
alone. A flush walks every set, writes back each dirty way and invalidates
it, and answers once every write-back outstanding at its start or issued
during the walk has its B response.

The status outputs (``stat``) are driven from registers. The busy register is
loaded from the port handshakes of the cycle as well as from the work held in
the cache, so ``busy`` is set from the cycle after a port takes an operation
and clears one cycle after the slices, the pipeline, the MSHRs, the waiters
and the flush walker are all empty. ``flush_busy`` is set from the first cycle
of a walk to the cycle in which its answer is given, and ``mshrs_used`` is the
number of MSHRs in use in the previous cycle. REC_STATE.BUSY therefore never
reads clear while an operation that the cache has taken is unfinished.

9.2 Models
~~~~~~~~~~

Two Murphi models are checked with rumur by ``make model``. Both use two
blocks that share the one way of one set, two MSHRs and a two-bit record
(one bit each for the best offset and the patrol result), which is the
smallest size at which operations on two blocks collide. ``rec_msg.m``
treats each operation as atomic and models the AXI messages, which the DRAM
serves and answers in any order between IDs. ``rec_pipe.m`` steps the
pipeline of section 9.1 one clock edge at a time, with an operation, an R
response and a B response possible at every edge.

The properties checked are listed in the following table. The reference
value of a block is the result of every operation on it in arrival order,
kept apart from the cache state.

=============================== ============================================ ========= ==========
Property                        Check                                        rec_msg   rec_pipe
=============================== ============================================ ========= ==========
Ownership                       One MSHR a block, and none for a cached      yes       yes
                                block
Data                            The owner of a block holds its reference     yes       yes
                                value, and every lookup returns the
                                reference value at its arrival
Order of write-back and read    No read of a block while its write-back      yes       yes
                                is outstanding
Unexpected messages             An R or B for an MSHR that does not wait     yes       yes
                                for it is an error
Flush                           A value that was dirty at the flush request  yes       no
                                is in the DRAM at the flush response
Deadlock                        An unfinished state always has a step that   yes       yes
                                moves an MSHR or an operation forward
=============================== ============================================ ========= ==========

``rec_pipe.m`` holds an operation while an older one on its set is in P1 or
P2 and lets it pass one in P3, as the cache does, and finds no error.
``make model`` also checks two copies of ``rec_pipe.m``, one without the P1
hold and one without the P2 hold, and fails unless each finds a
counterexample. Without the P1 hold a miss and a later operation on its block
both allocate an MSHR, because the search in P2 comes before the allocation
in P3. Without the P2 hold a lookup reads the set on the edge on which a fill
installs its block and misses it. The ``rec_unit`` bench sweeps the second
operation of such a pair over every cycle from the first offer until past the
fill (section 9.3, cases 3 to 5). The full models take 195 s (1.5 million
states, ``rec_msg.m``) and 176 s (0.7 million states, ``rec_pipe.m``) on two
threads, within the limit of 300 s.

9.3 Findings and decisions
~~~~~~~~~~~~~~~~~~~~~~~~~~

The counterexamples that the models and the unit bench found are listed in
the following table with the decision that resolved each. Every case is a
directed test of the top-level testbench.

=== ================================================ ==================================================
No. Case                                             Decision
=== ================================================ ==================================================
1   A write-back of block A is in flight, a set       A flush covers the ways that are dirty and the
    offset on A joins it, then a flush is requested   write-backs in flight. The update merged into the
                                                      miss reaches the DRAM at a later eviction or flush.
2   A lookup of A joins its write-back, a flush is    A read error replaces the record by the default
    requested, and the read after the B fails         (all zero) under the merged updates. The entry is
                                                      installed dirty, so the DRAM is brought to the
                                                      default as well.
3   Lookup of A misses, and a set offset on A is      An operation is held while an older one on its set
    taken in the next cycle (no P1 hold)              is in P1, so its MSHR search sees the allocation.
4   The fill of A is in P2 when a lookup of A is      An operation is held while an older one on its set
    taken (no P2 hold)                                is in P2, so its array read sees the fill.
5   A set offset on A from the sequencer, then a      The port slices count the older operations of
    firmware read of A one cycle later, behind an     the other port, and a head waits behind an
    input buffer                                      older one on its set, so the handshake order
                                                      is the arrival order.
6   Two sets in a row each hold two dirty ways when   The walker cursor only moves back, so a second
    a flush is requested                              revisit in flight cannot skip the first.
=== ================================================ ==================================================

The expected results of these cases are as follows.

#. Case 1: the flush response may precede the offset reaching the DRAM. A
   lookup of A after the flush returns the new offset.
#. Case 2: the lookup that joined the write-back returns the default record
   with ``rsp_err`` set, a later lookup of A returns the default record, and a
   later flush writes the default to the DRAM.
#. Cases 3 and 4: exactly one AR is issued for A. The lookup returns the DRAM
   value, and a lookup after the set offset returns the new offset.
#. Case 5: the firmware read returns the new offset.
#. Case 6: all four records are in the DRAM when the flush is answered.

Other decisions are the following. An MSHR that P2 found but that its B
response freed before P3 is not merged into, and the operation opens a new
miss. A merge in the cycle of the B response of its MSHR still turns the
write-back into a read. A lookup answered from a failed read has ``rsp_err``
set unless earlier operations had replaced every field. A write-back error
raises ``record_error``, and the update it carried is lost.

9.4 Limits of the models
~~~~~~~~~~~~~~~~~~~~~~~~

The models leave out the following, to finish within the time limit.

* ``rec_msg.m`` holds one waiting lookup, so two lookups waiting with
  different snapshots on one MSHR are covered by the bench only. A reset is
  checked as a firmware write of the default record, and a firmware read as a
  lookup, because the cache treats them the same way. Write-back errors are
  not modelled.
* ``rec_pipe.m`` has one set, so operations on different sets never overlap
  in the pipeline, and it has no flush walker and no DRAM errors. The AR and
  the write-back data leave at once, and the DRAM answers at any later edge.
  Its acceptance counts the MSHRs and waiters of the current state, where the
  cache uses the counts of the previous cycle, which can only refuse more.
* Neither model has the port slices, the port arbitration, the reset sweep
  of the arrays or the address arithmetic. The order counts of the slices
  are proved for ``eu_slice_pair`` (``make formal``, proof ``slice_pair``),
  and the ``rec_unit`` bench checks at every take from a slice that no older
  operation of the other port on the same block, or before a flush, is still
  held. Deadlock freedom is checked as a local progress
  condition, because each step it names moves an MSHR or an operation
  strictly forward.

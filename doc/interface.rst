====================================
Baitfish-AMU interface specification
====================================

Baitfish-AMU sits beside a cluster's home node and serves 128 hardware threads through four
AXI5 ports. Memory operations to its atomic region execute in the unit, on up to 64 lines that it
owns through a small coherence protocol with the home node. Sync commands written to its sync
aperture drive 256 hardware queue locks and 64 barriers, and the unit wakes sleeping threads
through 128 wake lines on cycles that this document fixes. Configuration, thread status and
error capture sit behind an APB4 port. On a dual-die package two instances are joined by a
die-to-die link, and a thread of either die can use the locks of both (see `Lock forwarding
between dies`_).

The reference model and the tests are written from this document alone. Where it and the RTL
disagree, this document decides which one is fixed.


Ports and reset
===============

The top level is ``bfa_top``. Every channel struct is a type parameter whose default is the
struct of the same name in ``bfa_pkg``, and the testbench uses those structs as they are.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 18 6 10 66

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock of the whole unit. Every port, APB included, is sampled on its rising edge.
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset. It is asserted asynchronously and must be deasserted synchronously to
       ``clk_i``.
   * - ``axi_req_i``
     - in
     - 4 x 324
     - Manager-to-subordinate channels of AXI5 ports 0 to 3 (``bfa_axi_req_t``).
   * - ``axi_rsp_o``
     - out
     - 4 x 154
     - Subordinate-to-manager channels of AXI5 ports 0 to 3 (``bfa_axi_rsp_t``).
   * - ``coh_req_valid_o``
     - out
     - 1
     - A req message (ACQUIRE_UNIQUE or WRITE_CLEAN) is offered to the home.
   * - ``coh_req_ready_i``
     - in
     - 1
     - The home takes the req message.
   * - ``coh_req_o``
     - out
     - 660
     - Req message (``bfa_coh_req_t``).
   * - ``coh_rsp_valid_i``
     - in
     - 1
     - The home offers DATA_UNIQUE.
   * - ``coh_rsp_ready_o``
     - out
     - 1
     - The unit takes DATA_UNIQUE.
   * - ``coh_rsp_i``
     - in
     - 517
     - DATA_UNIQUE message (``bfa_coh_rsp_t``).
   * - ``coh_snp_valid_i``
     - in
     - 1
     - The home offers a snoop.
   * - ``coh_snp_ready_o``
     - out
     - 1
     - The unit takes the snoop.
   * - ``coh_snp_i``
     - in
     - 47
     - Snoop message (``bfa_coh_snp_t``).
   * - ``coh_ack_valid_o``
     - out
     - 1
     - An ack message (COMP_ACK or a snoop response) is offered to the home.
   * - ``coh_ack_ready_i``
     - in
     - 1
     - The home takes the ack message.
   * - ``coh_ack_o``
     - out
     - 566
     - Ack message (``bfa_coh_ack_t``).
   * - ``fwd_req_valid_o``, ``fwd_req_ready_i``
     - out, in
     - 1, 1
     - A forwarded command or status read is offered to the peer die, and the adapter takes it.
   * - ``fwd_req_o``
     - out
     - 89
     - Forwarded message (``bfa_fwd_req_t``).
   * - ``fwd_req_valid_i``, ``fwd_req_ready_o``
     - in, out
     - 1, 1
     - The adapter offers a message forwarded by the peer die, and the unit takes it.
   * - ``fwd_req_i``
     - in
     - 89
     - Message forwarded by the peer die (``bfa_fwd_req_t``).
   * - ``fwd_rsp_valid_o``, ``fwd_rsp_ready_i``
     - out, in
     - 1, 1
     - An answer to the peer die is offered, and the adapter takes it.
   * - ``fwd_rsp_o``
     - out
     - 37
     - Answer to a message of the peer die (``bfa_fwd_rsp_t``).
   * - ``fwd_rsp_valid_i``, ``fwd_rsp_ready_o``
     - in, out
     - 1, 1
     - The adapter offers the peer die's answer, and the unit takes it.
   * - ``fwd_rsp_i``
     - in
     - 37
     - Answer from the peer die (``bfa_fwd_rsp_t``).
   * - ``fwd_wake_o``
     - out
     - ``peer_threads``
     - Wake pulse of each peer thread (bit t is peer thread t), registered. One bit, held low,
       when ``peer_threads`` is zero.
   * - ``fwd_wake_i``
     - in
     - 128
     - Wake pulses of this die's threads, from the peer die (bit n is thread n).
   * - ``link_alive_o``, ``link_alive_i``
     - out, in
     - 1, 1
     - This instance, and the peer, is out of reset.
   * - ``link_ready_o``, ``link_ready_i``
     - out, in
     - 1, 1
     - This instance, and the peer, is alive, sees the other alive and has finished its
       clean-up.
   * - ``apb_req_i``
     - in
     - 58
     - APB4 requester signals (``bfa_apb_req_t``).
   * - ``apb_rsp_o``
     - out
     - 34
     - APB4 completer signals (``bfa_apb_rsp_t``).
   * - ``timebase_i``
     - in
     - 64
     - Cluster timebase. It must advance by exactly one in every cycle, during and after reset,
       and it must not wrap while ``rst_ni`` is high, because deadlines and release times are
       compared with it as unsigned numbers. A timebase that starts at zero wraps after about 975
       years at 600 MHz. Every timing rule below relies on both.
   * - ``wake_o``
     - out
     - 128
     - Wake line of each thread (bit n is thread n), a registered one-cycle pulse.
   * - ``irq_o``
     - out
     - 1
     - Error interrupt, a registered level.

Every valid-ready pair follows the usual rule. Once valid is high, the payload stays stable and
valid stays high until the cycle in which ready is also high. The unit keeps this rule on its
outputs and relies on it on its inputs. The link has one exception, given in `Link messages`_.

When ``peer_threads`` is zero, every link output is low and every link input is ignored.

Configuration
-------------

``Cfg`` is a ``bfa_cfg_t``. The top-level testbench runs with ``BfaDefaultCfg``, and the dual-die
testbench runs two instances with ``BfaDualDieCfg`` (see `Dual-die configuration`_). The formal
builds use ``BfaFormalCfg`` (2 ports, 4 trackers, 8 operations, 4 locks, 8 threads, 2 barriers, 2
walkers, 4 ack entries, 2 write-clean credits). Every count in this document is the default and
scales with the field named here.

.. list-table:: Configuration fields seen at the ports
   :header-rows: 1
   :widths: 26 22 52

   * - Field
     - Default
     - Use
   * - ``num_ports``
     - 4
     - AXI5 ports
   * - ``num_threads``
     - 128
     - Threads, wake lines, status words and waiter nodes
   * - ``peer_threads``
     - 0
     - Threads of the peer die, whose nodes and status words the home adds to its own
   * - ``fwd_depth``
     - 0
     - Forward-table and answer-FIFO entries (F), nonzero exactly when ``peer_threads`` is
   * - ``num_locks``
     - 256
     - Locks
   * - ``num_barriers``
     - 64
     - Barriers
   * - ``num_walkers``
     - 4
     - Hand-off walkers, which set the release hold in `Holds before acceptance`_
   * - ``num_trackers``
     - 32
     - Primary misses in flight
   * - ``num_ops``
     - 128
     - Operations queued behind misses
   * - ``num_lines``
     - 64
     - Lines held by the unit
   * - ``ack_queue_depth``
     - 8
     - Entries of the ack queue, shared by COMP_ACKs and snoop answers
   * - ``write_clean_credits``
     - 8
     - WRITE_CLEANs created and not yet sent on req
   * - ``num_pages``
     - 256
     - 4 KB pages of the atomic region
   * - ``resp_slots``
     - 64
     - Response slots of each port
   * - ``atomic_base``, ``atomic_size``
     - Base ``44'h000_4000_0000``, size 1 MB
     - Atomic region
   * - ``sync_base``, ``sync_size``
     - Base ``44'h000_4010_0000``, size 64 KB
     - Sync aperture
   * - ``id_value``
     - ``32'hBFA0_0100``
     - Value of the ID register

AXI5 port signals
-----------------

Each port is an AXI5 subordinate with 44-bit addresses, 128-bit data and 8-bit IDs. The structs
carry the AXI5 signals below and no others. Signals that AXI5 defines and the structs lack are
taken as their defaults (no region, no WUSER, no RUSER, no BUSER).

.. list-table:: ``bfa_axi_req_t`` and ``bfa_axi_rsp_t`` fields
   :header-rows: 1
   :widths: 18 16 8 58

   * - Field
     - AXI5 signal
     - Width
     - Use in this unit
   * - ``aw.id``
     - AWID
     - 8
     - Write ID
   * - ``aw.addr``
     - AWADDR
     - 44
     - Byte address
   * - ``aw.len``
     - AWLEN
     - 8
     - Beats minus one
   * - ``aw.size``
     - AWSIZE
     - 3
     - Bytes per beat as a power of two, 0 to 4
   * - ``aw.burst``
     - AWBURST
     - 2
     - FIXED, INCR or WRAP (``bfa_axi_burst_e``)
   * - ``aw.lock``
     - AWLOCK
     - 1
     - Exclusive access. It is done as a normal access and answered OKAY.
   * - ``aw.cache``, ``aw.prot``, ``aw.qos``
     - AWCACHE, AWPROT, AWQOS
     - 4, 3, 4
     - Ignored
   * - ``aw.atop``
     - AWATOP
     - 6
     - Atomic type and operation
   * - ``aw.user``
     - AWUSER
     - 7
     - Thread number of a sync command. Ignored for every other write.
   * - ``aw_valid``
     - AWVALID
     - 1
     -
   * - ``w.data``
     - WDATA
     - 128
     - Byte lane i is ``data[8i+7:8i]`` and carries the byte whose address is i modulo 16.
   * - ``w.strb``
     - WSTRB
     - 16
     - Byte strobes of a plain write. Checked for sync commands, ignored for atomics.
   * - ``w.last``
     - WLAST
     - 1
     - Not checked. The beat count comes from AWLEN.
   * - ``w_valid``
     - WVALID
     - 1
     -
   * - ``b_ready``
     - BREADY
     - 1
     -
   * - ``ar.id``, ``ar.addr``, ``ar.len``, ``ar.size``, ``ar.burst``, ``ar.lock``
     - ARID, ARADDR, ARLEN, ARSIZE, ARBURST, ARLOCK
     - 8, 44, 8, 3, 2, 1
     - As for AW
   * - ``ar.cache``, ``ar.prot``, ``ar.qos``
     - ARCACHE, ARPROT, ARQOS
     - 4, 3, 4
     - Ignored
   * - ``ar.user``
     - ARUSER
     - 7
     - Thread number of a status read. Ignored for every other read.
   * - ``ar_valid``, ``r_ready``
     - ARVALID, RREADY
     - 1, 1
     -
   * - ``aw_ready``, ``w_ready``, ``ar_ready``
     - AWREADY, WREADY, ARREADY
     - 1 each
     -
   * - ``b_valid``, ``b.id``, ``b.resp``
     - BVALID, BID, BRESP
     - 1, 8, 2
     - Write response (``bfa_axi_resp_e``)
   * - ``r_valid``, ``r.id``, ``r.data``, ``r.resp``, ``r.last``
     - RVALID, RID, RDATA, RRESP, RLAST
     - 1, 8, 128, 2, 1
     - Read data

The unit never answers EXOKAY. Its READY outputs may be low for any number of cycles, so a
testbench must not predict them. Every timing rule in this document starts from handshakes that
the testbench observes.

Every READY and VALID output of an AXI port comes straight from a register, and every input of
the port goes into a register through a few gates only. READY therefore never depends on VALID
or on anything else in the same cycle. A port takes a W beat only in a cycle after the handshake
of its burst's AW, so a beat that a manager offers before or together with its AW waits.

APB4 signals
------------

.. list-table:: ``bfa_apb_req_t`` and ``bfa_apb_rsp_t`` fields
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Width
     - Use
   * - ``paddr``
     - 16
     - Byte address of a 32-bit register. Bits [1:0] must be zero.
   * - ``pprot``
     - 3
     - Ignored
   * - ``psel``, ``penable``, ``pwrite``
     - 1 each
     - Usual APB4 meaning
   * - ``pwdata``
     - 32
     - Write data
   * - ``pstrb``
     - 4
     - Must be all ones on a write, because every write writes the whole register.
   * - ``pready``
     - 1
     - Low in the first cycle of every access phase and high in the second, so every transfer
       takes exactly three cycles (one wait state).
   * - ``prdata``
     - 32
     - Read data, valid in the cycle in which PREADY is high. Zero for writes.
   * - ``pslverr``
     - 1
     - Error, valid in the cycle in which PREADY is high (see `Registers`_)

Reset
-----

The unit has a single clock domain, and ``rst_ni`` resets all of it. A reset discards all state:

- every line the unit holds, dirty lines included, and every tracker, queued operation and
  response slot, so no response is ever sent for a transaction accepted before the reset
- every sync command in flight, every lock holder, reader set and waiter queue, and every barrier
  count, sense and pending release
- every register, so lock modes return to exclusive FIFO, pages to write-back, barriers to
  disabled, and error capture to empty.

While ``rst_ni`` is low, no READY or VALID output is high: AWREADY, WREADY, BVALID, ARREADY and
RVALID of every port, ``coh_req_valid_o``, ``coh_rsp_ready_o``, ``coh_snp_ready_o``,
``coh_ack_valid_o``, PREADY, ``fwd_req_valid_o``, ``fwd_req_ready_o``, ``fwd_rsp_valid_o``,
``fwd_rsp_ready_o``, ``link_alive_o`` and ``link_ready_o`` are all low, and so are ``irq_o`` and
``fwd_wake_o``. A transfer that was in progress
on any channel when reset was asserted is lost on both sides.

The first cycle after reset is the cycle that ends with the first rising edge at which ``rst_ni`` is
high. Every READY output comes from a register that is low in reset, so AWREADY and ARREADY of every
port, ``coh_rsp_ready_o``, ``coh_snp_ready_o`` and, on a dual die, ``fwd_req_ready_o`` and
``fwd_rsp_ready_o`` are low in that cycle and rise at its end. They are high in the second cycle
after reset, so an address or message presented in the first cycle stays valid, as the handshake
rule requires, and is taken at the end of the second. A port takes W beats only after their AW, so
WREADY rises later. An APB transfer whose setup phase is in that cycle completes two cycles later,
after its one wait state. Arrival stamps count from zero in that cycle (see `Ordering`_).

``wake_o`` is all ones while ``rst_ni`` is low and in the first cycle after reset, and it then
follows the wake rules. ``fwd_wake_o`` stays low in that cycle. Every status word reads RESET from
reset until the thread's first command changes it. A thread that was asleep when its queue was lost
therefore wakes, reads RESET and knows that its wait was discarded.

The home node must reset its record of the unit with it. It forgets that the unit owns or shares
any line, drops every open transaction with the unit, and keeps its memory. Data that the unit
held dirty is lost, so after a reset the reference model takes the home's memory as the contents
of the atomic region.

The managers must drop their outstanding transactions on the unit's reset, because none of them
will be answered. Tests apply reset alone, in mid-traffic and while threads sleep, and present an
access on every port in the first cycle after it.


Address map and AXI5 decode
===========================

Each port decodes AW and AR against two apertures. The defaults below scale with ``Cfg``.

.. list-table:: Address map
   :header-rows: 1
   :widths: 34 18 48

   * - Range
     - Name
     - Accesses
   * - ``0x4000_0000`` to ``0x400F_FFFF``
     - Atomic region
     - Plain reads and writes of any legal AXI burst, AtomicStore, AtomicLoad, AtomicSwap and
       AtomicCompare. It holds 256 pages of 4 KB, page p starting at ``0x4000_0000 + p * 4096``.
   * - ``0x4010_0000`` to ``0x4010_FFFF``
     - Sync aperture
     - Sync command writes and status reads
   * - Every other address
     -
     - DECERR

A plain burst in the atomic region with an AxSIZE above 4, the reserved AxBURST value 3, or a
WRAP burst whose length is not 2, 4, 8 or 16 or whose address is not aligned to its size gets
SLVERR and has no effect. It is captured in class ACCESS with code BurstRule. Its W beats are all
taken, and a read returns AxLEN + 1 beats with RDATA zero. The testbench must not send a burst
that crosses a 4 KB boundary or a FIXED burst of more than 16 beats, because the unit does not
check these and its answer is not specified. Atomic cases are handled as described under
`Atomic transactions`_.

Bursts and beat operations
--------------------------

A burst in the atomic region is split into beat operations. Each beat becomes one operation on
one 16-byte word, and each operation is atomic on its own. A burst as a whole is not atomic, so
operations from other ports may execute between its beats.

With beat size S = 2^AxSIZE, N = AxLEN + 1 beats and start address A, beat i has this address:

- In an INCR burst beat 0 is at A, and beat i (i above 0) is at ``floor(A / S) * S + i * S``.
- In a WRAP burst with wrap boundary ``B = floor(A / (S * N)) * (S * N)``, beat i is at
  ``B + (A - B + i * S) mod (S * N)``.
- In a FIXED burst every beat is at A.

A beat covers the bytes from its address up to the end of its S-byte aligned container, so only
the first beat of an unaligned INCR burst is short, and every beat of an unaligned FIXED burst
covers the bytes of beat 0. A write beat writes those of its bytes whose strobe is set, and
strobes on other lanes are ignored. A read beat returns its bytes on their lanes (lane = address
modulo 16), and the other lanes of RDATA carry unspecified data.

.. list-table:: Examples of beat operations
   :header-rows: 1
   :widths: 40 60

   * - Burst
     - Beat operations (address, lanes)
   * - INCR, AxSIZE 2, AxLEN 3, A = ``0x4000_0106``
     - ``0x106`` lanes 6 to 7, ``0x108`` lanes 8 to 11, ``0x10C`` lanes 12 to 15, ``0x110``
       lanes 0 to 3
   * - INCR, AxSIZE 4, AxLEN 1, A = ``0x4000_0108``
     - ``0x108`` lanes 8 to 15, ``0x110`` lanes 0 to 15
   * - WRAP, AxSIZE 3, AxLEN 3, A = ``0x4000_0138``
     - ``0x138`` lanes 8 to 15, ``0x120`` lanes 0 to 7, ``0x128`` lanes 8 to 15, ``0x130``
       lanes 0 to 7
   * - FIXED, AxSIZE 2, AxLEN 2, A = ``0x4000_0104``
     - three operations on ``0x104`` lanes 4 to 7

Atomic transactions
-------------------

The atomic types follow the AMBA AXI Protocol Specification, section "Atomic transactions"
(AWATOP encodings, attributes and response signaling). AWATOP[5:4] = 0 is a plain write,
whatever AWATOP[3:0] holds. AWATOP[5:4] = 1 is AtomicStore, 2 is AtomicLoad, ``6'b110000`` is
AtomicSwap and ``6'b110001`` is AtomicCompare.
AWATOP[2:0] selects the operation of AtomicStore and AtomicLoad and AWATOP[3] their endianness.
The constants are ``AtopStore``, ``AtopLoad``, ``AtopSwap`` and ``AtopCompare`` in ``bfa_pkg``.

An atomic transaction is well formed when it meets these rules:

- For AtomicStore, AtomicLoad and AtomicSwap, AWLEN is 0, AWSIZE is 0 to 3 (1 to 8 bytes), AWADDR
  is aligned to 2^AWSIZE and AWBURST is INCR.
- For AtomicCompare, the outbound size T = 2^AWSIZE * (AWLEN + 1) is 2, 4, 8, 16 or 32 bytes, with
  AWLEN 0 and AWSIZE 1 to 4, or AWLEN 1 and AWSIZE 4. AWADDR is aligned to T / 2. AWBURST is
  INCR when AWADDR is in the lower half of its T-byte aligned container and WRAP when it is in the
  upper half.

AWLOCK, WSTRB and WLAST are not checked for atomics. The operand bytes are taken from the lanes
that AWADDR and AWSIZE select, whatever the strobes say.

A malformed atomic gets SLVERR and has no effect. It is captured in class ACCESS with the first
code that applies, in this order: AtomicType (AWATOP[5:4] = 3 with AWATOP[3:0] other than 0 or
1), AtomicSize, AtomicAlign, AtomicBurst. Its W beats (AWLEN + 1) are all taken. An atomic to
the sync aperture gets code SyncAtomic before any of these checks.

Every atomic with read data (AtomicLoad, AtomicSwap and AtomicCompare) returns R beats even when
it fails, as AXI5 requires. A well-formed one returns exactly one beat. A failed one returns
AWLEN + 1 beats for AtomicLoad and AtomicSwap and ``ceil((AWLEN + 1) / 2)`` beats for
AtomicCompare, each with RDATA zero and the same RRESP as its BRESP. AtomicStore and an atomic
with a reserved AWATOP value return B only.

Sync aperture
-------------

A sync command is a write with all of these properties:

- AWLEN 0, AWSIZE 4 (16 bytes), AWADDR aligned to 16 bytes, AWATOP[5:4] = 0 and all 16 strobes
  set
- offset bit 15 (the offset is AWADDR minus ``sync_base``) equal to zero, and offset bits
  [14:12] other than 7.

When ``peer_threads`` is not zero, offset bit 15 may also be one, and the command goes to the
peer die (see `Lock forwarding between dies`_), except ARRIVE, because barriers are not forwarded.
An ARRIVE with bit 15 set is refused as a malformed write.

AWBURST, AWLOCK, AWCACHE, AWPROT and AWQOS are not checked. The offset and the write data carry
the command (see `Sync commands`_), and AWUSER carries the thread number.

A status read is a read with ARLEN 0 and ARSIZE 2, 3 or 4, at any address in the aperture and
any alignment. ARBURST and ARLOCK are not checked. It returns the status word of thread ARUSER
in all four 32-bit lanes of RDATA, with RRESP OKAY. The word is sampled in one cycle between the
AR handshake and the R handshake, so a status read returns a value that the thread's status held
somewhere in that window. A thread number at or above ``num_threads`` reads as zero. On a
single die the offset, bit 15 included, does not matter. When ``peer_threads`` is not zero, a
status read with offset bit 15 set returns the thread's status word at the peer die (see
`Requester`_).

Every other access to the aperture gets SLVERR and has no effect. It is captured in class ACCESS
with code SyncAtomic (any write with AWATOP[5:4] other than 0, of which an AtomicLoad,
AtomicSwap or AtomicCompare also returns R beats as described above), SyncWrite (any other
write, the strobe check included) or SyncRead (any read). A refused write has all its W
beats taken and one B. A
refused read returns ARLEN + 1 beats with RDATA zero and RRESP SLVERR.

Unmapped addresses
------------------

A write (plain or atomic) outside both apertures has all its W beats taken and gets one B with
DECERR. An atomic with read data also returns its R beats as described for failed atomics, with
RRESP DECERR. A read outside both apertures returns ARLEN + 1 beats with RDATA zero, RRESP
DECERR and RLAST on the last beat. Both are captured in class DECODE (code DecodeWrite or
DecodeRead). Address decode comes before every other check.

Responses
---------

- Each port has 64 response slots. A read beat, a write burst, an atomic and a sync command each
  take one. While no slot is free, the port holds the request channels, which is one of the
  reasons READY timing is not predicted.
- Responses of one ID leave in the order of their requests' handshakes, so B responses follow AW
  order per AWID and read bursts follow AR order per ARID. This holds for error responses and
  sync commands too.
- Responses of different IDs may pass each other on both channels.
- B and R each leave from a two-entry register slice at the port. The cycles from an operation's
  execution to its response are not specified, and the tests do not predict them.
- A read burst is returned whole, with no beat of another burst between its beats, in beat order
  and with RLAST on its last beat.
- A plain write burst gets its B after its last beat has executed. An atomic gets its B, and its
  R beat when it has one, after it has executed. B and R of one atomic may come in either order.
  The R beats of an atomic have RID equal to AWID, and the last one has RLAST set.
- As AXI5 requires, a manager must not issue an atomic while any other transaction with the same
  ID is outstanding on AW or AR, nor issue a transaction with the ID of an outstanding atomic.
  The unit's answer to a breach is not specified.
- An exclusive access (AxLOCK = 1) is done as a normal access and answered OKAY, which tells the
  manager that exclusive accesses are not supported.


Memory operations
=================

Every operation acts on its target, the bytes it reads or writes in one 16-byte word. For a
plain read or write beat the target is the set of bytes that the beat covers (see `Bursts and
beat operations`_). For AtomicStore, AtomicLoad and AtomicSwap it is the n = 2^AWSIZE bytes at
AWADDR. For AtomicCompare it is the n = T / 2 bytes at AWADDR, so a 32-byte AtomicCompare
targets a whole 16-byte word.

Plain reads and writes
----------------------

A plain read returns the current bytes of its target. A plain write stores the bytes whose
strobe is set and leaves the other bytes of the target unchanged.

AtomicStore and AtomicLoad
--------------------------

The operand O is the n bytes on the target's lanes of the W beat, and M is the n bytes in memory.
Both are read as n-byte integers. With AWATOP[3] = 0 (little endian) the byte at the lowest
address is the least significant one, and with AWATOP[3] = 1 (big endian) it is the most
significant one. Endianness matters only to ADD, SMAX, SMIN, UMAX and UMIN, and the unit ignores
it for CLR, EOR and SET. The result R is written back to the target in the same byte order.

.. list-table:: AtomicStore and AtomicLoad operations (``bfa_atomic_op_e``)
   :header-rows: 1
   :widths: 14 10 76

   * - AWATOP[2:0]
     - Name
     - Result R
   * - 0
     - ADD
     - (M + O) modulo 2^(8n)
   * - 1
     - CLR
     - M AND NOT O
   * - 2
     - EOR
     - M XOR O
   * - 3
     - SET
     - M OR O
   * - 4
     - SMAX
     - The larger of M and O as two's complement numbers
   * - 5
     - SMIN
     - The smaller of M and O as two's complement numbers
   * - 6
     - UMAX
     - The larger of M and O as unsigned numbers
   * - 7
     - UMIN
     - The smaller of M and O as unsigned numbers

AtomicStore returns B only. AtomicLoad returns M, unchanged in byte order, on the target's lanes
of its R beat.

AtomicSwap
----------

AtomicSwap writes O to the target and returns M on the target's lanes. It has no endianness.

AtomicCompare
-------------

AtomicCompare carries a compare value C and a swap value S of n bytes each, placed by address.

- In a single beat (T of 2 to 16 bytes), the T-byte container that holds the target carries C on
  the target's own lanes and S on the lanes of the other half. With AWADDR in the lower half of the
  container (AWBURST INCR) C is in the lower half. With AWADDR in the upper half (AWBURST WRAP) S
  is in the lower half.
- In two beats (T of 32 bytes), each beat carries one value. Beat 0 is at AWADDR, which holds C
  under the rule above, so beat 0 is C and beat 1 is S for both burst types. With AWADDR[4] = 1
  (WRAP) beat 1 wraps to the lower half of the container. The port joins the two beats into one
  operation, which is complete when the second beat has been taken.

The compare is byte-wise. When every byte of M equals the byte of C at the same position, S is
written to the target. Otherwise nothing changes. The R beat returns M on the target's lanes, so
a 32-byte AtomicCompare returns one full beat. AXI5 gives AtomicCompare no endianness, and none is
needed for an equality test. AXI5 gives no other indication of the outcome, so the manager
compares the returned M with C.

An atomic executes as a whole on its target. An operation writes when its byte mask after
execution is not empty: a plain write beat with at least one strobe on its lanes, every
AtomicStore, AtomicLoad and AtomicSwap, and an AtomicCompare whose compare succeeds. Such an
operation counts as a write for ownership and for write-through even when it leaves the value
unchanged (see `Coherence`_). An operation that writes no byte (a failed compare, a beat with no
strobe set) changes nothing at all.

Worked examples
---------------

Bytes are listed in address order, lowest address first. All addresses are in the atomic region,
and the lanes are the target's lanes.

.. list-table:: Atomic examples
   :header-rows: 1
   :widths: 31 19 17 17 16

   * - Transaction
     - W data (lanes)
     - Memory before
     - Memory after
     - R data
   * - AtomicLoad ADD, little endian (AWATOP ``0x20``), ``0x4000_0104``, 4 bytes
     - ``01 00 00 00`` (4 to 7)
     - ``FF FF FF 7F``
     - ``00 00 00 80``
     - ``FF FF FF 7F``
   * - AtomicLoad ADD, big endian (AWATOP ``0x28``), ``0x4000_0104``, 4 bytes
     - ``00 00 00 01`` (4 to 7)
     - ``00 00 00 FF``
     - ``00 00 01 00``
     - ``00 00 00 FF``
   * - AtomicStore SMAX, little endian (AWATOP ``0x14``), ``0x4000_0102``, 2 bytes
     - ``01 00`` (2 to 3)
     - ``00 80``
     - ``01 00``
     - none
   * - AtomicStore UMAX, little endian (AWATOP ``0x16``), ``0x4000_0102``, 2 bytes
     - ``01 00`` (2 to 3)
     - ``00 80``
     - ``00 80``
     - none
   * - AtomicLoad SMIN, big endian (AWATOP ``0x2D``), ``0x4000_0108``, 8 bytes
     - ``FF FF FF FF FF FF FF FE`` (8 to 15)
     - ``00 00 00 00 00 00 00 05``
     - ``FF FF FF FF FF FF FF FE``
     - ``00 00 00 00 00 00 00 05``
   * - AtomicLoad CLR (AWATOP ``0x21``), ``0x4000_0101``, 1 byte
     - ``30`` (1)
     - ``F0``
     - ``C0``
     - ``F0``
   * - AtomicStore EOR with the big-endian bit set (AWATOP ``0x1A``), ``0x4000_0100``, 2 bytes
     - ``FF 00`` (0 to 1)
     - ``0F F0``
     - ``F0 F0``
     - none
   * - AtomicLoad SET (AWATOP ``0x23``), ``0x4000_0100``, 4 bytes
     - ``00 00 00 80`` (0 to 3)
     - ``01 00 00 00``
     - ``01 00 00 80``
     - ``01 00 00 00``
   * - AtomicSwap (AWATOP ``0x30``), ``0x4000_0100``, 8 bytes
     - ``A1 A2 A3 A4 A5 A6 A7 A8`` (0 to 7)
     - ``11 22 33 44 55 66 77 88``
     - ``A1 A2 A3 A4 A5 A6 A7 A8``
     - ``11 22 33 44 55 66 77 88``
   * - AtomicCompare (AWATOP ``0x31``), ``0x4000_0101``, AWSIZE 1, WRAP
     - S ``5A`` (0), C ``77`` (1)
     - ``77`` at ``0x101``
     - ``5A``
     - ``77`` (lane 1)
   * - AtomicCompare, ``0x4000_0104``, AWSIZE 2, INCR
     - C ``35 12`` (4 to 5), S ``00 00`` (6 to 7)
     - ``34 12`` at ``0x104``
     - ``34 12`` (no match)
     - ``34 12`` (lanes 4 to 5)
   * - AtomicCompare, ``0x4000_010C``, AWSIZE 3, WRAP
     - S ``01 02 03 04`` (8 to 11), C ``AA BB CC DD`` (12 to 15)
     - ``AA BB CC DD`` at ``0x10C``
     - ``01 02 03 04``
     - ``AA BB CC DD`` (lanes 12 to 15)
   * - AtomicCompare, ``0x4000_0100``, AWSIZE 4, AWLEN 1, INCR
     - beat 0 C, beat 1 S (16 bytes each)
     - equal to C at ``0x100``
     - S
     - old 16 bytes (lanes 0 to 15)
   * - AtomicCompare, ``0x4000_0110``, AWSIZE 4, AWLEN 1, WRAP
     - beat 0 C, beat 1 S (16 bytes each)
     - differs from C in one byte at ``0x110``
     - unchanged
     - old 16 bytes (lanes 0 to 15)


Ordering
========

Memory operations and sync commands travel on two separate lanes, each with one arbitration
point. Both lanes order requests from different ports by arrival stamp. The stamp is a 16-bit
count of cycles that is zero in the first cycle after reset and wraps. We give the rules below
in terms of handshakes that the testbench sees, so the reference model can predict the order
except where this section says it is free.

Memory operations
-----------------

Each beat operation has a data-complete cycle d, which is

- for a plain write beat, the later of its burst's AW handshake and its own W handshake,
- for an atomic, the later of its AW handshake and the handshake of its last W beat (the second
  one for a 32-byte AtomicCompare),
- for a read beat, the AR handshake of its burst.

A write beat or an atomic enters its port's queue in cycle d + 1 and is stamped d + 1. A port
that could not queue it then holds AWREADY or WREADY low instead, so this holds without
exception. A read
beat enters the queue no earlier than cycle d + 1, after the earlier beats of its burst, and is
stamped with the cycle in which it enters. The port may queue it later, while it expands a long
burst or waits for a response slot, so the testbench does not know a read beat's stamp.

The dispatcher accepts one operation per cycle, the one with the oldest stamp among the heads of
the port queues. Heads with equal stamps go in port order, port 0 first. Each port's queue keeps
its own order. The dispatcher's acceptance order is the execution order of the operations on
every line, whatever ports they came from.

From this the testbench may assume:

- Two write beats or atomics on one line, from any ports, execute in the order of their d.
  When d is equal they execute in port order, and on one port in beat order (only the beats of
  one burst can share d on one port). Their results, and so the memory contents and every value
  an atomic returns, are exact.
- A read beat whose AR handshake is in cycle a and whose R beat is taken in cycle r returns its
  target as it was after every write beat or atomic on that line stamped a or earlier (d before
  a) and before every one stamped r or later. Those stamped a + 1 to r - 1 may fall on either
  side. The scoreboard accepts any value that the line held at an operation boundary inside that
  window.
- Read beats of one port execute in AR order and beat order, so the values they see follow the
  line's write order forward, never back.
- A plain write beat or atomic executes before its own B, so every operation whose data
  completes after that B is taken sees its effect.

The order between a read and a write that AXI leaves unordered (different channels of one port,
or different ports) is free within the window above and fixed everywhere else. Operations on
different lines have no order that the testbench can observe.

We provide an observation point for the acceptance order. In every cycle in which
``u_mem_pipe.req_valid_i[p] && u_mem_pipe.req_ready_o[p]`` is true, the dispatcher accepts
``u_mem_pipe.req_i[p]`` (operation, tag with port and response slot, stamp). The scoreboard may
use it to learn where read beats fell, and it checks at the same point that the order obeys the
rules above.

Sync lane
---------

A sync command whose later of AW and W handshakes is in cycle d is stamped d + 1 and is on its
port's sync output from cycle d + 1. A port holds one sync command at a time. While its sync output
still holds a command, the port keeps WREADY low for the W beat of the next sync command, so the
next one is stamped only after the earlier one has left. Every sync command of a port is therefore
presented from the cycle of its own stamp, and none waits stamped behind another.

The sync lane is a registered arbiter. In every cycle in which its output register is empty or its
command is accepted, it takes the presented command with the oldest stamp (equal stamps in port
order, and a home's link intake after port 3, see `Home`_) and presents it to the lock engine, or to
the barrier unit for ARRIVE, in the next cycle. With no contention and no hold, the command is
accepted in cycle d + 2. The lane presents one command at a time, so a held command also holds every
command behind it. On a dual-die configuration a port whose presented command is a bit-15 command
is not a candidate in a cycle in which no forward-table entry is free (see `Requester`_), and the
lane then takes the oldest command of the other sources.

On a dual-die configuration a command can wait at the lane for longer than the stamp can count. A
bit-15 command waits for as long as fwd rsp is stalled, and the revocations of a home clean-up can
hold the lane for more than 32,768 cycles, which holds every source. The lane therefore caps the
age of all five sources, the intake included, whatever held the command. A command with stamp s
that a source presents in cycle c is capped when c - s is 16,384 or more. Here c - s is the full
number of cycles since the stamp was taken, not a difference of 16-bit stamps, and for the intake
it includes the time that the command waited behind earlier ones. A capped command takes part in
the pick as if it had stamp c - 16,384, so it is taken ahead of every candidate stamped after
c - 16,384. Only capped commands can tie with each other at that stamp.

Capped commands that tie are taken in rotating order. The lane keeps the source from which it last
took a capped command, and it takes the first capped candidate after that source in the order
ports 0 to 3, then the intake, wrapping around to port 0. After reset the order starts at port 0.
Uncapped commands with equal stamps still go in port order, then the intake. A capped bit-15
command in a cycle with no free forward-table entry is no candidate, so younger commands of other
sources can pass it in that cycle.

The single-die lane has no cap.

Acceptance is the handshake at the input of the lock engine or barrier unit. It is the point from
which every sync timing rule counts, and it is observable as
``u_lock_engine.cmd_valid_i && u_lock_engine.cmd_ready_o`` and
``u_barrier.cmd_valid_i && u_barrier.cmd_ready_o`` (command in ``cmd_i``). Because the lane and
the holds in `Holds before acceptance`_ are exact, the acceptance order and cycle of every sync
command can be predicted. Nothing on the sync lane is free. On a dual-die configuration the
testbench takes the acceptance cycles of the revocations of a home clean-up from their observation
point, and every other acceptance follows from them and from the handshakes at the link ports (see
`Lock forwarding between dies`_).

Sync commands and memory operations are not ordered with each other. A thread that writes shared
data and then releases a lock must wait for the write's B before it sends RELEASE.


Sync commands
=============

Threads write sync commands to the sync aperture and sleep until their wake line pulses. Every
command is answered by B once it has executed, so the thread's status word is current when B
arrives.

Command encoding
----------------

The command sits in the offset (AWADDR minus ``sync_base``) and the write data. AWUSER carries
the thread number.

.. list-table:: Command offset
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - [15]
     - Peer die (``SyncPeerBit``). It must be zero when ``peer_threads`` is zero.
   * - [14]
     - Area, 0 or 1 (``SyncAreaLsb``)
   * - [13:12]
     - Command. In area 0: 0 ACQUIRE, 1 ACQUIRE_SHARED, 2 RELEASE, 3 ARRIVE. In area 1: 0 WAIT,
       1 SIGNAL, 2 BROADCAST, and 3 is refused. Bits [14:12] together are the kind
       (``bfa_sync_kind_e``, ``SyncKindLsb``), 0 to 6.
   * - [11:4]
     - Lock number, or barrier number for ARRIVE, or condition-variable number for WAIT, SIGNAL
       and BROADCAST (``SyncIndexLsb``)
   * - [3:0]
     - Zero, because a command is 16-byte aligned

.. list-table:: Command data
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - [63:0]
     - Deadline D, compared with ``timebase_i``. All ones (``NoDeadline``) means no deadline.
       Used by ACQUIRE, ACQUIRE_SHARED and WAIT.
   * - [65:64]
     - Priority, 3 highest (``SyncPriorityLsb``). Used by ACQUIRE on a priority lock and by WAIT
       when its thread is queued on a priority mutex, and ignored everywhere else.
   * - [66]
     - Sense (``SyncSenseBit``). Used by ARRIVE.
   * - [127:67]
     - Ignored

For example, thread 9 acquires lock 5 by writing to ``0x4010_0050`` with AWUSER 9, releases it at
``0x4010_2050``, and arrives at barrier 3 at ``0x4010_3030``. It waits on condition variable 6
at ``0x4010_4060`` and signals it at ``0x4010_5060``.

ACQUIRE takes a lock exclusively, or as the writer on a reader-writer lock, or one unit of a
semaphore. ACQUIRE_SHARED takes a reader-writer lock as a reader. RELEASE gives up whichever hold
the thread has, or posts one unit to a semaphore. ARRIVE arrives at a barrier. WAIT releases the
mutex of a condition variable and sleeps on the condition variable. SIGNAL moves one waiter and
BROADCAST every waiter of a condition variable onto the mutex's queue (see `Semaphores and
condition variables`_).

Status words
------------

Each thread has a 32-bit status word (``bfa_status_t``). A thread reads its own word through a
status read in the sync aperture. Software can read any word over APB (see `Registers`_).

.. list-table:: Status word
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - [2:0]
     - state
     - ``bfa_status_state_e``, below
   * - [3]
     - barrier
     - 1 when index is a barrier number
   * - [4]
     - shared
     - 1 when the word concerns a reader hold or an ACQUIRE_SHARED
   * - [7:5]
     - reserved
     - Zero
   * - [15:8]
     - index
     - Lock or barrier number
   * - [19:16]
     - error
     - ``bfa_sync_error_e``, zero unless state is ERROR
   * - [31:20]
     - reserved
     - Zero

.. list-table:: Status states
   :header-rows: 1
   :widths: 10 16 74

   * - Value
     - State
     - Meaning
   * - 0
     - RESET
     - No command since reset
   * - 1
     - IDLE
     - Last command was a successful RELEASE, SIGNAL or BROADCAST
   * - 2
     - GRANTED
     - Lock held, granted at once or by a hand-off
   * - 3
     - WAITING
     - Queued on a lock or a condition variable, moved from a condition variable and not yet
       woken, or arrived at a barrier and not yet released
   * - 4
     - TIMEOUT
     - Acquire or WAIT refused at once because its deadline had passed, or queued and not granted
       by its deadline
   * - 5
     - RELEASED
     - Released from a barrier
   * - 6
     - ERROR
     - Last command was rejected, and error holds the reason

.. list-table:: What writes the status word
   :header-rows: 1
   :widths: 34 22 10 10 8 16

   * - Event
     - Visible from
     - state
     - index
     - shared
     - barrier
   * - ACQUIRE granted at once
     - S1 + 1
     - GRANTED
     - lock
     - 0
     - 0
   * - ACQUIRE_SHARED granted at once
     - S1 + 1
     - GRANTED
     - lock
     - 1
     - 0
   * - Acquire queued
     - S1 + 1
     - WAITING
     - lock
     - kind
     - 0
   * - Acquire refused (try-lock)
     - S1 + 1
     - TIMEOUT
     - lock
     - kind
     - 0
   * - RELEASE
     - S1 + 1
     - IDLE
     - lock
     - hold
     - 0
   * - WAIT queued, refused (try-lock) or rejected
     - first S1 + 1
     - WAITING, TIMEOUT or ERROR
     - condition variable
     - 0
     - 0
   * - SIGNAL or BROADCAST
     - S1 + 1
     - IDLE
     - condition variable
     - 0
     - 0
   * - Moved node queued on the mutex at requeue S1 in cycle q
     - q + 1
     - WAITING
     - mutex
     - 0
     - 0
   * - Moved node granted at requeue S1 in cycle q
     - q + 2, with the wake
     - GRANTED
     - mutex
     - 0
     - 0
   * - Grant by a hand-off visit in cycle v
     - v + 2, with the wake
     - GRANTED
     - lock
     - kind
     - 0
   * - Timeout of a queued or moved node with deadline D
     - timebase D + 2, with the wake
     - TIMEOUT
     - lock the node is on
     - kind
     - 0
   * - ARRIVE accepted in cycle a
     - a + 2
     - WAITING
     - barrier
     - 0
     - 1
   * - Barrier release at time X
     - timebase X, with the wake
     - RELEASED
     - barrier
     - 0
     - 1
   * - Rejected command
     - S1 + 1, or a + 2 for ARRIVE
     - ERROR
     - command's index
     - kind
     - kind
   * - Start of a home clean-up in cycle g (peer status words only)
     - g + 1
     - RESET
     - 0
     - 0
     - 0

"kind" is 1 for ACQUIRE_SHARED (or ARRIVE in the barrier column), "hold" is 1 when the released hold
was a reader hold, and S1 is the cycle after acceptance. The error field is zero in every row except
the rejected-command row. When a wake and an immediate write (from S1 or an ARRIVE) would take
effect in the same cycle for one thread, the status shows the wake's value. Two immediate writes
never take effect in the same cycle, because the sync lane hands on one command per cycle, S1
handles one command or moved node per cycle, and both units make a command's status visible two
cycles after its acceptance. "The lock the node is on" is the condition variable while the node
waits on it, and the mutex from the visit that moves it on.

Responses and rejected commands
-------------------------------

The lock engine signals done at S1 (at the first S1 cycle of a WAIT) and the barrier unit in
the cycle after acceptance. B leaves
the port at the earliest one cycle after done, later if per-ID order or BREADY holds it. B is
OKAY for every command that is not rejected, including a refused try-lock, and SLVERR for a
rejected one.

A rejected command changes nothing but its status word. It gets SLVERR, status ERROR with its
code, no wake, and an error capture in class SYNC. The checks run in the order of the table below
and the first that applies gives the code. The lock engine checks at S1 and the barrier unit at
acceptance.

A thread is waiting up to the cycle before its wake. The wait starts in the cycle in which the
WAITING status of a queued acquire or of a WAIT becomes visible (S1 + 1, first S1 + 1 for a
WAIT), or in the cycle after the acceptance of an ARRIVE that is not rejected (a + 1, one cycle before its WAITING status becomes visible). A
rejected command overwrites the status word with ERROR but does not end the wait, so the thread
stays waiting and its wake still comes. On a dual-die configuration a thread that is peer-busy
counts as waiting too (see `One wait per thread across the package`_).

.. list-table:: Sync error codes (``bfa_sync_error_e``)
   :header-rows: 1
   :widths: 8 28 64

   * - Code
     - Name
     - Rejected command
   * - 8
     - SyncErrBadThread
     - Thread number at or above ``num_threads``. No status word is written.
   * - 7
     - SyncErrBadIndex
     - Lock number at or above ``num_locks``, or barrier number at or above ``num_barriers``
   * - 3
     - SyncErrThreadWaiting
     - Any command from a thread that is waiting (on a lock, a condition variable or a barrier)
       or peer-busy
   * - 9
     - SyncErrWrongMode
     - ACQUIRE or RELEASE on a condition variable, WAIT, SIGNAL or BROADCAST on a lock that is not
       a condition variable, or WAIT whose mutex is not in exclusive FIFO or exclusive priority
       mode
   * - 4
     - SyncErrSharedExclusive
     - ACQUIRE_SHARED on a lock that is not in reader-writer mode
   * - 2
     - SyncErrAlreadyHeld
     - ACQUIRE or ACQUIRE_SHARED by the lock's holder, its writer or a member of its reader set
       (never on a semaphore)
   * - 1
     - SyncErrNotHolder
     - RELEASE by a thread that is neither the holder or writer nor in the reader set (never on a
       semaphore), or WAIT by a thread that does not hold the mutex
   * - 10
     - SyncErrCountOverflow
     - RELEASE on a semaphore whose count is 65,535
   * - 6
     - SyncErrBarrierDisabled
     - ARRIVE at a disabled barrier
   * - 5
     - SyncErrBarrierSense
     - ARRIVE whose sense differs from the barrier's sense, or whose sense still has a release
       pending
   * - 11
     - SyncErrPeerDown
     - Bit-15 command while the link is down, checked only at the requester (see `Requester`_)
   * - 12
     - SyncErrPeerReset
     - No command is rejected with it. It is the code of the PEER capture of a clean-up, which counts the
       forward-table entries that the requester's clean-up answered (see `Requester clean-up`_).

Code 0 (SyncErrNone) means no error.

Wake-pending rule
-----------------

A wake can reach a thread before the B of the command that made it wait, for example when BREADY
is low or when a counting barrier of one releases three cycles after acceptance. Each thread (and
every thread model in the testbench) therefore keeps a sticky wake-pending bit:

- it clears the bit before it sends ACQUIRE, ACQUIRE_SHARED, WAIT or ARRIVE,
- its wake pulse sets the bit,
- when B returns and the status reads WAITING, it sleeps only while the bit is clear, and returns
  at once when it is set,
- after a WAIT, a status of TIMEOUT with the bit still clear when B returns means that the WAIT
  was refused and the thread still holds the mutex. Once a wake has come, TIMEOUT means that the
  thread does not hold it.

Locks
-----

Each lock runs in the mode set by its mode register (``bfa_lock_mode_e``):

- exclusive FIFO (0) with one holder and waiters in arrival order
- exclusive priority (1) with one holder and waiters ordered by priority (3 first), in arrival
  order within a level
- reader-writer FIFO (2) with one writer or any number of readers, waiters in arrival order and
  consecutive readers granted together
- counting semaphore (3) with a count and waiters in arrival order
- condition variable (4), whose waiters are moved onto the queue of its mutex

The rules of this section and the next four are those of the first three modes. Semaphores and
condition variables use the same queues, walks, deadlines and unlinker, with the differences
given in `Semaphores and condition variables`_.

Each thread owns one waiter node (node n is thread n), which holds the lock number, priority,
reader or writer, deadline and the node's place in its lock's queue. A node is linked from the
cycle after the S1 that queues it until a grant, a move or the unlinker removes it. In any cycle a node
with deadline D is live while ``timebase_i`` is below D and expired once ``timebase_i`` has
reached D. A node with no deadline is always live.

The lock engine takes at most one command per cycle and never waits after acceptance.

.. list-table:: Lock engine timing for a command accepted in cycle t
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Step
   * - t
     - S0, acceptance
   * - t + 1
     - S1 runs the checks, then grants at once, refuses, queues, or releases and possibly starts a
       hand-off. It writes the status (visible at t + 2) and signals done.
   * - t + 2
     - First visit of a hand-off started at t + 1
   * - t + 1 + j
     - j-th visit of that hand-off
   * - v + 2
     - ``wake_o`` and status GRANTED of every node granted at a visit in cycle v

A release accepted in cycle t therefore wakes its next waiter in cycle t + 4 + k, where k is the
number of nodes visited before the granting visit.

S1 in cycle s sees the lock as every visit in cycle s leaves it, and sees everything that S1
did in cycle s - 1. A visit in cycle v sees the queue as it stood at the start of v, so a node that
S1 queues in cycle s can be visited from s + 1.

A lock is held when it has a holder (exclusive modes), a writer, or at least one reader. A
hand-off is in progress on a lock from the cycle that starts it through the cycle of its last
visit. S1 is the exception. In the cycle of a walk's last visit, S1 sees the walk as ended, with
that visit's result applied, so a RELEASE there by the last reader starts a new hand-off, and an
acquire of a lock that the walk leaves free is granted at once. The unlinker counts that cycle as
part of the hand-off.

ACQUIRE at S1, after the checks:

- When the lock is not held and no hand-off is in progress, it is granted at once, whatever its
  deadline. The thread becomes holder, or writer in reader-writer mode.
- Otherwise, when D is at or below ``timebase_i`` in the S1 cycle, it is refused at once (a
  failed try-lock): status TIMEOUT, B OKAY, no wake, no node.
- Otherwise the node is queued. It goes to the tail in FIFO and reader-writer mode. In priority
  mode it goes directly behind the last linked node (live or expired) whose priority is at or
  above its own, or to the head when there is none.

ACQUIRE_SHARED at S1, after the checks, on a reader-writer lock:

- It is granted at once, whatever its deadline, when no writer holds the lock and either readers
  hold it and no live node is queued, or no reader holds it and no hand-off is in progress. The
  thread joins the reader set.
- Otherwise the try-lock rule above applies, and if D is still ahead the node is queued at the
  tail as a reader.

RELEASE at S1, after the checks:

- A holder or writer gives up the lock. When at least one node (live or expired) is linked, a
  hand-off starts in that cycle. Otherwise the lock is free.
- A reader leaves the reader set. When the set becomes empty, no hand-off is in progress and at
  least one node is linked, a hand-off starts in that cycle.

Hand-off
--------

A hand-off visits one node per cycle, starting in the cycle after it starts. In each visit cycle
v it visits the first node of the queue, as the queue stood at the start of v, that this
hand-off has not visited yet. The visit then acts as follows, with ``timebase_i`` of cycle v:

- An expired node is skipped and stays linked. It still times out at D + 2.
- A live exclusive or writer node is granted, removed from the queue, and the walk ends.
- A live reader grants every live node of its run in that cycle. The whole run, expired members
  included, leaves the queue, its live members join the reader set, and the walk ends.
- In reader-writer mode a walk that reaches a live writer while readers hold the lock ends
  without a grant, and the writer stays first.

A walk also ends at a visit that leaves no node in the queue that it has not visited. The lock is
then free (or still held by its readers). Because of the first rule, a node that S1 queues ahead
of the node that the walk would visit next is visited next, in the cycle after that S1, and the
walk then goes on where it was. A lock has at most one hand-off in progress.

Note that k counts visits, not only the expired nodes that were ahead of the waiter when the
release was accepted. On a priority lock, a waiter that S1 queues ahead of a running walk is
granted at t + 4 + k, where k includes the expired nodes visited before it was queued, although
none of them was ever ahead of it. For example, with expired nodes A and B queued and a RELEASE
accepted at t = 200, the first visit skips A at 202, S1 queues C at level 3 at the head in 202,
the visit at 203 grants C, and C wakes at 205 (k = 1).

In reader-writer mode, readers that queue one behind another form a run. A reader queued directly
behind a reader (live or expired) joins that reader's run, and a reader queued behind a writer or
into an empty queue starts a new one. When the unlinker removes a writer whose two neighbours are
readers, their two runs merge into one. No other event merges runs, so a grant that removes a
writer from between two runs leaves them separate.

Deadlines and timeouts
----------------------

A queued node that is not granted while live wakes with status TIMEOUT in the cycle in which
``timebase_i`` equals D + 2, and it is never granted after ``timebase_i`` has reached D. This holds
for any number of nodes at once, all 128 included. A granted node never times out, so every
queued node gets exactly one wake.

The rule holds for every acquire that queues, including one whose D is one or two ahead of
``timebase_i`` at S1. Such a node is queued WAITING, is expired from the cycle in which
``timebase_i`` equals D, and wakes with TIMEOUT at D + 2.

A release whose first visit falls in the cycle in which ``timebase_i`` equals the head waiter's
D skips that waiter, which then times out at D + 2. A release one cycle earlier grants it.

The lock engine registers ``timebase_i`` where it enters and compares deadlines against
look-ahead copies of that register, which is why it relies on the rules for ``timebase_i`` in
`Ports and reset`_. The copies hold from the second cycle after reset. No sync command can be
accepted that early, because its W beat is taken in the second cycle at the earliest and
acceptance follows two cycles later.

Unlinker
--------

Expired nodes stay linked until a run grant or the unlinker removes them. The unlinker removes at
most one node per cycle. In cycle u a node is a candidate when it is linked and expired in u, its
lock is not the lock that S1 works on in u, and its lock has no hand-off or move in progress in
u. S1 works on the lock of its command, on the mutex for a moved node and in the first S1 cycle
of a WAIT, and on the condition variable in the second S1 cycle of a WAIT. The unlinker removes the candidate whose thread has an
ACQUIRE, ACQUIRE_SHARED or WAIT held at S0 by the own-node rule in u (see below) when there is
one, and otherwise the lowest-numbered candidate. The removal is seen from u + 1. It
sends no wake. On a dual die a home changes this order while its peer-down flag is set (see
`Home clean-up`_).

When the unlinker removes the first node of a reader-writer lock that readers hold with no
hand-off in progress, and the new first node is a reader, a hand-off starts in cycle u as if the
removal were a release. Its first visit is in u + 1, and its grants wake at visit + 2. Because a
removal can start a hand-off, the unlinker removes nothing in a cycle in which the walker count
of `Holds before acceptance`_ is ``num_walkers`` (4) or more.

Holds before acceptance
-----------------------

The lock engine holds a command at S0 in the cases below. The barrier unit holds an ARRIVE only
in the cases given in `Barriers`_. A held command stays on the sync lane and holds every command
behind it. Each case looks at the state of the cycle in which the command is presented, and a
command is accepted in the first cycle in which none applies.

- Walker guarantee. In each cycle we count the hand-offs and moves that make a visit in that
  cycle, plus one when the command in S1 is a RELEASE, a SIGNAL, a BROADCAST or a WAIT in its
  first S1 cycle. A RELEASE, WAIT, SIGNAL or BROADCAST is held at S0 in every cycle in which that
  count is ``num_walkers - 1`` (3) or more. Other commands never start a walk and are not held for
  this.
- Own node. An ACQUIRE, ACQUIRE_SHARED or WAIT is held at S0 while its thread's own node is
  linked and expired. The unlinker removes that node first once it is a candidate. A thread whose
  node is linked and live is waiting, so its command is not held and is rejected at S1 instead.
- Semaphore post. A RELEASE of a lock in semaphore mode (by its mode at S0) is held while a
  hand-off on that lock makes a visit in the cycle, or while the command in S1 is a RELEASE of
  the same lock.
- Mutex read. A WAIT is held in the first cycle in which it is presented, while the lock engine
  reads the number of its condition variable's mutex.
- Moves. A WAIT, SIGNAL or BROADCAST is held while a move makes a visit anywhere in the engine,
  or while the command in S1 is a SIGNAL or BROADCAST.
- Second WAIT cycle. The lock engine accepts no command in the cycle after a WAIT's acceptance.
- Requeue. In a cycle in which S0 takes a moved node (the cycle after each visit that moves a
  node), the sync lane hands on no command, to the lock engine or to the barrier unit.
- Revocation. In a cycle in which S0 accepts a revocation of a home clean-up, the sync lane hands
  on no command, to the lock engine or to the barrier unit (see `Home clean-up`_).

Of these cases only the second WAIT cycle, the requeue and the revocation apply to a bit-15 command
at the requester, and a bit-15 command in S0 or S1 there causes none of them for another command
(see `Requester`_). A forwarded command at its home is held exactly as a local command of its node.

Commands that meet on one lock
------------------------------

Commands on one lock in adjacent cycles see each other exactly, through the forwarding described
above. The outcomes follow from the rules, as these examples show.

- When two ACQUIREs of a free lock are in S1 in cycles s and s + 1, the first is granted and the
  second queues or is refused.
- A RELEASE with an empty queue in S1 in cycle s frees the lock, so an ACQUIRE in s + 1 is
  granted at once.
- A RELEASE in S1 in cycle s with only one expired node linked starts a walk that visits that
  node in s + 1 and ends. S1 sees the lock free in s + 1 and grants an ACQUIRE there at once.
- With an expired node followed by a live one, S1 in s + 1 sees the hand-off in progress and
  queues the ACQUIRE behind the live node, which the walk grants in s + 2.
- An ACQUIRE queued by S1 in cycle s is seen by the first visit (in s + 2) of a RELEASE that is
  in S1 in s + 1.
- On a priority lock, a node queued by S1 ahead of the node that a running walk would visit next
  is visited in the next cycle, and the walk then resumes.
- On a reader-writer lock held by one reader, a walk that the unlinker started skips an expired
  reader and makes its last visit at a live writer, which it leaves queued because the reader
  still holds the lock. When S1 takes that reader's RELEASE in the same cycle, a new hand-off
  starts there. Its first visit skips the expired reader again, its second grants the writer, and
  the writer wakes at t + 4 + 1.

Settled corner cases
--------------------

The rules above settle these cases:

- A node queued ahead of the node that a running walk would visit next is visited next, and the
  walk then resumes. A walk that ends in the cycle in which S1 handles an acquire of the same
  lock lets S1 grant at once.
- Reader-writer locks keep a reader set (one bit per thread). A RELEASE by a thread that is
  neither the writer nor a reader is rejected with SyncErrNotHolder, and an ACQUIRE or
  ACQUIRE_SHARED by a current reader with SyncErrAlreadyHeld.
- COMP_ACK carries the line as well as the tracker number (see `Coherence`_).
- ACQUIRE_UNIQUE and WRITE_CLEAN leave in the order they were created (see `Coherence`_).
- Threads follow the `Wake-pending rule`_.
- An expired writer that the unlinker removes from between two reader runs merges them, and one
  removed from the head of a lock that readers hold lets the readers behind it in through a
  hand-off.
- A RELEASE by a thread whose own node is still linked is not held and executes normally. A
  timeout followed at once by a re-acquire is held at S0 until the unlinker removes the old node.

Semaphores and condition variables
----------------------------------

Any of the 256 locks can be a counting semaphore (mode 3) or a condition variable (mode 4). Both
keep the queue, walk, deadline and unlinker rules of the exclusive FIFO mode unless this section
says otherwise. The hand-off, timeout and barrier timing of the other modes is unchanged.

Semaphores
~~~~~~~~~~

A semaphore has a count from 0 to 65,535 and no holder. A LockMode write that is not refused sets
the count to the written initial count. ACQUIRE takes one unit and RELEASE posts one. Any thread
can post, one thread can take several units, and the AlreadyHeld and NotHolder checks never
apply.

ACQUIRE at S1, after the checks:

- When the count that S1 sees is above zero, it is granted at once, whatever its deadline and even
  while a hand-off is in progress. The count drops by one. Status GRANTED, no wake.
- Otherwise the try-lock rule applies (TIMEOUT when D is at or below ``timebase_i``), and when D
  is still ahead the node is queued at the tail.

A node therefore queues only at count zero, and a count above zero never stands beside a live
queued node.

RELEASE at S1, after the checks (CountOverflow when the count is 65,535):

- When at least one node (live or expired) is linked, a hand-off starts and the count is left
  alone. The walk visits the queue exactly as on an exclusive FIFO lock, so the first live node
  is granted and wakes at t + 4 + k. A walk that ends without a grant adds one to the count in
  its last visit, and S1 in that cycle sees the new count.
- Otherwise the count rises by one at once.
- Status IDLE in both cases.

The semaphore post hold of `Holds before acceptance`_ keeps a second RELEASE away from a walk in
progress, because that RELEASE would add its unit while a live node stayed queued. A walk on a
semaphore is started only by a RELEASE, since the unlinker starts walks only on reader-writer
locks. The LockCount register reads the count (see `Registers`_).

For example, with count 0 and expired nodes A and B queued, a RELEASE accepted at t = 300 starts
a walk that skips A at 302 and B at 303 and adds one to the count at 303. An ACQUIRE in S1 at 303
sees count 1 and is granted at once. If instead an ACQUIRE is in S1 at 302, it queues behind B,
the visit to B at 303 is not the last one, and the walk grants that ACQUIRE at 304 with its wake
at 306 and the count still 0.

Condition variables
~~~~~~~~~~~~~~~~~~~

A condition variable names a mutex, a lock in exclusive FIFO or exclusive priority mode, in its
LockMode register. WAIT, SIGNAL and BROADCAST are the only commands it takes. Its queue is FIFO
and holds the nodes of waiting threads, each with its WAIT's deadline and priority.

A WAIT accepted in cycle t uses S1 in t + 1 and t + 2, and no command is accepted in t + 1. In
both cycles, whatever the outcome, S1 names the condition variable for the busy rule of
`Registers`_.

- First S1 cycle (t + 1). The checks run against the condition variable and its mutex, in the
  order of the error table, and the NotHolder check asks whether the thread holds the mutex. When
  D is at or below ``timebase_i``, the WAIT is refused as a failed try-lock: status TIMEOUT with
  the condition variable's number, B OKAY, no wake, and the thread still holds the mutex.
  Otherwise the mutex is released exactly as a RELEASE would release it, and a hand-off starts
  when a node is linked on the mutex. The status word reads WAITING with the condition
  variable's number from t + 2. The done for B is signalled in this cycle in every case.
- Second S1 cycle (t + 2). For a WAIT that was neither rejected nor refused, the thread's node is
  queued at the tail of the condition variable. This always happens, so a node whose D is reached
  between the two cycles is queued already expired and times out at D + 2.

No other command reaches S1 between the two cycles, so a SIGNAL can't fall between the release
and the queueing.

SIGNAL or BROADCAST at S1, after the checks, starts a move when a node is linked on the condition
variable, and otherwise changes nothing. Its status is IDLE with the condition variable's number
in both cases. A move is a walk on the condition variable. It visits one node per cycle as a
hand-off does, with its first visit in the cycle after S1, and acts as follows:

- An expired node is skipped and stays linked. It times out at D + 2.
- A live node is taken out of the condition variable's queue and passed to the requeue slot. A
  SIGNAL's move ends there.
- A BROADCAST's move goes on through every node that was linked at its S1 and ends at the visit to
  the node that was the tail then, or at a visit that leaves no node it has not visited.

A move is in progress from its S1 through the cycle of its last visit, and for the unlinker it
counts as a hand-off on the condition variable. Only one move is in progress at a time. A moved
node is no longer linked on the condition variable from the cycle after its visit, and it is
never an unlinker candidate while it is in the requeue slot. It goes to the mutex that the
condition variable named at the move's S1, which is the one its WAIT read, because the condition
variable is busy from the WAIT's acceptance until the last moved node has left S1.

The requeue slot feeds S0 ahead of the sync lane. The node moved at a visit in cycle v is taken
by S0 in v + 1, and S1 handles it in v + 2 as an ACQUIRE of the mutex by the moved thread, with
the WAIT's deadline and priority and without the checks. It sends no done and no B.

- When the node is live, the mutex is not held and no hand-off on it is in progress, it is
  granted. The thread holds the mutex, and its wake and status GRANTED with the mutex's number come
  in v + 4.
- When the node is live otherwise, it queues on the mutex as an ACQUIRE would (tail, or by
  priority on a priority mutex). Its status reads WAITING with the mutex's number from v + 3.
- When ``timebase_i`` has reached D at that S1, the node queues on the mutex already expired, and
  it times out at D + 2. Its status reads WAITING with the mutex's number from v + 3.

A SIGNAL accepted in cycle t whose move finds its live node after k expired ones therefore wakes
that thread at t + 6 + k when the mutex is free. Each node of a BROADCAST takes S0 for one cycle,
so a BROADCAST over n waiters holds the sync lane for n cycles, and an ARRIVE waits as well.

The deadline of a WAIT bounds the whole wait. A node with deadline D is never granted once
``timebase_i`` has reached D, wherever it is, and it wakes with TIMEOUT at D + 2 with the number of
the lock it is on (the condition variable, or the mutex from the visit that moved it). A thread
that wakes with TIMEOUT does not hold the mutex. Every node that a WAIT queues gets exactly one
wake.

Commands that meet on a semaphore or a condition variable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These outcomes follow from the rules above.

- Two ACQUIREs of a semaphore at count 1 in S1 in cycles s and s + 1: the first is granted and
  the second queues or is refused.
- An ACQUIRE of a semaphore in S1 in the cycle of the last visit of a walk that ends without a
  grant sees the posted unit and is granted at once.
- A RELEASE of a semaphore presented while a walk on it is in progress is accepted in the cycle
  after the walk's last visit at the earliest, so its S1 sees the walk's result.
- A WAIT presented while a move is in progress is accepted only after the move's last visit, so
  its node is never visited by that move.
- A SIGNAL accepted in the cycle after a WAIT's second S1 cycle sees that WAIT's node.
- A SIGNAL whose first visit falls in the cycle in which ``timebase_i`` equals the head waiter's D
  skips that waiter, which times out at D + 2 on the condition variable. One cycle earlier, the
  waiter is moved, is expired by its requeue S1 when D is one cycle ahead of the visit, queues on
  the mutex expired, and times out at D + 2 on the mutex.
- A moved node whose mutex is held by another thread waits on the mutex's queue for that
  thread's RELEASE or WAIT, whose hand-off grants it at t + 4 + k.
- A thread that does not hold the mutex at WAIT is rejected with NotHolder, and nothing changes.

Registers and busy rules
~~~~~~~~~~~~~~~~~~~~~~~~

A LockMode write (see `Registers`_) is refused with Busy when, in its first access cycle, the lock
is busy by the rule there, or it is a semaphore whose count differs from its initial count, or it
is the mutex of a condition variable that is busy by that rule (so the mutex's mode can't change
under a waiting thread). A condition variable is also busy while a move on it is in progress and
while a node moved from it is taken by S0 or is in S1, and its mutex is busy in those two cycles
as well.


Barriers
--------

Each barrier has an enable bit, a type (counting or timed), a participant count (1 to 128) and,
when timed, a release time R and a period P. All of these are registers. Its state is a sense bit
(zero after reset), an arrival count and one pending release for each sense value.

An ARRIVE carries the thread's sense. The barrier unit accepts it in a cycle whose ``timebase_i``
value we call a, and checks it there. When it is not rejected, the thread's status becomes
WAITING and the arrival count rises by one. Every ARRIVE that is not rejected returns WAITING,
the last one of an episode too.

The arrival that brings the count to the participant count closes the episode. The count returns
to zero, the sense flips, and a release of the closed episode's sense is pending for time X,
which is a + 3 for a counting barrier and max(R, a + 3) for a timed one. When a timed episode
closes, R advances by P (modulo 2^64) for the next episode, and register reads return the new R
from cycle a + 2 on.

Every thread of the episode wakes together in the cycle in which ``timebase_i`` equals X, with
status RELEASED and the barrier number. From that cycle on, that release is no longer pending.

BarrierState shows the effect of an ARRIVE accepted in cycle a (new count, flipped sense and
pending release) from cycle a + 1 on, and a rejected ARRIVE leaves it as it was. The pending
bit reads zero from cycle X of the last release that was pending. The comparison of R
with a + 3 is unsigned and not modular, so it relies on ``timebase_i`` never wrapping while
the unit is out of reset (see `Ports and reset`_).

Threads that arrive while a release is pending carry the new sense and count toward the next
episode, which can close while the previous release still waits. Each episode then keeps its own
release time and wakes only its own threads.

An ARRIVE is rejected with SyncErrBarrierDisabled when the barrier is disabled, and with
SyncErrBarrierSense when its sense differs from the barrier's sense or when a release of its sense
is still pending. The second case arises only when two episodes have closed and the older one's
release has not yet come. Threads keep their own sense and flip it after each episode,
starting from zero after reset.

The barrier unit holds an ARRIVE for one cycle when the lock engine accepted an ACQUIRE or
ACQUIRE_SHARED from the same thread in the cycle before, so that the acquire is in S1 while the
ARRIVE waits. The ARRIVE is accepted in the next cycle (S1 + 1). If the acquire queued, the
thread is waiting from that cycle on, so the ARRIVE is rejected with SyncErrThreadWaiting. This
keeps a thread from waiting on a lock and a barrier at once. The sync lane hands on nothing else
in the held cycle. In the same way, an ARRIVE is held while the lock engine accepted a WAIT from
the same thread in either of the two cycles before, and it is rejected with SyncErrThreadWaiting
when that WAIT was neither rejected nor refused. On a dual-die configuration an ARRIVE is also
held for one cycle when the lock engine accepted a bit-15 ACQUIRE, ACQUIRE_SHARED or WAIT from the
same thread in the cycle before, and it is rejected with SyncErrThreadWaiting when the thread is
peer-busy at its acceptance (see `One wait per thread across the package`_). A bit-15 WAIT has one
S1 cycle at the requester, so the two-cycle hold of a WAIT does not apply to it.

.. list-table:: Example, counting barrier of two
   :header-rows: 1
   :widths: 20 80

   * - timebase
     - Event
   * - 100
     - ARRIVE from thread 4 (sense 0) accepted. Count 1.
   * - 101
     - Done for thread 4.
   * - 102
     - Thread 4 reads WAITING, and its B can leave from this cycle on. ARRIVE from thread 9
       (sense 0) accepted. Count returns to 0, sense becomes 1, release pending for 105.
   * - 103
     - Done for thread 9.
   * - 104
     - Thread 9 reads WAITING.
   * - 105
     - ``wake_o`` bits 4 and 9 high, both read RELEASED, release no longer pending


Lock forwarding between dies
============================

On a dual-die package one instance sits beside each die's cluster, and a thread of either die can
use the locks of both. Each lock stays at the instance that owns it, its home, with its descriptor,
its queue and its mode register. A command for a lock of the other die is sent over the die-to-die
link to the home, which runs it in its own lock engine as it runs a local command. We call the
instance that sends it the requester. Every instance is requester and home at once, and both run the
same RTL. Barriers are not forwarded. Semaphores and condition variables are lock modes and are
forwarded like any lock, and a condition variable and its mutex are always locks of one home.

This section applies only when ``peer_threads`` is not zero. With ``peer_threads`` zero the link
outputs are held low, the link inputs are ignored, and the block is exactly the single-die block
that the rest of this document describes.

Dual-die configuration
----------------------

Both instances of a package run with ``BfaDualDieCfg``, which is ``BfaDefaultCfg`` with these two
fields changed:

.. list-table:: Link fields of ``bfa_cfg_t``
   :header-rows: 1
   :widths: 20 16 64

   * - Field
     - ``BfaDualDieCfg``
     - Use
   * - ``peer_threads``
     - 128
     - Threads of the peer die. Zero on a single die.
   * - ``fwd_depth``
     - 8
     - F, the forward-table entries of the requester and the answer-FIFO entries of the home.
       Zero on a single die.
   * - ``link_latency``
     - 16
     - The largest latency L in cycles that the package's adapter may have. It sets how long
       alive stays low after a reset (see `Link up and down`_). Zero on a single die.

The two instances must agree: the ``peer_threads`` of each equals the ``num_threads`` of the other,
both have the same F (1 to 16, because a tag has ``FwdTagWidth`` bits) and the same
``link_latency``, the adapter's L is at most ``link_latency``, and each of
``num_threads`` and ``peer_threads`` is at most 128, because a thread number has 7 bits. Both run
from one clock, and both see the same ``timebase_i`` value in each cycle. A deadline therefore
names the same cycle at both homes.

At the home, peer thread t owns node ``num_threads + t``. Every structure indexed by node grows to
both sets: waiter nodes, deadline comparators, reader sets, status words and wake vectors. At
``BfaDualDieCfg`` a home therefore has 256 nodes and 256 status words, and the rules of `Sync
commands`_ written for a thread hold for a peer node too. Lock mode writes and LockCount reads stay
at the home's APB port.

Link messages
-------------

Each instance has an outgoing and an incoming copy of each channel below (see the port table in
`Ports and reset`_).

.. list-table:: Link channels
   :header-rows: 1
   :widths: 16 14 70

   * - Channel
     - Flow
     - Carries
   * - fwd req
     - valid-ready
     - A forwarded command or status read, from requester to home (``bfa_fwd_req_t``)
   * - fwd rsp
     - valid-ready
     - The home's answer to one fwd req message (``bfa_fwd_rsp_t``)
   * - fwd wake
     - one bit per thread, no handshake
     - The wake pulses of the peer die's threads, from home to requester
   * - alive
     - level
     - The instance is out of reset
   * - ready
     - level
     - The instance is alive, sees the peer alive and has finished its clean-up

.. list-table:: Message fields
   :header-rows: 1
   :widths: 30 8 62

   * - Struct and field
     - Width
     - Meaning
   * - ``bfa_fwd_req_t.read``
     - 1
     - Status read. The other fields except ``thread`` and ``tag`` are then don't care.
   * - ``bfa_fwd_req_t.kind``
     - 3
     - ``bfa_sync_kind_e`` of the command, never ARRIVE
   * - ``bfa_fwd_req_t.index``
     - 8
     - Lock or condition-variable number at the home
   * - ``bfa_fwd_req_t.thread``
     - 7
     - Thread number at the requester (AWUSER or ARUSER)
   * - ``bfa_fwd_req_t.deadline``, ``level``
     - 64, 2
     - Deadline and priority, as in the command data
   * - ``bfa_fwd_req_t.tag``
     - 4
     - Forward-table entry of the requester
   * - ``bfa_fwd_rsp_t.tag``
     - 4
     - Tag of the message answered
   * - ``bfa_fwd_rsp_t.error``
     - 1
     - The home rejected the command. Always zero for a read.
   * - ``bfa_fwd_rsp_t.status``
     - 32
     - For a command, the status word that its S1 at the home wrote for the thread's node. For a
       read, the word read.

Every link output comes straight from a register, and every link input goes into a register through
a few gates only. The unit takes each message that the adapter offers. ``fwd_req_ready_o`` and
``fwd_rsp_ready_o`` are high in every cycle from the second after reset on, and messages that arrive
while the link is down are taken and dropped (see `Link up and down`_). ``fwd_req_valid_o`` and
``fwd_rsp_valid_o`` follow the handshake rule of `Ports and reset`_ with one exception. They are low
while the sender's link is down, and a message still offered when the link goes down is withdrawn
without a handshake.

The die-to-die adapter
----------------------

The adapter and its PHY are outside the block, and the testbench's link model stands for both. The
block relies on these properties:

- Every signal crosses with one fixed latency of L cycles, L at least 1. A message taken from a
  sender's output in cycle c is offered at the receiver's input in cycle c + L, and a value that a
  sender drives on fwd wake, alive or ready in cycle c appears at the receiver in cycle c + L.
- Each direction is in order, and messages and levels keep their relative order.
- fwd wake is never stalled, and each pulse is delivered once.
- Every message in flight in a cycle in which either side's ``link_alive_o`` is low is dropped,
  and so is a message that would reach an instance in reset. The block also drops on its own every
  message that arrives while its link is down, so an adapter that learns of a reset at the far end
  only L cycles late is also correct.
- The adapter's ready on fwd req and fwd rsp may be low for any number of cycles.

A message therefore spends exactly L cycles in the adapter after its handshake at the sender,
because the receiver always takes it. The testbench runs at least two values of L, with random
backpressure on both message channels and none on fwd wake.

Requester
---------

A command with offset bit 15 set (a bit-15 command) travels through its port and the sync lane like
any sync command, except that the lane takes it only when a forward-table entry is free (see below).
The local lock engine accepts it at S0. It is held there only by the second WAIT cycle of a WAIT
that runs at this instance, by a requeue taking S0 and by the acceptance of a revocation. It has
one S1 cycle, whatever its kind, and at S1 it runs only these checks, in this order:

.. list-table:: Checks of a bit-15 command at the requester
   :header-rows: 1
   :widths: 30 70

   * - Code
     - Rejected command
   * - SyncErrBadThread
     - Thread number at or above ``num_threads``. No status word is written.
   * - SyncErrThreadWaiting
     - The thread is waiting at this instance (on a lock, a condition variable or a barrier), or
       is peer-busy (see `One wait per thread across the package`_)
   * - SyncErrPeerDown
     - The link is not up in the S1 cycle (see `Link up and down`_)

A command rejected here is a rejected command of this instance. It gets SLVERR, its own status word
reads ERROR with the code and the lock number from S1 + 1, and it is captured in class SYNC with the
thread as source and the lock number as address. Otherwise S1 passes it to the link, which sends it
on fwd req with its forward-table entry as tag, and its done comes with its answer as given below.
Its lock number is a lock of the peer die, and a bit-15 command does not read or change a lock of
this instance. It writes no status word here unless it is rejected, starts no walk, and names no
lock of this instance for the busy rule or for the unlinker. Whether it is presented at S0 or in
S1, it causes no hold of `Holds before acceptance`_ for another command. It does not count for the
walker guarantee, the semaphore post, the moves or the second WAIT cycle, whatever its kind and
index. The one hold that it causes is that of an ARRIVE of its own thread (see `Barriers`_).

Forwarded commands leave on fwd req in the order of their S1 cycles. Forwarded status reads take any
place between them. The cycles from S1 to the handshake on fwd req are not specified.

The forward table has F entries, and each open message holds one. A bit-15 command takes an entry in
the cycle in which the sync lane takes it from its port, whether the link is up or not. A port
whose presented command is a bit-15 command is not a candidate of the lane in a cycle in which no
entry is free, and the lane takes the oldest command of the other sources instead. Commands behind
it at its own port wait with it. Nothing waits at S0 for an entry, so a stall of fwd rsp stops
only bit-15 commands and the commands behind them at their ports, and the home's intake always
drains.

A bit-15 status read of a thread below ``num_threads`` whose AR handshake is in cycle r wants an
entry from r + 1 while the link is up, and it waits for one until it takes one or returns zero.
Each port offers its waiting reads one at a time in the order of their AR handshakes, each from
the later of r + 1 and the cycle after the port's previous waiting read took an entry.
In each cycle the lane is served first, and then the offered reads in the order of their AR
handshakes, equal cycles in port order. A port's later reads therefore wait for its older ones,
even behind a younger read of another port, and a read takes the last free entry only in a cycle
in which the lane takes no bit-15 command.

An entry whose answer is taken on fwd rsp in cycle c is free again from c + 2. One whose command
S1 rejects in cycle s is free from s + 1, and one that the requester's clean-up answers is free
from f + 2. An entry taken in cycle c is in use from c + 1. Because each entry is also a credit
for the home's answer FIFO, the home never waits for room for an answer.

The answer taken on fwd rsp in cycle c is the command's done in cycle c + 1. B is OKAY when
``error`` is clear and SLVERR when it is set, and it leaves through the response slot that the
command took at its port, at the earliest in cycle c + 2. The requester writes no status word and
captures nothing for an answer. A command rejected at the home was captured there.

A status read with offset bit 15 set has the form of any status read, and it has one of three
outcomes:

- A read that takes an entry is forwarded, and unless the requester's clean-up answers it, its R
  beat carries the answer's status word in all four 32-bit lanes with RRESP OKAY. The word is one
  that the thread's status word at the home held in some cycle from the read's handshake on fwd req
  at the home to its answer's handshake on fwd rsp at the home.
- A read that finds the link down in r + 1, or that is still waiting for an entry when the link
  goes down, takes no entry and returns zero, which is the RESET word, with RRESP OKAY.
- A read whose entry the requester's clean-up answers returns RDATA zero with RRESP SLVERR.

The forward table takes no read in a cycle in which the link is down. In such a cycle, every bit-15
status read of a thread below ``num_threads`` whose AR handshake came before it, and that has
neither taken an entry nor returned zero, returns zero, whatever its place in its port's order. Its
outcome is fixed in that cycle, and its R beat then waits only for the response order of its own
port, never for a read of another port. For a read that finds the link down in r + 1 with nothing
else open at its port and RREADY high, the number of cycles from the AR handshake to the R handshake
is the same whatever the other ports do.

A read from a thread number at or above ``num_threads`` returns zero and is not forwarded, as a
local status read does.

Home
----

A forwarded command taken on fwd req in cycle h while the home's link is up enters the link's intake
queue in cycle h + 1 with stamp h + 1. The intake is a fifth source of the sync lane behind the four
ports. It presents its commands in order, one at a time. The command is presented from h + 1 when no
earlier forwarded command is still waiting and otherwise from the cycle after the earlier one has
left. Unlike a port's, it keeps its stamp while it waits. The lane picks among the five sources by
stamp, with the cap and tie order of `Sync lane`_. With no contention and no hold, the command is
accepted in cycle h + 2. Forwarded status reads do not enter the sync lane.

From acceptance on, a forwarded command is a command of node ``num_threads + t`` and is handled as a
local command: checks, holds, timing, status, hand-offs and wakes. At the home SyncErrBadThread
compares the node number with ``num_threads`` + ``peer_threads``, so a forwarded command never fails
it, because its requester has checked the thread against its own ``num_threads``. A command from a
port is still checked against ``num_threads``. The command is seen at the lock engine's observation
point with ``cmd_i.peer`` set. Commands from one requester therefore execute at the home in the
order of their S1 cycles at the requester.

At its done (S1, or the first S1 cycle of a WAIT) the home puts the answer into its answer FIFO. The
answer carries the command's tag, ``error`` set when S1 rejected it, and the status word that S1
wrote for the node, which the node's word shows from S1 + 1 unless a wake overwrites it in the same
cycle. A command rejected at the home is captured there in class SYNC with the node number as
source. A forwarded status read taken in cycle h puts its answer into the same FIFO, no earlier than
h + 1, with the word of node ``num_threads + t`` sampled in a cycle from h + 1 up to that push.

The answer FIFO has F entries and sends its answers in the order they entered, each on fwd rsp from
the cycle after it entered at the earliest. The requester has at most F messages open, which bounds
the FIFO however long the adapter stalls fwd rsp. It does not overflow, and the lock engine does not
wait for it. An assertion checks this.

Peer wakes
----------

The home's wake vector covers both node sets. Its local half drives ``wake_o`` as for a single die.
The peer half is registered onto ``fwd_wake_o``, bit t for node ``num_threads + t``, one cycle after
the cycle in which ``wake_o`` would pulse for a local thread. The requester registers ``fwd_wake_i``
once more into its ``wake_o``. A peer thread therefore wakes exactly L + 2 cycles after the cycle in
which a local thread woken by the same event would wake.

.. list-table:: Wake cycle of a thread of the other die
   :header-rows: 1
   :widths: 40 24 36

   * - Event at the home
     - Local waiter
     - Peer waiter (its ``wake_o``)
   * - Release or semaphore post accepted at t, k nodes visited before the granting visit
     - t + 4 + k
     - t + 4 + k + L + 2
   * - Timeout, deadline D
     - timebase D + 2
     - timebase D + 2 + L + 2
   * - SIGNAL accepted at t with a free mutex
     - t + 6 + k
     - t + 6 + k + L + 2
   * - Grant at a hand-off visit in cycle v, or at a requeue S1 in cycle q
     - v + 2, or q + 2
     - v + 2 + L + 2, or q + 2 + L + 2

The peer thread's status word at the home changes in the local wake cycle, and a bit-15 status read
can see GRANTED or TIMEOUT before the thread's wake. All 128 peer nodes can time out in one cycle,
and all 128 peer threads then wake in one cycle. The hand-off and timeout targets hold for peer
waiters in this form, under full traffic on both instances and with a busy link.

``wake_o`` of a thread is the OR of its local wake and its registered ``fwd_wake_i`` bit, and the
one-wait rule below keeps both from being due in one cycle. ``fwd_wake_i`` is ignored while the link
is down.

One wait per thread across the package
--------------------------------------

A thread waits on one thing at a time, on either die. The S1 checks of the home see only the home's
nodes, and the requester therefore keeps a peer-busy bit for each of its threads.

- A bit-15 ACQUIRE, ACQUIRE_SHARED or WAIT that its S1 in cycle s passes to the link sets the bit,
  which reads set from s + 1, and its forward-table entry records that it set it.
- From then on only the answer to that entry and the thread's ``fwd_wake_i`` pulses change the bit.
  The answers to the thread's other entries leave it as it is.
- When that answer is taken in cycle c with a status state other than WAITING, it clears the bit
  from c + 2.
- When it has state WAITING, the bit stays set, and the thread's ``fwd_wake_i`` pulse in a later
  cycle w clears it from w + 1, the cycle of the thread's ``wake_o`` pulse.
- A ``fwd_wake_i`` pulse in a cycle w while the bit is set and that answer has not yet been taken
  (its cycle c is w or later) is remembered. The answer then clears the bit from c + 2, whatever its
  state, and the pulse reaches ``wake_o`` in w + 1 as usual. A pulse in c + 1 after a WAITING answer
  in c clears the bit from c + 2 by the rule above.
- The requester's clean-up clears every bit (see `Requester clean-up`_).

Bit-15 RELEASE, SIGNAL and BROADCAST and bit-15 status reads never set the bit, and their answers
never clear it. While the bit is set, every ``fwd_wake_i`` pulse of the thread belongs to the
command that set it, because the home wakes a peer node only at the end of a wait and the thread
can't start a second one.

A thread is peer-busy in each cycle in which its bit reads set. A command of a peer-busy thread is
rejected with SyncErrThreadWaiting: a local lock command at S1, a bit-15 command at S1 at the
requester, and an ARRIVE at the barrier unit. A bit-15 command of a thread that is waiting locally
is rejected in the same way at S1. S1 handles one command per cycle, and these checks therefore
cover each command already accepted and not yet at S1. An ARRIVE right behind a bit-15 ACQUIRE,
ACQUIRE_SHARED or WAIT of its thread is held so that it sees the bit (see `Barriers`_).

The check at the home is unchanged. A peer node that is queued at the home is waiting there, and its
thread can't reach the home with another command while it is peer-busy. The wake-pending rule
applies to bit-15 commands as to local ones, and the status word that a bit-15 command leaves is the
one at the home, read through bit 15.

For example, with L = 10, thread 5 of die A sends a bit-15 ACQUIRE of lock 3, which S1 at A passes
to the link in cycle 100. Thread 5 is peer-busy from 101. The home B queues the node and its answer,
WAITING, reaches A in cycle 125. A release at B grants the node at a visit in cycle 140,
``fwd_wake_o`` bit 5 of B pulses in 143, ``fwd_wake_i`` bit 5 of A in 153, and ``wake_o`` bit 5 of A
in 154, from which the thread is no longer peer-busy. A local ACQUIRE of thread 5 at S1 in 153 is
rejected, and one at S1 in 154 runs. Had fwd rsp been stalled until cycle 160, the pulse in 153
would have been remembered and the answer would have cleared the bit from 162.

Link up and down
----------------

Each instance drives two levels and watches the peer's two.

- ``link_alive_o`` is low in reset and in the first W = 2 x ``link_latency`` + 2 cycles after
  it, and high from then on.
- ``link_ready_o`` is high in a cycle when, in the cycle before, ``link_alive_o`` and
  ``link_alive_i`` were high and the peer-down flag of `Home clean-up`_ was clear.

The link is up at an instance in cycle c when ``link_ready_o`` and ``link_ready_i`` were both high
in cycle c - 1 and ``link_ready_i`` has been low in at least one cycle since the instance's own
``link_alive_o`` rose. An instance forwards, takes forwarded commands and reads, answers, and honours
``fwd_wake_i`` only while its link is up. While it is down it takes each message offered on fwd req
and fwd rsp and drops it.

These rules settle the link in both directions. After its own reset an instance sees the peer's
ready fall, because the peer drops its ready while it sees this instance's alive low, and the link
comes up only after the peer has cleaned up after the reset. Alive stays low for W cycles so that
a low ready seen after alive rises always belongs to the peer's clean-up of this reset. With a
shorter hold, two short resets of one instance within 2L cycles let its third life take the
ready dip that answered the first reset for the end of the peer's clean-up of the second, and a
stale bit-15 command from the peer would then run at it. Every message sent by either side
before it learned of the other's reset arrives while the receiver's link is down and is dropped, and
a reset shorter than L makes no difference. Because ready follows alive, a fall of alive also makes
the link go down in the cycle after it is seen.

The peer's alive falls in cycle f when ``link_alive_i`` is low in f and was high in f - 1 while the
instance was out of reset. An instance that sees it runs both clean-ups below. A second fall before
the home clean-up has ended joins the one in progress.

Requester clean-up
~~~~~~~~~~~~~~~~~~

In cycle f + 1 the requester answers at once every forward-table entry whose answer was not taken
by f and that belongs to a bit-15 command whose S1 was in f or earlier or to a status read. The
command gets B SLVERR, and the read gets RDATA zero with RRESP SLVERR. No status word changes, and
these answers are counted in the PEER capture of `Home clean-up`_ rather than captured one by one.
The entries answered are free from f + 2. A bit-15 command whose S1 is in f + 1 or later sees the
link down and is rejected with SyncErrPeerDown, and its entry is free from the cycle after that S1.

Every thread whose peer-busy bit would still be set in f + 2 without the clean-up gets one
``wake_o`` pulse in f + 2, unless a ``fwd_wake_i`` pulse of the thread has been remembered, because
that wake has already reached ``wake_o``. All peer-busy bits are clear from f + 2. A thread whose
bit an answer taken in f clears therefore gets no pulse, and a thread whose forwarded ACQUIRE,
ACQUIRE_SHARED or WAIT had no answer gets the SLVERR and, unless its wake had come, the pulse.

Home clean-up
~~~~~~~~~~~~~

The home sets its peer-down flag in cycle f + 1, and the flag stays set until the clean-up ends,
whatever ``link_alive_i`` does meanwhile. While the flag is set:

- S0 accepts no forwarded command. Those accepted in f or earlier go on, and the rest are dropped.
  The intake presents nothing from f + 1. A forwarded command that the lane presents at S0 in f + 1
  is removed there without acceptance, and the lane takes its next command in that cycle as it would
  after an acceptance, so a local command behind it can be accepted in f + 2.
- Forwarded reads not yet answered are dropped. The answer FIFO is emptied in f + 1, and the answers
  of commands whose S1 is in f + 1 or later are dropped. ``fwd_rsp_valid_o`` is low from f + 1.
- ``fwd_wake_o`` is low from f + 1.
- Every peer node counts as expired, whatever its deadline. No visit and no requeue grants it, a
  moved peer node is queued on the mutex already expired, it makes no TIMEOUT wake, and the unlinker
  removes it as it removes any expired node.
- The unlinker takes the lowest-numbered peer candidate ahead of every local candidate, the one of
  the own-node rule included. It therefore removes a peer node in every cycle in which one is a
  candidate and the walker count allows a removal, and local expired nodes can't delay the
  clean-up.

The clean-up starts in cycle g, the first cycle after f in which S1 holds no forwarded command (in
neither S1 cycle of a WAIT), so g is f + 1, f + 2 or f + 3. A forwarded command accepted in f can
still be granted at once at S1 in f + 1, or queue a node, which is then expired at once.

From f + 1 no wake, timeout, requeue or revocation writes a peer status word, and only the S1 of a
forwarded command accepted in f or earlier still writes one. In cycle g all peer status words are
set to RESET, read from g + 1, and each keeps that value until the S1 of the next forwarded command
of that thread.

From g on, the home revokes the holds of peer nodes: each lock whose holder or writer is a peer
node, and each peer node in the reader set of a lock. A revocation acts as a RELEASE of that lock by
that node without the checks. It starts a hand-off exactly when such a RELEASE would, and its wakes
follow t + 4 + k from the cycle t in which S0 accepts it. It sends no done and no answer, writes no
status word and is not captured, and it names its lock for the busy rule while it waits in the slot
and in S1. Semaphore units taken by peer threads are not returned, because a semaphore has no owner,
and a condition variable holds nothing.

The revocations are made in increasing lock order, and the readers of one lock in increasing node
order, one at a time through the revoke slot. The slot feeds S0 below the requeue slot and ahead of
the sync lane. A revocation obeys every S0 hold that a RELEASE obeys: the walker guarantee (a
revocation in S1 counts as a RELEASE there), the cycle after a WAIT's acceptance, and a requeue
taking S0. The slot offers a revocation to S0 only in a cycle in which none of these holds applies,
and S0 accepts it in that cycle. The sync lane hands on no command in exactly those cycles, and a
lane command is never held because a revocation waits. The slot has each revocation ready within
``num_locks`` cycles of the previous one's acceptance, or of g for the first, and offers it in the
first cycle from then on in which no hold applies. Because the ready cycle is not predicted, the
testbench takes each acceptance from the observation point in `Performance targets`_, checks the
order and that no hold applied in that cycle, and predicts every other acceptance from them.

The clean-up ends in the first cycle e at or after g in which no peer node is linked, in the requeue
slot or in a requeue S1, no lock has a peer holder, writer or reader, and no revocation is waiting
or in S1. The flag is clear from e + 1, and ``link_ready_o`` rises in e + 2 when ``link_alive_i``
was high in e + 1. A fall of the peer's alive in e itself sets the flag again in e + 1 and starts a
new clean-up.

Local commands can still delay the end. A lock that S1 works on, or that has a hand-off or move in
progress, offers no unlinker candidate, and a revocation waits while the walker guarantee holds it.
No bound on the clean-up's length is therefore given under local sync traffic.

The home captures one error in class PEER each time its flag is set (see `Error capture`_).

For example, die A is reset in cycles 1000 to 1004, with ``link_latency`` and the adapter's L both
8, so its alive is low in 1000 to 1022 and B sees it low in 1008 to 1030. At B, node 130 (thread 2
of A) holds lock 7, an exclusive FIFO lock, and nodes 132 (thread 4 of A) and 9 are queued on it
in that order. There is no other sync traffic, and the revoke slot happens to have its revocation
ready in 1012.

.. list-table:: Example of a home clean-up at B
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Event
   * - 1008
     - f. S0 accepts a forwarded ACQUIRE of lock 7 by node 134 (thread 6 of A).
   * - 1009
     - Peer-down flag set, link down at B, answer FIFO emptied, ``link_ready_o`` low. S1 queues
       node 134 behind node 9, already expired, and its answer is dropped. The requester
       clean-up at B answers its open entries with SLVERR. Node 132 is expired but not an
       unlinker candidate, because S1 works on lock 7.
   * - 1010
     - g. The peer status words are set to RESET, read from 1011. The unlinker removes node 132.
       B's peer-busy threads whose wake has not come get their ``wake_o`` pulse.
   * - 1011
     - The unlinker removes node 134.
   * - 1012
     - S0 accepts the revocation of lock 7 by node 130 (t).
   * - 1013
     - Its S1 frees lock 7 and starts a hand-off.
   * - 1014
     - The first visit grants node 9. e, because no peer node is linked and no lock has a peer
       holder.
   * - 1015
     - Flag clear.
   * - 1016
     - ``wake_o`` bit 9 of B and status GRANTED (t + 4).
   * - 1032
     - ``link_ready_o`` of B high, because B has seen A's alive high since 1031.
   * - 1033
     - The link is up at B, which has seen A's ready high since 1032.
   * - 1041
     - The link is up at A, which has seen B's ready low in 1017 to 1039 and high in 1040.

Reset of one die alone
~~~~~~~~~~~~~~~~~~~~~~

Each instance has its own ``rst_ni``. A reset of one instance does to that instance what `Reset`_
says. Its locks and queues are lost, its peer nodes included, and all its status words read RESET
when it is up. Its forward table, peer-busy bits and intake are lost, and no B is sent for a bit-15
command accepted before the reset.

The other instance sees the alive fall L cycles after the reset began. As requester it answers its
open entries with SLVERR and wakes each peer-busy thread whose wake has not come. A thread that
slept on a lock of the reset die therefore wakes, and a bit-15 status read returns RESET until the
link is up again. As home it drops the reset die's nodes and revokes their holds, and its waiters
of its own die are granted by the hand-offs that the revocations start.

The link is up again once both instances have cleaned up and each has seen the other's ready rise. A
thread whose bit-15 command got SLVERR, or whose peer wait ended with a wake and a RESET status
word, knows that the command may or may not have run and that whatever it had at the peer has been
released.

Commands that meet across the dies
----------------------------------

- Local and forwarded commands on one lock execute in the home's acceptance order, which the sync
  lane fixes from the home's own port handshakes and the fwd req handshake. The adapter's
  backpressure decides when a forwarded command arrives, and the testbench therefore takes that
  handshake from the home's port and predicts everything after it. Seen from the requester's ports,
  the order of a forwarded command and the home's local commands is free.
- Bit-15 commands and local commands of one thread are ordered by the requester's S1, and the
  one-wait rule is decided there. Each rejection can therefore be predicted from the requester's
  acceptance cycles, the answer handshakes on fwd rsp and the ``fwd_wake_i`` pulses.
- Bit-15 commands of one thread on different AXI IDs run at the home in their S1 order at the
  requester.
- A peer waiter and a local waiter on one lock are granted by the same hand-off rules. Each wakes on
  its own die's ``wake_o`` at the cycle of `Peer wakes`_.
- A bit-15 command meeting a reset of its home: a command whose S1 at the requester is in f or
  earlier gets SLVERR in f + 1 unless its answer was taken by f, and one whose S1 is in f + 1 or
  later gets SyncErrPeerDown. Whatever it did at the home was lost in the home's reset.
- A forwarded command meeting a reset of its requester: the home runs it when its S0 accepted it in
  the home's f or earlier, and drops it otherwise. What it left (a hold, a queued node) is then
  removed by the node drop and the revocations.
- A bit-15 WAIT is checked at the home, which holds both the condition variable and its mutex, and
  the thread must hold the mutex there. A condition variable's waiters from both dies are moved in
  queue order.

Memory pipeline
===============

Memory operations run down one in-order pipeline from the dispatcher to the line store. This
section fixes its stages, stalls and bypasses, because the ordering rules, the throughput targets
and the pipeline model depend on them. The testbench sees only the two observation points of
`Performance targets`_ (acceptance at D and execution at W). Every other stage is internal, and
its timing may change only within the rules of this section.

Stages
------

.. list-table:: Stages of the memory pipeline
   :header-rows: 1
   :widths: 8 50 42

   * - Stage
     - Work
     - Registers at its end
   * - D
     - Accept the oldest port head (equal stamps in port order) while the D queue has room
     - D queue, two entries
   * - T
     - Compare the line of the D queue's head (or of a snoop, which goes first within the
       limit of `Lookup and classification`_) with the 32 tracker entries and the 64 slot tags
     - K operation or K snoop with its tracker and slot matches
   * - K
     - Join, hit, primary miss or stall, decided from the registered matches; link into the op
       table; snoop park, mark or answer
     - op table, tracker entry and slot state for joins and misses
   * - I
     - Pick one item: snoop read, victim read, fill, replay or the hit waiting in K
     - R item (slot, line, word, entry, credits taken)
   * - R
     - Address the line RAM and the operand RAM, read the control fields of a queued operation,
       decide the forwards for A from registered state
     - A item, RAM bypass word, forward selects
   * - A
     - RAM data arrives. Select the word, merge the bypass, the fill data and the forwarded
       results, gather the memory and operand values by size, offset and byte order, decode
       the operation. Victim reads push their ACQUIRE_UNIQUE and snoop reads their answer.
     - old word, 64-bit memory and operand values, decoded operation
   * - X1
     - Low 32-bit add and low-half compare, behind one two-way select of the memory value; byte
       compare of AtomicCompare, bitwise lanes
     - low sum and carry, low compare, lanes done in place, write mask
   * - X2
     - High 32-bit add and compare, result select, lane placement
     - new word, write mask, old word for the response
   * - W
     - Line-store write with byte mask, response, WRITE_CLEAN capture, dirty bit, COMP_ACK
     -

An operation that flows without a stall is accepted in cycle t, sits in T in t + 1 and in K in
t + 2, and a hit issues from K in that same cycle (K and I coincide for a hit). It reaches W in
t + 7, when ``resp_valid_o`` is asserted. A replayed or filled operation reaches W five cycles after it issues. The stage count
between I and W does not change a tracker entry's lifetime, which runs from K to the issue of its
fill. Victim reads push their ACQUIRE_UNIQUE in A, two cycles after they issue.

Dispatcher and D queue
----------------------

``req_ready_o[p]`` is asserted for exactly the port that the pick chooses, and only while the D
queue holds fewer than two operations at the start of the cycle. It depends on the port heads
and on that registered count and on nothing behind them, so a stall at K or I never reaches the
ports in the same cycle. T takes the head of the D queue when no snoop holds T and K is empty or
finishes in the same cycle. How often a snoop may hold T is given in `Lookup and
classification`_. An operation that is accepted while T is stalled waits in the second
entry, and the ports see ``req_ready_o`` low from the next cycle until T takes an operation again.
The D queue keeps acceptance order, so the acceptance observation point keeps its meaning.

Lookup and classification
-------------------------

T registers which tracker entries and which slot tags match the line, and K decides from those
registered matches together with the live state of the matched slot and entry. The cases in
which the tables change between T and K are settled as follows.

- When K allocates an entry for line L, an operation to L then in T joins that entry in the next
  cycle. T compares its line with the operation in K, and K adds the entry it allocated in the
  previous cycle to a registered same-line match. Two beats of one burst to a missing line
  therefore make one primary miss and one join.
- K reads the matched slot's valid, unique, snoop-pending and evicting bits in its own cycle. A
  hit in T to a slot that K picks as victim, or that a snoop marks, in the same cycle is
  therefore a miss in K. When the victim was unique, that miss waits until the eviction has
  left on req.
- A tracker entry is not released while T or K holds an operation or snoop whose registered
  match names it. An operation in T that matches the entry whose last queued operation issues
  in that cycle keeps the entry, joins it in K and is replayed.
- A primary miss to a line that still has a valid slot (shared, or unique with a snoop pending)
  takes that slot and no victim, so a line never has two valid slots. Its ACQUIRE_UNIQUE waits
  until the slot's snoop has been answered, because a snoop-pending slot holds its entry's
  victim read at I.
- A victim is never a slot with an item from R to W, a tracker entry, a pending snoop or an
  eviction under way. A victim read therefore never waits for the execute stages.

A snoop never waits in T. K keeps a snoop and an operation side by side, and a snoop is decided
in K in the cycle after T, whatever the operation in K does. A snoop taken at the pipeline's
snoop input (``u_mem_pipe.snoop_valid_i && u_mem_pipe.snoop_ready_o``) in cycle c therefore
holds T in c + 1 alone and is in K in c + 2.

Snoops take T ahead of operations, with one limit. The snoop input takes no snoop in a cycle
that starts with a snoop in T and an operation in the D queue. A snoop that holds T while the
D queue holds an operation is therefore followed by a cycle with no snoop in T, and the head of
the D queue is passed over by at most one snoop in a row. Of any two consecutive cycles in which
K is empty or finishes, the head of the D queue takes T in at least one, however often snoops
arrive. The limit holds a snoop back at the input for at most one cycle.

The ports show the limit in part. In a cycle in which some ``req_valid_i[p]`` is high and every
``req_ready_o[p]`` is low, the D queue held two operations at the start of the cycle (see
`Dispatcher and D queue`_). A snoop taken at the input in cycle c is then never followed by
another in c + 1 when c + 1 is such a cycle. The rest of the limit, and the D queue's contents
in other cycles, are internal and are checked by the dispatcher's assertions and the formal
proofs.

Answers without data (RSP_I, RSP_S) are made in K and wait in an answer queue of four entries
at A. It sends one answer per cycle to the coherence agent, except in a cycle in which the data
answer of a snoop read leaves A, which goes first. The snoop input refuses a snoop while that
queue has no room for it and for every snoop already in T and K. Snoop reads between I and A
make data answers, which do not use the queue. The coherence agent passes a snoop to the
pipeline only when an ack entry is reserved for its answer, so an answer made in K or A always
has a place (see `Coherence`_).

Issue stage
-----------

The candidates and their order are those of the coherence section: a snoop read, a victim read,
a fill, a replay of an owned entry, then the hit in K, except that a replay can take the turn
(see below). Fills and replays are picked a cycle ahead
from registered tracker state, in two separate picks: the fill pick among the entries whose
DATA_UNIQUE has arrived and whose fill has not issued, and the replay pick among the entries that
own their line, have operations queued and have no snoop parked. The pick for the next cycle is
made at the end of each cycle from the state at its start. When the picked entry issued in that
cycle, the pick goes round robin, starting after it. Otherwise it names the same entry again if
that entry is still a candidate, so an entry that waits for a credit or for a place at I is never
passed over by others of its kind. After a fill the entry is no longer a fill candidate, so a
fill pick that names it again in the next cycle does not issue. At I the picked entry is checked again against
the state of that cycle, and a snoop that parks in K in the same cycle does not stop it. A fill or replay whose
entry is no longer a candidate of its kind, or that meets a stall, does not issue, and the next
candidate in the order (the replay, then the hit in K) can issue in its place. The operation issued
is always the entry's current head, read at I. An issue updates its entry's head and list at the
end of its own cycle, so when the pick made a cycle ahead names the entry that is issuing, the
next issue of that entry takes the following operation, or none if the list is empty. The page attribute
that I reads is a registered copy, so a page attribute write takes effect at I one cycle after
it takes effect in the register block. A join in K links behind the entry's tail whenever the
entry's list was not empty at the start of the cycle, even if I pops that tail in the same cycle.
The popped entry is free by then, and its link field is never read again. When that pop empties
the list, the joining operation becomes its head.

A victim read is the item that sends an entry's ACQUIRE_UNIQUE, and the re-acquire after a
snoop is one too, with no eviction. For the order of the candidates, the turn below and stall 9,
a re-acquire is a victim read.

A replay is ready when the replay pick names an entry that is still a replay candidate and
stall 4 does not hold its head, whether or not it still needs a write-clean credit (stall 7). A
ready replay takes the turn in a cycle in which a victim read or a fill issues. In the cycles in
which it holds the turn, no victim read or fill issues, so the replay issues as soon as it has
its credit, unless a snoop read goes first. It goes ahead of the hit in K, so the next credit
that returns is its own. The turn ends in the cycle in which the replay issues or is no longer
ready. A ready replay is therefore passed over by at most one victim read or fill in a row.
Without the turn, a stream of misses, or of re-acquires after snoops, could keep I busy with
victim reads and fills, and take every write-clean credit that returns, for as long as the ports
and the home sustain it.

The updates that an issue makes to the op table's free list and to the victim choice land one
cycle late, because they would otherwise wait for the final select. A popped op-table entry can
be allocated again in the next cycle only as the dispatcher's offered entry, and the slot of a
released tracker entry becomes a victim candidate one cycle after the release. Each issue event
(victim read, fill, replay, snoop read and re-acquire) names its own tracker entry and slot.

Execute and forwarding
----------------------

The line RAM is read once per item, with the address registered at the end of I, and returns
the line written by any W that ended before the read. Results of older operations that have not
reached the RAM are forwarded, and where they come from depends on the distance d, the number
of cycles by which the older operation issued first.

.. list-table:: Forwarding into an operation on the same slot
   :header-rows: 1
   :widths: 8 30 62

   * - d
     - Older operation when the younger is in R
     - How the younger sees its result
   * - 1
     - in A
     - Never on the same word, and never after a fill (I waits). Other words need no forward.
   * - 2
     - in X1
     - In A: the fill line if the older one is a fill, and the lanes it wrote in place (plain
       write, AtomicSwap, AtomicCompare, CLR, EOR, SET) from its X2 registers. In X1: every lane
       it wrote, merged from W into the old word, and, when the older one is an arithmetic
       atomic (ADD, SMAX, SMIN, UMAX, UMIN), the younger one's whole 64-bit memory value, which
       the older one gathered again in X2 with its own result in the bytes it wrote.
   * - 3
     - in X2
     - In A, from its W registers (fill line and new word)
   * - 4
     - in W
     - The RAM returns old data for a read and a write of one slot in the same cycle. R keeps the
       written word and mask, and A merges them (a fill's whole line).

The X1 adder and compare take their memory value from a register or from the value gathered
in the older operation's X2, so X1 holds one 32-bit carry chain behind a two-way select. In X2
the gather for the operation behind runs beside the lane placement, because its selects depend
only on the two operations' sizes, offsets and byte orders.

Stalls
------

This list is complete.

1. D stops accepting while the D queue holds two operations.
2. T waits while a snoop holds T, or while K holds an operation that does not finish. When a
   snoop holds T in a cycle that starts with an operation in the D queue, no snoop holds T in the
   next cycle.
3. K stalls a primary miss without a free tracker entry, a free op-table entry or a victim, and
   a join without a free op-table entry. A hit waits in K until I takes it.
4. At I, an operation waits one cycle when the operation in R is on its slot and word, or is a
   fill of its slot.
5. A snoop read or victim read issues only when no item from R to W is on its slot. A hit
   in K is never on that slot, because the slot is snoop-pending, evicting or owned by a
   tracker entry, and an operation on such a slot joins the entry or misses. A victim read
   also issues only while fewer than two ACQUIRE_UNIQUE messages are on their way from R to
   the coherence agent. The agent takes them while fewer than two wait in its req queue, and
   a place there frees as one leaves on req.
6. A fill issues only after its entry's victim has been read, and only with an ack credit.
   A snoop takes the last free ack entry only after it was refused one (see `Coherence`_).
7. A write to a write-through page issues only with a write-clean credit.
8. The snoop input refuses a snoop in a cycle that starts with a snoop in T and an operation in
   the D queue, and while the answer queue lacks room (see `Lookup and classification`_).
9. A victim read or a fill waits in a cycle in which a replay holds the turn (see `Issue
   stage`_). A re-acquire counts as a victim read.

Two operations on one word therefore run one every two cycles, whatever their kinds, sizes and
offsets, and operations on different words of owned lines run one per cycle.

Worked cases
------------

.. list-table:: Four same-word cases, cycles counted from the older operation's issue
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Two 8-byte ADDs to one word, both hits
     - The younger issues at 2 (stall 4 at 1). In X1 at 5 it adds to the older's sum, taken
       from W by the two-way select. Both results are exact.
   * - 8-byte ADD at offset 0, then 4-byte UMAX at offset 4, both hits
     - The younger issues at 2. In X2 at 4 the older places its sum's bytes 4 to 7 as the
       younger's memory value, and the younger compares against them in X1 at 5.
   * - 8-byte ADD, then a 16-byte plain write to the same word
     - The write issues at 2. In X1 it merges the sum from W into its old word, which is the
       value its response returns. Its own lanes then replace every byte.
   * - Fill with a 4-byte SET on word 1, then a replay of a 4-byte ADD on word 3
     - The replay waits one cycle for the fill (stall 4) and issues at 2. In A it takes word 3
       from the fill line in the fill's X2 registers, because its RAM read at 3 came before the
       fill's write at 5.


Coherence
=========

The unit holds up to 64 lines of 64 bytes, each invalid, shared clean, unique clean or unique
dirty. It fetches every line it needs with ACQUIRE_UNIQUE, for reads and writes alike, and holds a
line shared only after a SNP_SHARED has taken its unique copy.

Misses are kept in two structures, as in MSHR in Non-Blocking Cache, sections 3.1 and 3.2. A
primary miss takes one of 32 tracker entries (line address, valid, issued, ownership state), and
every operation behind a miss takes one of 128 operation-table entries, linked to its tracker in
acceptance order. Tracker state lives in its own flops and not in the line store, so we do not
use the in-cache variant of section 4 of that document.

Messages
--------

A line address is byte address bits [43:6]. In every 512-bit data field, byte i of the line is
``data[8i+7:8i]``, and bit i of a 64-bit mask stands for byte i. Fields that a message does not
use are don't care.

.. list-table:: Coherence messages
   :header-rows: 1
   :widths: 10 20 12 58

   * - Channel
     - Message
     - kind
     - Fields used
   * - req
     - ACQUIRE_UNIQUE
     - ``CohAcquireUnique`` (0)
     - ``line``, ``tracker`` and ``evict_valid``, with ``evict_line`` and ``evict_dirty`` when
       ``evict_valid`` is set, and the victim's whole line in ``data`` when it is also dirty.
   * - req
     - WRITE_CLEAN
     - ``CohWriteClean`` (1)
     - ``line``, ``mask`` (the bytes written) and ``data`` (their values at their positions)
   * - rsp
     - DATA_UNIQUE
     -
     - ``tracker``, ``data`` (the whole line)
   * - snp
     - SNP_INVALIDATE, SNP_SHARED
     - ``SnpInvalidate`` (0), ``SnpShared`` (1)
     - ``snoop`` (a number chosen by the home), ``line``
   * - ack
     - COMP_ACK
     - ``AckCompAck`` (0)
     - ``tracker``, ``line``
   * - ack
     - RSP_I, RSP_S
     - ``AckRspI`` (1), ``AckRspS`` (3)
     - ``snoop``
   * - ack
     - RSP_I_DATA, RSP_S_DATA
     - ``AckRspIData`` (2), ``AckRspSData`` (4)
     - ``snoop``, ``data`` (the whole current line)

.. list-table:: Message fields
   :header-rows: 1
   :widths: 28 10 62

   * - Struct and field
     - Width
     - Meaning
   * - ``bfa_coh_req_t.kind``
     - 1
     - ``bfa_coh_req_e``
   * - ``bfa_coh_req_t.line``
     - 38
     - Line acquired or written
   * - ``bfa_coh_req_t.tracker``
     - 5
     - Tracker entry of the acquire, echoed in DATA_UNIQUE
   * - ``bfa_coh_req_t.evict_valid``, ``evict_line``, ``evict_dirty``
     - 1, 38, 1
     - Eviction of a unique victim carried by the acquire
   * - ``bfa_coh_req_t.data``, ``mask``
     - 512, 64
     - Eviction data, or WRITE_CLEAN data and byte mask
   * - ``bfa_coh_rsp_t.tracker``, ``data``
     - 5, 512
     - Tracker entry of the acquire, and the line
   * - ``bfa_coh_snp_t.kind``, ``snoop``, ``line``
     - 1, 8, 38
     - ``bfa_snp_e``, snoop number, line
   * - ``bfa_coh_ack_t.kind``
     - 3
     - ``bfa_ack_e``
   * - ``bfa_coh_ack_t.tracker``, ``line``
     - 5, 38
     - COMP_ACK only
   * - ``bfa_coh_ack_t.snoop``, ``data``
     - 8, 512
     - Snoop responses only, data for the two data responses

Every VALID, READY and message output of the coherence port comes straight from a register, and
``coh_rsp_ready_o`` is high in every cycle from the second after reset on. The inputs of the port
go into registers through a few gates only.

A snoop reaches the memory pipeline only after it has reserved an entry of the unit's ack queue
for its answer, and a COMP_ACK reserves its entry when its fill issues, so an answer never waits
for room. The queue has ``ack_queue_depth`` entries (N below, 8 by default), counted together
for COMP_ACKs and snoop answers, and the last free entry alternates between the two kinds:

- A snoop at the head of the port's buffer reserves an entry in a cycle that starts with at
  least two entries free. A fill's credit for its COMP_ACK is given for a cycle that starts with
  at least one free. When a snoop and a fill take an entry in the same cycle, both fit.
- When only one entry is free, it goes to the fill, unless the snoop at the head was refused an
  entry in the cycle before. That snoop holds the turn and takes the next entry that frees, and
  fills get no credit for the last entry while it waits.

A snoop refused an entry therefore takes the first entry that frees after its refusal, and a
fill refused its credit gets it by the cycle after the second handshake on ack after its
refusal. While snoops or fills hold every entry, for example because the home holds
``coh_ack_ready_i`` low, snoops wait in a two-entry buffer at the port, and
``coh_snp_ready_o`` is low while that buffer is full. At most N + 2 snoops (10 by default) are
therefore open at the unit at once, N with a reserved entry and 2 in the buffer.

Obligations of the unit
-----------------------

1. The unit sends ACQUIRE_UNIQUE only for a line it does not hold unique, and has at most one
   open per line. An acquire is open from when it is sent until its COMP_ACK.
2. Every eviction of a unique line is announced in the ACQUIRE_UNIQUE of the miss that chose it as
   victim, with the whole line when it is dirty. Shared lines are dropped without a message.
3. ACQUIRE_UNIQUE and WRITE_CLEAN share one in-order queue and leave on req in the order they were
   created. A line's pending WRITE_CLEAN therefore leaves before any later ACQUIRE_UNIQUE that
   evicts or re-acquires that line.
4. The unit sends COMP_ACK, with the tracker and the line, after the fill and the first operation
   that executes on it have been written, and answers no snoop for that line before then.
5. A snoop to a unique line is answered with the whole current line, by RSP_I_DATA to
   SNP_INVALIDATE (the line becomes invalid) and by RSP_S_DATA to SNP_SHARED (it becomes shared
   clean). A shared line answers RSP_S to SNP_SHARED and stays, and answers RSP_I to
   SNP_INVALIDATE and is dropped. A line not held, which includes a line chosen as victim and a
   line whose acquire is outstanding, answers RSP_I.
6. Every ownership executes at least one queued operation before a snoop of that line is
   answered, so neither side livelocks.
7. The unit takes rsp and snp without waiting for req.
8. On a write-through page, every operation that writes sends one WRITE_CLEAN (see
   `Write-back and write-through pages`_). The unit sends no other req messages.

Obligations of the home
-----------------------

The home node is a testbench model, and it must keep these rules.

1. It runs one transaction per line at a time. An ACQUIRE_UNIQUE is open from when the home takes
   it until its COMP_ACK. A snoop is open until its response, or, after RSP_I from a unit that the
   home records as owner, until the eviction of that line arrives. The home sends no snoop to a
   line with an open transaction, and holds an acquire of a line until the line's open
   transaction closes, which can be the line's previous ACQUIRE_UNIQUE still waiting for its
   COMP_ACK.
2. It handles req messages in the order it takes them, and applies the eviction carried by an
   ACQUIRE_UNIQUE before the acquire itself.
3. After RSP_I from a unit it records as owner, it waits for that line's eviction, which is already
   on its way in an ACQUIRE_UNIQUE. The eviction then closes the snoop.
4. It applies eviction data and WRITE_CLEAN data only while it records the unit as owner of the
   line, and drops them otherwise.
5. It takes req and ack without waiting for any message to the unit.
6. It answers every ACQUIRE_UNIQUE with exactly one DATA_UNIQUE carrying the acquire's tracker
   number, records the unit as owner, and sends no other DATA_UNIQUE.
7. It matches COMP_ACK on the line. The unit frees a tracker entry when the entry's last operation
   issues, so a tracker number can appear in a new ACQUIRE_UNIQUE before the COMP_ACK of its
   previous use has been sent.
8. It resets its record of the unit with the unit (see `Reset`_).
9. It does not reuse a snoop number until the answer to that snoop has been taken on ack. A snoop
   that the unit dropped as a second snoop, or that a reset ended, leaves its number free.

Within these rules the home may snoop any line at any time, lines the unit does not hold
included, to stand for other agents. It may change a line's memory while it records the unit as
neither owner nor sharer.

Races
-----

.. list-table:: Races and their outcomes
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Snoop to a line chosen as victim, before or after its ACQUIRE_UNIQUE has left
     - RSP_I. The home still records the unit as owner, waits for the eviction and closes the
       snoop with its data (or its own memory when the eviction is clean).
   * - Snoop to a line whose WRITE_CLEAN still waits in req
     - The snoop is answered with the current line, which holds the write. When the home takes
       the WRITE_CLEAN first it applies it, and the data response then writes the whole line.
       When it takes the response first, the WRITE_CLEAN finds no owner and is dropped. Memory is
       current in both orders.
   * - Snoop to a line whose acquire is outstanding (queued in req or open at the home, no
       DATA_UNIQUE taken)
     - RSP_I at once. SNP_INVALIDATE also drops a shared copy of the line. The acquire goes on
       and its operations execute on the DATA_UNIQUE that answers it.
   * - Snoop to a line whose tracker entry owns it and is still replaying queued operations
     - The snoop is parked. Replays stop, the operations already issued finish, and the snoop is
       answered with the current line. The entry then sends a new ACQUIRE_UNIQUE (same tracker,
       same line, no eviction), and the remaining operations execute on its DATA_UNIQUE. An
       operation that issues in the cycle in which the snoop parks executes before the answer.
       When none remain, because the last one issued in that cycle, and no operation in T or K
       names the entry, it is released and sends no ACQUIRE_UNIQUE. The snoop then waits at the
       line's slot as snoop-pending, and the slot is not a victim candidate until the snoop is
       answered. An operation that T takes in the park cycle keeps the entry, joins it and
       executes on the new DATA_UNIQUE.
   * - Snoop to a unique line without a tracker entry while hits are in flight
     - The line is marked snoop-pending and answered with data once those hits have finished.
       Later operations to the line miss and queue behind the snoop in a new tracker entry, whose
       ACQUIRE_UNIQUE leaves only after the answer.
   * - DATA_UNIQUE for a tracker that is not acquiring
     - Taken, dropped and captured as a PROTOCOL error (code DataNotAcquiring, or DataDuplicate
       when the tracker's fill data is already waiting). The home must not send it.
   * - Second snoop to a line while one is open there
     - Taken, dropped without a response and captured as a PROTOCOL error (code SecondSnoop).
       The home must not send it. A snoop is open at the unit from the cycle of its handshake on
       snp up to the cycle before its answer's handshake on ack, and a dropped snoop is never
       open.

When the home changes a line while the unit does not hold it, the change falls between the
operations whose effects reached the home (through the snoop response or eviction that took the
line) and the operations that execute on the next DATA_UNIQUE. The data in that response shows
which prefix of the line's operations it holds, and the scoreboard places the change there. A
read, or a write that leaves the line as it was, leaves no sign in that data, so it may fall on
either side of the change.

Progress under snoops
---------------------

Within its rules the home may snoop in every cycle, and the unit still executes every operation.
These rules keep snoops from starving operations:

- A snoop passes over the head of the D queue at most once in a row (see `Lookup and
  classification`_).
- The last free ack entry alternates between a refused snoop and the fills, so neither a fill
  waiting for its COMP_ACK's entry nor a snoop waiting for its answer's entry waits for more
  than one turn of the other.
- A ready replay is passed over by at most one victim read or fill in a row, and keeps its turn
  while it waits for a write-clean credit (see `Issue stage`_). The re-acquires and fills that
  snoops cause on other lines therefore cannot hold it back.

Snoop reads at I need no rule of their own. Each one answers a snoop to a unique line and leaves
the line invalid or shared, and only a fill makes a line unique again.

The wait of an operation can only be bounded per ownership. A snoop that finds the line owned by
a tracker entry is answered after the operations already issued, and the entry then acquires the
line again. The fill of each ownership issues the entry's head, which is its oldest operation
(see `Issue stage`_), before the snoop is answered (obligation 6 of the unit). An operation with
k older operations queued on its line may therefore need k + 1 ownerships, each costing a round
trip through the home.

The bound below assumes a home that keeps ``coh_req_ready_i`` and ``coh_ack_ready_i`` high and
sends each DATA_UNIQUE at most H cycles after the handshake of its ACQUIRE_UNIQUE. H is the
home's own time and does not count cycles in which the home holds the acquire behind a snoop of
the line or a COMP_ACK that it still waits for from the unit. Under these assumptions every snoop
is answered on ack within 2 x ``num_lines`` + ``ack_queue_depth`` + 36 cycles of its handshake
on snp, and an operation accepted in cycle t executes (``u_mem_pipe.resp_valid_o`` with its tag)
no later than cycle t + (Q + 1) x (H + G), whatever snoops the home sends within its rules.

.. list-table:: Terms of the progress bound
   :header-rows: 1
   :widths: 12 88

   * - Term
     - Meaning
   * - Q
     - Operations of any line accepted before cycle t that have not executed by cycle t
   * - H
     - The home's longest own time from an ACQUIRE_UNIQUE handshake to its DATA_UNIQUE
   * - G
     - ``num_trackers`` x (``ack_queue_depth`` + 4 x ``write_clean_credits`` + 48) + 6 x
       ``num_lines`` + 2 x ``ack_queue_depth`` + ``write_clean_credits`` + 64, which is 3,288
       cycles by default

The bound is conservative and follows the oldest operation not yet executed. In D or K that
operation has nothing older ahead of it, so it finds a free tracker entry, op-table entry and
victim, and as a hit it waits at I only for snoop reads and a write-clean credit. Queued in a
tracker entry, it needs at most the rest of one ownership, in which a snoop can park before its
replay, and one full ownership, whose fill issues it. The table gives the unit's share of that
time, with T for ``num_trackers``, L for ``num_lines``, A for ``ack_queue_depth`` and W for
``write_clean_credits``. A write-clean credit returns within W + 4 cycles, because its
WRITE_CLEAN leaves req behind at most W + 2 messages, and an ack credit within A + 8 cycles.

.. list-table:: The unit's share of the two ownerships
   :header-rows: 1
   :widths: 30 26 44

   * - Step
     - Cycles at most
     - Reason
   * - Rest of the ownership in progress
     - T x (W + 7)
     - The replay waits behind one replay of each other entry, each with its write-clean
       credit, its stall 4 cycle and one victim read or fill before it. A parked snoop's read
       takes no longer.
   * - Victim read or re-acquire
     - 2 x T x (W + 7)
     - Behind at most two victim reads of each other entry, each waiting for room in req
       (stall 5) and for a replay that holds the turn
   * - ACQUIRE_UNIQUE to its handshake
     - W + 4
     - Behind at most W + 2 messages in req
   * - Hold at the home behind a snoop of the line
     - 2 x L + A + 36
     - The snoop's answer time above
   * - Fill
     - T x (A + W + 17)
     - Behind one fill of each other entry, each with its ack credit, its write-clean credit,
       its stall 4 cycle, a replay that holds the turn and two victim reads
   * - Snoop reads ahead at I
     - 3 x (L + T)
     - In each of the three steps at I, at most one per held line and one per fill
   * - Picks and I to W
     - 7
     - The pick made a cycle ahead, then I to W

The rows add up to T x (A + 4 x W + 41) + 5 x L + A + W + 47 cycles, which G rounds up. An
operation that is not the oldest waits at most H + G for each older one, which gives the factor
Q + 1. A home that holds req or ack back delays the unit by as long as it does, and no bound is
given for it.

The snoop's answer time is its place in the port's buffer (2 cycles), its wait for an ack
entry, which ends at the first handshake on ack after its refusal (at most L + 20 cycles, the
time in which the answers and COMP_ACKs already reserved are made), its way through the
pipeline (at most L + 12 cycles, a snoop read waiting for the items on its slot and for the
snoop reads of lower slots), and its place on ack behind at most A messages.

Write-back and write-through pages
----------------------------------

Each 4 KB page of the atomic region is write-back or write-through according to its page
attribute bit (see `Registers`_). An operation reads the attribute when it issues, which the
testbench cannot see, so around a change of the attribute either behaviour is correct for
operations in flight.

- On a write-back page, an operation that writes marks the line dirty, even when it leaves the
  value unchanged. The home gets the data with the line's eviction or a snoop.
- On a write-through page, every operation that writes sends one WRITE_CLEAN for its line and
  leaves the dirty bit as it was. Its mask holds the bytes the operation wrote (the strobed bytes
  of a plain write beat, the target of an atomic) and its data their values after the operation.
  An operation that writes no byte sends no WRITE_CLEAN.

Because each WRITE_CLEAN carries only its own bytes, writes to other words of the line still in
the pipeline cannot make it stale. A line that was dirty when its page turned write-through stays
dirty until its eviction or a snoop writes it back whole.

.. include:: protocol_models.rst


Registers
=========

The registers sit behind the APB4 port at the byte offsets of the ``Reg*`` constants in
``bfa_pkg``. Every transfer has one wait state, because PRDATA, PSLVERR and PREADY are driven
from registers. The unit registers the transfer at the end of its setup phase and handles it
in the first access cycle, with PREADY low. It answers in the second access cycle, with PREADY
high.

- A read returns the value that the register held in the first access cycle.
- Every check that can refuse a write, the Busy check included, looks at the state in the first
  access cycle and nowhere else.
- A write that is not refused takes effect at the end of the first access cycle, so the new
  value is seen from the second access cycle on, the cycle in which the transfer completes.

Reserved bits read as zero and ignore writes. W1C bits clear where a one is written, and any
write clears a WC register.

.. list-table:: Register map
   :header-rows: 1
   :widths: 22 16 8 14 40

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0000``
     - ID
     - RO
     - ``0xBFA0_0100``
     - ``id_value`` of ``Cfg``
   * - ``0x0010``
     - ErrStatus
     - W1C
     - 0
     - [4:0] sticky bit of each error class (bit = class value), and [5] for PEER when
       ``peer_threads`` is not zero
   * - ``0x0014``
     - ErrEnable
     - RW
     - 0
     - [4:0] interrupt enable of each error class, and [5] for PEER when ``peer_threads`` is
       not zero
   * - ``0x0018``
     - ErrCount
     - WC
     - 0
     - [31:0] errors since it was last cleared, saturating at ``0xFFFF_FFFF``
   * - ``0x0020``
     - ErrInfo
     - RO, [31] W1C
     - 0
     - [2:0] class, [11:8] code, [23:16] source, [31] record valid
   * - ``0x0024``
     - ErrAddrLow
     - RO
     - 0
     - [31:0] address bits [31:0] of the record
   * - ``0x0028``
     - ErrAddrHigh
     - RO
     - 0
     - [11:0] address bits [43:32] of the record
   * - ``0x0030``
     - LinkStatus
     - RO
     - 0
     - Link levels and clean-up state (see `Link status`_). Only when ``peer_threads`` is not
       zero.
   * - ``0x0100 + 4i``, i = 0 to 7
     - Page i
     - RW
     - 0
     - Bit j is the attribute of page 32i + j (0 write-back, 1 write-through)
   * - ``0x0400 + 4l``, l = 0 to 255
     - LockMode l
     - RW
     - 0
     - [2:0] mode of lock l (``bfa_lock_mode_e``), [15:8] mutex of a condition variable,
       [31:16] initial count of a semaphore (``bfa_lock_cfg_t``). Both fields are kept as written
       in every mode.
   * - ``0x0800 + 4n``, n = 0 to 127
     - Status n
     - RO
     - 0
     - Status word of thread n
   * - ``0x0A00 + 4t``, t = 0 to 127
     - PeerStatus t
     - RO
     - 0
     - Status word of the node of peer thread t at this home. Only when ``peer_threads`` is not
       zero, and t below ``peer_threads``.
   * - ``0x0C00 + 4l``, l = 0 to 255
     - LockCount l
     - RO
     - 0
     - [15:0] count of lock l in semaphore mode, zero in the other modes
   * - ``0x1000 + 32b``, b = 0 to 63
     - BarrierConfig b
     - RW
     - 0
     - [31] enable, [30] timed, [7:0] participant count
   * - ``0x1004 + 32b``
     - BarrierState b
     - RO
     - 0
     - [0] sense, [1] a release pending, [15:8] arrival count
   * - ``0x1008 + 32b``
     - BarrierReleaseLow b
     - RW
     - 0
     - R[31:0]
   * - ``0x100C + 32b``
     - BarrierReleaseHigh b
     - RW
     - 0
     - R[63:32]
   * - ``0x1010 + 32b``
     - BarrierPeriodLow b
     - RW
     - 0
     - P[31:0]
   * - ``0x1014 + 32b``
     - BarrierPeriodHigh b
     - RW
     - 0
     - P[63:32]

Every other offset is unmapped, including offsets ``0x18`` and ``0x1C`` of each barrier block and
the entries of locks, threads and barriers beyond the configured counts. When ``peer_threads`` is
zero, LinkStatus and every PeerStatus offset are unmapped and ErrStatus[5] and ErrEnable[5] are
reserved, so the single-die map reads exactly as it did before lock forwarding.

Link status
-----------

LinkStatus shows the state in the first access cycle of the read. The two inputs are shown as
they were in the cycle before, because they are registered where they enter.

.. list-table:: LinkStatus fields
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - [0]
     - PeerAlive
     - ``link_alive_i``
   * - [1]
     - PeerReady
     - ``link_ready_i``
   * - [2]
     - Ready
     - ``link_ready_o``
   * - [3]
     - Up
     - The link is up (see `Link up and down`_)
   * - [4]
     - PeerDown
     - The peer-down flag of the home clean-up, set from f + 1 through e
   * - [5]
     - CleanUp
     - The clean-up is running, from g through e
   * - [31:6]
     - reserved
     - Zero

Side effects and refused writes
-------------------------------

A transfer gets PSLVERR, changes nothing and is captured in class CONFIG in the cases below.
When several apply, the code is the first that applies in this order.

- Unmapped (1): any read or write of an unmapped offset. A read returns zero.
- ReadOnly (2): a write to a read-only register (ID, ErrAddrLow, ErrAddrHigh, LinkStatus,
  Status, PeerStatus, LockCount, BarrierState).
- Busy (3): a LockMode write while the lock is busy in the first access cycle, or a write of a
  barrier register while the barrier is busy in that cycle. A lock is busy in a cycle when it is
  held, has any node linked, has a hand-off in progress, is named by the command in S1, or is
  named by a command presented at the lock engine's input (accepted or held). The further Busy
  cases of semaphores and condition variables are given in `Semaphores and condition
  variables`_. A barrier is busy
  in a cycle when its arrival count is not zero, a release is pending, an ARRIVE for it is
  presented at the barrier unit's input (accepted or held), or an ARRIVE for it was accepted in
  the cycle before.
- BadValue (4): a write whose PSTRB is not all ones, a LockMode write of a reserved mode (5 to 7)
  or of mode 4 with a mutex number at or above ``num_locks`` or equal to the lock's own number, or
  a BarrierConfig write that sets enable with a participant count of 0 or above ``num_threads``.

A LockMode write that is not refused also sets the lock's count to the written initial count,
and the first command that sees the new mode sees that count. A count change that S1 or a walk's
last visit makes in cycle s is seen by LockCount reads and by the Busy check from s + 1. A command reads its lock's mode when it is accepted
(S0). A WAIT reads its mutex number when it is first presented and the mutex's mode at
acceptance, and the barrier unit reads a barrier's configuration when it checks an ARRIVE. So no
command can see a mode or configuration change in
the middle of its work. A command on the lock accepted in the first access cycle of a LockMode
write makes that write fail with Busy, and one accepted in the second access cycle or later sees
the new mode. The same holds for an ARRIVE and a barrier write, and an ARRIVE held in the first
access cycle also makes the write fail.

The 64-bit release time is written low half first. A BarrierReleaseLow write stores its value in
one staging register shared by all barriers. A BarrierReleaseHigh write of barrier b then sets R
of barrier b to the written high half and the staged low half. Software must not write another
BarrierReleaseLow between the two. Reads of BarrierReleaseLow and BarrierReleaseHigh return R as
the barrier unit holds it, which advances by P when each timed episode closes (see `Barriers`_).
The period halves are written directly.

Error capture
-------------

.. list-table:: Error classes (``bfa_err_class_e``) and what the record holds
   :header-rows: 1
   :widths: 12 7 23 20 18 20

   * - Class
     - Value
     - Raised for
     - Code
     - Source
     - Address
   * - DECODE
     - 0
     - DECERR at a port
     - 0 DecodeRead, 1 DecodeWrite
     - Port
     - AxADDR
   * - ACCESS
     - 1
     - SLVERR for a malformed burst, atomic or sync access
     - Access codes below
     - Port
     - AxADDR
   * - SYNC
     - 2
     - Rejected sync command
     - ``bfa_sync_error_e``
     - Thread, or node ``num_threads + t`` for peer thread t at its home
     - Lock or barrier number
   * - CONFIG
     - 3
     - PSLVERR
     - Codes under `Side effects and refused writes`_
     - 0
     - PADDR
   * - PROTOCOL
     - 4
     - Unexpected coherence message
     - Protocol codes below
     - Tracker number (codes 1 to 3) or snoop number (code 4)
     - 0 (codes 1 to 3), line address times 64 (code 4)
   * - PEER
     - 5
     - Clean-up after the peer's alive fell, once per setting of the peer-down flag
     - 12 (SyncErrPeerReset)
     - 0
     - Forward-table entries that the requester's clean-up answered in f + 1 (bit-15 commands
       with B SLVERR and status reads with RRESP SLVERR), 0 to F

.. list-table:: ACCESS and PROTOCOL codes
   :header-rows: 1
   :widths: 12 8 22 58

   * - Class
     - Code
     - Name
     - Case
   * - ACCESS
     - 1
     - BurstRule
     - Plain burst that breaks an AXI burst rule the unit checks
   * - ACCESS
     - 2
     - AtomicSize
     - Atomic size or length not allowed for its type
   * - ACCESS
     - 3
     - AtomicAlign
     - Atomic address not aligned
   * - ACCESS
     - 4
     - AtomicBurst
     - Atomic burst type not allowed
   * - ACCESS
     - 5
     - AtomicType
     - Reserved AWATOP value
   * - ACCESS
     - 6
     - SyncAtomic
     - Atomic to the sync aperture
   * - ACCESS
     - 7
     - SyncWrite
     - Malformed write to the sync aperture
   * - ACCESS
     - 8
     - SyncRead
     - Malformed read of the sync aperture
   * - PROTOCOL
     - 1
     - DataNotAcquiring
     - DATA_UNIQUE for a tracker that is not acquiring
   * - PROTOCOL
     - 2
     - DataDuplicate
     - DATA_UNIQUE for a tracker whose fill data is already waiting
   * - PROTOCOL
     - 3
     - DataBadTracker
     - DATA_UNIQUE with a tracker number at or above ``num_trackers``
   * - PROTOCOL
     - 4
     - SecondSnoop
     - Snoop to a line that already has one open at the unit

Every error sets the sticky bit of its class and adds one to ErrCount. When the record is not
valid, the error is also stored in full (class, code, source, address) and the record becomes
valid. It then keeps that first error until software clears it. When several errors come in one
cycle, ErrCount adds all of them and the record takes the one from the first source in this
order: ports 0 to 3, coherence agent, lock engine, barrier unit, register block, link clean-up.
Of two errors
that the coherence agent raises in one cycle, the SecondSnoop error comes first.

Writing 1 to a bit of ErrStatus[4:0] (or [5:0] on a dual die) clears that sticky bit, and writing 1
to ErrInfo[31] clears the record, so the next error is stored. Any write to ErrCount clears it. An
error in the same cycle as a clearing write sets its sticky bit and is counted, but it does not
become the record when that write clears the record. A write of 1 to ErrInfo[31] clears the record
whether or not it was valid. Clearing changes only ErrInfo[31]. The class, code, source and address
keep the last error stored, or zero after reset, until the next one is stored.

``irq_o`` is high in exactly the cycles in which ErrStatus[4:0] AND ErrEnable[4:0] (bits [5:0] on a
dual die), as they read in that cycle, is not zero.

An error becomes visible in ErrStatus, ErrCount, the record and ``irq_o`` no later than 4 cycles
after the handshake that completes the failing request. That is the later of AW and the last W for a
write, AR for a read, the acceptance for a sync command, the message handshake for a protocol error
and cycle f + 1 for a PEER error. A CONFIG error is captured in the second access cycle of its
transfer, the cycle in which PSLVERR is high, and is visible from the cycle after it. A read whose
first access cycle follows that cycle, as every later transfer's does, sees it.

The capture cycle within that window is not specified. Where the windows of two errors overlap,
or an error's window contains a clearing write, the record may show any outcome that some order
of capture within the windows gives, and so may the sticky bits and ErrCount while the window
lasts.


Performance targets
===================

These are requirements. The tests measure them across the whole random run and in directed runs,
and a miss is a failure.

.. list-table:: Targets
   :header-rows: 1
   :widths: 20 44 14 22

   * - Target
     - Condition
     - Figure
     - Measured at
   * - Owned-line atomics
     - All four ports offer atomics to lines the unit owns on write-back pages, and no two
       operations accepted back to back hit one 16-byte word
     - 1 per cycle (at least 0.99)
     - ``u_mem_pipe.resp_valid_o``
   * - Single-word atomics
     - All operations hit one 16-byte word of an owned line
     - 1 per 2 cycles (at least 0.495)
     - ``u_mem_pipe.resp_valid_o``
   * - Misses
     - Every operation is a primary miss, on write-back pages and on write-through pages. The home
       takes req and ack in every cycle and sends DATA_UNIQUE 80 cycles after the ACQUIRE_UNIQUE
       handshake.
     - at least 0.35 per cycle
     - ACQUIRE_UNIQUE handshakes on req
   * - Hand-off
     - Random traffic on all four ports and the sync lane
     - wake at t + 4 + k for every release of the run, k as in `Hand-off`_
     - Lock engine acceptance and ``wake_o``
   * - Timeout
     - Includes all 128 nodes expiring together
     - wake at timebase D + 2, never granted from D on
     - ``wake_o`` and status words
   * - Barrier
     - Timed and counting barriers under the same traffic
     - all wake at timebase max(R, a + 3), or a + 3
     - Barrier acceptance and ``wake_o``
   * - Peer hand-off and timeout
     - Two instances at ``BfaDualDieCfg``, random traffic on both and on the link, all 128 peer
       nodes expiring together included
     - the local cycle of each rule + L + 2, as in `Peer wakes`_
     - Home acceptance and the peer's ``wake_o``

A rate is the number of cycles in which its event occurs, divided by the length of the window. The
window is at least 2,000 cycles long, starts after the traffic has filled the pipeline and ends
before the traffic stops. The responses and the home model take every message at once during the
rate measurements.

.. list-table:: Observation points
   :header-rows: 1
   :widths: 52 48

   * - Signal
     - Meaning
   * - ``u_lock_engine.cmd_valid_i && u_lock_engine.cmd_ready_o``
     - Lock command accepted (cycle t), command in ``u_lock_engine.cmd_i``
   * - ``u_barrier.cmd_valid_i && u_barrier.cmd_ready_o``
     - ARRIVE accepted, a is ``timebase_i`` of that cycle, command in ``u_barrier.cmd_i``
   * - ``u_mem_pipe.req_valid_i[p] && u_mem_pipe.req_ready_o[p]``
     - Memory operation from port p accepted by the dispatcher, in ``u_mem_pipe.req_i[p]``
   * - ``u_mem_pipe.resp_valid_o``
     - One operation executed (its W stage), tag in ``u_mem_pipe.resp_o``
   * - ``u_mem_pipe.snoop_valid_i && u_mem_pipe.snoop_ready_o``
     - Snoop taken by the memory pipeline, which holds T in the next cycle (see `Lookup and
       classification`_)
   * - ``coh_req_valid_o && coh_req_ready_i`` with ``coh_req_o.kind == CohAcquireUnique``
     - One primary miss or re-acquire sent to the home
   * - ``wake_o`` and the status words
     - Wake cycle and outcome of every thread
   * - ``u_lock_engine.revoke_valid && u_lock_engine.revoke_ready``
     - Revocation of a home clean-up accepted by S0 (cycle t), lock and node in
       ``u_lock_engine.revoke``
   * - ``fwd_req_valid_i && fwd_req_ready_o`` and ``fwd_rsp_valid_i && fwd_rsp_ready_o``
     - A forwarded message taken at the home (cycle h), and an answer taken at the requester
       (cycle c)

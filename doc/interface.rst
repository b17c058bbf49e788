Foligno-RX interface specification
==================================

Foligno-RX receives coded GMSK bursts on 128 narrowband channels and writes
decoded payloads to system memory. Samples arrive on an AXI4-Stream port. The
block demodulates every channel in real time, spills 6-bit channel LLRs to one
ring per channel in system memory, fetches each finished burst back as a
decode job, iterates a max-log-MAP engine between the GMSK modulation memory
and the outer convolutional code, and writes the payload, a status record and
a completion entry. Software programs the block through an APB4 port and is
told of completions by one interrupt.

This document specifies what you see at the ports and in memory, fully enough
to build a model of the block from it. The signal processing follows the
thesis "Reduced-Complexity Coded GMSK Systems Using Iterative Decoding"
(L.-W. Chen, University of Toronto, 2000), cited here as *the thesis*. Where a
section of this document and the RTL disagree, this document decides.

Ports
-----

Every port is synchronous to ``i_clk`` (320 MHz nominal).

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Port group
     - Protocol
     - Use
   * - ``i_clk``, ``i_rst_n``
     - clock, reset
     - one clock; synchronous reset, active low
   * - ``i_s_axis_*``, ``o_s_axis_tready``
     - AXI4-Stream subordinate
     - samples: TDATA[11:0] is I and TDATA[27:16] is Q, both two's
       complement, TUSER[6:0] is the channel, two samples per symbol
   * - ``o_m_axi_*``, ``i_m_axi_*``
     - AXI4 manager, 64-bit data, ``M_AXI_ADDR_W``-bit address (40 by
       default), 2-bit ID
     - spill writes (AWID 0), result writes (AWID 1), job fetch reads
       (ARID 0)
   * - ``i_apb_*``, ``o_apb_*``
     - APB4 subordinate, 12-bit byte address, 32-bit data
     - registers and tables
   * - ``o_irq``
     - level, active high
     - ``INT_STATUS & INT_ENABLE`` reduced by OR

TDATA bits [15:12] and [31:28] are ignored. TLAST, TKEEP and TSTRB are not
used. Every AXI burst is INCR with 8-byte beats (AxSIZE = 3), AxCACHE = 0011
and AxPROT = 000. No burst crosses a 4 KB boundary. The manager never
interleaves write data of different bursts, and write data follows the order
of the write addresses. Reads use a single ID, so read data returns in order.

The block has two build parameters. ``FADE_EN`` (default 1) includes fade
compensation, and ``MAXSTAR_EN`` (default 1) includes the max* correction
table. The lean build sets both to 0. ``FEATURE`` reports which are present.

Input level
-----------

Every link figure of this document and of the README holds for bursts whose
complex-envelope amplitude at the stream port lies between 32 and 1,024 LSB
of the 12-bit samples, that is −36 to −6 dBFS with 2,048 LSB as full scale.
The nominal level is 512 LSB (−12 dBFS). Inside this range a burst is
received as well as the same burst at the nominal level, because fol_sync
scales every burst by a gain from the level estimate that fol_acq takes at
detection (section Synchronization, sample by sample). Acquisition works on
ratios and needs no gain. No register depends on the input level.

The gain is not reported in the job header or the status record. The level
estimate stays in the ``level`` field of the channel's record from detection
to the end of the burst, so the gain of a burst in flight can be found from
its record. Near the top of the range at low SNR the noise reaches the full
scale of the samples (at 1,024 LSB and Es/N0 0.8 dB about 16 % of the
samples have a component at ±2,047), and the figures include that clipping.
Outside the range the block still works, but no figure is given. Below it,
the gain stops at its largest value of 27.25 for level estimates under 16.

Reset, quiesce and idle
-----------------------

``i_rst_n`` resets the whole block. It is also the ARESETn of the AXI
manager, so the memory subsystem on that interface must be reset with it.
Every register returns to its reset value and every queued or running job is
lost. The APB port answers from the first cycle after ``i_rst_n`` rises.
``o_s_axis_tready`` is low while ``i_rst_n`` is low and for the 128 cycles
that follow, while the context of every channel is initialized. It then rises
and stays high while ``CTRL.QUIESCE`` is clear. It never drops for load. A
sample that finds the intake full is dropped and counted, which never happens
to a stream that keeps to the pacing rule of section Sample intake and in
which no channel sends twice within 22 slots (440 cycles).

To reset the block while the rest of the system keeps running, first set
``CTRL.QUIESCE``. The block then accepts no samples, starts no new AXI
transaction and completes every transaction already started. ``STATUS.IDLE``
reads 1 while ``CTRL.QUIESCE`` is set and the block has nothing left to do:

- no AXI transaction is outstanding or about to start;
- the intake FIFO is empty;
- no channel reset is pending, and none is requested in that cycle;
- no token is in flight in the front-end pipeline;
- no profile copy released by a written-back token is still to be counted.

Only then may you pulse ``i_rst_n``. Clearing ``CTRL.QUIESCE`` without a
reset resumes operation, but samples that arrived in the meantime were not
accepted and bursts in progress are lost or flagged, depending on where they
were.

Channel resets are part of ``STATUS.IDLE``, so you can write ``CH_RESET`` (or
``CH_ENABLE``) at any time after setting ``CTRL.QUIESCE`` and then poll
``STATUS.IDLE``. Every ``STATUS`` read whose setup phase comes after the
access phase of that write reads 0 until every requested reset has taken
effect at fol_spill and its token has been written back to fol_ingress. When
it reads 1, no reset is left to move a ring's write position or usage back,
and ``PROF_HOLD`` holds its final counts. If you reset channels under
quiesce before you change ``RING_BASE`` or ``RING_SIZE``, you can therefore
change them as soon as ``STATUS.IDLE`` reads 1. Section Idle gives the cycle
at which the front end's part rises after the requests.

No port accepts a transfer while the logic behind it is in reset.

The reset is synchronous. While ``i_rst_n`` is low, ``o_s_axis_tready``,
``o_apb_pready``, ``o_m_axi_bready`` and ``o_m_axi_rready`` are low in every
cycle. ``o_m_axi_awvalid``, ``o_m_axi_wvalid`` and ``o_m_axi_arvalid`` are low
from the first rising edge of the clock that samples ``i_rst_n`` low until
reset ends, so hold ``i_rst_n`` low for at least one clock edge. A
transaction that was under way when reset came is abandoned with its job.

Burst format
------------

A burst on air is a sequence of PAM signs p(n) in {+1, -1}. GMSK with BT = 0.3
and modulation index 1/2, without precoding, carries the differential symbols
alpha(n) = p(n)·p(n-1), so the inner code is p(n) = p(n-1)·alpha(n). Before the
first preamble symbol the transmitter's p is +1.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Field
     - Length
     - Content
   * - Preamble
     - 32 symbols
     - preamble pattern, seen by the receiver only through ``ACQ_REF``
   * - Lead group
     - ``LEAD_LEN`` symbols (profile, 24 to 32)
     - lead pattern (profile)
   * - Data segments
     - ``D`` symbols each (profile), the last one shorter if N is not a
       multiple of D
     - interleaved coded bits
   * - Pilot groups
     - ``P`` symbols (profile), after every data segment but the last
     - pilot pattern (profile)
   * - Guard
     - 8 symbols or more
     - anything; the receiver does not use it

Patterns are PAM signs. Bit i of a pattern register is symbol i in time order,
and a 0 bit means p = +1, a 1 bit p = -1. The transmitter chooses alpha at
pattern positions so that p equals the pattern, so every known symbol is known
in absolute terms whatever data came before it.

The information block is K bits u(0) to u(K-1), where K is a multiple of 8
from 64 to 1,024. The CRC-16 register c starts at 0xFFFF. For each
information bit u in order, the feedback bit is c[15] xor u, c is shifted
left by one bit within 16 bits, and if the feedback bit is 1, c is XORed with
0x1021. The 16 CRC bits u(K) to u(K+15) are then c[15], c[14], ..., c[0],
with no final XOR. Four zero tail bits u(K+16) to u(K+19) follow.

The outer code is feed-forward with rate 1/2 and two 5-bit generators. The
encoder state holds the last four inputs. Generator bit 4 taps the current
input u(i) and bits 3 to 0 tap u(i-1) to u(i-4). Coded bit c(2i) is the
parity of the bits tapped by generator 0, and c(2i+1) the parity of those
tapped by generator 1. The default generators are 23 and 35 (octal). The
encoder starts in state 0, and the tail returns it to state 0. There are
N = 2(K+20) coded bits.

Coded bit j is sent at data position pi(j) = (f1·j + f2·j²) mod N. Data
position m is the m-th data symbol of the burst, counting from 0 and skipping
pilot groups. A coded bit b is sent as alpha = 1 - 2b.

The *spilled stream* of a burst is every symbol from the first data symbol to
the last data symbol, pilot groups included. Its length is
N + P·(ceil(N/D) - 1) symbols, at most 2,352. Spilled symbol 0 is the first
data symbol.

Memory layout
-------------

Rings
~~~~~

Every channel c has a ring of ``RING_SIZE`` 4 KB pages at
``RING_BASE + c·RING_SIZE·4096``. ``RING_BASE`` is 4 KB aligned. Ring
positions are counted in 32-byte units and wrap at the ring's end. Each
stored burst occupies one reservation: a 32-byte header unit followed by its
spilled stream at one byte per symbol, the whole rounded up to 32 bytes. A
reservation may wrap from the ring's end to its start. Each LLR byte holds the
6-bit two's-complement channel LLR sign-extended to 8 bits, in spilled-symbol
order. The section on intake and spill gives the reservation rule, when the
header is written and when ring space is returned.

Job header
~~~~~~~~~~

The 32-byte header at the start of a reservation makes the job
self-contained: the decoder reads nothing else from the registers.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - flags: bit 0 is set when a spill write failed or staging overran
   * - 1
     - 1
     - channel
   * - 2
     - 2
     - burst sequence number of the channel
   * - 4
     - 2
     - spilled symbols
   * - 6
     - 2
     - K
   * - 8
     - 1
     - D
   * - 9
     - 1
     - P
   * - 10
     - 1
     - LEAD_LEN
   * - 11
     - 1
     - bits 3:0 iteration limit, bits 5:4 start state (bit 4 is 1 when the
       last lead symbol is -1, bit 5 when the one before it is -1)
   * - 12
     - 1
     - generator 0
   * - 13
     - 1
     - generator 1
   * - 14
     - 2
     - f1
   * - 16
     - 2
     - f2
   * - 18
     - 2
     - pilot pattern
   * - 20
     - 2
     - SNR estimate
   * - 22
     - 1
     - ISI weight w
   * - 23
     - 1
     - LLR scale
   * - 24
     - 2
     - frequency estimate
   * - 26
     - 2
     - timing estimate
   * - 28
     - 4
     - reserved, written as 0

Multi-byte fields are little-endian. The units of the SNR, frequency, timing,
ISI weight and LLR scale fields are given in the sections on synchronization
and on the matched filter.

Payload, status record and completion ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Results are written to slot s = ``COMP_HEAD`` mod 2^``COMP_LOG2``. The payload
of a decoded job goes to ``PAYLOAD_BASE + s·128``. Payload byte b holds
information bits u(8b) to u(8b+7), with u(8b) in bit 0. The 32-byte status
record goes to ``STATUS_BASE + s·32`` and the 8-byte completion entry to
``COMP_BASE + s·8``.

.. list-table:: Status record
   :header-rows: 1
   :widths: 12 12 76

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - status code
   * - 1
     - 1
     - channel
   * - 2
     - 2
     - burst sequence number
   * - 4
     - 1
     - iterations run
   * - 5
     - 1
     - flags: bit 0 CRC passed, bit 1 stopped early
   * - 6
     - 2
     - K
   * - 8
     - 2
     - SNR estimate (from the header)
   * - 10
     - 2
     - frequency estimate (from the header)
   * - 12
     - 2
     - timing estimate (from the header)
   * - 14
     - 2
     - spilled symbols
   * - 16
     - 16
     - reserved, written as 0

.. list-table:: Completion entry
   :header-rows: 1
   :widths: 12 12 76

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - bits 3:0 status code, bits 6:4 flags (see the results section),
       bit 7 phase
   * - 1
     - 1
     - channel
   * - 2
     - 2
     - burst sequence number
   * - 4
     - 2
     - slot s
   * - 6
     - 2
     - reserved, written as 0

The phase bit is 1 for entries written on the first pass through the ring, 0
on the second pass, and so on, so software can find new entries without
reading ``COMP_HEAD``.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 15 25 60

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - decoded, and the CRC of the final decisions passed
   * - 1
     - CRC_FAIL
     - decoded to the iteration limit, and the CRC failed
   * - 2
     - SPILL_ERROR
     - a spill write failed or staging overran; not decoded, no payload
   * - 3
     - ABORTED
     - the channel was reset before the job completed; no payload
   * - 4
     - FETCH_ERROR
     - a fetch read failed; not decoded, no payload

Job life cycle
--------------

A burst becomes a job when its lead group is verified and the channel's ring
has room for it. Every job completes exactly once, with one completion entry,
unless it is dropped at a full queue before it enters it (see Counted events
and errors). Jobs complete in the order in which they leave the decoder,
which is the order in which they entered the job queue. A job gives its ring
space back after its symbols have been fetched, or when it completes without
a fetch.

Counted events and errors
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Outcome
   * - Sample finds the intake full
     - sample dropped, ``CNT_OVERFLOW`` and the channel's sticky overflow
       bit set, ``INT_STATUS.OVERFLOW``
   * - Sample for a disabled channel, or while ``CTRL.ENABLE`` is clear
     - dropped, not counted
   * - Verification of the lead fails (false alarm)
     - ``CNT_FALSE_ALARM``, channel back to search, no job, no ring space
       used
   * - Ring too full at verification
     - burst demodulated but not stored, ``CNT_RING_FULL``, no job
   * - Job finds the queue full and the channel's pending slot busy
     - burst dropped, ``CNT_PEND_DROP``, its ring space returned at once, no
       completion
   * - Spill write error or staging overrun
     - job created with the error flag, completes as SPILL_ERROR,
       ``CNT_SPILL_ERR``. If the job is then dropped at a full queue as
       above, it counts in both ``CNT_SPILL_ERR`` and ``CNT_PEND_DROP`` and
       gets no completion.
   * - Fetch read error
     - job completes as FETCH_ERROR, ``CNT_FETCH_ERR``
   * - Result write error
     - ``CNT_OUT_ERR``; see the results section
   * - Channel reset with jobs in flight
     - each job completes once as ABORTED, ``CNT_ABORTED``, except a job
       dropped at a full queue as above (see Channel reset)

The register section lists the counters and interrupt bits.

Channel reset
-------------

A channel is reset by a write of 1 to its bit of ``CH_RESET``, and by any
change of its bit in ``CH_ENABLE``. The reset replaces the channel's context
with the idle record, releases any profile copy it holds and rewinds a ring
reservation in progress. It takes effect at one point of the front-end
pipeline, when its token reaches fol_spill. fol_ingress picks that token by
the rules of section Reset requests, which also gives the bounds on the
delay from the request. Every job of the channel created
before that point is aborted wherever it is (waiting for its spill writes,
pending, queued, being fetched or decoding) and completes once as ABORTED.
A channel reset applies even when the channel receives no samples. The
channel's burst count restarts at 0, so its first burst after the reset
carries sequence number 1.

There is one exception. An aborted job that was still waiting for its spill
writes is placed like any other job when they finish. If the queue is full
and the channel's pending slot already holds an earlier job of the channel,
the aborted job is dropped. Its ring space is returned and it gets no
completion entry, so it is not counted in ``CNT_ABORTED`` either. The drop
is counted in ``CNT_PEND_DROP`` (and in ``CNT_SPILL_ERR`` if the job carries
a spill error), which is how you can tell that a reset channel has fewer
ABORTED completions than jobs in flight.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A burst ends on the cycle its channel is reset
     - the burst gets no completion other than ABORTED, unless its job
       completes before the reset takes effect at fol_spill. If its last symbol was processed
       before that point, its job is created and then aborted. Otherwise
       the reset overtakes the samples still waiting in the intake, the
       burst is abandoned and no job is created. The reset takes effect up
       to the pick bound of section Reset requests plus 120 cycles after
       the request, for example 3,420 cycles for a group reset with every
       channel live at 12.8 MS/s. A short burst on an idle decoder can
       complete within that time, and its job then completes normally.
   * - A burst ends on the cycle its channel's profile select is rewritten
     - the burst keeps the profile copy it captured at detection. The new
       select applies from the channel's next detection.
   * - A profile is committed while a channel is in a burst on it
     - the burst keeps its copy. The commit writes the other copy, or is
       refused with ``COMMIT_BUSY`` if another burst still holds that copy.
   * - A profile is committed while jobs of it are queued
     - the jobs are unaffected, because each header carries its decoder
       fields.
   * - The completion ring is full
     - the result writer waits until ``COMP_TAIL`` moves. Decoding continues
       until the finished job holds the decision bank. No result is dropped.
   * - Spill and result writes want the AXI port in the same cycle
     - bursts alternate, except that no result write starts while fol_spill
       has four or more writes queued or being sent, room to track their
       responses, and ``CTRL.QUIESCE`` clear, so that result writes cannot
       stretch the spill writes of a burst end past their slot. A result
       write already granted completes. The order of writes between the two
       is free.
   * - Software writes ``COMP_TAIL`` in the cycle ``COMP_HEAD`` advances
     - both take effect. Fullness is computed from the new values.

.. include:: interface/registers.rst

.. include:: interface/intake_spill.rst

.. include:: interface/acq_sync.rst

.. include:: interface/mf_fade.rst

.. include:: interface/jobs.rst

.. include:: interface/decoder.rst

.. include:: interface/results.rst

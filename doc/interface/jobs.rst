Job queue, fetch and iteration control
--------------------------------------

The decoder side takes job entries from fol_spill, fetches each job's header
and symbols back from its ring into one of two working banks, runs the
iterations of the job on the engine and hands one result per job to fol_out.
While the engine decodes from one bank, the next job is fetched into the
other. This section gives what you see of that at the AXI read channel, at
the ring-space return to fol_spill, in the results and in the profile commit
check.

Job queue
~~~~~~~~~

The queue holds 64 job entries in arrival order. An entry (``job_entry_t``)
gives the channel, the burst sequence number (``seq``, the value that
fol_spill writes into the header's seq field), the ring position of the header
(``hdr_off``, in 32-byte units), the size of the reservation (``size``, in
32-byte units, header included), the spill error flag and an aborted flag. The queue accepts an
entry whenever it holds fewer than 64 entries (``o_job_ready`` high). A full
queue only holds fol_spill off. fol_spill then keeps the entry in the
channel's pending slot, and nothing is lost inside the queue.

Entries leave the queue only from its head, one at a time, in arrival order.
The head entry leaves as follows:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Head entry
     - What happens
   * - aborted flag set (by fol_spill or by an abort while queued)
     - no fetch, ring space returned, result ABORTED
   * - spill error flag set
     - no fetch, ring space returned, result SPILL_ERROR
   * - neither flag
     - waits for a free working bank, then is fetched

Only one entry is in the fetch stage at a time, and the next entry leaves the
queue after the fetch stage has returned the ring space of the previous one.
While ``CTRL.QUIESCE`` is set, no entry leaves the queue.

The queue is one single-port RAM. When an accepted entry and a read of the
head entry fall in the same cycle, the entry is written first and the head
read follows one cycle later. Each working bank is a single-port RAM too. The
fetch fills a bank only while no job owns it, and a bank stays owned until
its decode has ended, also when its job is aborted.

After the fetch stage a job waits for its turn in a four-entry order queue,
which holds both fetched jobs (at most two, one per working bank) and jobs
that will complete without decoding. Jobs are then decoded, or their result is
passed on, strictly in that order, and each result waits in a single output
register until fol_out takes it. For example, with the result port stalled
and every job decodable, 68 entries are accepted before ``o_job_ready``
falls: one result waiting, one job in each working bank, one in the fetch
stage and 64 in the queue.

Fetch reads
~~~~~~~~~~~

A fetch reads the whole reservation, ``size`` units of 32 bytes, starting at
the header. Channel c's ring starts at ``RING_BASE + c·RING_SIZE·4096`` and is
``RING_SIZE·4096`` bytes long, and the first byte read is at ring byte offset
``32·hdr_off``. The reservation is read as a sequence of bursts. Each burst
starts where the previous one ended, wrapping to ring offset 0 at the ring's
end, and its length in 8-byte beats is the smallest of:

- 16;
- the beats left in the reservation;
- the beats up to the next 4 KB boundary of the address;
- the beats up to the ring's end.

Every read has ARID 0, INCR, 8-byte beats (ARSIZE 3). At most four read
bursts are outstanding, counting a burst from the cycle its address is
offered until its last beat is accepted. The decoder accepts read data in
every cycle (RREADY is high). Reads of one fetch are issued in address order
and use one ID, so their data returns in that order.

The first four beats are the header. Beat 4 + n carries symbols 8n to
8n + 7, byte i of the beat being symbol 8n + i. The working bank stores bits
5:0 of each symbol byte as a two's-complement LLR and ignores bits 7:6.
Symbols from index 2,352 on (the padding of a maximum-length reservation) are
not stored.

If any beat of a fetch returns SLVERR or DECERR (RRESP bit 1 set), the fetch
issues no further read for the job, waits until every burst already issued
has returned all its beats, returns the job's ring space and completes the
job as FETCH_ERROR without decoding. The working bank is freed.

A fetched header that the decoder cannot hold also completes the job as
FETCH_ERROR without decoding. That is the case when K is below 64, above
1,024 or not a multiple of 8, when the spilled-symbol count is above 2,352,
or when f1 or f2 is not below N = 2(K+20). These rules apply to the bits
that the decoder uses (next section), so a set bit above them never causes
FETCH_ERROR. A header written by fol_spill never breaks these rules, so only
a corrupted ring triggers this.

Header fields used
~~~~~~~~~~~~~~~~~~

The decoder takes these fields from the header and ignores every other field
and every bit above the widths given. The channel and the sequence number come
from the job entry, and the error flag from the entry's spill error flag, not
from the header.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Header field
     - Bits used
     - Use
   * - K
     - 10:0
     - information bits, result
   * - spilled symbols
     - 11:0
     - inner half length, result
   * - D, P
     - 7:0, 4:0
     - pilot positions of the inner half
   * - byte 11
     - 3:0, 5:4
     - iteration limit, inner start state
   * - generator 0, generator 1
     - 4:0
     - outer trellis
   * - f1, f2
     - 11:0
     - interleaver
   * - pilot pattern
     - 15:0
     - known pilot signs
   * - ISI weight
     - 7:0
     - inner branch metric
   * - SNR, frequency, timing
     - 15:0
     - copied into the result of a decoded job

An iteration limit of 0 in a header is run as 1. The profile check never
accepts 0, so only a corrupted header can carry it.

Iterations
~~~~~~~~~~

Jobs are decoded one at a time, in the order in which their fetches
completed. Iteration i (counting from 0) is an inner half over every spilled
symbol followed by an outer half over K + 20 trellis steps. In the inner half
of iteration 0 the a priori input of every data position is 0. After each
outer half the decisions u(0) to u(K+15) of that half are checked:

- The CRC passes when the CRC-16 register, started at 0xFFFF and fed with
  u(0), u(1), ..., u(K+15) in that order by the rule of the burst format,
  ends at 0. This is the same as the CRC of the decided u(0) to u(K-1)
  equalling the decided CRC bits u(K) to u(K+15).
- The decisions repeat when every one of u(0) to u(K+15) equals the decision
  of the previous outer half of the same job. In iteration 0 there is no
  previous half, and the result of the comparison is not used.

Decoding of a job stops after iteration i when either condition below holds,
checked in this order:

1. Early stop: i is 1 or more, the CRC passes and the decisions repeat.
2. Limit: i + 1 equals the iteration limit.

The result then reports i + 1 iterations, the early-stop flag (1 when the
first condition held, even if the limit was reached in the same iteration),
the CRC flag of the last outer half, and status OK if that CRC passed or
CRC_FAIL otherwise. The payload is the decisions u(0) to u(K-1) of the last
outer half.

The decision bank that holds these decisions is a single bank. The outer half
of the next job waits until fol_out has read the payload of the previous
decoded job. The inner half of the next job can run meanwhile.

Extrinsic store and decision bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

fol_ilv holds one extrinsic value per data position (2,088 × 6 bits). In the
inner half, index m reads and writes position m. In the outer half, coded bit
j reads and writes position pi(j), which fol_ilv generates with add-only
recurrences from the access order that the decoder section guarantees. On
top of that order, fol_ilv needs one more rule from the engine: the a priori
reads of outer window w + 3 start only after the first extrinsic write of
window w. The store is not cleared between jobs. The a priori data of the
inner half of iteration 0 is forced to 0 by fol_ilv as well as by the engine.

The decision bank holds u(0) to u(1,039) as 130 bytes, u(8b + i) in bit i of
byte b. fol_ilv collects the decisions of each 32-step window and, once the
engine moves on to the next window or ends the half, writes them to the bank
byte by byte in increasing order, comparing each byte with the old one and
feeding the CRC. ``o_outer_done`` pulses a few cycles after ``i_half_done``
of an outer half, with ``o_crc_ok`` and ``o_dec_same`` valid in that cycle
and held until the next pulse.

fol_out reads payload byte a with ``i_dec_rd_en`` and ``i_dec_rd_addr`` = a.
``o_dec_rd_valid`` and ``o_dec_rd_data`` follow exactly one cycle later,
with bit i of the data being u(8a + i). A read is allowed at any time except
during an outer half. fol_out pulses ``o_bank_released`` for one cycle when
it has the last payload byte of a decoded result, and never for a result with
decoded = 0.

Results
~~~~~~~

Every job accepted from fol_spill produces exactly one result, and results
go to fol_out in the order in which the jobs entered the queue, whatever
their outcome. A job that completes without decoding does not overtake an
earlier job that is still being fetched or decoded.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result field
     - Value
   * - channel, sequence
     - from the job entry, for every result
   * - status
     - OK, CRC_FAIL, SPILL_ERROR, ABORTED or FETCH_ERROR
   * - decoded
     - 1 for OK and CRC_FAIL, 0 otherwise
   * - iterations, CRC flag, early-stop flag
     - as in the iterations section when decoded, 0 otherwise
   * - K, spilled symbols, SNR, frequency, timing
     - from the header when decoded, 0 otherwise

A job that was not decoded has no payload, and its status record carries
only the status, the channel and the sequence number, every other field being
0. Note that this holds even when the header had been read before the job
failed or was aborted. Because the sequence number travels with the entry,
you can match every result to its burst, whatever its status, and the result
of a decoded job carries the same number as its header.

``CNT_FETCH_ERR`` and ``CNT_ABORTED`` count results with status FETCH_ERROR
and ABORTED, one per result, in the cycle before the result is offered to
fol_out.
A job with a read error that is then aborted counts as aborted only.

Aborts
~~~~~~

fol_spill signals a channel reset to the decoder side with a one-cycle abort
for a channel. Every job of that channel held by the decoder side in that
cycle becomes aborted, whether it is queued, being fetched, waiting in a
working bank or being decoded. An entry that fol_spill hands over in the
abort cycle itself, for the aborted channel, is aborted as well. Its own
aborted flag tells the queue about jobs that fol_spill aborted before handing
them over.

An aborted job completes once, as ABORTED, without a payload:

- queued: when it reaches the head of the queue, without a fetch;
- being fetched: no further read is issued, and it completes when every
  burst already issued has returned its beats;
- waiting in a working bank: when its turn to decode comes, without
  decoding;
- being decoded: at the end of the half iteration in progress (an outer half
  ends when its CRC and comparison results are in), or at once if it is
  waiting for the decision bank.

A job is complete once its result has been offered to fol_out. An abort after
that point does not change the result. ABORTED takes precedence over every
other outcome, including a spill error or a read error of the same job.

Ring-space returns
~~~~~~~~~~~~~~~~~~

Each job returns its reservation (channel and ``size``) to fol_spill exactly
once, when it leaves the fetch stage:

- after the last beat of its fetch, for a job that was fetched;
- after every issued read has returned, for a fetch that saw a read error or
  an abort;
- at once, for an entry that leaves the queue without a fetch.

Because entries leave the queue in arrival order and one at a time, the
returns of a channel come in the order in which the channel's jobs entered
the queue. A return waits until fol_spill accepts it, and the queue head
waits with it.

Quiesce
~~~~~~~

While ``CTRL.QUIESCE`` is set, the decoder side issues no new read address,
takes no entry from the queue and starts no new job on the engine. A read
address already offered stays offered until accepted. A job already being
decoded runs to its end, and its result is offered to fol_out. The decoder
side reports idle when no read address is offered and no read burst is
outstanding.

Profile commit check
~~~~~~~~~~~~~~~~~~~~

A profile commit runs the check below on the shadow profile. With N = 2(K+20)
and S = N + P·(ceil(N/D) − 1) spilled symbols, a profile is accepted only if
every one of these holds:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Reason
   * - 64 ≤ K ≤ 1,024 and K mod 8 = 0
     - the extrinsic store, decision bank and payload slot sizes
   * - 1 ≤ D and D ≥ 8·P
     - the engine's cycle budget with pilots
   * - P ≤ 16
     - the pilot pattern has 16 symbols
   * - 24 ≤ LEAD_LEN ≤ 32
     - acquisition checks the lead symbols before the last eight, and the
       lead pattern has 32 symbols
   * - iteration limit ≥ 1
     - a job must run at least one iteration
   * - f1 < N and f2 < N
     - the add-only generator reduces by one subtraction
   * - S ≤ 2,352
     - the working bank size
   * - pi(j) = (f1·j + f2·j²) mod N is a bijection on 0 to N − 1
     - every coded bit needs its own data position

With K ≤ 1,024 and D ≥ 8·P a burst has at most 2,349 spilled symbols, so the
2,352 rule never refuses a profile that the other rules accept. It stays in
the check as a guard for the working bank size.

The bijection is checked by running the interleaver's own generator for
j = 0 to N − 1 and marking each pi(j) in a 2,112-bit map. The profile is
refused as soon as a position is marked twice. A profile that breaks a range
rule is refused two cycles after the start, and every check ends within
2·N + 8 cycles of its start (4,184 cycles at K = 1,024). The check runs
beside decoding and does not delay it. ``o_chk_done`` pulses for one cycle
with the verdict on ``o_chk_ok``, and a new check may start in the cycle
after. The outer code generators, the patterns and the thresholds take any
value.

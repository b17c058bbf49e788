Results
-------

fol_out writes the outcome of every job to memory: the payload of a decoded
job, a status record and a completion entry. It takes one job at a time from
fol_jobq, in completion order, and finishes it before it takes the next. All
its writes use AWID 1. The status record and the completion entry of every
job carry its channel and burst sequence number, also for ABORTED,
SPILL_ERROR and FETCH_ERROR.

Sequence of one job
~~~~~~~~~~~~~~~~~~~

fol_out takes a job when it has no job in progress, ``CTRL.QUIESCE`` is
clear and the completion ring is not full. The job goes to slot
s = ``COMP_HEAD`` mod 2^``COMP_LOG2``, with ``COMP_HEAD`` as it is when the
job is taken. fol_out then works through these steps in order.

1. Payload burst, only for a decoded job. fol_out reads the K/8 payload
   bytes from the decision bank and writes them as one burst to
   ``PAYLOAD_BASE + s·128``.
2. Status record burst, for every job: one burst of four beats to
   ``STATUS_BASE + s·32``.
3. Wait for the write responses of both bursts (of the status burst alone
   for a job without payload).
4. Completion entry: one single-beat burst to ``COMP_BASE + s·8``, issued
   only after step 3.
5. Wait for the write response of the entry.
6. Publish: in the cycle after that response, the job's events are pulsed
   and ``COMP_HEAD`` is incremented at the end of that cycle. The new
   ``COMP_HEAD``, ``INT_STATUS.JOB_DONE`` and the counters are visible
   together in the following cycle.

So when software sees ``COMP_HEAD`` advance, or finds an entry with the
expected phase bit, the payload, status record and entry of that job have
all been accepted by the memory.

Payload
~~~~~~~

A decoded job has K/8 payload bytes, 8 to 128. Payload byte b holds
information bits u(8b) to u(8b+7), u(8b) in bit 0, and is the decision bank
byte at index b. fol_out writes them as one INCR burst of ⌈K/64⌉ beats. Beat
i carries bytes 8i to 8i+7, byte b in byte lane b mod 8. Every beat has all
strobes set except the last beat when K/8 is not a multiple of 8, which has
strobes only for its K/8 mod 8 lowest lanes. Bytes K/8 to 127 of the slot are
never written.

fol_out reads the decision bank one byte per request, at indexes 0 to
K/8 - 1 in order, with ``o_dec_rd_en`` and ``o_dec_rd_addr``. fol_ilv must
answer every request once and in request order with ``i_dec_rd_valid`` and
``i_dec_rd_data``, after any latency of one cycle or more. fol_out has at
most eight requests outstanding. It pulses ``o_bank_released`` for one cycle,
the cycle after the last payload byte arrives. A job without payload makes
no bank request and no ``o_bank_released`` pulse.

Status record
~~~~~~~~~~~~~

The status record is the 32-byte little-endian record of the "Payload,
status record and completion ring" section, written as four full beats,
bytes 8i to 8i+7 in beat i. Every field is copied from the job's result,
which the job queue section defines, and is zero-extended to its width in the
record.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Record field
     - Result field
   * - status code
     - status
   * - channel
     - channel
   * - burst sequence number
     - sequence
   * - iterations run
     - iterations
   * - flags
     - bit 0 CRC flag, bit 1 early-stop flag, bits 7:2 zero
   * - K
     - K
   * - SNR, frequency and timing estimates
     - SNR, frequency and timing
   * - spilled symbols
     - spilled symbols
   * - reserved bytes 16 to 31
     - 0

Completion entry
~~~~~~~~~~~~~~~~

The entry is one full beat with the layout of the completion entry table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - status code, bits 3:0 of byte 0
     - status of the job
   * - bit 4 of byte 0
     - ``WRITE_ERROR``: the payload or the status record write of this job
       got an error response
   * - bits 6:5 of byte 0
     - 0
   * - phase, bit 7 of byte 0
     - the inverse of bit ``COMP_LOG2`` of ``COMP_HEAD`` when the job was
       taken, so 1 on the first pass through the ring, 0 on the second, and
       so on
   * - channel, sequence number
     - channel and sequence of the result, as in the status record
   * - slot
     - s
   * - reserved bytes 6 and 7
     - 0

Full completion ring
~~~~~~~~~~~~~~~~~~~~

The ring is full when (``COMP_HEAD`` - ``COMP_TAIL``) mod 2^16 ≥
2^``COMP_LOG2``. fol_out then leaves the next job waiting in fol_jobq and
writes nothing. It takes the job in the cycle after a ``COMP_TAIL`` write
makes room. A job already in progress is never affected, because it was
taken only when its slot was free.

Write errors
~~~~~~~~~~~~

A write response of SLVERR or DECERR (``BRESP[1]`` = 1) is an error. No write
is retried, and fol_out never waits for anything but the write responses, so
an error never stops the ring.

* An error on the payload or the status record write sets ``WRITE_ERROR`` in
  the completion entry. The entry is still written after both responses.
* An error on the completion entry write leaves that entry stale in memory.
  ``COMP_HEAD`` still advances.

A job with one or more errors counts once in ``CNT_OUT_ERR`` and sets
``INT_STATUS.OUT_ERR``, and ``OUT_ERR_IDX`` receives its ``COMP_HEAD`` value.
Software that follows the ring by phase bits stops at a stale entry, so on
``OUT_ERR`` you should compare ``OUT_ERR_IDX`` with the index you are waiting
on and skip that entry when they match.

Events
~~~~~~

In the publish cycle of every job fol_out pulses ``job_done``. It also
pulses ``out_err`` for a job with a write error, ``early_stop`` for a job
that stopped early, and ``crc_fail`` for a job with status CRC_FAIL.

Quiesce and reset
~~~~~~~~~~~~~~~~~

While ``CTRL.QUIESCE`` is set fol_out takes no new job. A job already taken
runs to its publish step. fol_out reports idle when no job is in progress,
which is when it has no write outstanding.

``i_rst_n`` drops a job in progress, whatever step it has reached, and
resets ``COMP_HEAD`` to 0. The memory subsystem is reset with the block, so
no response of the dropped job arrives afterwards.

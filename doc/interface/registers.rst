Registers
---------

The registers sit on the APB4 port: 12-bit byte addresses, 32-bit registers,
and zero wait states. Every register is word aligned, and ``PADDR[1:0]`` is
ignored. The C header ``sw/fol_regs.h`` gives every offset, field, reset value
and record layout of this section.

APB transfers
~~~~~~~~~~~~~

The block captures the read data and the error response in the setup phase
of a transfer and completes the access phase with ``PREADY`` high, so every
transfer takes two cycles. ``PREADY`` is low while ``i_rst_n`` is low. A
transfer whose setup phase is in the first cycle after ``i_rst_n`` rises
completes with no wait state. A transfer whose setup phase falls in a reset
cycle gets one wait state in its access phase and then completes normally.

A write takes effect at the end of its access phase, and the new value drives
the units from the next cycle. A read returns the register as it was at the
end of the setup phase.

``PSLVERR`` is asserted in the access phase in these cases, and the write is
then ignored:

* any read or write of an address that the register map below does not name
  (a read returns 0);
* a write of ``COMMIT`` or of a profile shadow word while
  ``STATUS.COMMIT_PENDING`` is set;
* a write that would leave ``RING_SIZE`` outside 1 to 256;
* a write that would leave ``COMP_LOG2`` at 0.

A write to a read-only register is ignored without an error. ``PPROT`` is
ignored.

``PSTRB`` selects byte lanes. In an RW register a byte whose strobe is 0
keeps its value. In a W1C or W1P register a byte whose strobe is 0 writes
zeros. ``COMMIT`` and the counters act on every write, whatever ``PSTRB``.
The range checks of ``RING_SIZE`` and ``COMP_LOG2`` apply to the value after
the merge.

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RW
     - read and write. Bits not named in the field tables read as 0 and
       ignore writes.
   * - RO
     - read only. Writes are ignored.
   * - W1C
     - a bit is set by its event and cleared by writing 1. If the event and
       the clear fall in the same cycle, the bit stays set.
   * - W1P
     - writing 1 to a bit produces a one-cycle pulse. Reads return 0.
   * - CMD
     - a write starts an action. Reads return 0.
   * - CNT
     - read only counter. Any write, whatever its data, clears it.

Register map
~~~~~~~~~~~~

Arrays are listed once with their element count. Element n of an array is at
the offset shown plus 4·n, except for the profile copies.

.. list-table::
   :header-rows: 1
   :widths: 14 22 9 14 41

   * - Offset
     - Name
     - Type
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x464F4C52
     - fixed identification value
   * - 0x004
     - ``FEATURE``
     - RO
     - 0x00010003
     - build options and version (0x00010000 in the lean build)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``ENABLE``, ``QUIESCE``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - idle, initialization and commit state
   * - 0x010
     - ``COMMIT``
     - CMD
     - 0
     - commits the profile shadow to the profile in bits 2:0
   * - 0x014
     - ``INT_STATUS``
     - W1C
     - 0
     - interrupt sources, bits 8:0
   * - 0x018
     - ``INT_ENABLE``
     - RW
     - 0
     - interrupt mask, bits 8:0
   * - 0x01C
     - ``OUT_ERR_IDX``
     - RO
     - 0
     - ``COMP_HEAD`` of the latest job with a result write error, bits 15:0
   * - 0x040
     - reserved
     -
     -
     - answers with ``PSLVERR``
   * - 0x044
     - ``ACQ_THR``
     - RW
     - 49
     - ``acq_thr``, bits 15:0 (fol_acq uses bits 7:0)
   * - 0x048
     - ``NOISE_SHIFT``
     - RW
     - 8
     - ``noise_shift``, bits 3:0
   * - 0x04C
     - ``LOOP_GAIN``
     - RW
     - 0x00A6_0EA4
     - loop gain shifts, see below
   * - 0x050
     - ``DOPPLER_RATE_MAX``
     - RW
     - 64
     - ``doppler_rate_max``, bits 15:0
   * - 0x054
     - ``FADE_SHIFT``
     - RW
     - 10
     - ``fade_shift``, bits 3:0
   * - 0x058
     - ``FADE_SLOPE_MAX``
     - RW
     - 0x300
     - ``fade_slope_max``, bits 15:0 (slope clamp in 7:0, ``fade_gain``
       in 11:8)
   * - 0x05C
     - ``SNR_SHIFT``
     - RW
     - 6
     - ``snr_shift``, bits 3:0
   * - 0x060
     - ``LLR_SCALE_MAX``
     - RW
     - 96
     - ``llr_scale_max``, bits 7:0
   * - 0x064
     - ``MAXSTAR``
     - RW
     - 0x12223445
     - ``maxstar[i]`` in bits 4i+3:4i, i = 0 to 7
   * - 0x080
     - ``RING_BASE_LO``
     - RW
     - 0
     - ``ring_base[31:12]`` in bits 31:12, bits 11:0 read 0
   * - 0x084
     - ``RING_BASE_HI``
     - RW
     - 0
     - ``ring_base[39:32]`` in bits 7:0
   * - 0x088
     - ``RING_SIZE``
     - RW
     - 1
     - ``ring_size``, bits 8:0, ring size in 4 KB units, 1 to 256
   * - 0x090
     - ``PAYLOAD_BASE_LO``
     - RW
     - 0
     - ``payload_base[31:7]`` in bits 31:7, bits 6:0 read 0
   * - 0x094
     - ``PAYLOAD_BASE_HI``
     - RW
     - 0
     - ``payload_base[39:32]`` in bits 7:0
   * - 0x098
     - ``STATUS_BASE_LO``
     - RW
     - 0
     - ``status_base[31:5]`` in bits 31:5, bits 4:0 read 0
   * - 0x09C
     - ``STATUS_BASE_HI``
     - RW
     - 0
     - ``status_base[39:32]`` in bits 7:0
   * - 0x0A0
     - ``COMP_BASE_LO``
     - RW
     - 0
     - ``comp_base[31:3]`` in bits 31:3, bits 2:0 read 0
   * - 0x0A4
     - ``COMP_BASE_HI``
     - RW
     - 0
     - ``comp_base[39:32]`` in bits 7:0
   * - 0x0A8
     - ``COMP_LOG2``
     - RW
     - 1
     - ``comp_log2``, bits 3:0, ring of 2^n entries, 1 to 15
   * - 0x0AC
     - ``COMP_HEAD``
     - RO
     - 0
     - bits 15:0, entries written by the block, free running
   * - 0x0B0
     - ``COMP_TAIL``
     - RW
     - 0
     - ``comp_tail``, bits 15:0, entries consumed by software, free running
   * - 0x0C0
     - ``CH_ENABLE[4]``
     - RW
     - 0
     - ``ch_enable[32n+i]`` in bit i
   * - 0x0D0
     - ``CH_RESET[4]``
     - W1P
     - 0
     - reset request of channel 32n+i in bit i
   * - 0x0E0
     - ``CH_OVERFLOW[4]``
     - W1C
     - 0
     - sticky overflow of channel 32n+i in bit i
   * - 0x100
     - ``CH_PROFILE[16]``
     - RW
     - 0
     - ``ch_profile[8n+i]`` in bits 4i+2:4i
   * - 0x140
     - ``PROF_*``
     - RW
     - default profile
     - profile shadow, seven words
   * - 0x160
     - ``PROF_HOLD[4]``
     - RO
     - 0
     - holder counts of profiles 2n and 2n+1
   * - 0x180
     - ``MF_COEF[16]``
     - RW
     - 0
     - ``mf_coef[n]``, bits 11:0
   * - 0x200
     - ``ACQ_REF[16]``
     - RW
     - 0
     - ``acq_ref`` samples 4n to 4n+3, see below
   * - 0x300
     - ``CNT_EVT[13]``
     - CNT
     - 0
     - event counters, see below
   * - 0x340
     - ``CNT_BUSY_LO``
     - CNT
     - 0
     - engine busy cycles, bits 31:0
   * - 0x344
     - ``CNT_BUSY_HI``
     - CNT
     - 0
     - engine busy cycles, bits 47:32 in bits 15:0
   * - 0x348
     - ``CNT_ITER_BITS_LO``
     - CNT
     - 0
     - information-bit iterations, bits 31:0
   * - 0x34C
     - ``CNT_ITER_BITS_HI``
     - CNT
     - 0
     - information-bit iterations, bits 47:32 in bits 15:0
   * - 0x400
     - ``PROF_COPY``
     - RO
     - default profile
     - copy c of profile p at 0x400 + 0x40·p + 0x20·c, seven words each

Every other address answers with ``PSLVERR``, including the eighth word of
each profile block (offset 0x1C in the block).

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Bits
     - Field
   * - ``CTRL``
     - 0
     - ``ENABLE`` (``cfg.enable``). While it is clear, samples are dropped
       without being counted.
   * - ``CTRL``
     - 1
     - ``QUIESCE`` (``cfg.quiesce``), see "Reset, quiesce and idle"
   * - ``STATUS``
     - 0
     - ``IDLE``: ``QUIESCE`` is set, no AXI transaction is outstanding or
       about to start, and no channel reset, sample or token is left in the
       front end, see "Reset, quiesce and idle"
   * - ``STATUS``
     - 1
     - ``INIT_DONE``: the context initialization after reset has ended
   * - ``STATUS``
     - 4
     - ``COMMIT_PENDING``: a commit is waiting for the profile checker
   * - ``STATUS``
     - 6:5
     - ``COMMIT_RESULT`` of the latest commit: 0 none (also while pending),
       1 ``COMMIT_DONE``, 2 ``COMMIT_BUSY``, 3 ``COMMIT_INVALID``
   * - ``STATUS``
     - 10:8
     - ``COMMIT_PROF``, the profile named by the latest commit
   * - ``FEATURE``
     - 0
     - ``FADE_EN`` build parameter
   * - ``FEATURE``
     - 1
     - ``MAXSTAR_EN`` build parameter
   * - ``FEATURE``
     - 15:8
     - minor version, 0
   * - ``FEATURE``
     - 23:16
     - major version, 1

The fade and max* registers exist in every build. In the lean build their
values are stored and read back but not used.

Interrupts
~~~~~~~~~~

``o_irq`` is high while any bit of ``INT_STATUS & INT_ENABLE`` is set. It is
registered, so it follows ``INT_STATUS`` and ``INT_ENABLE`` in the same cycle
as a read of those registers would.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Name
     - Set by
   * - 0
     - ``JOB_DONE``
     - a completion entry was published (``COMP_HEAD`` advanced)
   * - 1
     - ``OVERFLOW``
     - a sample was dropped because the intake was full
   * - 2
     - ``RING_FULL``
     - a burst found its channel's ring too full at verification
   * - 3
     - ``PEND_DROP``
     - a burst was dropped because the queue and the pending slot were full
   * - 4
     - ``SPILL_ERR``
     - a spill write failed or staging overran
   * - 5
     - ``OUT_ERR``
     - a payload, status or completion write failed
   * - 6
     - ``FETCH_ERR``
     - a fetch read failed
   * - 7
     - ``COMMIT``
     - a commit finished with any result, including an immediate
       ``COMMIT_BUSY``
   * - 8
     - ``JOB_ABORTED``
     - a job was aborted by a channel reset

``OUT_ERR_IDX`` is loaded with ``COMP_HEAD`` in the cycle a job with a result
write error completes, before ``COMP_HEAD`` advances. It therefore holds the
ring index of that job's completion entry, which is the only record of an
error on the entry write itself.

Channels
~~~~~~~~

A write to ``CH_ENABLE`` that changes a channel's bit, from 0 to 1 or from 1
to 0, requests a reset of that channel. A 1 written to ``CH_RESET`` requests
the same reset. Each request is a one-cycle pulse of ``o_ch_reset`` for that
channel in the cycle after the write. "Channel reset" describes what it
does.

``CH_OVERFLOW`` bit i of word n is set when a sample of channel 32n+i is
dropped at the intake.

``CH_PROFILE`` selects the profile of each channel. fol_ingress reads it into
every token and fol_acq uses it when the channel detects a burst, so you can
rewrite it at any time. The new value
applies from the channel's next detection.

Profiles
~~~~~~~~

There are eight profiles. Each has two physical copies and a current-copy
bit (``cfg.prof_cur[p]``). You write a profile into the single set of shadow
registers and then commit it to profile p by writing p to ``COMMIT``.

.. list-table:: Profile words (shadow and copies)
   :header-rows: 1
   :widths: 10 12 12 66

   * - Offset
     - Name
     - Bits
     - Field of ``prof_t``
   * - 0x00
     - ``PROF_K``
     - 10:0
     - ``k``, information bits
   * - 0x04
     - ``PROF_FRAME``
     - 7:0
     - ``d``, data segment length in symbols
   * -
     -
     - 12:8
     - ``p``, pilot group length in symbols
   * -
     -
     - 21:16
     - ``lead_len``, lead group length in symbols
   * - 0x08
     - ``PROF_LEAD``
     - 31:0
     - ``lead_pat``, bit i is lead symbol i
   * - 0x0C
     - ``PROF_PILOT``
     - 15:0
     - ``pilot_pat``, bit i is pilot symbol i of every pilot group
   * - 0x10
     - ``PROF_CODE``
     - 4:0
     - ``gen0``, generator of the even coded bits
   * -
     -
     - 12:8
     - ``gen1``, generator of the odd coded bits
   * -
     -
     - 19:16
     - ``iter_limit``, iteration limit
   * - 0x14
     - ``PROF_QPP``
     - 11:0
     - ``f1``
   * -
     -
     - 27:16
     - ``f2``
   * - 0x18
     - ``PROF_VERIFY``
     - 15:0
     - ``verify_thr``, lead verification threshold

The shadow stores every field as written. A commit of profile p proceeds as
follows.

1. The target is the copy that is not current, c = 1 - ``prof_cur[p]``.
2. If the holder count of (p, c) is not 0 in the cycle of the ``COMMIT``
   write, the commit is refused at once. ``COMMIT_RESULT`` becomes
   ``COMMIT_BUSY`` in the next cycle and nothing else changes.
3. Otherwise ``STATUS.COMMIT_PENDING`` is set and the shadow goes to the
   profile checker in fol_ilv, which ends within 2·N + 8 cycles of its
   start (see Profile commit check). The check starts in the cycle after
   the access phase of the ``COMMIT`` write, and ``STATUS`` shows its
   result from the cycle after it ends.
4. If the checker accepts the profile, the shadow is written into copy c and
   ``prof_cur[p]`` becomes c in the same cycle. ``COMMIT_RESULT`` becomes
   ``COMMIT_DONE``.
5. If the checker rejects it, nothing changes and ``COMMIT_RESULT`` becomes
   ``COMMIT_INVALID``.

In both of the last two cases ``COMMIT_PENDING`` clears in the cycle the
result appears, and ``INT_STATUS.COMMIT`` is set. While a commit is pending,
writes of ``COMMIT`` and of the shadow answer with ``PSLVERR`` and are
ignored, so the checked profile is exactly the one written.

The checker accepts a profile when every one of these holds, with
N = 2(K + 20):

* 64 ≤ K ≤ 1,024 and K is a multiple of 8;
* f1 < N and f2 < N;
* 1 ≤ D and D ≥ 8·P, and P ≤ 16;
* 24 ≤ LEAD_LEN ≤ 32;
* the iteration limit is at least 1;
* the spilled stream, N + P·(⌈N/D⌉ - 1) symbols, is at most 2,352 long;
* π(j) = (f1·j + f2·j²) mod N is a bijection on 0 to N - 1.

A holder is a channel in a burst that captured a copy at detection. Each of
the 16 (profile, copy) pairs has an 8-bit holder count. It is incremented by
fol_acq at detection and decremented by fol_ingress when the channel gives
the copy back. Both can happen in one cycle. ``PROF_HOLD[n]`` shows the counts
of profiles 2n and 2n+1: copy 0 of profile 2n in bits 7:0, copy 1 in bits
15:8, and profile 2n+1 likewise in bits 23:16 and 31:24.

A channel that detects a burst in the cycle in which ``prof_cur[p]`` flips
captures the old copy, and that copy then has a holder. A later commit of p
is refused with ``COMMIT_BUSY`` until the burst ends.

After reset both copies of every profile and the shadow hold the default
profile below, and ``prof_cur`` is 0. Its patterns and verification threshold
are those the link measurements on the model were made with.

.. list-table:: Default profile
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Value
     - Note
   * - K
     - 64
     - N = 168
   * - D, P
     - 32, 4
     - 5 pilot groups, 188 spilled symbols
   * - LEAD_LEN
     - 24
     -
   * - lead pattern
     - 0x00B5A6C3
     -
   * - pilot pattern
     - 0x6
     -
   * - gen0, gen1
     - 23, 35 (octal)
     -
   * - f1, f2
     - 101, 42
     - a QPP bijection on N = 168 (f2 = 2·3·7 holds every prime factor of
       N, f1 is prime to N)
   * - iteration limit
     - 6
     -
   * - verification threshold
     - 0x4000
     - τ = 64/256 in the verification sum

Front-end settings and tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each setting drives the ``cfg_t`` field named in the register map. Its
meaning is given in the section of the unit that uses it. The acquisition
settings (``ACQ_THR`` and ``NOISE_SHIFT``) and the loop, fade and LLR
settings (``LOOP_GAIN`` to ``LLR_SCALE_MAX``) reset to the settings that the
link measurements on the model were made with. The tables and the
other settings reset to 0, so you must load them before enabling the block.

``LOOP_GAIN`` holds five 4-bit fields: ``carrier_kp`` in bits 3:0,
``carrier_ki`` in bits 7:4, ``carrier_kr`` in bits 11:8, ``timing_kp`` in
bits 19:16 and ``timing_ki`` in bits 23:20. They reset to 4, 10, 14, 6 and
10.

The reset values of ``FADE_SHIFT`` and ``FADE_SLOPE_MAX`` suit AWGN and slow
fading. For faster fading, load the values below for the Doppler spread that
the channels see. The fade compensation section explains the choice and
gives the measured burst error rates.

.. list-table:: Fade settings by Doppler spread (default profile)
   :header-rows: 1
   :widths: 30 35 35

   * - fd·T
     - ``FADE_SHIFT``
     - ``FADE_SLOPE_MAX``
   * - 0.001
     - 10
     - 0x100
   * - 0.003
     - 10
     - 0x000
   * - 0.01
     - 10
     - 0x000

``ACQ_REF[n]`` holds reference samples k = 4n to 4n+3, one byte each, sample
4n in bits 7:0. In the byte of sample k, bits 3:0 are ``acq_ref[k][0]``
(real part) and bits 7:4 are ``acq_ref[k][1]`` (imaginary part), both 4-bit
two's complement.

Memory layout
~~~~~~~~~~~~~

The four base addresses are 40 bits wide, split into a low and a high word.
Their low bits are fixed at 0, which gives these alignments: ``RING_BASE``
4 KB, ``PAYLOAD_BASE`` 128 bytes, ``STATUS_BASE`` 32 bytes and ``COMP_BASE``
8 bytes. With these alignments no result write crosses a 4 KB boundary.
The payload area needs 128·2^``COMP_LOG2`` bytes, the status area
32·2^``COMP_LOG2`` bytes and the completion ring 8·2^``COMP_LOG2`` bytes.

``COMP_HEAD`` and ``COMP_TAIL`` are 16-bit counters that wrap at 2^16. The
ring is full when (``COMP_HEAD`` - ``COMP_TAIL``) mod 2^16 ≥ 2^``COMP_LOG2``.
Change the ring registers only while the block is idle and the ring is
empty.

Counters
~~~~~~~~

Every counter resets to 0 and wraps. A write of any value to a counter
clears it. If the counted event occurs in the cycle of the clearing write,
the counter is loaded with that cycle's increment instead of 0.

``CNT_EVT[n]`` counts one event each, a count of 1 per cycle in which the
event occurs.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - n
     - Name
     - Counts
   * - 0
     - ``CNT_OVERFLOW``
     - samples dropped at a full intake
   * - 1
     - ``CNT_DETECT``
     - preamble detections
   * - 2
     - ``CNT_FALSE_ALARM``
     - detections that failed lead verification
   * - 3
     - ``CNT_RING_FULL``
     - bursts not stored because the ring was too full
   * - 4
     - ``CNT_PEND_DROP``
     - bursts dropped with the queue and the pending slot full
   * - 5
     - ``CNT_SPILL_ERR``
     - jobs with a spill error, including those then dropped at a full
       queue, which also count in ``CNT_PEND_DROP``
   * - 6
     - ``CNT_JOB_CREATED``
     - jobs created
   * - 7
     - ``CNT_ABORTED``
     - jobs aborted by a channel reset
   * - 8
     - ``CNT_FETCH_ERR``
     - jobs that met a fetch read error
   * - 9
     - ``CNT_JOB_DONE``
     - completion entries published
   * - 10
     - ``CNT_OUT_ERR``
     - jobs with at least one failed result write
   * - 11
     - ``CNT_EARLY_STOP``
     - jobs that stopped early
   * - 12
     - ``CNT_CRC_FAIL``
     - jobs completed as CRC_FAIL

``CNT_BUSY`` adds 1 in every cycle in which the decoder engine is busy.
``CNT_ITER_BITS`` adds K each time the engine finishes an iteration of a job,
so ``CNT_BUSY`` / ``CNT_ITER_BITS`` is the engine's cost in cycles per
information bit per iteration. Both are 48 bits wide. To read one
consistently, read the ``_LO`` word first. That read also copies bits 47:32
into a holding register, and a following read of the ``_HI`` word returns the
holding register. A write to either word clears the counter and the holding
register.

Sample intake and soft-symbol spill
-----------------------------------

fol_ingress takes samples from the channelizer, keeps the 128 channel
records and starts one slot token every 20 cycles. fol_spill sits at the other
end of the slot pipeline. It collects the LLRs of each verified burst, writes
them into the channel's ring in system memory with a header behind them, and
hands one job entry per burst to the decoder side.

Cycles in this section are counted from a slot edge, the rising clock edge at
which ``o_slot`` (``i_slot`` in fol_spill) is sampled high. Cycle 0 is the
first cycle after that edge, and ``o_slot`` is high again in cycle 19, so the
next slot edge ends cycle 19.

Ports
~~~~~

Both units run on ``i_clk`` with the synchronous active-low ``i_rst_n`` and
read the configuration fields they use on ``i_cfg`` (``ingress_cfg_t`` and
``spill_cfg_t``).

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Dir
     - Use
   * - fol_ingress ``i_s_axis_*``, ``o_s_axis_tready``
     - in, out
     - sample stream from the channelizer
   * - fol_ingress ``i_ch_reset[127:0]``
     - in
     - channel reset requests, one cycle per request
   * - fol_ingress ``o_slot``, ``o_tok``
     - out
     - slot pulse and the token for fol_acq
   * - fol_ingress ``i_wb_tok``
     - in
     - token leaving fol_spill, written back
   * - fol_ingress ``o_hold_rel_valid``, ``_prof``, ``_copy``
     - out
     - profile copy released by a channel
   * - fol_ingress ``o_evt_overflow``, ``o_evt_overflow_ch``
     - out
     - intake overflow, with its channel
   * - fol_ingress ``o_init_done``
     - out
     - initialization sweep ended
   * - fol_ingress ``o_idle``
     - out
     - the unit's part of ``STATUS.IDLE`` (see Idle)
   * - fol_spill ``i_slot``, ``i_tok``, ``o_tok``
     - in, in, out
     - slot pulse, token from fol_mf, token for write-back
   * - fol_spill ``o_aw_*``, ``o_w_*``, ``i_b_*``
     - out, out, in
     - AXI writes through the write arbiter (ID 0)
   * - fol_spill ``o_wr_priority``
     - out
     - the write arbiter starts no result write while it is high (see Writes)
   * - fol_spill ``o_job_valid``, ``i_job_ready``, ``o_job``
     - out, in, out
     - job entries to fol_jobq
   * - fol_spill ``i_free_valid``, ``o_free_ready``, ``i_free``
     - in, out, in
     - ring-space returns from fol_jobq
   * - fol_spill ``o_abort_valid``, ``o_abort_ch``
     - out
     - channel reset taking effect, one cycle
   * - fol_spill ``i_quiesce``, ``o_idle``
     - in, out
     - ``CTRL.QUIESCE`` and the unit's part of ``STATUS.IDLE``
   * - fol_spill ``o_evt_ring_full``, ``o_evt_pend_drop``, ``o_evt_spill_err``,
       ``o_evt_job_created``
     - out
     - counted events, one pulse each

Sample intake
~~~~~~~~~~~~~

TREADY is high exactly when the initialization sweep has ended
(``o_init_done`` high) and ``CTRL.QUIESCE`` is clear. It is low from the first
clock edge at which ``i_rst_n`` is sampled low, and it never drops for load.
Every transfer (TVALID and TREADY high) is one sample:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - TDATA[11:0]
     - I, two's complement
   * - TDATA[27:16]
     - Q, two's complement
   * - TUSER[6:0]
     - channel
   * - TDATA[15:12], TDATA[31:28]
     - ignored

A transferred sample is handled by the first rule that applies, with the
configuration as it stands in the transfer cycle:

1. ``CTRL.ENABLE`` is clear or the channel's enable bit is clear. The sample
   is dropped and not counted.
2. The intake FIFO holds 16 samples. The sample is dropped and counted as an
   overflow. A sample leaving the FIFO in the same cycle does not make room.
3. Otherwise the sample enters the FIFO.

An overflow is reported by a one-cycle pulse on ``o_evt_overflow`` with the
channel on ``o_evt_overflow_ch``, in the cycle after the transfer. fol_regs
counts it and sets the channel's sticky overflow bit. Samples already in the
FIFO are issued even if their channel is disabled afterwards.

The FIFO drains one sample per slot, faster than the 12.8 MS/s of 128
channels, and the channelizer must keep its stream within this pacing rule:
in any stretch of n consecutive cycles it sends at most 16 + floor(n / 25)
samples. It can therefore send 16 samples back-to-back, but on average no
more than one sample every 25 cycles. A stream within the rule never finds the
FIFO full, however many channels are reset and whenever, as long as no
channel sends twice within 22 slots (440 cycles). A sample waits at most 16
slots in the FIFO, so such a channel never finds its own token in flight.
A stream beyond either rule can fill the FIFO, and every sample that
then arrives is dropped and counted by rule 2 (``CNT_OVERFLOW`` and the
channel's bit in ``CH_OVERFLOW``). For example, 17 samples sent back-to-back
into an empty FIFO with no pick in the cycles of the second to the sixteenth
transfer lose the seventeenth.

Initialization sweep
~~~~~~~~~~~~~~~~~~~~

After ``i_rst_n`` the context RAM holds unknown data. In the n-th cycle with
``i_rst_n`` high (n = 0 to 127) fol_ingress writes the idle record to channel
n, and ``o_init_done`` rises in cycle 128. fol_spill clears its ring state in
the same 128 cycles. The idle record is all zeros.

Slot schedule
~~~~~~~~~~~~~

``o_slot`` is high for one cycle every 20 cycles. The first pulse is 19 cycles
after ``o_init_done`` rises (cycle 147 after reset), and the schedule then runs
freely, whatever the load or the quiesce bit. Each slot carries at most one
token on ``o_tok``, which is valid only in the cycle of the slot edge that
ends the slot.

In cycle 1 of every slot fol_ingress picks the token for the next slot edge by
the first rule that applies:

1. Sample. The FIFO is not empty and the channel of its oldest sample has no
   sample token in flight. The sample leaves the FIFO. If the channel has a
   reset pending, the token also carries the reset (``reset_ahead`` = 1) and
   the pending bit is cleared.
2. Reset. Some channel has a reset pending and no token of either kind in
   flight. The first such channel in round-robin order gets a reset token
   and its pending bit is cleared.
3. Nothing. The slot is empty (``valid`` = 0, every field 0).

Only the oldest sample is ever considered. It waits only while a sample token
of its own channel is in flight, and every sample behind it waits too. A
reset never makes a sample wait. A reset token goes only in a slot that no
sample can use, and a sample may follow its channel's reset token while that
token is still in flight.

A channel has a token in flight from the cycle 1 in which its token is picked
until the slot edge at which fol_ingress takes that token back from fol_spill
(see Write-back). That edge is five slots after the token leaves fol_ingress
in the default build and four in the lean build, so one channel can get a
sample token at most every six (lean: five) slots. A reset token and one
sample token of the same channel can be in flight together, the reset token
ahead.

Reset requests
~~~~~~~~~~~~~~

A request on ``i_ch_reset`` sets the channel's bit in a 128-bit pending
vector, and a request for a channel whose bit is already set is merged with
it. The pick of cycle 1 uses a snapshot of the vector taken at the end of
cycle 0, and rules 1 and 2 both see that same snapshot. A request raised in
cycle 19 of a slot or earlier is therefore in the snapshot of the next slot.
A request raised in cycle 0 is not, but if it merged into a bit that the
pick of cycle 1 clears, that pick serves it. Any other request raised in
cycle 0 or 1 waits for the following slot. In cycle 1 the pick clears its
bit first and a request of the same cycle then sets it, so a request raised
in cycle 1 of the slot whose pick clears the bit gives the channel a second
reset later.

A pending reset is picked by the first of these:

- The channel's sample is picked under rule 1. The token carries the reset.
- Rule 2 reaches the channel in round-robin order. Rule 2 serves one channel
  per slot without a sample, the first pending channel after the one that
  last got a reset token that has no token of its own in flight. The order
  wraps from 127 to 0, starts at channel 0 after reset, and is not moved by
  rule 1.

A channel whose own token is in flight when its request is seen is skipped
by rule 2 until that token is written back, up to six slots later (lean:
five). From then on its next pick of either kind serves the reset. The token
that carries the reset reaches fol_spill in the fifth slot after it leaves
fol_ingress (lean: fourth), at most 120 cycles after its pick (lean: 100),
and is written back at the end of that slot.

The pick latency therefore depends on the traffic. A live channel gets its
reset with its next sample, and a silent channel waits for its turn among
the pending channels in the slots that no sample uses. These bounds hold
from the cycle of the request to the pick:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Traffic
     - Pick within
   * - Every channel sends at 100 kS/s in channel order (12.8 MS/s, one
       sample every 25 cycles). The channel's next sample comes within one
       frame of 3,200 cycles and waits at most one slot in the FIFO.
     - 3,300 cycles
   * - Any stream within the pacing rule and any set of requests. A stretch
       of 16,000 cycles holds at least 128 slots without a sample, enough
       for rule 2 to reach every pending channel once, after a wait of up to
       21 cycles for the snapshot and 120 for the channel's own token.
     - 16,200 cycles
   * - No sample arrives (``CTRL.QUIESCE`` set, or every channel silent),
       the FIFO is empty and no token of a requested channel is in flight.
       Every slot serves one pending channel, so r channels requested
       together are all picked within 21 + 20·(r − 1) cycles.
     - 2,561 cycles for 128 channels

At 12.8 MS/s one slot in five has no sample. A group reset of live channels
is therefore served mostly by their samples, so the last channel of the
group gets its reset up to a frame after the request. Under quiesce the last
of 128 resets is written back up to 2,680 cycles after the request (lean:
2,660).

Because a sample token applies its reset before its sample, and a sample
behind a reset token in flight starts from the idle record, a reset always
goes ahead of every sample of its channel that had not been issued when the
request was seen.

Tokens
~~~~~~

fol_ingress fills these fields of ``fe_tok_t`` and sets every other field to
0:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Field
     - Sample token
     - Sample token with reset
     - Reset token
   * - ``valid``
     - 1
     - 1
     - 1
   * - ``is_reset``
     - 0
     - 0
     - 1
   * - ``reset_ahead``
     - 0
     - 1
     - 0
   * - ``ch``
     - channel
     - channel
     - channel
   * - ``prof_sel``
     - ``ch_profile[ch]`` at the slot edge
     - ``ch_profile[ch]`` at the slot edge
     - ``ch_profile[ch]`` at the slot edge
   * - ``sample``
     - I and Q of the sample
     - I and Q of the sample
     - 0
   * - ``rec``
     - the channel's record from the context RAM, or the idle record while
       the channel's reset token is in flight
     - the idle record
     - the idle record
   * - ``hold_in``, ``hold_in_prof``, ``hold_in_copy``
     - ``rec.common.hold``, ``prof_idx``, ``prof_copy`` of the stored record,
       or 0 while the channel's reset token is in flight
     - as for a sample token
     - the same fields of the stored record

A token that applies a reset carries the stored record's hold fields so that
a profile copy held by the reset channel is released when the token comes
back. A sample token behind a reset token in flight carries none, because
that reset token releases the copy. To fol_acq, fol_sync, fol_fade and fol_mf a sample token with
reset looks exactly like the first sample token after a reset token, because
it starts from the idle record. They pass ``reset_ahead`` on unchanged.
Because an idle record is in search mode, such a token never leaves fol_mf
with a symbol or a verify pass.

Write-back
~~~~~~~~~~

At every slot edge fol_ingress takes ``i_wb_tok``, the token leaving
fol_spill. If it is valid, its channel has no token of its kind (reset or
sample) in flight from that edge on, and its record is written into the context RAM at that edge: the idle
record for a reset token, the returned ``rec`` otherwise. If ``hold_in`` of
the returned token is 1 and the written record has ``common.hold`` = 0,
``o_hold_rel_valid`` pulses in cycle 0 with ``hold_in_prof`` and
``hold_in_copy`` on ``o_hold_rel_prof`` and ``o_hold_rel_copy``.

Idle
~~~~

``o_idle`` is high in a cycle exactly when all of these hold:

- no bit of the pending reset vector is set, and ``i_ch_reset`` is 0;
- no channel has a token of either kind in flight;
- the intake FIFO is empty;
- ``o_hold_rel_valid`` is low.

It depends on ``i_ch_reset`` in the same cycle because fol_regs raises the
request in the cycle after the access phase of the ``CH_RESET`` write, which
can be the setup phase of the next ``STATUS`` read. fol_top combines
``o_idle`` with the idle outputs of fol_spill, fol_jobq, fol_out and the
write arbiter into ``STATUS.IDLE``. ``o_idle`` does not depend on
``CTRL.QUIESCE``.

A channel's reset token is picked in cycle 1 of a slot and written back at
the slot edge 118 cycles later (lean: 98). When no other request, token or
sample is left, ``o_idle`` rises in the cycle after that edge, 119 cycles
after the pick (lean: 99), or one cycle later if the token releases a profile
copy. Under quiesce, with the intake empty and no token in flight, r
channels requested at once are picked one per slot by rule 2 within
21 + 20·(r − 1) cycles, so ``o_idle`` rises again between 20·(r − 1) + 121
and 20·(r − 1) + 141 cycles after the request (lean: 20 cycles fewer). For
requests raised in several cycles, the lower bound counts from the first of
them and the upper bound from the last. For all 128 channels that is at most
2,681 cycles (lean: 2,661). At the top level the request is raised in the
cycle after the access phase of the ``CH_RESET`` write, and a ``STATUS``
read returns the value of its setup phase.

Soft-symbol spill
~~~~~~~~~~~~~~~~~

fol_spill takes every token from fol_mf at the slot edge and passes it on to
fol_ingress unchanged. It reads these token fields: ``valid``, ``is_reset``,
``reset_ahead``, ``ch``, ``verify_pass``, ``sym_valid``, ``llr``, ``sym_idx``, ``sym_last``,
``snr_est``, ``isi_w``, ``llr_scale``, ``freq_est``, ``timing_est`` and
``rec.common`` fields ``prof_idx``, ``prof_copy`` and ``seq``. The profile of
a token is ``cfg.prof[prof_idx][prof_copy]``. fol_mf must deliver the symbols
of a verified burst in order with ``sym_idx`` = 0, 1, 2, ..., and mark the last
one with ``sym_last``. A token can carry ``verify_pass`` and the burst's first
symbol together.

Burst size
~~~~~~~~~~

With K, D and P from the profile, a burst spills

   N = 2·(K + 20),

   S = N + P·floor((N − 1)/D) when P > 0, S = N when P = 0,

symbols, where floor((N − 1)/D) is the number of pilot groups, one after every
data segment but the last. The burst's reservation is

   size = 1 + ceil(S/32)

ring units of 32 bytes: the header unit and the symbols rounded up to 32
bytes. The profile check keeps S at or below 2,352, so size is at most 75.

Ring layout
~~~~~~~~~~~

Channel c's ring starts at byte address ``RING_BASE + c·RING_SIZE·4096`` and
holds R = 128·``RING_SIZE`` units. Bits 11:0 of ``RING_BASE`` are ignored,
and a ``RING_SIZE`` of 0 makes every ring full. Ring positions count units
from the ring's start, modulo R. Change ``RING_BASE`` and ``RING_SIZE`` only
while every ring is empty.

fol_spill keeps, per channel, the write position W, the number of units in
use U (reserved and not yet returned) and the size of the burst being stored
(0 when none). After reset W = U = 0.

A burst that starts at position H occupies positions H to H + size − 1,
modulo R:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Position
     - Content
   * - H
     - 32-byte header
   * - H + 1 + m
     - symbols 32m to 32m + 31, one byte each, symbol index order in byte
       order

Each 16-symbol half (symbols 16j to 16j + 15) is one 16-byte write at byte 16
of the unit when j is odd and at byte 0 when j is even, so a write never
crosses 4 KB or the ring's end. The symbol byte is the 6-bit LLR sign-extended
to 8 bits (−32 to 31 give 0xE0 to 0x1F). Bytes after the last symbol in its
half are 0. Bytes after that half in the last unit are not written.

Reservation
~~~~~~~~~~~

At a token with ``verify_pass`` the burst is stored if both hold:

- size ≤ R − U;
- the channel is not busy (below).

The burst then starts at H = W. W advances by size modulo R, U grows by size
and the channel's error flag is cleared. Otherwise ``o_evt_ring_full`` pulses,
and the burst's symbols are ignored: nothing is written and no job is made. A
token with ``verify_fail`` changes nothing. A ``verify_pass`` while a burst is
being stored is ignored.

A channel is busy while a write of an earlier burst of the channel is waiting,
being sent or waiting for its response, or while its job entry is being
placed. This only makes a burst fail in practice when write responses are held
back for longer than a preamble.

Symbols and halves
~~~~~~~~~~~~~~~~~~

A symbol of a burst being stored is written into the channel's staging buffer
of 32 symbols, at ``sym_idx`` mod 32. A symbol with ``sym_idx`` ≥ S is not
stored and sets the error flag. Symbols of a channel with no burst being
stored are ignored. When a symbol with ``sym_idx`` mod 16 = 15
arrives, or the ``sym_last`` symbol, its half is queued for writing. Halves
and headers are written in the order in which they were queued, across all
channels.

A staging overrun occurs when a symbol with ``sym_idx`` mod 16 = 15 arrives
while the other half of the same channel is still queued, its data not yet
read for writing. It sets the error flag. The write queue holds 16 requests.
A half that finds it full is lost and sets the error flag. Neither happens
while the system keeps to the write bounds of section Writes.

Header
~~~~~~

At the ``sym_last`` symbol fol_spill queues the last half (if that symbol was
stored) and then the header, a 4-beat write at position H. The header is ``hdr_t`` of the package,
little-endian, with these fields:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - flags
     - bit 0: the error flag as it stands after this symbol, other bits 0
   * - ch
     - channel
   * - seq
     - ``rec.common.seq`` of the ``sym_last`` token
   * - num_syms
     - S
   * - k, d, p, lead_len
     - from the profile
   * - iter_state
     - bits 3:0 the iteration limit, bit 4 the lead pattern bit of symbol
       LEAD_LEN − 1, bit 5 that of symbol LEAD_LEN − 2, bits 7:6 zero
   * - gen0, gen1, f1, f2, pilot_pat
     - from the profile
   * - snr, isi_w, llr_scale, freq, timing
     - ``snr_est``, ``isi_w``, ``llr_scale``, ``freq_est``, ``timing_est`` of
       the ``sym_last`` token
   * - reserved
     - 0

Bits 5:4 of ``iter_state`` are the inner trellis's start state (p(n−1),
p(n−2)) at the first data symbol, 1 meaning p = −1. Header flag bit 0 is 0 for
every burst whose job entry has err = 0. For a burst with err = 1 it may be
either value, and the symbol area content is not defined.

The last half and the header need two free requests in the write queue and
one of eight header buffers. A buffer is taken when its header is queued and
freed when the write engine takes that header for sending. If the requests or
the buffer are not free, neither is queued. The job entry is then made at once
with err = 1, and the burst's earlier writes still complete.

Writes
~~~~~~

Every spill write has AWID 0, INCR, 8-byte beats (AWSIZE 3) and all byte
strobes set. A half is 2 beats (AWLEN 1) and a header 4 beats (AWLEN 3). Beat
b of a write carries bytes 8b to 8b + 7 of it, byte i in bits 8i + 7 to 8i.
fol_spill sends the address and data of one write at a time, and the next
write starts after the last beat and the address have both been accepted. At
most 24 writes wait for their response, at most 10 of them headers, and a
write is not started while it would exceed either limit. Write responses of
ID 0 return in order, so the response to the header write comes after every
other response of the burst.

The write path is sized for a burst end in every slot on all 128 channels.
As long as the system keeps to both of these bounds on the AXI manager port,
no half and no burst end finds the write queue or the header buffers full:

- the address of every write waits at most 3 cycles for AWREADY, and its
  data beats wait at most 3 cycles for WREADY in all (cycles in which AWVALID
  or WVALID is high and the matching ready is low);
- the response to every write is valid within 160 cycles (500 ns) of the
  handshake of its last data beat.

Every burst whose reservation succeeds then gets a job entry, and the entry
has err = 1 only after an error response or a symbol with ``sym_idx`` ≥ S.
Beyond the bounds, the queue and the header buffers hold up to eight burst
ends that the write channels have not yet taken. A half or a burst end that
finds them full makes its burst complete as SPILL_ERROR by the rules above,
and which burst that is depends on the timing of the write engine.

``o_wr_priority`` is high while four or more writes are queued or in the
write engine, both response limits above leave room, and ``i_quiesce`` is
low. The write arbiter then starts no result write of fol_out, so that
result writes cannot stretch the spill writes of a burst end past their
slot.

A response with BRESP bit 1 set (SLVERR or DECERR) sets the error flag of the
write's channel. fol_spill takes a response in every cycle, except a header
response while the previous job entry is still being placed.

Job entries
~~~~~~~~~~~

When the header write's response arrives, the burst's job entry is made:
``ch``, ``seq`` (as in the header), ``hdr_off`` = H, ``size``, ``err`` = the
error flag (including this response) and ``aborted`` (see Channel reset).
Entries are placed one at a time:

1. If no pending slot is occupied, the entry is offered on ``o_job`` for
   exactly one cycle. If ``i_job_ready`` is high in that cycle, it enters the
   queue.
2. Otherwise, if the channel's pending slot is free, the entry goes there.
3. Otherwise the burst is dropped: ``o_evt_pend_drop`` pulses, W moves back by
   size modulo R and U shrinks by size.

``o_evt_job_created`` pulses for cases 1 and 2, and ``o_evt_spill_err``
pulses for an entry with err = 1 in any case. A pending slot holds one entry
until the queue takes it.

While any pending slot is occupied, fol_spill offers the entry of one of them
and holds it on ``o_job`` until ``i_job_ready`` is high. It picks the occupied
slots in round-robin order, starting at the channel after the last one
admitted (channel 0 after reset). A new entry never overtakes an entry of the
same channel, and no new entry goes straight to the queue while any pending
slot is occupied.

Ring-space returns
~~~~~~~~~~~~~~~~~~

A return on ``i_free`` (channel, size) lowers the channel's U by size. W does
not change. ``o_free_ready`` is high when fol_spill can take a return, which
is at most one every three cycles. fol_jobq returns the jobs of a channel in
the order in which they entered the queue, so U never goes negative.

Channel reset
~~~~~~~~~~~~~

A reset token, or a sample token with ``reset_ahead`` set, arriving at
fol_spill pulses ``o_abort_valid`` with the channel
on ``o_abort_ch`` in cycle 18 after the slot edge at which fol_spill takes the
token. In that cycle:

- A burst being stored on the channel is discarded: W moves back by its size,
  U shrinks by its size and no job is made. Halves of it already queued may
  still be written.
- A job entry of the channel that waits for write responses, is being placed,
  or sits in the pending slot (including one being offered) gets
  ``aborted`` = 1. It still enters the queue and completes once as ABORTED,
  returning its space in order. If it is placed while the queue is full and
  the channel's pending slot is busy, it is dropped as any other entry
  (case 3 above) and gets no completion.

Every later token of the channel starts from the idle state.

Quiesce
~~~~~~~

While ``i_quiesce`` is high fol_spill takes no new write from its queue. A
write already taken from the queue is sent in full. Tokens, job entries, pending
admissions and returns go on as usual. ``o_idle`` is high when no write is in
progress and no response is outstanding.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - RAM
     - Organization
     - Content
   * - Context (fol_ingress)
     - 128 × 512
     - channel records
   * - Staging (fol_spill)
     - 256 × 96
     - one 16-symbol half of 6-bit LLRs per word
   * - Ring state (fol_spill)
     - 128 × 80
     - W, U, size of the burst being stored, pending slot (position, size,
       sequence, err, aborted)
   * - Header buffers (fol_spill)
     - 8 × 231
     - one header waiting to be written, its first 224 bits and the burst
       size

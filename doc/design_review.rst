Design review
=============

The plan was reviewed before design work by readers who had no part in it.
They worked concrete cases through it, recomputed its budgets and reported
only faults they could show. A second reading of the plan later added the
cases marked S1 to S6. Later changes of the architecture were reviewed the
same way before their RTL was written, and their rows carry the letter of the
change: J for the job entry, E for the engine schedule and its forward
memory, T for tracking, fade and LLR scaling, and A and AL for acquisition. The
rows AC belong to a coherent lead check for acquisition that was reviewed
and measured on a patched copy of the model but not built (see the README's
known issues). The rows M belong to the memory organization that fits the
RAMs into the macro budget (single-port working banks and job queue, any
number of words per register-file row, a short last row in flops, a lane mask
gated per macro row). Unlike the others, that change was reviewed after its
RTL was written. The rows F belong to the two-stage front end (coherent
hypothesis bank, strong-signal floor and lead verification). The rows L
belong to a loop schedule that was tried on a patched copy of the model
against the slips and not adopted (architecture document, section Loops
and slips). The rows D come from a reading of the finished specification
against the RTL. The rows I belong to the reset schedule of the intake, which
was changed after a fault found in the built design. The rows I2 to I7 come
from the review of the first proposed fix, which used aged requests, and were
answered by the schedule that was built. The rows I8 on come from a second
review of the schedule as built. The rows P belong to the pilot-anchored
carrier and timing loops. Their loop budget was reviewed before their RTL,
in its first version with one bandwidth (architecture document, section
Tracking loop budget), and the answers refer to the budget as revised. The rows G belong to the input range, the
burst gain of fol_sync and the unbiased floor level of fol_acq, reviewed
before their RTL was written. The rows W belong to the spill write path
sized for a burst end in every slot, reviewed before its RTL. Each row
gives the failing case, its severity, the fix or the reason for none, and the
test or run that shows it. A test named here that is not yet in the suite is
listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - R1
     - The track view needs about 448 bits at the narrowest widths, and at
       that record size the RAM total reaches about 164.5 kbit.
     - high
     - The record is 512 bits and spill staging drops to 32 symbols per
       channel. The total is 148,160 bits, a recorded deviation.
     - ``make ram-report`` (run in CI) lists every RAM by unit and fails
       above 160,000 bits
   * - R2
     - Add, compare, select, max* lookup, correction add and subtractive
       normalization in one cycle take about 3.95 ns at the slow corner.
     - high
     - Normalization and the max* correction are folded into the next
       step's carry-save branch add, leaving add, compare, select.
     - ``make synth`` timing of the default and the lean build (post
       synthesis only, not yet after layout)
   * - R3
     - At K = 64 with warm-up on every outer window the engine needs 12.1 to
       13.4 cycles per bit, and 14.4 with D = 8, P = 8.
     - high
     - Two inner recursions run in every cycle and a commit requires
       D >= 8·P. The outer forward pass runs one window ahead in a forward
       memory of two outer windows, and the last two outer windows are one
       backward pass without warm-up. The worst accepted case, K = 80 at
       D = 8, P = 1, takes 11.84 cycles, and K = 64 takes 11.69.
     - fol_siso cycle counters at K = 64 to 112, 256 and 1,024 at the
       smallest and largest pilot overhead, both builds (budget entries in
       ``dv/tests/siso``)
   * - R4
     - The inner forward pass and the warm-up read two windows in one cycle
       from a one-read store.
     - medium
     - A 64 x 13 input buffer, and alphas at 10 bits, within the budget.
     - fol_siso cycle counters, ``make ram-report``
   * - R5
     - 128 aligned channels peak in consecutive slots and each needs about
       32 CORDIC iterations.
     - medium
     - A pipelined CORDIC whose work spreads over the channel's following
       slots.
     - ``same_symbol`` in ``dv/tests/top`` (both builds)
   * - R6
     - With an all-zero pilot pattern given as alpha, the absolute sign of a
       pilot group depends on the parity of the data before it.
     - high
     - Patterns are PAM signs p, the transmitter picks alpha to produce
       them, and the inner trellis keeps only branches that produce them.
     - ``zero_pilot_pattern`` in ``dv/tests/top``
   * - R7
     - A 16-byte header puts data halves across 4 KB and across the ring's
       end.
     - high
     - 32-byte headers, 32-byte reservations, 4 KB ring base and size,
       16-byte halves, and fetch reads split at 4 KB and at the ring's end.
     - ``ring_wrap_and_returns`` in ``dv/tests/spill``, ``ring_wrap`` in
       ``dv/tests/top``, and the 4 KB assertions on the AXI port
   * - R8
     - A queued job decodes with a profile committed after its burst, and a
       commit mid-burst makes spill overrun its reservation.
     - high
     - Self-contained 32-byte headers, two profile copies, and commits only
       to the copy no channel holds.
     - commit tests in ``dv/tests/regs``, ``profile_commit`` and
       ``profile_commit_at_burst_edges`` in ``dv/tests/top`` (both builds)
   * - R9
     - A job's first iteration reads the previous job's extrinsics and
       decisions and stops early.
     - medium
     - The inner a priori is forced to 0 in iteration 1, and early stop is
       possible from iteration 2 on.
     - ``same_payload`` and ``early_stop_and_limit`` (both builds) in
       ``dv/tests/top``
   * - R10
     - Ring space of jobs that complete without a fetch is never returned.
     - high
     - A job returns its space in per-channel order when it leaves the
       queue side, fetched or not.
     - ``errors_and_flags`` and ``aborts_everywhere`` in ``dv/tests/jobq``,
       which check every ring return in order, ``spill_slverr``,
       ``axi_error_responses`` and ``channel_reset_in_decoder`` in
       ``dv/tests/top`` (both builds)
   * - R11
     - A burst ending on the cycle its channel is reset escapes the abort
       while waiting for its write responses or in the pending slot.
     - high
     - A reset aborts every job of the channel created before it takes
       effect, wherever the job is.
     - ``channel_resets`` and ``resets_of_pending_entries`` in
       ``dv/tests/spill``, ``aborts_everywhere`` in ``dv/tests/jobq``,
       ``channel_reset_in_burst`` and ``channel_reset_in_decoder`` in
       ``dv/tests/top`` (both builds, every place but the pending slot)
   * - R12
     - The checker accepts K = 1,032 and coefficient sets whose generator
       emits addresses beyond N.
     - high
     - The checker enforces the ranges of K, f1, f2, D and P and the symbol
       limit before the bijection check.
     - checker refusals in ``dv/tests/ilv``, ``regs_commit_real_checker``
       in ``dv/tests/regs``
   * - R13
     - A reset with AXI transactions outstanding leaves stale beats and
       responses.
     - medium
     - ``i_rst_n`` is also ARESETn of the manager, and a block-only reset
       must follow ``CTRL.QUIESCE`` and ``STATUS.IDLE``.
     - ``reset_mid_traffic``, ``reset_mid_traffic_first_cycle``,
       ``quiesce_then_block_reset`` and ``apb_setup_in_reset`` in
       ``dv/tests/top`` (both builds)
   * - R14
     - With mixed burst lengths at worst alignment, a channel sending short
       bursts loses bursts while its pending slot waits.
     - medium
     - No fix. The throughput target with equal bursts is met and a larger
       pending store costs SRAM. Drops are counted.
     - known issue in the README. ``make load-mixed`` counts 1 drop of
       channel 0 in ``CNT_PEND_DROP`` in each case, at the minimum guard (16
       bursts, all detected) and when channel 0 sends a burst every 5.84 ms
       (48-symbol guard, 14 bursts).
   * - S1
     - At Es/N0 = 20 dB the LLR saturates at 31 while the ISI weight keeps
       growing with the LLR scale, so the inner trellis flips symbols whose
       neighbours have the opposite sign.
     - high
     - The LLR scale is capped so the nominal amplitude stays inside the
       6-bit range, and the ISI weight follows the capped scale.
     - ``mf_saturation`` in ``dv/tests/mf``, ``saturated_llrs`` in
       ``dv/tests/siso``, ``llr_saturation`` in ``dv/tests/top``
   * - S2
     - A false detection before a true preamble overwrites the search
       history, and the real burst is missed.
     - high
     - See the acquisition section of the interface specification for the
       candidate rule.
     - ``acq_larger_peak_replaces`` and ``acq_preamble_like_noise`` in
       ``dv/tests/acq``, ``false_alarm`` in ``dv/tests/top``
   * - S3
     - Normalization against a state that the pilots made unreachable clips
       every metric and erases the known state.
     - high
     - The reference state follows a legal path through the known
       symbols.
     - ``short_burst_long_pilots`` (pilot group ending in -1, -1) and
       ``negative_isi_weight`` (start state -1, -1) in ``dv/tests/siso``
   * - S4
     - With a CRC initial value of 0, a blocked burst decodes to all zeros
       and passes the CRC.
     - high
     - The CRC starts at 0xFFFF, and the bit order and the absence of a
       final XOR are specified.
     - ``zero_data_llrs`` and ``early_stop_and_limit`` in ``dv/tests/top``
       (both builds) and the model test of all-zero LLRs
   * - S5
     - A new job overtakes its channel's pending job and frees ring space
       that the pending job still needs.
     - high
     - A new entry goes straight to the queue only when no pending slot is
       occupied.
     - ``pending_slots_and_drop`` and ``resets_of_pending_entries`` in
       ``dv/tests/spill``
   * - S6
     - A channel that stops receiving samples can never be reset, so it
       holds its profile copy and blocks commits.
     - medium
     - Pending resets use slots that have no sample, and any change of a
       channel's enable requests the same reset.
     - ``reset_tokens`` in ``dv/tests/ingress``, the enable tests in
       ``dv/tests/regs``, the enable changes of ``channel_reset_in_burst``
       and ``channel_reset_in_decoder`` in ``dv/tests/top``
   * - J1
     - With the result register held, a job that starts decoding takes the
       sequence number of the job at the head of the order queue, which may
       be an earlier job.
     - high
     - No fault. A job's start pops its own token, so the head at that
       moment is the job itself, and its channel and sequence number are
       captured together.
     - ``fetch_split_and_iterations`` and ``errors_and_flags`` in
       ``dv/tests/jobq`` with stalled results, the ``jobs_once`` proof
   * - J2
     - A lost-final entry placed in a pending slot takes the sequence number
       of the last header response.
     - medium
     - No fault. The lost-final entry is copied whole into the placement
       register, sequence number included, before it goes to the slot.
     - ``lost_finals_pending`` in ``dv/tests/spill``
   * - J3
     - The flop count of the sequence-number change leaves out the head
       entry and its order token.
     - low
     - Corrected to 256 added flops. The change adds 3,072 bits of SRAM.
     - ``make ram-report``
   * - E1
     - The merged last outer pass writes decision window L before window
       L-1, and the held window is cleared if the next half starts before
       fol_ilv has flushed it, so the CRC misses the CRC bits.
     - high
     - fol_jobq starts no half before ``o_outer_done``, which the decoder
       section now states, and fol_ilv asserts that no outer result is
       pending at ``i_half_start``.
     - ``a_start_after_result`` in every fol_ilv and top-level run,
       ``crc_and_repeat_flags`` in ``dv/tests/ilv`` with the merged order
   * - E2
     - The outer half is longest per bit when its last window is short, so
       K = 64 is not the worst size.
     - low
     - Measured. K = 80 (last outer window of 4 steps) at D = 8, P = 1 is
       the worst case at 11.84 cycles.
     - ``short_sizes_most_pilots`` in ``dv/tests/siso``
   * - E3
     - With the forward memory in two 1R1W RAMs, a warm-up beside a
       backward pass would need two reads of one RAM in a cycle.
     - high
     - No fault. Warm-ups read the input buffer, and only the one backward
       pass that issues at a time reads the forward memory.
     - ``a_one_bwd`` in fol_siso_dp, the whole ``dv/tests/siso`` suite
       bit-exact in both builds
   * - T1
     - With a slope enabled, the fade loop's slope gain does not scale with
       the group spacing: FADE_SHIFT 5 with a smoothing shift of 1 is damped
       at D = 32, P = 4 and diverges at D = 128, P = 4, and g saturates.
     - high
     - The slope is off at reset (clamp 0), and the interface specification
       gives the stable range of ``fade_gain`` and ``fade_shift`` against
       D + P. The shift is not derived from the profile in hardware.
     - ``test_fade_group_update_is_smoothed`` in
       ``dv/tests/model/test_model_track.py``; slope settings in
       ``dv/tests/fade``
   * - T2
     - Narrowing kp and ki while kr stays fixed erodes the stability margin
       of the third-order carrier loop.
     - high
     - The rate shift narrows with the others (kr + 3 per step), so the
       margin kr + 8 − kp − ki stays 8 at the reset values. The clamp of the
       rate integrator resets to 64.
     - ``test_carrier_loop_narrows`` in the model tests, bit-exact
       ``dv/tests/sync``, ``doppler_rate_max`` in ``dv/tests/top``
   * - T3
     - A large smoothing shift with the slope on leaves the fade loop
       undamped, and above 13 the estimate is never corrected.
     - medium
     - The specification limits ``fade_gain`` to 0 to 3 with a slope. With
       the slope off the loop is first order and stable for every shift.
     - ``test_fade_group_update_is_smoothed``
   * - T4
     - The decoder's max* table is not rescaled for LLRs in quarter steps.
     - medium
     - Software loads the table for metrics in half quarter-steps (the link
       measurements use 5, 4, 4, 3, 2, 2, 2, 1). The reset value of
       ``MAXSTAR`` and the table range belong to the decoder.
     - ``make link-fixed`` with ``--llr-unit 4``
   * - T5
     - Floor shifts in the fade update leave a dead zone, so a slope of −1
       or a small gain offset is never corrected.
     - low
     - Both shifts of the group update round to nearest.
     - bit-exact ``dv/tests/fade``, ``test_fade_estimate_noiseless_level``
   * - T6
     - The rule for the loop steps was given twice, once as bits of
       sym_cnt, and the two disagree for eight symbols.
     - low
     - One rule, two comparisons of sym_cnt against 136 and 264.
     - ``test_carrier_loop_narrows``
   * - T7
     - The reset value of ``LLR_SCALE_MAX`` was stated twice and one
       reading gives 0, which zeroes every LLR.
     - low
     - It resets to 96.
     - ``test_reset_settings_match_header``, the register reset tests
   * - T8
     - G, not the accumulator, clips at 4,095 when the mean term passes 64,
       which a strongly positive pilot pattern at the q clamp can reach.
     - low
     - No change. It needs interpolants near four times the nominal level,
       where the matched-filter history saturates first.
     - none
   * - T9
     - With a slope, G is compared with h (P − 1)/2 symbols after its
       centre, so a ramp leaves a lag.
     - low
     - No change while the slope is off at reset. The specification states
       the lag.
     - none
   * - T10
     - With P of 1 or 2 the group estimate carries data ISI of up to 27°
       that does not fall with SNR.
     - low
     - Edge pilots are used only with smoothing (``fade_gain`` above 0),
       and the specification asks for a shift of 2 or more with such
       profiles. The reset shift of 3 averages the error over groups.
     - ``test_single_pilot_groups_update_the_estimate``
   * - A1
     - With the coherent frequency-step metric, bursts that follow each
       other closely never show the estimate a noise-only sample, while
       every capture sample still updates it through the clip, so the
       noise estimate ratchets up by 0.39% per burst.
     - high
     - The coherent metric did not land (see A3). The landed rule leaves
       the estimate alone after a clean start out of a burst until fill'
       reaches 128, so bursts at the minimum guard never update it.
     - ``test_back_to_back_minimum_guard``, ``minimum_guard`` in
       ``dv/tests/top``
   * - A2
     - A step rise of the background above the threshold makes every
       sample cross, and with a clip at twice the estimate it takes about
       500 false alarms to catch up.
     - medium
     - The clip did not land. Without it a capture sample moves the
       estimate by (256·M − Nx) >> noise_shift, as before.
     - none
   * - A3
     - The lead check passes almost every noise candidate, so each false
       alarm costs the lead hold, verification and 64 samples of history,
       which the first miss budget left out.
     - medium
     - Not fixed. The coherent metric was measured on the whole front end
       with noise lead-ins, where it missed 1.5% to 3.8% at Es/N0 = 0 dB
       and committed early on correlation sidelobes of strong bursts at the
       edge of the frequency range, so it did not land. The missed-burst
       target is a known issue.
     - measured on the model, see the acquisition section of the
       interface specification
   * - A4
     - The rotation operand of the coherent metric needs +128, which an
       8-bit operand reads as −128.
     - low
     - The operand was 9 bits wide. The coherent metric did not land.
     - none
   * - A5
     - The power, maximum and noise update of the coherent metric each
       took more than one cycle at 320 MHz as scheduled.
     - low
     - The powers were registered before the maximum and the noise
       difference before the shift. The coherent metric did not land.
     - none
   * - A6
     - A NOISE_SHIFT below about 6 lets the rising edge of a preamble raise
       the estimate above the peak's metric.
     - low
     - No change. The specification recommends the reset value of 8.
     - none
   * - A7
     - The kept estimate is stale after ``ACQ_REF`` changes, because its
       scale follows the reference energy.
     - low
     - No change. The specification asks you to reset the channels after
       loading a new reference.
     - none
   * - A8
     - After a reset, a burst whose preamble overlaps the warm-up raises
       the short warm-up estimate, so the first detection can come later
       than 128 samples.
     - low
     - No change. The specification states that detection after a reset
       waits for fill' = 128 and for a settled estimate.
     - ``one_channel_clean`` and ``interleaved_awgn`` in ``dv/tests/top``
   * - A9
     - A threshold chosen from short noise lead-ins sits on a transient of
       the estimate.
     - low
     - The figures in the specification come from lead-ins of 300 to 600
       samples after the warm-up.
     - measured on the model
   * - AL1
     - A capture on a partly filled history can be a sidelobe of a preamble
       that starts after the clean start, and it is decided before that
       preamble peaks (a burst one minimum guard after a failed
       verification).
     - high
     - No change. With the real preamble and reference, clean starts 8, 16,
       24 and 40 samples ahead of a 14 dB burst (300 bursts each) missed
       none, with detection from fill' 32 as with detection from fill' 64.
     - ``test_clean_start_in_a_preamble_still_detects``,
       ``acq_clean_start_in_preamble``, ``dv/tests/load``, ``make load``
   * - AL2
     - A capture at the first evaluated sample (fill' 32) takes
       cand_minus = 0, so a preamble that peaked there commits with up to a
       sample of timing error.
     - medium
     - The first sample evaluated after a clean start never crosses, so the
       neighbour is captured with the peak as cand_minus and the parabola
       clamps half a sample toward it.
     - ``test_clean_start_in_a_preamble_still_detects`` (31 and 32 samples
       lost), ``acq_clean_start_in_preamble``
   * - AL3
     - After a missed burst the data commits again and again, and the
       strict rule passes about half of these candidates, so the next burst
       one minimum guard later is often lost too.
     - medium
     - No change. The specification states it and limits the guard claim to
       a received burst.
     - ``dv/tests/load``, ``make load``
   * - AL4
     - The loose factor of 6 drops more real bursts near 0 dB than the
       factor of 4 (1.3% against 0.5% at 1 dB on a simplified model).
     - medium
     - Kept, because the factor 4 passed a noise candidate of the reduced
       load case that then verified on the next preamble. End to end the
       model missed 293 of 1,280 bursts at 1 dB against 295 before. The
       specification states the loss.
     - measured on the model
   * - AL5
     - The missed-burst figures are far from the 1% requirement.
     - medium
     - The specification states the gap. It stays a known issue.
     - ``make link-sync``
   * - AL6
     - The warm-up shift gives weights 2^−floor(log2 n), not 1/n, so it is
       not exactly the running mean.
     - low
     - The specification calls it a power-of-two approximation.
     - ``test_warm_up_estimate_is_a_running_mean``
   * - AL7
     - A partly seen preamble gives a frequency estimate up to about 10%
       low.
     - low
     - No change. The specification states the bias.
     - none
   * - AL8
     - The range of preambles detected across a clean start was not
       derived.
     - low
     - The specification gives 31 samples and the metric loss, and says
       that the detection rate there is not measured.
     - none
   * - AC1
     - The coherent lead check with ``VERIFY_THR`` 0x1000 still misses about
       4.4% of bursts at Es/N0 0.79 dB, against at most 1%, and no setting
       it lists reaches 1%.
     - high
     - Agreed, and the change was not built. The remaining shares would
       need verification on more symbols, more detection margin and a
       carrier loop that does not slip at the start.
     - model study, 2,000 paired bursts (27.75% today, 4.55% with the
       change) and 5,000 bursts (4.82%)
   * - AC2
     - False jobs on noise blind the channel for a whole burst, which the
       missed-burst figure from short noise lead-ins leaves out.
     - high
     - Agreed. The blind time is about 0.66% today (verify failures) and
       0.63% with the change (false jobs), and ``ACQ_THR`` 64 or a sign
       test for verification were rejected for it.
     - model study, 4.77 million noise samples
   * - AC3
     - Several compared figures differ by fewer bursts than 1,000 bursts
       can resolve.
     - medium
     - The decision figures were measured again on 2,000 paired bursts and
       the bound at the same ``VERIFY_THR``.
     - model study
   * - AC4
     - A profile commit while a candidate is held mixes two lead patterns in
       one sum and gives a phase half a cycle off.
     - medium
     - A capture records the profile index and copy, and a held candidate
       is dropped when either changes.
     - not built
   * - AC5
     - LEAD_LEN below 24 gives a negative threshold, an empty sum and an
       11-bit constant.
     - medium
     - The lead formulas clamp LEAD_LEN to 24 to 32, which the profile
       check already requires.
     - not built
   * - AC6
     - The slot schedule has no spare cycle and two CORDIC rows disagree.
     - medium
     - Each CORDIC is stated as a pre-step plus 14 iterations, and the phase
       carry is split over two cycles so that the token is final in cycle
       19.
     - not built
   * - AC7
     - The threshold was described per sample pair instead of per sample.
     - low
     - Reworded.
     - none
   * - AC8
     - Quoted shares disagree with the tables.
     - low
     - The table values are quoted.
     - none
   * - AC9
     - The lead sum's phase origin was checked for one preamble only, and is
       half a cycle off when bit 31 of the preamble is 1.
     - low
     - The quarter turns are taken from the lead symbol's own PAM phase,
       which holds for every preamble. Checked at 20 dB for three preambles
       of both parities.
     - model study
   * - M1
     - The fetch takes only ``ring_base[..:12]``, so a ring base with any of
       bits 11:0 set would be read 2 KB low while fol_spill writes at the
       full base.
     - none
     - No fault. ``RING_BASE_LO`` bits 11:0 read 0 and cannot be written, so
       every ring base is 4 KB aligned (register specification).
     - ``dv/tests/regs`` (access types and reset values)
   * - M2
     - The documents do not say when a single-port working bank may be
       refilled after an abort. If the bank of an aborted job were freed
       while the engine still reads it, the next job's beats and the
       engine's reads would meet on one port and beats would be lost.
     - medium
     - A bank is refilled only when no decode owns it, and the assertions
       ``a_bank_one_port`` and the fetch-into-decoded-bank check in fol_jobq
       fire on any write to a bank in a cycle the engine reads it. The job
       queue section of the specification now states the rule.
     - ``dv/tests/jobq`` and the top-level reset and abort tests, with the
       assertions bound
   * - M3
     - A single-port macro reloads its output on a write, while the
       behavioral wrapper holds the last read data through a write. A unit
       that uses read data after a later write to the same RAM would work in
       simulation and fail on the macros (for example a head read of the job
       queue followed by a push).
     - medium
     - Fixed. Read data of every wrapper is valid only in the cycle after
       the read (architecture document, read timing), and the mapping needs
       nothing more of a macro. fol_ingress was the one user that relied on
       a held output. It read the context record 17 cycles before the slot
       edge and now reads it in the cycle before. The head read of the job
       queue and the admission of a pending slot already took their data in
       the cycle after the read. In simulation the wrappers and the macro
       models show pseudo-random data in every other cycle, and every user
       asserts that it takes read data only in that cycle.
     - every unit and top-level test with the scrambled read data,
       ``dv/tests/ram``, and ``test_top_macros``, ``test_resets_macros`` and
       ``test_load_ci_macros`` on the macro-mapped default and lean builds.
       A copy of the RTL with the old read phase of fol_ingress fails every
       ``dv/tests/ingress`` test.
   * - M4
     - The interface specification does not say that a push and the head
       read of the job queue share one port, that the push wins and that the
       head read follows one cycle later.
     - low
     - No fault at the ports (a full queue, 63 entries with a push against a
       head read, and a push every cycle were worked with no lost entry and
       no deadlock). The job queue section of the specification now states
       the order.
     - ``dv/tests/jobq``
   * - M5
     - The synthesis document still described the extrinsic store on five
       ``fakeregfile_64x64`` and an ungated lane mask with +1,655.8 ps of
       slack.
     - low
     - The RAM inventory is that of ``make ram-report``, and the area and
       timing tables were measured again by ``make synth`` on the RTL with
       the new mapping and the gated lane mask.
     - ``make ram-report``, ``make synth``
   * - M6
     - The header bits that fol_jobq keeps (``HDR_READ_MASK``) include the
       whole K, spilled-count, f1 and f2 fields, while the job queue section
       says their bits above 10:0 and 11:0 are ignored, so a header with a
       high bit set could end as FETCH_ERROR against the specification.
     - low
     - Fixed in the RTL, because the specification and the model ignore
       those bits. ``HDR_READ_MASK`` keeps bits 10:0 of K, 11:0 of the
       spilled-symbol count and 11:0 of f1 and f2, so the header check sees
       only the bits the decoder uses. The jobs section now says so.
     - ``header_high_bits`` in ``dv/tests/jobq``
   * - F1
     - A burst that is not received (no preamble, another profile's lead, a
       burst missed or passed over in a blind time) leaves search running
       over its data, and the floor level F followed its level. A second
       burst at the 8-symbol guard was then checked against a low floor, and
       values 17 to 59 samples ahead of its peak committed early. With both
       bursts at 20 dB and ±0.02 cycle per symbol, 111 of 200 second bursts
       were lost behind a burst with no preamble and 106 of 200 behind
       another profile's lead (K = 64).
     - high
     - F follows the level at ``noise_shift`` only while L² ≤ 2·F², and
       otherwise at a fixed shift of 15 on an accumulator with 7 more
       fraction bits (``noise_frac``). Over the longest burst F covers at
       most 13.5% of the way to its level, which keeps the floor above the
       values ahead of the next peak (the argument is in the early-commit
       section of the architecture document).
     - ``make link-acq-behind`` on the same bursts: 1 and 1 of 200 lost,
       and early commits down from 115 and 122 to 1 and 0. At K = 1,024,
       6 of 80 lost against 76, which the README lists as a known issue.
       ``dv/tests/model/test_acq_behind.py``
   * - F2
     - A weak burst at the 8-symbol guard behind a strong received burst was
       missed, because the level estimate still held the first burst's
       level at the second burst's peak. The floor rose above the peak and
       the 2-bit history turned into signs only. At Es/N0 0.8 dB and
       offsets of 0 and ±0.02 cycle per symbol, 37 of 300 weak bursts were
       lost behind 20 dB and 50 of 300 behind 30 dB (K = 64).
     - high
     - At a clean start the level estimate restarts from F and holds for
       the first seven samples, which cover the rest of the guard tone.
     - ``make link-acq-behind`` on the same bursts: 19 and 12 of 300 lost,
       against 13 of 300 for the weak burst with nothing ahead of it.
       ``dv/tests/model/test_acq_behind.py``
   * - F3
     - The phase tolerance of verification left out the neighbour term
       R1·(p(n + 1) − p(n − 1)) in Q, which enters the sum through the magnitude of Q, so
       the noise-free sum and the phase limit were overstated.
     - low
     - The verification section states the sum and the phase limit with
       the term, and the budget line names it. Subtracting the known term
       from Q in the lead was tried on the model and left the ratio of the
       sum's mean to its spread unchanged at the operating point, so the
       sum is kept as it was.
     - none (a restatement)
   * - F4
     - The frequency written at detection reaches 44,040,192 units of
       2^-32 cycle per sample, which is ±0.0205 cycle per symbol, not the
       stated ±0.0214.
     - low
     - The figure is corrected in the detection section.
     - none (a restatement)
   * - F5
     - The floor was said to stay under the main peak by 2.7 dB or more.
       At the operating point it is 2.6 dB under the typical peak and
       1.3 dB under the smallest.
     - low
     - The early-commit section gives both margins, at the operating point
       and over all γ.
     - none (a restatement)
   * - L1
     - The schedule's slip count left out failures without a phase or timing excursion, which narrows the figure that the requirements define (a detected burst that fails with the loops and decodes with ideal synchronization). On 782 detected bursts that is 7 (8.9e-3), not 2.
     - high
     - The slip figure stays the requirements' one. ``make link-sync`` and ``make link-sync-paired`` count it that way, and excursions are only a diagnosis.
     - ``make link-sync-paired``
   * - L2
     - A pilot carrier term weighted by four gives one update a phase gain of 0.25 while kp is 4, against a limit of about 0.255 set by the loop delay of about 5.7 updates. A phase step meeting a group of four pilots overshoots by 44 %, and at P = 16 a saturated group moves the phase by half a cycle.
     - high
     - Schedule not adopted. A later weight must leave the phase gain of a group inside the limit.
     - none (the schedule is not in the design)
   * - L3
     - Any non-zero timing integral gain is unstable with the loop delay (timing_ki = 10 at kt = 7 grows by 1.0018 a symbol), so the advice to set it for a clock offset was unsafe.
     - high
     - Schedule not adopted.
     - none (the schedule is not in the design)
   * - L4
     - The rule kr + 8 > kp + ki ignores the loop delay. kp = 2, ki = 10 and kr = 14 meet it and are unstable.
     - medium
     - Schedule not adopted. A later rule must count the delay.
     - none (the schedule is not in the design)
   * - L5
     - Bursts below K of about 100 never reach the narrowed stages, and the paired runs were made at K = 1,024 only.
     - medium
     - Schedule not adopted. A later schedule must be measured at K = 64 too.
     - none (the schedule is not in the design)
   * - L6
     - With the timing integrator off, the timing field of the status record stays 0.
     - medium
     - Schedule not adopted.
     - none (the schedule is not in the design)
   * - L7
     - The rate update rounds down, so the rate integrator drifts towards its negative limit (mean −0.44 a update at kr = 17).
     - low
     - Not checked on the present loops, which were not part of the review.
     - none
   * - D1
     - A write to ``PREAMBLE`` (0x040) changes nothing, because no unit reads
       the field and detection uses ``ACQ_REF`` alone, while the
       specification presented it as the preamble pattern with a default
       that the reset value did not have.
     - medium
     - The register is removed. The requirements ask for a programmable
       preamble, which ``ACQ_REF`` provides. 0x040 is reserved and answers
       with ``PSLVERR``, and the field, the header entry and the model's
       register write are gone.
     - ``regs_undefined_addresses`` in ``test_regs_top.py``,
       ``apb_port_bits`` in ``test_ports.py``
   * - D2
     - The outer metric range of the default generators at ±31 was said to
       be checked by ``dp_range_bmc``, but within its depth of 6 only one
       outer step from the reset metrics reaches the ACS stage, and three
       steps first reach it at step 10.
     - medium
     - The documents now say that nothing checks that range at full width,
       and why.
     - cover points on a copy of ``dp_range``, run by hand
   * - D3
     - A job of a reset channel that waits for its spill writes is dropped
       with no ABORTED completion when the queue is full and the channel's
       pending slot is busy, against the top-level rule that every such job
       completes once.
     - medium
     - The top-level specification states the exception and that
       ``CNT_PEND_DROP`` shows it. The RTL is unchanged, because a
       guarantee needs a second pending slot or holding the entry back. It
       is a known issue.
     - ``reset_entry_dropped_at_full_queue`` in ``test_spill.py``
   * - D4
     - ``CNT_SPILL_ERR`` counts an entry with a spill error that is then
       dropped, which the register definition (jobs created with a spill
       error) left out.
     - low
     - The definition now includes dropped entries, which count in both
       ``CNT_SPILL_ERR`` and ``CNT_PEND_DROP``.
     - ``reset_entry_dropped_at_full_queue`` in ``test_spill.py`` (a
       dropped entry with an error pulses both events)
   * - D5
     - The register section gave the profile check as up to about 2,200
       cycles, while the checker clears N map bits and then runs N
       generator steps (4,181 cycles for a legal profile at K = 1,024).
     - low
     - Both sections give the bound 2·N + 8 cycles.
     - ``commit_check`` in ``test_ilv.py``
   * - I1
     - A reset of many channels at once under full load drops samples of channels that were not reset. A sample whose channel has a reset pending holds the FIFO until round robin reaches that channel and its reset token comes back, and reset tokens fill the blocked slots with the next channels of the stream. At 12.8 MS/s six requests for channels 0 to 31 dropped 41 samples of channels 34 to 61, and six for all 128 channels dropped 458.
     - high
     - A sample token carries its channel's pending reset (``reset_ahead``) with the idle record. Reset tokens of their own go only in slots that no sample can use, and a sample may follow its channel's reset token in flight, starting from the idle record.
     - ``test_ingress_reset_load`` (requests for 32, 64 and 128 channels at six stream and slot phases) in ``dv/tests/ingress``
   * - I2
     - With aged requests, a group of channels that starts sending again one to two frames after its requests (``CH_ENABLE`` cleared and set, or resets under quiesce) meets reset tokens just ahead of the stream and drops up to 15 samples.
     - high
     - Requests are not aged. A reset token in flight no longer holds its channel's next sample, so no reset token can stall the FIFO.
     - ``restart_group_after_enable`` and ``restart_all_in_groups`` in ``test_ingress_reset_load``
   * - I3
     - Aged requests delay the reset of a silent channel by 3,217 to 6,424 cycles, so a job that ends as the channel is reset can complete as OK.
     - high
     - No ageing. A reset goes in the first slot after the request that has no sample or carries a sample of the channel. The latency of an isolated request is as before, and the interface specification states the rule. That rule left out two waits, which row I9 corrects.
     - ``channel_reset_in_burst`` and ``channel_reset_in_decoder`` in ``dv/tests/top`` (both builds)
   * - I4
     - Counting reset-carrying samples toward the reset-token bound of ``reset_tokens`` would ease the test, and requests near its end were never checked.
     - medium
     - The counts are kept apart with the bound on reset tokens unchanged, and the test drains and checks that every request was served.
     - ``reset_tokens`` in ``dv/tests/ingress``
   * - I5
     - The proposal left open which bits a pick clears and what a request raised in the clearing cycle does.
     - medium
     - One pending vector as before. The pick clears the bit first and a request of the same cycle then sets it, stated in the interface specification and followed by the model and the RTL.
     - ``reset_tokens`` in ``dv/tests/ingress`` (requests on every cycle of the slot)
   * - I6
     - No limit on the burstiness of the sample stream was stated, so the FIFO's margin was undefined. 17 back-to-back samples can overflow without any reset.
     - low
     - The intake section states the pacing rule (at most 16 + floor(n / 25) samples in n cycles) and the overflow beyond it.
     - ``pacing_sixteen_back_to_back`` and ``pacing_seventeen_back_to_back`` in ``dv/tests/ingress``
   * - I7
     - A token with ``reset_ahead`` that made a detection would return holding a copy and suppress its release. The burst-end cover point saw only reset tokens.
     - low
     - Assertions in fol_spill and fol_ingress that such a token carries no symbol, verify pass or captured copy. ``c_reset_at_burst_end`` accepts either kind of reset.
     - ``resets_with_samples`` in ``dv/tests/spill``, assertions on in every test
   * - I8
     - A group reset under load picks the reset of a live channel only with its next sample or in its round-robin turn, so channel 31 of a ``CH_RESET`` write for channels 0 to 31 at 12.8 MS/s is picked 3,133 cycles after the request. A burst that ended at the request can complete as OK, while the specification promised ABORTED.
     - high
     - The guarantee is narrowed to jobs that have not completed when the reset takes effect, with the delay bounded by the pick bounds plus 120 cycles (3,420 cycles with every channel live at 12.8 MS/s). Listed in the README's known issues. No top-level test of a group reset at full load was added.
     - ``test_ingress_reset_load`` in ``dv/tests/ingress`` checks the pick latency of every reset against the bounds, both builds
   * - I9
     - The specification said a reset goes in the first slot with no sample or a sample of the channel. It left out the round-robin wait among pending channels and the wait for the channel's own token, so 123 to 127 of 128 resets at full load were picked later than it said. Nothing measured the latency.
     - medium
     - The intake section states the pick rules and bounds of 3,300 cycles with every channel live at 12.8 MS/s, 16,200 under the pacing rule and 2,561 for 128 channels with no samples. The interface's channel reset section refers to them.
     - ``test_ingress_reset_load``, whose group-reset, restart and quiesce cases check every pick against its bound, both builds
   * - I10
     - A request in cycle 0 that merges with a pending bit is served by the pick of cycle 1, while the specification said it waits. The load test and ``reset_tokens`` required a pick two cycles after the request and would fail on it.
     - low
     - The specification says such a request is served by that pick. Both checks accept any reset-carrying pick later than the request. They still fail on a missing reset, which was shown on copies of both tests whose record of the picks leaves out the resets of one channel.
     - ``restart_merged_in_cycle_0`` in ``test_ingress_reset_load`` (requests in cycles 19 and 0, a reset picked in cycle 1), and ``reset_tokens``, both builds
   * - I11
     - ``STATUS.IDLE`` can read 1 under quiesce while resets are pending, and a later reset still moves a ring's write position and usage back.
     - low
     - fol_ingress has an idle output, low while a reset is pending or requested in that cycle, a token is in flight, the intake FIFO holds a sample or a profile copy release is due, and fol_top puts it into ``STATUS.IDLE``. The interface drops the software wait of 2,680 cycles and gives the cycle at which the output rises.
     - ``idle_under_resets_and_traffic`` in ``test_ingress`` (o_idle 2,661 to 2,681 cycles after 128 reset requests under quiesce, lean 2,641 to 2,661), the output checked against the test model in every cycle of every fol_ingress unit and load test, and ``ring_move_after_idle`` in ``test_idle`` (``RING_BASE`` moved at the first ``STATUS.IDLE`` after 128 resets under quiesce), both builds
   * - I12
     - The architecture text said a sample waits for any token of its channel and that the record is written during the next slot. The fol_mf and fol_fade section did not say they keep no per-channel state. The test model let a sample behind a reset token capture a profile copy. No check counted samples behind a reset token in flight.
     - low
     - Texts corrected, and the test model takes no copy from the idle record. No cover point was added. The existing cover files have none for fol_ingress, fol_spill's is bound in the spill unit tests and at the top level, none of which was shown to reach the case, and ``make coverage`` fails on an unhit point. Instead the restart load cases count such samples by distance and fail without one, and ``restart_group_after_enable`` also fails without one a single slot behind.
     - ``test_ingress`` and ``test_ingress_reset_load`` (``restart_group_after_enable``, ``restart_all_in_groups``), both builds
   * - P1
     - Pilot verification at half the expected sum drops 2.5 % of real K = 1,024 bursts and 1.0 % of K = 64 bursts once the pull-in from the handover frequency error is counted. The budget took 5.1e-4 and 7.7e-5 from ideal synchronization.
     - high
     - The threshold is now a quarter of the expected sum, the wide stage pulls in over groups 1 to 4, and the budget takes the miss rate from the wide stage's pull-in over a Gaussian handover error and from its phase noise: 2.9e-4 at K = 1,024 and 6.1e-5 at K = 64. The noise tracks kept rise to 14 % and 11 %. On the model the missed bursts did not rise at K = 1,024 (14 against 21 and 15 against 30 of 720), but real bursts are still dropped at K = 64 (5 against 4 of 400 in the default build) and at the frequency edge (2 drops in 48), more than the budget says, so the rule needs a later decision or the better handover frequency of P6. The detection budget has not been redone.
     - ``make link-budget`` and ``make link-track-paired`` (architecture document, model results). Open until the RTL.
   * - P2
     - The false-correction rate leaves out the loop's own phase error. With it the reviewer's simulation gives 8.5e-5 per K = 1,024 burst, not 9.6e-6.
     - medium
     - The budget now convolves the residual phase error of each stage, held over the memory of the sum. In the wide stage that gave 2.7e-5 per group, so the correction now runs in the narrow stage only, from group 5, where it comes to 2.4e-5 per K = 1,024 burst (1.3e-4 if it also ran in the wide stage). On the model, with the correction from group 1, it fired in 39 of 467 detected K = 1,024 bursts and 3 slipped; from group 5 it fired 3 times in about 1,400 bursts, and 1 of 706 detected bursts slipped in the default build.
     - ``make link-budget`` and ``make link-track-paired`` (``--correct-from 1`` for the earlier rule)
   * - P3
     - A real quarter-cycle carrier step is not corrected: the weighted pilot terms pull the loop back within about one group, and the sum reaches 3/16 cycle in only 7 % to 21 % of noisy runs, sometimes after the error has gone, which over-corrects.
     - medium
     - No change to the rule. Pulling a step back is what the pilot weight is for, and a single group cannot decide a quarter cycle on noise (5.1e-3 of groups at 3/16 cycle). The text no longer claims that a step is held until the correction. Over-corrections are what the false-correction figure of P2 counts. The cost of a step is measured on paired bursts: 2 synchronization failures in 48 K = 1,024 bursts with a step in the narrow stage, against 13 for the present loops. Step cases with an expected count become tests with the RTL.
     - ``make link-track-paired TRACK_ARGS="--edge step --k 1024"``. Step tests open until the RTL.
   * - P4
     - Nothing detects a timing slip. A strobe one symbol off gives group angles of about 20° and passes the slip check and pilot verification, and the timing S-curve is back at 0 at one symbol.
     - medium
     - Not fixed. The model prototype has no per-group timing statistic. The first-order timing loop's half-symbol excursions are 4e-30 per burst in the budget, and the paired runs count strobes half a symbol or more off the channel truth among the slips. A statistic over the pilot correlation at lags −1, 0 and +1, its correction and false rate, and a pilot pattern that separates the lags are still to be designed.
     - ``make link-track-paired`` (slips against the channel truth). Open until the RTL.
   * - P5
     - A correction during the pull-in leaves the frequency error, so the phase climbs again, and corrections fire on 5.1e-2 of K = 1,024 bursts, more often than the quarter-cycle figures say.
     - medium
     - The correction no longer runs in the pull-in: the wide stage pulls in (peak 0.177 cycle from three times the acquisition RMS, against 0.225 for one narrow bandwidth), and the correction starts in the narrow stage (P2). With the correction from group 1 the model counted 39 corrections in 467 detected K = 1,024 bursts of the default build and 13 in 469 of the lean build, mostly in the pull-in. Stepping the frequency integrator from the drift between group angles is not done.
     - ``make link-track-paired`` (corrections, and ``--correct-from 1``)
   * - P6
     - By the budget's own verdict the slip bound of 1e-4 is missed at K = 1,024, and the fix (a data-aided frequency estimate over preamble and lead) is deferred.
     - medium
     - Agreed, and still missed. The revised verdict gives 3.1e-4 to 2.2e-3 of K = 1,024 bursts reaching a quarter cycle in the wide stage, and the false corrections of P2. The joint frequency estimate is the next step and is not budgeted here.
     - ``make link-budget``. Open until the RTL stage's plan.
   * - P7
     - The interface specification still describes the old loops (shift registers, narrowing at 136 and 264, the rate integrator, ``trate``), and the status timing field has no source with a first-order timing loop.
     - low
     - Not changed, because the interface specifies the RTL as built, and the new loops exist only in the model copy of ``dv/link/track.py``. Step 1 of fol_sync, the record fields of the group sum, verification sum and stage, the slip counter and the timing field are specified with the RTL. Only the symbol-clock offset of ±100 ppm is specified now.
     - Open until the RTL.
   * - P8
     - The first-passage time with a sine S-curve and a barrier of half a cycle is half of the standard formula, not equal to it. The gains rest on 3 and 24 bursts per offset.
     - low
     - Docstring and text corrected. The burst counts stay for run time, and the text says that the last digit can move with the seed. No confidence interval was computed.
     - ``make link-budget``
   * - P9
     - At pilot weight 8 one pilot update has a phase margin of 23.5° at K = 1,024 and 11.4° at K = 64, and periods with P = 8 or 16 were not checked.
     - low
     - The pilot weight is now 2 in the wide stage and 4 in the narrow one. The budget checks the pole radius over a pilot period for P from 1 to 31 and D from 8 to 128 at a delay of 6 and 7 updates, and it stays at 0.9965 or less.
     - ``make link-budget``
   * - G1
     - A faded burst in the default build: the preamble sits 10 dB under the mean of a 512 LSB burst at Es/N0 10 dB, so L = 159 and G = 3.05. When the fade rises 5 dB over the mean, the interpolant is 11,100, fol_fade's estimate saturates and the history clips by a factor of 12, which raises the carrier error slope so far that the phase gain per update reaches 0.75 against the stability limit of 0.255.
     - high
     - Not fixed. With the gain, ``make link-fade`` gives burst error rates of 0.172, 0.155 and 0.623 in the default build with the recommended setting and 0.195, 0.347 and 0.922 in the lean build at fd·T 0.001, 0.003 and 0.01, against 0.185, 0.152, 0.625 and 0.190, 0.340, 0.922 without it, so no loss shows on the fading target. A burst whose preamble sits in a deep fade was not simulated on its own. Re-deriving the gain at each pilot group from fol_fade's estimate, or a cap per profile, is the proposed fix, and the README lists the case as a known issue.
     - ``make link-fade`` on the model with the gain
   * - G2
     - The stated spread of the level was the table's alone and wrong (436 to 491, not 480). The noise of L (about 7 % RMS at 0.8 dB), the share of noise in L (1.0 to 1.6 from 0.8 to 30 dB) and the carrier phase (about 7 %) widen it to a factor of about 2, the same as a power-of-two gain.
     - medium
     - The architecture's section Burst gain lists the four parts and the band of 436 to 491, and gives the worst phase gain per update with the clipping of the default build at high SNR, about 0.11 against 0.255. The table resolution adds 1.12 where a power of two would add up to 2.
     - ``test_burst_gain_keeps_every_level_in_its_band`` in ``dv/tests/model`` (band of every level estimate), ``make link-level``
   * - G3
     - A noise crossing 7 to 52 samples ahead of a strong burst is committed, because the drop rule needs L > 2·F within the hold. At the budget's rate of about 8e-6 per sample, ``make link-acq-early`` expects 0.53 such commits per run on its 1,000 clean starts (P of at least one 41 %), so its target of none is met by chance on any one seed.
     - medium
     - Not fixed. A rule cannot tell a noise crossing before the burst from a burst, and the earlier floor hid these only at small absolute noise levels, where it also lost weak bursts. The architecture's section Early commits gives the rate, and the README lists it as a known issue. The check was run on two seeds and is not changed.
     - ``make link-acq-early`` (seeds 1 and 2, no early commit in 4,000 bursts)
   * - G4
     - F = noise >> 4 and the integer L still leave F about 1 LSB under the mean of L, so the strong-signal floor at the commit is 0.163 at 32 LSB and 0.169 at 24 LSB against 0.146 at 512 LSB at Es/N0 0.8 dB.
     - medium
     - F is taken rounded, ``(noise + 8) >> 4``, in steps 5 to 7 (one adder in fol_acq). The fraction bits of L were not added to the floor product, because they widen the shared multiplier's operands. What remains comes from the integer L. In ``make link-level`` at Es/N0 0.8 dB the median floor at the commit is 0.193 at 32 LSB against 0.181 at 512 LSB (0.205 with F rounded down, 0.28 at 24 LSB before the change), and 2 of 128 bursts get no commit at every amplitude from 32 to 1,024 LSB in both builds.
     - ``make link-level`` (strong-signal floor at the commit per amplitude), ``acq_quiet_candidate_dropped`` and the other cases of ``dv/tests/acq``
   * - G5
     - The area section said fol_sync changes only in its mode decode, while the gain adds a leading-one detector, a table, two 15 × 8 multipliers, a seven-way shift and wider derotation products, none of it counted against the front-end cap of 111,993 cells.
     - medium
     - The first RTL took 22,822 cells in fol_sync against 20,662 before. The gain multiplier now serves the cosine and the sine in two cycles and two derotation multipliers replace four, so fol_sync takes 20,687 cells with 929.2 ps of slack, and fol_acq grows from 33,358 to 33,981 cells. The architecture's section Area and the synthesis document give the figures. ``make synth`` was not run, so the front-end total of about 110,783 cells against the cap of 111,993 is an estimate from the unit runs.
     - ``make synth-unit UNIT=fol_sync`` and ``UNIT=fol_acq`` before and after
   * - G6
     - At 1,024 LSB and Es/N0 0.8 dB about 16 % of the samples have a component at full scale, while the interface said noise peaks reach full scale only above the range. L reaches 1,024 and more there, so e runs down to −2, not −1.
     - low
     - The interface's section Input level states the clipped share and that the figures include it, and the architecture gives e from 4 to −2.
     - ``make link-level`` (1,024 LSB at 0.8 dB in both builds)
   * - G7
     - The ideal-synchronization path takes L as the mean magnitude over the preamble, while fol_acq's running average reads a few per cent lower (about 297 against 318 at 512 LSB and 30 dB), so the two can fall into neighbouring table entries, 12 % apart.
     - low
     - Not changed. The reference is used near BER 1e-4, where the burst sits near the nominal level, and running the acquisition's recursion would need the noise ahead of the burst, which the ideal path does not have. The architecture states the difference. With the gain in the reference, the fixed-point receivers of ``make link-fixed`` reach BER 1e-4 within 0.03 dB of their earlier figures in both builds at K = 1,024 and 64.
     - ``test_mf_batch.py`` in ``dv/tests/model`` (the batch and the one-burst reference paths agree bit for bit), ``make link-fixed``
   * - G8
     - The width of the derotation sum was not given. A full-scale sample on both components at T = 218 and e = 4 gives up to 8.08e7, which needs 28 bits signed.
     - low
     - The architecture states 12 × 16-bit products and a 29-bit sum. The unit test drives samples up to full scale at every gain step, including the largest gain.
     - ``sync_gain_steps`` in ``dv/tests/sync``
   * - W1
     - The first proposal let every data beat wait up to 3 cycles, while its budget allowed 3 cycles a write. With every beat 3 cycles late, 128 channels ending bursts in consecutive slots and responses 160 cycles after the last beat, a burst end takes 32 cycles and 41 of the 128 bursts are lost.
     - high
     - The bound counts the waits of a whole write: at most 3 cycles for AWREADY and 3 for WREADY in all. A burst end then takes at most 20 cycles. The bound is stated this way in the interface specification, because the result writer offers the data of a payload write some cycles after its address, so a bound from the first offer could not be met for those writes.
     - ``beside_results`` in ``dv/tests/top/test_burst_ends.py`` (every write at the edge of the bound, checked at the ports)
   * - W2
     - The arbiter alternates between spill and result writes by burst. With 64 ABORTED jobs completing while 96 channels end bursts in consecutive slots and every write 3 cycles late, a burst end takes up to 33 cycles and 31 of the 96 bursts are lost. Even with no stall a status record and a completion entry for each burst end take the slot to 21 cycles.
     - high
     - fol_spill raises ``o_wr_priority`` while four or more of its writes are queued or in the engine, and the arbiter then starts no result burst. It is off under quiesce, because the spill queue is frozen then and the result writer must be able to finish.
     - ``beside_results`` and ``results_held`` in ``dv/tests/top/test_burst_ends.py``, cover point ``c_result_write_held``, assertion ``a_hold_out`` in fol_axi_wr_arb
   * - W3
     - A channel reset was said to miss a header that waits in a header buffer, because the proposal named only the header tracker as marked.
     - high
     - No fault in the design as built. The header's request in the write queue carries the channel and an aborted bit, the engine's header register carries them too, and both are marked by an abort as before, beside the header tracker. A token that carries a reset starts from the idle record and never carries ``sym_last``, so a burst cannot end on its own reset.
     - ``reset_header_in_engine`` and ``reset_job_pending`` in ``dv/tests/top/test_rings.py``, cover point ``c_reset_job_awaiting_response``
   * - W4
     - The proposed specification text could not be checked at the ports. It did not say which burst is lost beyond the bounds, dropped the limits of the queue and the trackers, and did not say that the latency runs to BVALID.
     - medium
     - The interface specification states the outcome at the ports (every burst whose reservation succeeds gets a job entry, with err = 1 only after an error response or a symbol beyond S), the limits (24 writes, 10 headers, 8 buffers) and the latency to a valid response, and says that beyond the bounds which burst is lost depends on the timing of the write engine. A loss still counts as a spill error, with no event of its own.
     - ``late_responses``, ``slow_handshakes`` and ``beside_results`` in ``dv/tests/top/test_burst_ends.py``
   * - W5
     - A header buffer was freed only after its header had been sent, so with AWREADY held low the eighth buffer was taken by the header in the engine and the ninth burst end of twelve was lost with 14 queue requests in use.
     - low
     - The buffer is freed in the cycle after its read, when the engine holds its own copy, so the queue and the buffers both hold eight burst ends.
     - ``results_held`` in ``dv/tests/top/test_burst_ends.py`` (eight burst ends queued behind a held address channel), ``burst_ends_with_late_responses`` and ``burst_ends_with_slow_writes`` in ``dv/tests/spill``

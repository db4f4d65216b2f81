Design review
=============

We reviewed the architecture before design work by working concrete cases
through it against the requirements, and later read the plan a second time.
Only faults that could be shown with a case were kept. Every case below held
for the plan. The fixes are part of the interface specification, except in
the rows whose fix column says otherwise, and a later row can replace an
earlier fix (the ring of eight gate boundaries became a ring of ten slots).
The last column names the test (``testbench.test``) that covers it.

First review, serious
---------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Frames A and B of one filter in consecutive cycles: B reads the
       counter row before A writes it back, so both write N+1. A read-and-
       clear next to an increment loses or doubles it.
     - serious
     - The statistics read-modify-write pipeline forwards from every older op
       on the same row, and a clear forwards zero.
     - ``tb_top.stats_clear``
   * - IntervalOctetMax 3,000 and two 1,600-octet frames back to back on one
       gate in one interval: the second reads a count of zero, so both pass
       and no latch is set.
     - serious
     - The octet count is a one-cycle read-modify-write with forwarding
       between ops on the same gate.
     - ``tb_hm_gate.octets``, ``tb_top.gate_octets``
   * - A gate-dropped frame moves the meter's ``t_last`` but is cancelled
       before the bucket step, so its refill is lost and the next frame on
       that meter is colored against too few tokens.
     - serious
     - Every descriptor whose filter names a meter makes the time step and
       refill and writes back. Only a frame that passed the filter stage and
       the gate is colored and charged.
     - ``tb_hm_meter.gate_drop_chain``
   * - ConfigChangeTime becomes known in the middle of a cycle (change at 400
       us of a 1 ms cycle). With the cycle rule applied only at cycle starts,
       frames after 400 us get the old list and the next cycle would start in
       the past.
     - serious
     - The cycle rule is applied at every cycle start and when
       ConfigChangeTime becomes known. The current cycle ends at
       ConfigChangeTime when that lies within the cycle plus its extension.
     - ``tb_hm_gate.change_timing``
   * - A 16 us cycle of eight 2.2 us entries cuts the last entry to 0.6 us.
       With one boundary ahead, a late engine gives frames at the cycle start
       the closed entry 7, and a cut followed by a truncating change gives
       two very short intervals in a row.
     - serious
     - Each gate keeps a ring of eight boundaries, at most three ahead of the
       local time and at least five behind it.
     - ``tb_hm_gate.cycle_cut``, ``tb_hm_gate.transitions``
   * - Ports 0 and 1 share a meter across a PTP step of +2 s. Post-step
       frames saturate the elapsed time, pre-step frames rebase ``t_last``
       backwards, and every post-step frame refills the bucket again.
     - serious
     - A descriptor outside the range window at dispatch gets zero elapsed
       time, keeps ``t_last`` and is resolved by its gate at the local time.
     - ``tb_top.ptp_step``, ``tb_hm_meter.out_of_range``
   * - ConfigChange on all 128 gates followed by a step: 128 re-
       synchronizations queue behind the config divisions and the last
       finishes after its first boundary has passed.
     - serious
     - The reference time carries an allowance of 2^18 ns, enough for 256
       divisions and one engine round, and a step recomputes the pending
       changes with post-step references.
     - ``tb_hm_gate.change_step``, ``tb_hm_gate.change_all_step``
   * - The window RAM has the pipeline on its read port, but the engine needs
       the old row to shift it. The free read slots fall far short of the
       shift rate.
     - serious
     - The engine keeps its own state apart from the window and writes one
       ring slot per visit with a bit mask, so it never reads the window.
     - ``tb_hm_gate.all_gates`` with the window assertions of ``hm_gate``
   * - A 4-way table of 4 x 1,024 rows fills to about 97.7%, so about 95 of
       4,096 identities cannot be placed and the 32-entry CAM overflows.
     - serious
     - Each way has 2,048 rows, and the guaranteed capacity is measured by a
       placement test.
     - ``tb_top.sid_capacity``
   * - The engine prefetches admin entry 0 into the window before the change,
       and the host then rewrites that entry. After the flip the list and the
       window disagree.
     - serious
     - While a change is pending or the copy-back runs, admin writes of that
       gate are refused with ``CERR_PENDING``, and a change can be cancelled.
     - ``tb_hm_gate.pending``, ``tb_top.gate_admin``

First review, minor
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A lagging frame that gets zero elapsed time is charged at the meter's
       ``t_last``, so a green-bytes check at the frame's timestamp fails a
       correct design.
     - minor
     - The check places each frame at its effective meter time.
     - ``tb_hm_meter.shared_ooo``, green bound in every meter test
   * - A latch clear written to a register is undone by a frame dispatched
       before it that reaches the latch stage after it.
     - minor
     - Latch clears are pipeline host ops.
     - ``tb_top.latch_clear``
   * - The sweep and the scrubber read rows that init has not yet written and
       log false errors.
     - minor
     - Both wait for init to end.
     - ``tb_top.reset_traffic``
   * - A deep port FIFO served at its calendar share adds microseconds
       between timestamp and dispatch.
     - minor
     - The specification states the joint bound of 4.4 us, and the scoreboard
       checks it.
     - ``tb_top.line_rate``
   * - Seconds of 2^34 or more wrap the 64-bit nanosecond count.
     - minor
     - Such descriptors are malformed.
     - ``tb_top.malformed``
   * - A 36-bit rate field allows 68.7 Gb/s, beyond the sized arithmetic.
     - minor
     - A commit above 40 Gb/s or 2^24 octets of burst is refused.
     - ``tb_hm_meter.commit_range``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Local time 100 s, a change pending for 101 s with no division queued,
       then a step to 105 s. The stale ConfigChangeTime lies 4 s in the past
       and the new list starts out of phase.
     - serious
     - On a step every pending change not yet taken into the schedule is
       recomputed from its base time and the post-step reference.
     - ``tb_hm_gate.step_known``
   * - A cancel after the engine has fetched ConfigChangeTime and the admin
       entries behind it into the window does not stop the change, and the
       admin bank becomes writable while the engine still reads it.
     - serious
     - A cancel is refused with ``CERR_TOO_LATE`` once the change is taken
       into the schedule. The gate decides the take and the cancel in the
       same visit.
     - ``tb_hm_gate.pending``
   * - The host writes the data of row N and the command, which waits for a
       slot, and then writes data word 0 of row N+1. Row N is written with a
       word of row N+1.
     - serious
     - While a command runs, accesses to ``CMD``, ``CMD_INDEX`` and ``DATA``
       are held until it completes.
     - ``tb_top.cmd_hold``
   * - Halves of two different IPv6 entries, each found at its own hash,
       match a third key that is not installed.
     - serious
     - Both halves of a wide entry carry the same pair tag, and a pair
       matches only when the tags are equal.
     - ``tb_top.sid_ipv6_halves``
   * - A stream pauses for 65,536 intervals, so the same ring slot and
       interval tag return and the old octet count is revived.
     - serious
     - Each window slot has a fresh flag set by the engine when it writes the
       slot, and the first frame counted there starts from zero.
     - ``tb_hm_gate.tag_reuse``

Review of the RTL
-----------------

We read the RTL against the specification and kept the design points that a
case could show. The first four are faults of the block. The last two are
gaps that let the top-level testbench miss ordering faults.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Both tables of the filter report an error in one cycle while an
       earlier event is still held by ``hm_ecc_join``, so one event is never
       counted. A lookup that reads several bad SID ways counts one.
     - minor
     - Every unit reports an ``ecc_rep_t`` with the number of corrected and
       uncorrectable rows of the cycle. Joins add the counts, and the SID
       counts every bad way.
     - ``tb_top.ecc_count``
   * - A gate that is disabled or gets no frames never rewrites its window,
       octet count or engine state rows, so a single-bit error waits there
       for a second one.
     - minor
     - The pipeline's scrub ops visit one window and octet count slot each,
       and the engine's visit checks and rewrites its state row. A corrected
       slot is written back unless its owner wrote it after the scrub read.
     - ``tb_hm_gate.scrub_idle``, ``scrub_busy``, ``scrub_race``,
       ``tb_top.scrub_gate_rams``
   * - An out-of-range descriptor with a timestamp seconds old reads an
       uncorrectable meter state row, which restarts with ``t_last`` at that
       stale time. The next in-range frame gets seconds of refill.
     - minor
     - A lost state row restarts empty at ``T_local + 2^10`` for every op
       kind (see the later review below).
     - ``tb_hm_meter.ecc_stale_reinit``, ``ecc_reinit_ops``
   * - A gate list whose length covers rows that were never written (interval
       zero) costs one engine visit per zero entry, so at 128 gates the next
       boundary is fetched late and frames with correct timestamps get the
       old state.
     - serious
     - An entry of interval zero ends the list for that cycle, and the entry
       before it holds to the cycle end. A list whose entry 0 is zero keeps
       the admin gate state and IPV.
     - ``tb_hm_gate.zero_interval``
   * - The testbench sees a pipeline command complete but not where it was
       dispatched, so a command applied in the wrong order among the frames
       of its row passes every test.
     - minor
     - ``o_disp_op_valid``, ``o_disp_op_kind`` and ``o_disp_op_index`` show
       every command, refresh and scrub at dispatch, and the model applies
       each there.
     - ``tb_top.order_commit``, ``order_commit_keep``, ``order_read_clear``,
       ``order_latch_clear``, ``order_sid_move``, ``order_filter_idx``
   * - 4,096 identities with one in two IPv6, placed with a breadth-first
       search over move chains and then the CAM: not all find a place,
       because a double-wide entry has only two candidate row pairs (figures
       in the known issues).
     - minor
     - None in this release. The specification states the capacity by IPv6
       share (4,096 up to one in four).
     - ``tb_top.sid_placement_quarter``, ``sid_placement_half`` (fails,
       listed)
   * - After a backward PTP step a refresh more than 2^20 ns behind ``t_last``
       rebases it, and a later frame gets refill from the refresh time. The
       specification called refreshes neutral, and the model skipped them.
     - minor
     - The specification states that refreshes follow the time step rules,
       and the model applies each refresh at its dispatch.
     - ``tb_top.sweep_ptp_steps``

Review of the later changes
---------------------------

The changes above, the dispatch trace and the recovery from uncorrectable gate
rows were reviewed from the specification and the microarchitecture alone,
with cases worked by hand.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A meter's full burst goes to a frame at ``t`` = 1,000,000 ns. Its state
       row is then lost, and a frame stamped 999,500 finds it and restarts
       the meter at its own time. A frame at 1,000,500 then gets 500 ns of
       refill that was already spent, and the green octets in that window
       exceed CBS plus CIR times the window.
     - minor
     - Every op restarts a lost state row at ``T_local + 2^10``, which no
       earlier in-range op can have passed.
     - ``tb_hm_meter.ecc_restart_bound``
   * - A meter configuration row is lost while the meter is idle, and a
       commit 100 ms later installs a new rate. The next frame gets 100 ms of
       refill at the new rate, which no rule gave.
     - minor
     - The specification defines every op on a lost configuration row. A
       commit makes its time step with zero elapsed time and then installs
       and clamps.
     - ``tb_hm_meter.ecc_cfg_uncorr``
   * - A change is taken into a gate's schedule and then its engine state row
       is lost, so the change time in that row is gone and the change never
       completes.
     - serious
     - The taken, copying and configuration error flags are held per gate
       apart from the row. A restart completes a taken change at once and
       recomputes one not yet taken.
     - ``tb_hm_gate.ecc_engine``, ``tb_top.scrub_gate_restart``
   * - An uncorrectable window slot or configuration half is reported at
       every visit or scrub pass, and the gate's decisions are undefined.
     - minor
     - Report once per error. A lost window slot restarts the gate within a
       stated bound, a lost octet count is taken as zero, and a lost
       configuration half drops the gate's frames with ``REASON_ECC``.
     - ``tb_hm_gate.ecc_window``, ``ecc_count``, ``ecc_config``
   * - The error counts of a bad row read by several ops in flight could not
       be derived from the specification, and the order of the gate scrub
       pointer was open.
     - minor
     - The specification counts a row at each read from its RAM, not at a
       forwarded read, and fixes the scrub pointer's order.
     - ``tb_top.ecc_count`` (no test of its own for the forwarded case)
   * - Entry 8 of a 16,001 ns cycle is cut to 1 ns and a change 1 ns later
       truncates the cycle. The window's three boundaries ahead are those two
       short ones and the change, so for up to one engine round no boundary
       lies ahead, and a frame stamped 1 us ahead of the local time at the
       new list's first transition gets the previous state.
     - serious
     - The engine also appends while the latest appended boundary lies less
       than three rounds plus 2^10 ns and 16 cycles ahead, also in visits that
       serve a command, and the ring holds ten slots, at most six of them
       ahead.
     - ``tb_hm_gate.gate_double_short``, assertion ``a_boundary_reach``
   * - After two short intervals the window's history behind the local time
       spans about 5.3 us, not the 6 us the plan stated, so a frame 5.9 us
       late loses its interval's octet maximum.
     - minor
     - The ten-slot ring keeps at least four boundaries and 6 us behind the
       local time.
     - ``tb_hm_gate.gate_double_short``, assertion ``a_at_most_six_ahead``
   * - A permanently failing bit in one row of a one-port table keeps that
       table's hold full, so the next row is skipped on every pass.
     - minor
     - Not fixed. Listed in the known issues.
     - none

Review of the sequence recovery plan
------------------------------------

The plan for IEEE 802.1CB sequence recovery was read the same way before its
design, looking for faults in the new unit and in its meeting points with the
block as built. Four cases held, and the plan was changed for each.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The state kept only the tick of the last accepted frame, so every sweep
       visit to an idle function applied another recovery reset, and unused
       functions counted resets from initialization on.
     - serious
     - A timer-running bit that an accepted frame sets and the timeout
       clears. The reset fires only while it is set, a host reset leaves it
       alone, and initialization leaves it clear.
     - ``tb_top.seq_timer`` (one reset over several sweep passes, a host
       reset in the middle of a timeout)
   * - The latent error test ran at the sweep visit, so whether a visit fell
       between the two copies of a frame decided the flag.
     - serious
     - Test and reset points are exact, the previous point plus the period.
       The first op at or after a point runs the pending test or reset on
       the difference as it stood before the op's own update.
     - ``tb_top.seq_latent`` (the same traffic with the sweep shifted, a cut
       path at the first test point)
   * - TakeNoSequence passes an untagged frame, and a recovered bit set for
       it would make the egress strip a tag the frame never had.
     - minor
     - The bit means passed and carried a sequence number.
     - ``tb_top.seq_tagless``
   * - Disabling a function whose configuration row was lost would deliver
       every copy of its streams until software rewrote the row.
     - serious
     - Frames of that function are dropped with ``REASON_ECC``, as elsewhere
       in the block, and other functions are not affected.
     - ``tb_top.seq_ecc``

The change of the chip boundary that followed the full-size layout (a reset
synchronizer with one register per unit, registered PTP inputs, register
slices on the host bus) was read the same way, against the block as built. No
failing case was shown. In particular a bare input register behind the hold
buffers that the chip budget asks for fits the period.

Review of the ATS plan
----------------------

The plan for IEEE 802.1Qcr asynchronous traffic shaping was read the same
way before its design, against the block as built. Five failing cases were
shown, and the plan and the specification were changed for each.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An idle scheduler at 1 Gb/s with a CBS of 1,500 octets in a group
       with a MaxResidenceTime of 50 us. The sweep raises BucketEmptyTime to
       the oldest arrival less the full bucket (12 us). The host then lowers
       the rate to 100 Mb/s (a full bucket of 120 us), and the next 1,500-octet
       frame is discarded with ``E - a`` of 97.8 us, where the standard
       passes it at ``E = a``. A frame longer than the CBS also left 3.3 us
       late after a visit.
     - serious
     - The floor lies ``2^33 + D`` units behind the op, with the constant
       ``D`` = 2^67 at least every full bucket and every frame duration of
       the accepted ranges, and a host read returns the stored time raised
       to the same floor. A raise then changes no later outcome, whatever
       the configuration becomes.
     - ``tb_top.ats_review_sweep`` (the same bursts on a scheduler visited
       just before and one visited half a pass before)
   * - With recovery ahead of ATS, copy A of number 100 is accepted by
       recovery and then discarded by ATS for residence time. Copy B on the
       other path is then a duplicate, so neither copy is delivered.
     - serious
     - ATS runs on frames that passed the filter, gate and meter, and
       recovery only on frames that ATS passed, as in the standard. A copy
       that ATS passed and recovery drops has taken its tokens.
     - ``tb_top.ats_review_recovery``, ``ats_recovery``
   * - A PTP step of +7 us. A frame stamped before the step still looks in
       range, is given an arrival 7 us early and is discarded for residence
       time where it should pass.
     - serious
     - The ATS time is a count that a step does not move. For 2^13 ns of ATS
       time after a step strobe (or a load of the ATS time) every descriptor
       takes its dispatch time as arrival, which can only make an arrival
       later.
     - ``tb_top.ats_review_ptp`` (steps of +7 us, -5 us, +2 s and -2 s
       under traffic)
   * - A scheduler state row lost at the fifth frame of a 1,500-octet burst
       at 1 Gb/s and rewritten as the arrival gives ``E`` = 48 us instead of
       60 us, so 3,000 octets become eligible at one instant against a CBS
       of 1,500. A lost group row rewritten the same way reorders the group.
     - serious
     - The op that finds a lost state row rewrites it with the latest value
       it could have held, ``τ + 2^53 + D`` for BucketEmptyTime and
       ``τ + 2^53`` for GroupEligibilityTime, and its frame is dropped with
       ``REASON_ECC``. No later frame of the scheduler or group is released
       early or out of order.
     - ``tb_top.ats_review_ecc``, ``ats_ecc``
   * - The model's checks fail a correct design. A frame longer than the CBS
       breaks a bound of the CBS plus the rate times the window, and the
       rounding to whole nanoseconds breaks both that bound and the
       residence bound by up to 1 ns.
     - minor
     - The model bounds the octets of a window by the larger of the CBS and
       the longest frame plus the programmed rate times the window, checks
       it and the residence bound on its exact times in units of 2^-20 ns,
       and checks the rounding of each result on its own.
     - ``tb_top.ats_review_checks`` (a frame longer than the CBS, and
       64-octet frames at 40 Gb/s)

Review of the envelope plan
---------------------------

The plan for envelopes with token sharing (after MEF 10.3) was read the same
way before its design, looking for faults in the new unit and where it meets
the meter as built. The latency of 32 + 7 = 39 cycles, the saturation bounds,
the overflow counted before the cap (which creates no token), the rule that
the sweep never refreshes an envelope and the excess chain starting after C1
all held. Five failing cases were shown, and the plan and the specification
were changed for each.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Meter 20 (rank 4, color-blind, mark-all-red) holds C = 1,000 and
       E = 500 octets. Frame A of 1,518 octets turns red at E4 in stage 28
       and sets the latch. Frame B of 64 octets, dispatched one cycle later,
       is tested at C4 in its stage 24, three cycles before the set, and is
       colored green, where the rule of the meter makes every later op red.
       Across a disable, standalone ops test the latch at stage 24 and miss a
       set made at stage 31.
     - serious
     - The specification gives the reach of the latch by dispatch cycle from
       the test and decision stages: five cycles within an envelope and up to
       eight across a disable, with the ops in between colored on their
       buckets, and the order of a clear against the sets in flight.
     - ``tb_top.env_mark_red`` (frames 1 to 8 cycles behind a red frame on
       one member, within an envelope and across a disable, against the
       model by dispatch cycle)
   * - A commit on meter 41 raises CIR from 1 Mb/s to 10 Gb/s. The commit
       must also step the member's own row on that row's elapsed time, and
       the sixteen envelope products cannot do it. Without a product the next
       sweep refills the time since the last update, up to 0.68 ms, at the
       new rate and creates hundreds of kilobytes.
     - serious
     - In the microarchitecture: the meter keeps its own two multipliers for
       its own rows, and the sixteen products serve the envelope updates.
     - ``tb_top.env_commit_traffic`` (a rate raise and a CBS cut on a member
       under traffic, then a disable, with the member's own row read and
       compared)
   * - A commit on meter 38 after its row was lost would update the envelope
       with the corrupted old parameters (a flipped CIR bit reads 34 Gb/s and
       fills every bucket), and a commit on meter 37 was told both to leave
       the state alone and to update it.
     - serious
     - While any of the five configuration rows of a group is lost, its
       frames are dropped with ``REASON_ECC`` and leave the state alone. A
       commit in that time makes the time step with zero elapsed time,
       installs its row and clamps or fills its member, and the drops end
       when no row is lost.
     - ``tb_top.env_ecc`` (a double-bit error in one member row and in the
       envelope row, with commits on that member and on another member,
       against the model)
   * - CIR 1 Mb/s and CBS 125 kB, drained at t = 100 s, and a backward PTP
       step of 5 s at 103 s. The next frame rebases ``t_last`` and C4 stays
       empty for about one second more, where a standalone meter loses at
       most one sweep interval. A forward step granted the size of the step.
     - serious
     - Envelope times run on the local time less the sum of every step jump,
       and a descriptor out of range or dispatched within 2^13 ns after a
       step strobe takes its dispatch time.
     - ``tb_top.env_ptp_step`` (steps of +5 s, -5 s and a few microseconds
       under traffic, with idle envelopes across the step, against the
       model)
   * - A double-bit error in the envelope row of a group that is not enabled
       made its four standalone meters drop every frame, or made an enabled
       group fall back to its members' own rows.
     - minor
     - The enable bits are flops that only a commit writes, so a lost
       envelope row of a group that is not enabled changes nothing for its
       meters.
     - ``tb_top.env_ecc`` (a double-bit error in the envelope row of a
       disabled group, whose meters go on metering as before)

Review of the command drain and the step rewrite
------------------------------------------------

Two changes to the plan were read the same way before their RTL. In the
first, a pipeline command waits until the op of the pipeline command before
it has passed ``hm_stats``, so that no unit decodes an op against a later
command. In the second, the re-sync visit after a PTP step rewrites every
window slot of the gate with the hold, as a restart does. The reads of
command fields by each unit, a reset during the drain, the waits of
``ATS_INC`` and ``ATS_TIME_HI``, initialization, the line rate with the host
writing at full rate, a pending change recomputed by a step, two steps in one
engine round and a taken change followed by a forward step all held. The
cases below were shown.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A SID way write, answered at stage 8, and a direct ``TBL_GATE_ST``
       read issued at once during the drain: the write's op reaches the
       gate's clear stage with the read's table and index on the command
       bus, and a clear decoded from the table alone would clear that gate's
       latches and answer the read early.
     - minor
     - The only gate-table decode in the pipeline takes the op and the table
       (a clear of ``TBL_GATE_ST``, itself a pipeline command). A top-level
       assertion allows only a direct gate command to replace the command of
       a pipeline op in flight.
     - ``tb_top.cmd_follow_direct``
   * - With pipeline ops at least ``L + 2`` cycles apart the host gets about
       2.3 M pipeline commands per second, below the 6 M per second that the
       calendar paragraph gave.
     - minor
     - The specification gives the host's slot service in the calendar
       paragraph and the spacing under Table commands.
     - the spacing check of every top-level test, ``tb_top.line_rate``
       (host commands counted)
   * - A forward step of 2 us, and a frame stamped 1 us before it, in range,
       decided after the re-sync visit: it sees the hold and can set the
       invalid-receive latch, where the schedule before the step was open.
     - minor
     - Kept. A step takes the restart's rule, so a frame decided from the
       re-sync visit on and stamped before the end of the hold sees the
       hold, also when stamped before the step. Stream gates, Operation and
       PTP step say so.
     - ``tb_top.gate_step_hold``
   * - A host that sends a direct command to a gate in every engine round,
       and a step: a rewrite that waits for a visit serving no command never
       comes, and the old window stays in force.
     - serious
     - The re-sync visit writes the rewrite itself, also when it serves a
       command. A step that overtakes the visit leaves the rewrite pending
       for its own re-sync visit.
     - ``tb_top.gate_step_busy``
   * - A change taken with ``ConfigChangeTime`` 1 us ahead and a backward
       step of 0.3 us: the re-sync visit rewinds the change and its rewrite
       erases the change boundary, and the next visit comes after
       ``ConfigChangeTime``, so frames stamped after it see the hold where
       the new list should run.
     - serious
     - The hold ends at a rewound change at or before the step reference
       without waiting for the divider, and when that change lies within
       reach the re-sync visit appends its boundary as the rewrite, with
       the hold before it. The review of the step classification below
       covers a step that lands less than one round before
       ``ConfigChangeTime``.
     - ``tb_hm_gate.step_back_near``, ``tb_hm_gate.step_stale``
   * - A frame in flight at the rewrite: it read the window before it and
       is decided after it, when every octet count of the gate starts from
       zero, so it passes where its run's count would drop it.
     - serious
     - See the review of the step classification below.
     - ``tb_top.gate_step_inflight``
   * - A window error found while the rewrite of a step is pending: the
       restart would be skipped and the gate would hold only to the step's
       first boundary.
     - minor
     - The step's re-sync visit writes the pending rewrite in its own visit,
       so no rewrite stays pending past it.
     - none, no test finds a window error while a rewrite is pending
   * - A corrected window slot held by the scrubber, or read by it just
       before the rewrite, is written back after it and brings an old slot
       back.
     - serious
     - The rewrite drops the held slot and refuses the captures of the three
       cycles before it. An assertion checks every write-back against a
       copy of the slots.
     - ``tb_hm_gate.scrub_flush``

Review of the step classification and the two-boundary take
------------------------------------------------------------

Three faults of the step rewrite above were mended in one change, which was
read the same way before it was laid out. A frame in flight across a
rewrite is decided wholly on one side of it, because the fresh flags of an
engine write reach the decision stage with the frames that read the
rewritten row. A taken change is classed by the local time after the step
rather than by the local time of the re-sync visit. And the flush that takes
a rewound change writes the start of entry 1 beside the change, from a copy
of entry 0 that the engine keeps from the first take. Steps at every
position around a taken ``ConfigChangeTime``, two steps in one engine round,
restarts after an uncorrectable window or state row, a copy-back in
progress, the scrubber's write-back, the fresh flags around a flush and an
ordinary append, and the figures of the reach (1,323 ns, 2,677 ns and
2,274 ns) all held. The cases below were shown.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Frames of one run in every cycle around a step's rewrite, the run
       already holding 64 of its 100 octets: the frames that read the row
       in the four cycles before it pass, with their count taken as zero.
     - serious
     - The fresh flags of an engine write are set four cycles late. The
       specification says that every frame is decided on one side of the
       re-sync visit and gives the cycle of the changeover.
     - ``tb_top.gate_step_inflight``, ``tb_top.gate_restart_inflight``,
       ``tb_hm_gate.flush_inflight``
   * - A backward step of 542 ns that lands 780 ns before a taken
       ``ConfigChangeTime`` C, and a re-sync visit after C: the visit
       completes the change as after a forward step and holds until 2^18 ns
       later, so a frame stamped C is dropped closed.
     - serious
     - A taken change after the local time after the step is rewound
       whatever the local time of the visit, and a late one completes at
       its take by the flush.
     - ``tb_top.gate_step_late``
   * - A step that lands 1,364 ns before C, and a re-sync visit 114 ns
       before C: the flush holds C alone, and a frame stamped C + 2,000
       979 ns ahead of its ``T_local`` sees entry 0 before the next visit
       appends entry 1.
     - serious
     - The take by the flush writes the start of entry 1 into the newest
       slot. The reach assertion checks the first boundary not yet appended
       for every running gate in every cycle.
     - ``tb_top.gate_step_reach``, ``tb_top.gate_restart_reach``
   * - A late change whose re-sync visit serves a refused ``CMD_CANCEL``:
       a visit that serves a command completes no change, so
       ``IRQ_GATE_CHANGE`` comes one round late.
     - minor
     - A late change completes at its take also in a visit that serves a
       command. Every other due change now completes in such a visit as
       well (see the review of the divider work and completion in command
       visits below).
     - none, no test sends a command in a late re-sync visit
   * - A host that retries a refused write of a gate with a pending change
       in every engine round: its visits do no divider work and complete no
       change, so a recomputed change never becomes known and a taken one
       stays pending.
     - serious
     - Mended later. Every visit picks the gate's divider results, starts
       its divider job and completes a due change, whatever command it
       serves (see the review of the divider work and completion in
       command visits below).
     - ``tb_top.gate_cmd_retry``, ``tb_top.gate_cmd_irq``,
       ``tb_hm_gate.change_under_writes``
   * - A take by the flush of a disabled new configuration, or of a list
       whose entry 0 or entry 1 has an interval of zero, written as entry 0
       and entry 1 from the list: the gate opens or runs an entry where the
       list rules hold the admin state or entry 0.
     - serious
     - The slots at C take what a normal take appends there, and entry 1 is
       left out, with the index parked, where the list rules end the list.
     - ``tb_hm_gate.step_take_lists``, ``tb_hm_gate.restart_take_lists``
   * - Entry 0 longer than the reach: the take would put the start of entry
       1 seconds ahead in the window.
     - minor
     - Entry 1 is written only within the 2^17 ns reach.
     - ``tb_hm_gate.step_take_lists``
   * - A status read served in the re-sync visit of a late change: the
       microarchitecture said both that it shows the state after the
       re-sync and that it shows the change pending.
     - documentation
     - It shows the change pending, which the specification's bound for
       the end of pending allows, and the microarchitecture says so once.
     - none
   * - The assertion that every appended boundary lies ahead of the local
       time fails on the change that a late take appends behind it.
     - documentation
     - That change is left out of the assertion, and the start of entry 1
       after it is checked.
     - every test, through the assertion

Review of the divider work and completion in command visits
-----------------------------------------------------------

One RTL change was read against the rest of the gate engine after it was
written. A visit that serves a configuration write, change or cancel,
accepted or refused, now picks the gate's divider results, starts its divider
job and completes a due change, as every other visit does. The sum of
``CycleStart`` against the reference takes the re-sync result when such a
visit serves a change command and picks that result. We read
``hm_gate_sequence`` in full and the parts of ``hm_gate_boundary``,
``hm_gate_engine``, ``hm_gate_host`` and ``hm_gate`` that use the visit's
record and sums, and ran directed cases in a scratch copy of the unit
testbench. A change result dropped by the cancel served in its visit, a
change job started in the visit of its own command (admin base and cycle,
the command's reference), a re-sync in that visit leaving the change alone,
the other visit sums in every new state, and a completion in a visit that
serves a refused write, change or cancel (operational half written from the
unchanged admin row, refusal answered, admin list locked, copy-back started,
``IRQ_GATE_CHANGE`` within ``GATES + 16`` cycles) all held. The window, the
decision stage and the formal wrapper of the octet counts see only the
appends and the bank flags, which the change leaves alone. The cases below
were shown.

The order of the divider that mends the fifth case was read in a second
pass: the fixed job length, the buffer sizing, the generation rules, the
cycle-ahead start flag and the wait bound, with directed runs at 1 to 256
gates in a scratch copy of the unit testbench and a synthesis of the unit
alone. The job length, the buffer that never fills, the start flag (equal
to the order's rule at every visit of 47 runs) and the 256 jobs after a
step (101.5 us) held. The rows on a failing state row, the path of the job
flag and the bound in short rounds came from that pass.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A taken change, and a refused ``TBL_GATE_CFG`` write of the gate in
       every visit from 4 us before ``ConfigChangeTime`` to 4 us after it:
       the change completes at the first visit that serves no command, and
       ``IRQ_GATE_CHANGE`` and the end of pending come rounds later than
       ``GATES + 16`` cycles.
     - serious
     - Every visit completes a due change, whatever command it serves.
       Every write, change and cancel is refused while a change is taken,
       so no accepted command meets a completion, which an assertion
       checks.
     - ``tb_top.gate_cmd_irq``
   * - A ``CMD_CHANGE``, then a refused write of the gate in every visit:
       the change never becomes known, the gate appends no boundary at or
       after the reference time, and frames past it get the state before
       the old schedule's next boundary.
     - serious
     - Every visit picks the gate's results and starts its divider job,
       and a change command starts its own job in its visit when the
       divider is free. A result of a change that the command cancelled is
       dropped.
     - ``tb_top.gate_cmd_retry``, ``tb_hm_gate.change_under_writes``
   * - A PTP step, then an accepted write of a running gate in every
       visit: the restart job never starts, and the gate holds past the
       first cycle boundary after the step reference.
     - serious
     - As above, the restart job starts in the first visit that finds the
       divider free.
     - ``tb_top.gate_cmd_step``
   * - A ``CMD_CHANGE`` served in the visit that picks the gate's restart
       result: the sum of ``CycleStart`` against the reference used the
       step reference held in the row, and ``a_start_at_ref`` fails. No
       boundary comes out wrong while the result comes within 2^17 ns of
       the step, because the restart time then lies beyond the reach.
     - minor
     - The sum compares the restart result with the command's reference in
       that visit. Without it, in a scratch copy, ``a_start_at_ref`` fails.
     - ``tb_hm_gate_round37.div_handover``
   * - Gates visited 32 and 18 cycles before a gate with a pending change,
       and a host that issues ``CMD_CHANGE`` on one of them and
       ``CMD_CANCEL`` on the other in every round: each change starts its job in its own
       visit and keeps the divider busy through the third gate's visit, so
       that gate's job never starts, and frames past its reference time get
       the old state. Three such gates did the same before the change, with
       each job started one round after its command.
     - serious
     - Every job runs its full length, so the result buffer never fills,
       and waiting gates start in generations: while a gate of the old
       generation waits, only old gates start. A job then waits at most two
       generations, which ``a_job_wait_bounded`` checks in every test.
     - ``tb_top.gate_cmd_churn``
   * - ``a_next_ahead`` still leaves out the visits that serve a write,
       change or cancel, which was needed while such visits left part of
       their work undone. The microarchitecture states the check for every
       visit.
     - minor
     - The exclusion and ``host_mod`` are dropped, so the check covers every
       visit.
     - every test, through the assertion
   * - ``a_write_not_completing`` checks the decode stage's record, while a
       late change completes at its take three stages later, and the
       write-back gives an admin write priority over the completion's
       write of the operational half.
     - minor
     - The check moved to the write-back record, where it covers both
       completions.
     - every test, through the assertion
   * - A gate whose engine state row fails in every visit restarts in
       each, with a re-sync and a change job, and stays in the old
       generation for as long as the row fails. Every other gate with a job
       then waits, gate 90 for 246 visits while gate 10 restarts.
     - serious
     - A restart takes the gate out of the old generation.
     - ``tb_hm_gate.div_stuck_row``
   * - The job flag, which comes at the end of the visit decode, ran
       through the OR over every gate, the generation flip and the mux of
       the next gate into the start flag, +0.095 ns at the slow corner in a
       synthesis of the unit at full size, its latest register path.
     - minor
     - The flag enters each term last, and the start flag takes the
       registered bits of the next gate, which an assertion compares with
       the order's rule.
     - ``make pnr-block-hm_gate`` (at 16 gates), ``a_start_allowed``
   * - In a round shorter than 37 cycles the job running at the flip can
       cover several visits of a gate, and the wait bound counted one.
     - minor
     - The bound counts the visits a job spans.
     - ``a_job_wait_bounded``
   * - The microarchitecture said that a visit serving a write, change or
       cancel does no divider work and completes no change, and that a
       change waits for a later visit for its job.
     - documentation
     - Both passages describe the visit as it is now.
     - none
   * - The microarchitecture and the verification notes say that the
       handover of a result in the cycle of the early pick, and a division
       held past 2^17 ns, are reached by refused writes that hold results
       in the buffer. Refused writes no longer hold them.
     - documentation
     - The handover at the early pick comes only with an engine round of
       37 cycles, one more than a job, and ``div_handover`` runs on a build
       of 37 gates. A held division cannot occur any more, and
       ``slow_division`` became ``change_under_writes``. Both passages say
       so.
     - ``tb_hm_gate_round37.div_handover``, ``tb_hm_gate.change_under_writes``

Homam-PSFP verification
=======================

We verify the block against one transaction-level reference model in
SystemVerilog (``dv/model``), written from the interface specification by
engineers who did not read the RTL. It keeps exact wide integers for time and
buckets. The top-level testbench drives ``hm_psfp`` at its ports, and the meter
and the gate, the two hardest units, have testbenches of their own that use
the same model classes. Sequence recovery, ATS and the envelopes have unit
testbenches with references of their own, written from the specification.
Expected values always come from a model or a reference, never from the
design.

Every test runs in the simulator from a random two-state start of the design
under test with assertions on (``make test``), and the same testbenches build
and run in Verilator, which also measures line and branch coverage
(``make vlt``, ``make coverage``). SymbiYosys proves at small sizes the
ordering, exactly-once and progress properties of the ingress, the order and
fixed latency of every op at the top, the counter forwarding of the
statistics, the envelope bucket stage and the saturation argument, and checks
the forwarding of the meter, the envelope state and the gate's octet counts
to a bounded depth (``make formal``). Planted one-line faults check that
the tests can fail (``make mutants``, table ``dv/mutants.tsv``).

Assertions and reset: each RTL module with concurrent assertions declares
``default disable iff ($sampled(assert_off))``. The condition comes from an
instance of the shared ``hm_assert_off`` under ``ifndef SYNTHESIS``, which
takes the module's copy of the internal reset and holds ``assert_off`` high
while that reset is low and in the cycle after it. No implication whose cycles
touch a reset cycle is then checked, whatever the reset's length, and every
check is on from the second cycle after reset. Both simulators agree on this
(the simulator takes a disable condition at its current value, Verilator at
its sampled one). Only the checks of the reset itself carry
``disable iff (1'b0)`` instead.

In ``make ci`` each top-level test of ``dv/tests_top.list`` runs once, in the
coverage build with assertions on, and that run gives both its verdict and
its coverage. The simulator runs the unit and tiled lists there, and every
mutant.

Top-level verification
----------------------

The top-level testbench ``tb_top`` drives the full-size ``hm_psfp`` through
its ports only and checks every result against the transaction-level model in
``dv/model``. The model was written from the interface specification without
reading the RTL. Expected values come from the model, never from the design.

Testbench
~~~~~~~~~

The testbench contains the following parts.

- Twelve port models. Ports 0 to 3 run at 10 Gb/s and ports 4 to 11 at
  1 Gb/s. A frame of 64 to 1,522 octets ends one wire time (length plus
  20 octets) after the previous one at the earliest, is stamped with the PTP
  time at that instant and is offered after a lag that wanders between 0 and
  3.98 us. Two offers of a port are never closer than the wire time of the
  later frame, measured on intended times, so that rounding to the clock does
  not add up to extra lag.
- A PTP source that adds 10.417 ns per cycle in whole nanoseconds and can
  step by any signed amount, with the strobe in the first cycle that shows
  the new time.
- Copies of the block's reset synchronizer and PTP input registers. The
  internal reset is ``i_rst_n`` three cycles late, the local time of a cycle
  is the PTP input of the cycle before, and a step strobe reaches the model
  one cycle after it shows.
- An AXI4-Lite host that issues address and data together. The writes of a
  table command go out as one burst, each as soon as the slave takes the one
  before, and the responses are counted as they arrive. An access still
  open when the internal reset falls is given up and reported lost.
- The model (``hm_ref_top_pkg``), which processes descriptors in dispatch
  order. The monitor pops the oldest accepted descriptor of ``o_disp_port``
  whenever ``o_disp_valid`` is high and runs it through the model with the
  local time of that cycle.
- A second instance of the block built with ``SCRUB_PERIOD`` = 4 and a third
  with ``SWEEP_PERIOD`` = 8. Only one of the three is clocked, chosen by the
  test name, and its outputs drive the testbench. The ``scrub_*`` and
  ``seq_scrub_*`` tests run on the second, the ``sweep_*`` tests on the
  third.
- A scoreboard that compares every field of every result in dispatch order
  and requires exactly one result per descriptor, exactly ``L`` cycles
  after its dispatch (``hm_pkg::LATENCY``, 32).
- A test can take the results of chosen stream handles out of the
  comparison and check them itself. The latency is still checked. The
  frames of a gate decided before its re-sync visit need this, because the
  model gives only the outcome after that visit.

Host commands are applied to the model when their completion is seen, which
is when a read of ``DATA[0]`` issued after ``CMD`` returns (the holding
rule). A ``CMD_CHANGE`` takes as its reference the local time of the cycle in
which ``BVALID`` of its ``CMD`` write rises (the PTP input three cycles
earlier), or of the first cycle with a ready port when that write was
answered during initialization.

The monitor takes every reset from its copy of the internal reset. In the
first cycle of internal reset it still checks a result due in that cycle,
then resets the model and drops every accepted descriptor, every expected
result, the command in flight and every open bus transaction. Tests time the
first cycle after reset from the internal reset. Ready must rise exactly two
cycles after the first cycle in which ``STATUS`` bit 0 holds 1, and the tests
find that cycle with ``STATUS`` reads placed to sample in it and in the cycle
before it. The testbench cannot see when a command is dispatched, so tests change
a table only while no traffic depends on the row, or check the effect on
descriptors dispatched after completion, or use the order rules of the
specification:

- A latch clear is taken by the model at issue. A frame of the cleared stream
  that is dispatched while the clear is in flight may still show the latch,
  but once one such frame came back clear, every later one must.
- A read-and-clear of a counter must return a value between the model's
  count at issue and at completion, and the value read plus the count read
  at the end must equal the model's total.
- A commit without refill is issued only where its exact time cannot change
  the buckets: right after a frame of the meter (the commit time then lies
  before that frame's time) or while the bucket is full under both rates.
- Gate list and configuration writes are not ordered with descriptors. A
  test sends frames that depend on an unscheduled gate's admin state only two
  engine rounds (``2 x GATES + 32`` cycles) after the write completes.

Sweep refreshes cannot be seen at the ports and are not modelled. This rests
on the neutrality rule of the specification. Every meter state read back
through ``TBL_METER_ST`` is compared after refilling the older of the model
state and the read-back up to the newer ``t_last``, so the read-back checks
neutrality wherever a refresh landed.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Every result field against the model, in dispatch order
     - scoreboard, every test
   * - Exactly one result per descriptor, ``L`` = 32 from dispatch
     - scoreboard, every test
   * - Dispatch at most 4.4 us after the timestamp (ports keeping line rate,
       no step in between)
     - monitor, every test
   * - No frame reaches a gate before the visit that re-synchronizes it
       after a step or restart, unless the outcome is the same either way or
       the test checks that frame's result itself
     - scoreboard, every test
   * - Ready never low after initialization for a port keeping its line rate
     - monitor, every test
   * - Green octets in any window of effective meter time within
       CBS + CIR x window
     - meter model, every test with meters
   * - Bucket state, ``t_last`` and mark-all-red latch read back
     - ``meter_state_check``
   * - Every counter read back against the model
     - ``check_all_counters``
   * - Command errors and read data against the model
     - every host command
   * - Direct gate commands complete within ``GATES + 16`` cycles (plus 8
       for the host's read)
     - every gate list, configuration and status command
   * - The op of a pipeline command at least ``L + 2`` cycles after the op
       of the pipeline command before it on ``o_disp_op_valid``
     - monitor, every test
   * - AXI response stability, valid held until ready on every port, known
       control outputs
     - concurrent assertions in ``tb_top``
   * - Every ready, ``BVALID`` and ``RVALID`` low in every cycle of internal
       reset, the AXI readies high in the first cycle after it, reset values
       on the other outputs from the second cycle of reset and no result in
       the cycle after it
     - concurrent assertions in ``tb_top``
   * - No transfer on any port in a cycle of internal reset, and no AXI
       response without an access taken since the last reset
     - monitor, every test

Tests
~~~~~

Each test runs with ``+TEST=<name>`` and ends with one line,
``TEST PASSED <name> checks=<n>`` or ``TEST FAILED <name> errors=<n>``
followed by ``$fatal``. A watchdog (``+TIMEOUT``, default 2,000,000 cycles)
ends a hung test as a failure. Measurements are printed on ``MEASURE``
lines.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``basic``
     - Twelve streams (plain, IPv4, IPv6) with meters in both modes, random
       lengths and idle times on every port.
   * - ``line_rate``
     - Minimum-size frames at line rate on all twelve ports while the host
       rewrites filter-index rows back to back. Measures the sustained rate
       over 100,000 cycles (``+CYCLES``) and requires more than 71.0 Mpps.
   * - ``random_traffic``
     - 48 streams placed by the hashes (ways, pairs, CAM), random SDU limits
       and block enables, 24 meters with random mode, rates, bursts,
       coupling, color awareness, drop-on-yellow, mark-all-red and overhead,
       shared between streams, and eight gates with random lists changed
       with base times in the past and in the future. Random DEI.
   * - ``sid_capacity``
     - 4,096 identities with every eighth one IPv6 (``+IPV6_EVERY``),
       placed through the host in identifier order. A key whose rows are
       taken first moves narrow occupants to free rows of their own, then
       goes to the CAM. Every identity is then looked up by a frame.
   * - ``sid_ipv6_halves``
     - Two IPv6 entries in one way pair, and a third key built from A's low
       half and B's high half that hashes onto A's even row and B's odd row.
       The third key must miss.
   * - ``sid_moves``
     - Misses with and without a default handle, a port mask, a key in a way
       and the CAM with different handles (first match and
       ``MULTI_HIT_COUNT``), host lookups of hits, misses and the multi-hit
       on every port, and copy-then-delete moves (way to CAM to another way)
       under traffic on every port, with no miss.
   * - ``malformed``
     - Each malformed kind and descriptors behind and ahead of the range on a
       metered stream. Checks the counters, the causes, the interrupt line
       and its clear.
   * - ``sdu_block``
     - Frames around the maximum SDU with and without block enable, the
       blocked latch read back, its clear and the counters.
   * - ``latch_clear``
     - Stream blocked, mark-all-red and gate invalid-receive latches cleared
       under continuous traffic.
   * - ``stats_clear``
     - Four ports send one stream back to back; all nine counters of its
       filter and meter are read and cleared mid-burst. The pass over the
       counters is repeated, up to eight times, until one clear has had
       increments both between its issue and its dispatch and after it.
   * - ``ecc_inject``
     - A single-bit error in a filter row (frames unaffected, corrected count,
       ``ECC_LAST``) and a double-bit error in a filter-index row (frames
       dropped with ``REASON_ECC``, uncorrectable count), then a repair.
   * - ``cmd_hold``
     - A ``DATA[0]`` write issued while a command runs must not be answered
       before the command completes, and the command uses the old data.
   * - ``cmd_errors``
     - Every static command error and their order, counter indexes beyond
       the six filter and three meter counters, commit and gate ranges,
       cancel with nothing pending, unmapped and read-only accesses.
   * - ``reset_traffic``
     - Reset for three cycles under traffic on all ports, an ``ID`` read
       offered in the first cycle after the internal reset and taken in it,
       held descriptors, a table command issued during initialization, no
       ECC error logged after it, then the tables set up again.
   * - ``reset_line_rate``
     - The reset alone, in mid-traffic with minimum-size frames on all
       twelve ports and the host rewriting filter-index rows back to back
       through it. Every result before the reset, in its delay and after it
       is checked. Descriptors must be taken in the delay and be in flight
       at the internal reset. The tables are set up again under the same load
       and every counter is read back.
   * - ``reset_first_cycle``
     - A descriptor on every port, an AXI write of ``INT_ENABLE``, a read of
       ``ID`` and a PTP step strobe, all in the first cycle after the
       internal reset. Both accesses must be taken in that cycle and answer
       ``OKAY`` (``ID`` with its value), and no sooner than two cycles later.
       Every port takes its descriptor in the same cycle, as long after
       reset as in the initialization before. The step raises its cause and
       the interrupt line. Two more resets, each with one ``STATUS`` read
       placed by the latency of the idle bus, must read bit 0 as 0 three
       cycles before ready rises and as 1 two cycles before it.
   * - ``reset_pulse``
     - A reset of one cycle under traffic, then one of 40 cycles. The AXI
       readies must be low in exactly as many cycles, starting three cycles
       after ``i_rst_n`` falls. Initialization must take as long after both,
       a placed ``STATUS`` read must find bit 0 clear three cycles before
       ready rises after the first and set two cycles before it after the
       second, and the register map, table rows, a counter, a meter state and
       ``SEQ_TICK_COUNT`` read back their reset values after each.
   * - ``reset_delay``
     - Four resets under traffic on all ports. Placed by the latency measured
       on the idle bus, a read and then a write is answered in the last cycle
       before the internal reset and must return, and a read and then a write
       is due in its first cycle and must be lost. Descriptors taken in the
       delay are lost with the FIFOs.
   * - ``reset_short_pulses``
     - Resets of 1, 2, 3 and 4 cycles, each in mid-traffic with minimum-size
       frames on all twelve ports and the host writing the 16 ``DATA`` words
       back to back at the full rate of the bus through it, with every
       assertion on. Each gives an internal reset of its own length three
       cycles later with no transfer in it, and the burst written after it
       reads back. The tables are set up again under the same load, an
       ``INT_ENABLE`` write reads back, and the traffic is drained and every
       counter read back, so that every descriptor taken after the reset has
       its result from the model and none is lost.
   * - ``meter_cases``
     - A gate-closed frame between two frames of one meter (the second must
       be green), frames exactly equal to the bucket in both modes, CIR
       rewrites with frames of the meter in flight, a commit right after a
       frame of a draining meter, and two ports on one meter with
       out-of-order timestamps.
   * - ``ptp_step``
     - Steps of +2 s and -2 s under traffic from two ports on one meter, one
       of them lagging; range count, step cause and the green bound.
   * - ``gate_timing``
     - Frames 1 ns before and exactly at every boundary of four gates: base
       time in the future, base time in the past, a second change inside the
       cycle-time extension and a second change that truncates a cycle.
   * - ``gate_admin``
     - Admin state and IPV of gates without an operational configuration,
       enabled and disabled.
   * - ``gate_step``
     - A change pending on all 128 gates, then a step of +1 s. Frames probe
       every gate 1 ns before and at its recomputed change time and its first
       transition. Direct gate reads afterwards must complete within
       ``GATES + 16`` cycles.
   * - ``gate_octets``
     - Two 1,600-octet frames in one interval with a 3,000-octet maximum,
       with and without the octets-exceeded latch, and the latch read back.

   * - ``reset_values``
     - Every register of the map read from the cycle in which reset ends,
       again after initialization (``STATUS`` = 1, ``INT_STATUS`` = 0, the
       interrupt line low), and the same after a reset that follows writes
       of every writable register and raised causes.
   * - ``ecc_tables``
     - Single and double errors in a SID way row, a filter-index entry, a
       filter row and the meter configuration and state rows, each read by
       bursts of frames from the four fast ports. Exact rises of both ECC
       counters and ``ECC_LAST`` per case, frames dropped with
       ``REASON_ECC`` on double errors, a commit over a bad configuration row counted once, and a
       filter-index entry and filter row both bad so that the filter unit
       reports events in consecutive cycles.
   * - ``filter_reads_under_traffic``
     - Minimum-size frames on all ports while the host writes and reads back
       200 random filter-index entries and filter rows and reads entries that
       the traffic uses.
   * - ``scrub_correct``
     - Single-bit errors in a SID way row, a filter-index entry, a filter
       row, meter configuration and state rows, a filter and a meter counter
       row (injected during read-and-clear) and a gate list entry. After one
       pass ``ECC_CORR_COUNT`` rose by exactly 8 with ``ECC_LAST`` and the
       cause, nothing more on the next pass, and host reads and frames find
       the right values with no error.
   * - ``scrub_double``
     - The same rows with double-bit errors. The uncorrectable count,
       ``ECC_LAST`` and the cause, the meter state found empty with
       ``t_last`` at a time after the injection, counter rows read back zero
       without an error, one report per host read of every other row with
       ``ECC_LAST`` naming it, these rows reported again on the next pass,
       and frames dropped with ``REASON_ECC``.
   * - ``scrub_race``
     - 1,200 pairs of host writes, each with a single-bit error, on SID way,
       filter-index and filter rows just ahead of the scrubber. A marker row
       12 rows earlier in SID way 1 also gets an error. Once ``ECC_LAST``
       names the marker, the second write of the pair is issued after a
       delay swept over 32 cycles, so that many land between the scrub read
       of the target row and its write-back. Every row is read back right
       after its second write and must hold it.
   * - ``scrub_load_writeback``
     - Every port floods minimum frames of its own stream, so every cycle
       carries an op (measured). Single-bit errors, put into the RAM models
       just ahead of the scrubber, in 24 SID way, filter-index and filter
       rows that no frame reads. The delay from the scrub op's dispatch to
       the clean row must stay within ``SWEEP_PERIOD + 48`` cycles (112), one
       report per row. In ``make test`` at seed 1 the longest were 59 (SID
       way), 78 (filter-index) and 49 (filter) cycles. Flop RAM build only.
   * - ``cover_gaps``
     - A gate admin list write, a configuration write and a second
       ``CMD_CHANGE`` while a change is pending, each refused with
       ``CERR_PENDING`` and leaving the admin bank unchanged, then accepted
       after a cancel. Malformed descriptors and a double-bit filter-index
       error on the fast ports, and 1,200-octet frames against a 1,000-octet
       maximum on the slow ports. The test fails unless each of these drops
       is seen on its port class.

Expected ECC counts are computed by the tests, because the model carries
only the poisoned rows. The exception is the recovery map, whose rows with a
correctable error the model also counts (``seq_scrub_inject``). We take these
rules where the specification is silent:

- A full scrub pass is taken as ``SCRUB_PERIOD x 8,192`` cycles, the
  specification's bound. The scrubber may walk fewer rows and pass more
  often in that time, so a row that keeps its error is checked for at least
  one report per pass, and a row that is corrected or rewritten for exactly
  one.
- ``ECC_LAST`` reports a filter-index error with the command index
  (``handle x 8 + pcp``) and a gate list error with ``gate x GATE_LIST_LEN +
  entry``.
- A commit reads the old configuration row, so a bad row there is reported
  once by the commit. A meter state read may also read the configuration
  row.
- A frame dropped on a bad meter configuration row may or may not read the
  state row (one report or none).

Sequence recovery
~~~~~~~~~~~~~~~~~

The recovery part of the model (``hm_ref_seqrec``) holds the map,
configuration, state and eight counters of every function. A descriptor
reaches it when the rest of the model would pass it and its handle has a
valid map row. Host commands on the recovery tables are applied at their
dispatch, every refresh op seen on ``o_disp_op_valid`` visits function ``r``
of its row and every scrub op rewrites an uncorrectable state row of its
row. The monitor steps the block's tick prescaler in every cycle from the
end of internal reset. A ``SEQ_TICK`` write is taken to be in force from the
cycle before its ``BVALID``, since it takes effect two cycles before, and
every read of ``SEQ_TICK_COUNT`` is checked against the count two cycles
before ``RVALID``. The scoreboard compares ``o_res_recovered``
with the other result fields, and every read of a recovery state, counter,
map or configuration row is compared with the model at the read's dispatch.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``seq_commands``
     - Table, op, index and range errors of the four recovery tables, a
       refused configuration write leaving the row unchanged, the extremes of
       every range accepted, state and counters after initialization, and
       ``SEQ_TICK_COUNT`` at ``SEQ_TICK`` values of 95, 300 and 3, the last
       reading back as 95.
   * - ``seq_dual_path``
     - Eight vector functions with history lengths from 4 to 32, each fed by
       two or three handles on a fast and a slow port (with a meter, with no
       filter, or with a filter and no meter). Each path loses 7% of the
       numbers, swaps neighbours one and two apart and drifts up to three
       numbers behind, across the wrap from 65535 to 0. Rogue numbers come on
       every path, one function is reset with ``CMD_RESET`` and three change
       their history length while the frames run, and states and counters are
       read, and one function's counters read and cleared, under traffic. The
       test fails unless the model saw first, in-order, ahead, late,
       duplicate, rogue and lost numbers, the wrap, and frames of one
       function dispatched one and two cycles apart.
   * - ``seq_match``
     - The same traffic on match recovery.
   * - ``seq_tagless``
     - Four functions with ``take_no_seq`` set on two, two of them swapped in
       mid-stream, and three in ten frames without a number, on fast and slow
       ports, and a stream with an invalid map row. Tagless frames must pass
       with ``o_res_recovered`` clear and drop with ``REASON_TAGLESS`` on both
       port classes.
   * - ``seq_psfp_drop``
     - One path of a function through a closed gate and one through a meter
       that colors every frame red, the copy on the other path sent before or
       after it. The passed and discarded counters must equal the numbers sent
       and the rounds with the gate opened.
   * - ``line_rate_seq``
     - The ``line_rate`` shape with every frame numbered, ports ``2k`` and
       ``2k+1`` carrying the copies of the same streams, and the host writing
       map and configuration rows of the functions in use with state and
       counter reads among them. Requires 71.4 Mpps, no descriptor lost and
       ``L`` constant.
   * - ``seq_timer``
     - Five functions with the shortest timeout of 1,024 ticks, after a
       ``SEQ_TICK`` write of 10 that must read back as 95. Frames are aimed
       at exact dispatch ticks. On a vector and a match function a duplicate
       one tick before the timeout is dropped and the same number at the
       timeout is accepted as the first after a reset. A ``CMD_RESET``
       halfway through a timeout is followed by a frame exactly at the
       timeout on one function and by silence on another, and a fifth
       function stays silent over four sweep passes. Each counts exactly one
       reset, and the silent ones then accept any number as the first.
   * - ``seq_latent``
     - Two paths of one function with ``lat_paths`` 2, a threshold of 10, a
       test period of 1,024 and a reset period of 1,536 ticks, and a number
       every 16 ticks. With path B cut, the flag, ``INT_STATUS`` bit 12 and
       ``o_irq`` stay clear after a frame one tick before the first test
       point and rise with a frame at it. With both paths the reset point
       clears the difference, the host clears the flag and the next test
       passes. With path B cut again the test and the reset point fall on
       one tick. A configuration write then re-arms both points at its own
       tick. The run is repeated after a second reset, 23,917 cycles later,
       and every value read must equal the first run's while the sweep
       visits fall on other ticks.
   * - ``sweep_seq_latent``
     - The same run once on the fast-sweep build, where every function is
       visited every 8,192 cycles.
   * - ``seq_history``
     - A history of 16 with bits 0 and 10 to 15 set is shortened to 4 and
       raised again. With no history write between, a state read shows the
       upper bits and the raised length uses them (a duplicate, then a late
       number accepted). After a history write under the short length the
       same numbers are accepted late.
   * - ``seq_order``
     - One function takes three paths at line rate a few numbers apart,
       while the host issues ``CMD_RESET``, read-and-clear of the passed
       counter, configuration writes between vector and match recovery, and
       map writes that move one path to another function. The order probes
       must show a changed result when each command is applied at its issue
       and at its completion.
   * - ``seq_ecc``
     - Single- and double-bit errors injected on host writes of the map,
       configuration, state (by a clear or reset) and counter rows (by a
       read-and-clear). Map errors are found by every frame of the handle,
       also one dropped before recovery, which keeps its reason. A lost
       configuration row drops its function's frames with ``REASON_ECC``
       while another function passes, leaves state and counters alone, reads
       back as written, and keeps the timer from being served by sweep
       visits until it is rewritten. A lost state row is found in turn by a
       frame, a state read, a reset, a clear, a configuration write, a
       configuration read and a sweep visit, and together with a lost
       configuration row. A lost counter row is found by a frame and by a
       read. Bursts of four frames in consecutive cycles find a lost state
       or counter row once and a lost configuration row four times.
       ``ECC_CORR_COUNT``, ``ECC_UNCORR_COUNT``, ``ECC_LAST`` (tables 15 to
       18) and both ECC interrupt causes are checked after every step.
   * - ``scrub_seq_ecc``
     - On the fast-scrub build, single-bit errors in the four rows of one
       function just ahead of the scrubber are each reported once and
       corrected, and found clean on the next pass. A lost state and counter
       row are rewritten once, by the scrub where it comes first, and a lost
       map and configuration row are reported at every scrub and sweep visit
       until the host rewrites them.
   * - ``seq_reset``
     - Four functions with timers and latent error detection running under
       traffic on eight ports, and ``SEQ_TICK`` at 300. The block is reset,
       and port 11 offers a descriptor in the first cycle after the internal
       reset. From that cycle
       ``SEQ_TICK_COUNT`` and ``SEQ_TICK`` (95) are read, and a configuration
       write, a map write of the port's default handle and state reads are
       issued during initialization. The held descriptor and the commands
       run in the first cycles after it. Every function must be in the reset
       state with zero counters, also after two sweep passes.
   * - ``seq_scrub_inject``
     - On the build with the short scrub period, a map row is written with
       ``ECC_INJECT`` = 1, which a register write then clears, and no table
       command follows, so the last command still carries the injection.
       Two frames of the handle before the scrubber reaches the row must
       each report a corrected error, the first scrub of the row exactly one,
       and the next two scrubs, two more frames and host reads of the row and
       its function none. Every rise of ``ECC_CORR_COUNT`` and every
       ``ECC_LAST`` is compared with the model, and ``IRQ_ECC_CORR`` is
       checked after the first frames, the scrubs and the host reads.

A state read is compared in every field, history bits above ``hist_len``
included, since those bits keep their values until the next history write.
A ``SEQ_TICK`` write below 95 must read back as 95. A lost state row is
rewritten by the first op that reads it, exactly as the specification lists
its fields, and the read that finds it is compared with the rewritten row.

We take these rules where the specification leaves a choice:

- The eight counters of a function form one row, which an uncorrectable
  code clears as a whole.
- A sweep visit or a scrub on a function whose configuration row is lost
  still rewrites a lost state row, as every op that reaches the step does,
  and does nothing else.
- A frame dropped by recovery with ``REASON_ECC`` reads no counter row, and
  a sweep visit reads the counter row only when it adds to a counter.
- Every identified descriptor reads its map row, also one dropped before
  recovery.
- Only a configuration write changes a configuration row, so every op that
  reaches the step reads that row from the RAM, also next to another op of
  the function in flight.
- An accepted frame writes the state row back, so the first frame reports a
  single-bit state error and the next one finds the row clean. A host read of
  a single-bit state or counter row may leave it for the next op to report
  once more.
- ``ECC_LAST`` may name a counter row by any counter index of its function.
- The tests with errors in the recovery tables use functions whose next
  sweep visit and scrub lie beyond the case, or count every visit and scrub
  of a row that keeps its error. A counter row is taken to be scrubbed at
  the function's row or at one of its counter indexes.
- The model clears a corrected map row at the scrub op that reads it, so it
  takes the write-back to land before the next read. The tests send no frame
  of that handle in the cycles after the scrub of its row.

Asynchronous traffic shaping
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ATS tests keep a log of every dispatched descriptor with the model's
result, the ATS time of its dispatch cycle and the arrival that the
specification gives it, taken 1 ns after each edge, when the monitor has
applied the cycle. Their own checks read that log, so every expected value
still comes from the model or from the arithmetic of the specification.

A register write takes effect two cycles before its ``BVALID``, and after a
write of ``ATS_TIME_HI`` the ATS time holds the loaded value from the next
cycle, one cycle before ``BVALID``. A write of ``ATS_INC`` or
``ATS_TIME_HI`` that waits while the ATS unit is busy keeps both relations,
because the wait delays the whole write. The monitor learns of the load at
``BVALID``, after it has applied the ops of the cycle in which the load holds,
and the specification gives no fixed delay from the handshake of the write to
its effect. While a write of ``ATS_TIME_HI`` is open on the bus, the monitor
therefore keeps a copy of the model from before the ops of each cycle that has
one. At ``BVALID`` it returns to the copy of the cycle before, loads the time
there and applies that cycle's frame, command, refresh or scrub again. The
expected result of the frame, the expected outcome of the command and the
frame's log entry are replaced. The order probes are not replayed, so a load
that holds in a cycle with an op while they run stops the test.

A case that needs an exact arrival loads the ATS time, which opens the
arrival window, resets the scheduler and group it uses, and offers its frames
on two or three ports in one cycle. They leave in consecutive cycles of the
window, so their arrivals lie exactly ``ATS_INC`` apart, and the test sets
``ATS_INC`` to put the later frame where the case needs it. When the frames
did not leave in consecutive cycles the test loads the time again and
retries, and it fails after four tries. Every test also fails unless the
model saw the outcomes it is written for (the ``MEASURE ... ats`` line), and
the model's own checks on the eligibility times (burst bound, order within a
group, residence and rounding) run in every test.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``line_rate_ats``
     - The ``line_rate`` shape with every frame on one of 24 schedulers in 6
       groups, the fast-port streams shaped at 2 to 4 Gb/s and the slow ones
       at 200 to 350 Mb/s, so frames wait and some outstay their group's
       residence time. The host rewrites scheduler and group rows in use and
       reads states and counters back to back. Requires 71.4 Mpps, no
       descriptor lost, ``L`` constant, held-back frames and residence
       discards, and frames of one scheduler and of one group in
       consecutive cycles.
   * - ``ats_back_to_back``
     - Ports 0 and 1 share one scheduler and ports 2 and 3 two schedulers of
       one group, with the slow ports on two more schedulers of that group,
       at line rate with lags that wander apart. Requires frames of one
       scheduler and of one group in consecutive cycles, and a frame that
       arrived before the frame of its scheduler dispatched ahead of it.
   * - ``ats_bucket_full``
     - Two 64-octet frames at 40 Gb/s with a CBS of 128 octets, the second
       exactly at BucketFullTime and 1 unit before and after it (checked on
       the logged arrivals), then a 1,522-octet frame that waits for the
       bucket. States, groups and counters are read after each case.
   * - ``ats_residence``
     - A 1,522-octet and a 64-octet frame at 40 Gb/s with a CBS of 64
       octets, the second eligible exactly at its arrival plus
       MaxResidenceTime (290 ns), and 1 unit past it. The first must pass at
       that time, the second must be the test's only residence discard, and
       ``INT_STATUS`` bit 13 must follow.
   * - ``ats_ranges``
     - Table, op and index errors of tables 19 to 23 and table 24, octet
       times and bursts at and just outside their ranges (``CERR_RANGE``,
       the row unchanged), a disabled row with any fields, ``ATS_INC``
       written below and above its range and read back clamped, and
       ``ATS_TIME`` reads around a load. Frames of 64 and 1,522 octets at
       1 kb/s and 40 Gb/s with CBS of 64 octets and 2^24 octets, every port
       into one 40 Gb/s scheduler, and a disabled scheduler. The pass and
       discard counts of each scheduler are fixed by the stimulus.
   * - ``ats_order``
     - Ports 0 and 1 at three times the rate of one scheduler and port 2 on
       another of its group. Rate and burst rewrites, scheduler and group
       resets, residence rewrites and counter read-and-clears fall among the
       frames, and the order probes must show that applying each kind at its
       issue or at its completion changes a result.
   * - ``ats_wrap``
     - The ATS time loaded 3,000 cycles before its wrap at 2^72, frames
       across it while ``ATS_INC`` moves to its maximum, its minimum and
       back, states read on both sides, then a second load and crossing at
       the maximum increment. Eligibility times must lie on both sides of
       the wrap at 2^52 ns.
   * - ``ats_review_sweep``
     - Four idle schedulers over two sweep passes. Right after a visit of
       one of them, the rate of it and of one visited half a pass before
       drops a hundredfold, and a burst of the CBS must pass at its
       arrival on both while the next frame waits. Right after a visit of a
       third, a frame longer than the CBS must pass at its arrival on it and
       on the fourth, and the next frame waits.
   * - ``ats_review_recovery``
     - Two paths of one recovery function, path A on a 1 Mb/s scheduler
       that holds it past its residence time except after a reset, path B
       always passed, either path first. Every number must be delivered
       exactly once, with path A held in most rounds and passed in some.
   * - ``ats_recovery``
     - Four functions with path A through a 50 Mb/s scheduler and path B
       through a 10 Gb/s one, 150 numbers each with random lags. Every
       number must be delivered exactly once, with path A both held and
       delivered.
   * - ``ats_review_ptp``
     - Four schedulers under traffic on every port across PTP steps of
       +7 us, -5 us, +2 s and -2 s. After each step arrivals must be taken
       at dispatch, after the large ones descriptors must be out of range,
       and the model's checks must hold throughout.
   * - ``ats_review_ecc``
     - A scheduler at line rate from two ports and another of its group.
       Its state row, and later the group's, is lost by a reset with both
       code bits flipped. Exactly one frame must be dropped with
       ``REASON_ECC`` and none pass on the lost row until the host resets
       it, while another group passes.
   * - ``ats_review_checks``
     - Minimum frames from every port into one 40 Gb/s scheduler with a
       CBS of 64 octets and a residence time of 30 ns, then frames of 64 to
       1,522 octets at 2 Gb/s with a CBS of 100 octets. Every kind of the
       model's checks must have run more than 100 times, with over 20 frames
       longer than the CBS passed.
   * - ``ats_ecc``
     - One and two flipped code bits in each of the five ATS tables, written
       by a configuration write, a reset or a read-and-clear while frames of
       the scheduler run. The read-and-clear comes in a short pause, because
       a frame that takes the counter row from it in flight counts nothing.
       ``ECC_CORR_COUNT``, ``ECC_UNCORR_COUNT``,
       ``ECC_LAST``, both interrupt causes and the frames dropped with
       ``REASON_ECC`` are checked for each, and the rows must read clean
       after the host rewrites them.
   * - ``ats_load_traffic``
     - Minimum frames at line rate on every port into six schedulers of
       three groups, while the host reads, rewrites and resets their rows
       and resets and reads an idle scheduler and group. Each command is
       followed in its write burst by a load of the ATS time, forward and
       back in turn by 64 ns to 16 us. Requires loads that held in the cycle
       of a frame on a scheduler and in the dispatch cycle of a command on
       an ATS row, every load answered, held-back frames, residence
       discards and arrivals taken at dispatch.

We take these rules where the specification leaves a choice:

- A corrected configuration or state row may be written back by the first
  op that reads it or only later, so a single-bit case expects between one
  report and one report per frame that read the row. A lost state or
  counter row is reported exactly once, by the op that rewrites it.
- The ECC cases use schedulers and groups whose sweep visit and scrub lie
  beyond the case, so that only frames and the host read their rows.
- At the default sizes ``ats_id`` and ``group_id`` cannot name a scheduler
  or group beyond the tables, so those range errors are not tested at the
  top level. A CBS of zero is not tested.
- A host read of a state row writes back the row raised to its floor. This
  shows only when a later op has an earlier ATS time, after a load back in
  time, so ``ats_load_traffic`` reads its idle scheduler and group both right
  after a reset and on their own.

Every ATS test passes in the simulator on seed 1 (``make test``), each in 12
to 17 s of CPU time and ``line_rate_ats`` in 34 s, which sustains 71.42 Mpps
with no descriptor lost. To see that the tests can fail, we ran four of them
once by hand, outside make, with one fault planted in the model, the
expectation, and each failed:

- ``ats_review_sweep`` with the floor ``2^33`` units behind the one of the
  specification, shorter than the full bucket after the rate decrease,
- ``ats_review_ptp`` with the arrival window ignored,
- ``ats_review_ecc`` with a lost scheduler state row rewritten with its
  floor,
- ``ats_residence`` with a frame exactly at MaxResidenceTime discarded.

We ran ``ats_load_traffic`` on seed 1 against three faults planted in a copy
of the testbench glue, and each failed:

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - The load applied one cycle late
     - ``o_ats_time`` errors from the first load on, and 3,244 result
       mismatches
   * - The time corrected but the ops of the load cycle not applied again
     - 711 result mismatches, the first on an eligibility time
   * - A command of the load cycle applied at the old time
     - A read of the idle scheduler that returned the floor at the loaded
       time (seeds 2 and 3 failed with 7 and 4 errors)
   * - A host read of a state row that leaves the row as it was
     - Seeds 1 to 3 failed, each on a read of the idle group after a load
       back in time, which returned what an earlier read had raised the row
       to

The first three rows were run before the test read its idle rows without a
reset, and the last one after.

Envelopes
~~~~~~~~~

The model's envelope class (``dv/model/hm_ref_env.svh``) implements the
update of the specification in exact wide integers (192 bits), with no
saturation of the elapsed time or of the products. It keeps the envelope
rows, the enable bits, the state of every envelope and the envelope
timeline (the sum of the jumps and the step window), and it applies every op
in dispatch order: descriptors on members, meter and envelope commits,
resets, reads and scrubs, and the restart of a lost state row. The
mark-all-red reach is decided by dispatch cycle, so a frame 1 to 8 cycles
behind a red frame is latched exactly when the specification says so, and a
clear of a member latch acts in that member's test stage and drops the sets
that land from then on.

The model checks its own results at every update, and a violation fails the
test:

- Token balance. Each bucket receives its rate and what the routing hands
  it, keeps some, passes its overflow on and discards the rest. The routing
  is rebuilt from the coupling flags alone. Every bucket must discard a
  nonnegative amount and keep no more than its cap allows, and the tokens
  the rates offer in a refill must equal what the buckets kept plus what
  the caps and the ends of the chains discarded.
- Green bound of each member: the green charge at the updates in every
  window ``(a, b]`` stays within ``CBS + CIRmax x (b - a)``. The same holds
  for green and yellow together with ``CBS + EBS`` and ``CIRmax + EIRmax``.
- Green bound of each envelope, with the sum of the ``CBS`` and the sum of
  the ``CIR``, and green and yellow together with both bursts and both
  rates.

A window ends at every change of rows, fill, clamp, restart or rebase. The
checks print their counts in a ``MEASURE ... envelope_checks`` line, and each
test also prints the outcomes the model saw (``MEASURE ... envelope``) and
fails unless it reached the outcomes it is written for.

Every test reads back the counters, the own meter rows and the envelope
state and configuration of each group it used, against the model
(``env_group_check``). The state of an envelope is compared lane by lane,
the eight buckets and ``t_last``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``line_rate_env``
     - Minimum frames at line rate on the members of six envelopes while the
       host commits member and envelope rows, reads envelope states and
       counters and rewrites filter-index rows. Requires 71.4 Mpps, no
       descriptor lost, ready never low, ``L`` = 39 in every result, frames
       of one envelope in consecutive cycles, green and red frames.
   * - ``env_ranks_back_to_back``
     - Eight ports feed the four ranks of envelope 2, two on each member, and
       ports 8 and 9 share one member of envelope 3 with lags far apart, so
       their timestamps interleave out of order. Requires a frame older than
       the envelope's last update, and green, yellow and red frames.
   * - ``env_caps_coupling``
     - Four envelopes with CF0 set and clear and the coupling flags in both
       patterns, caps below the rates, and traffic that moves between the
       members in phases. Directed bursts follow on one coupled member at a
       time (envelopes 8 to 15). Requires rank 1 overflow passed by CF0,
       lost with CF0 clear, and lost from E1.
   * - ``env_exact_bucket``
     - Rates that are multiples of 8 Gb/s, so every bucket holds whole
       octets. For each rank a frame equal to the refreshed committed bucket,
       a color-aware yellow frame equal to the refreshed excess bucket, and a
       frame one octet longer after each pair.
   * - ``env_commit_traffic``
     - Every port on envelope 20 while the host raises and cuts member
       rates, commits the envelope row with and without refill, disables and
       enables the group and tries commits that must be refused. The own
       member rows are read while the group is disabled. Requires at least
       six refused commits, three enables and three disables.
   * - ``env_mark_red``
     - 48 rounds, each with a long frame that turns red among minimum frames
       on one member, half of them with a disable aimed a few cycles after
       the red frame. Requires frames at every distance from 1 to 8 cycles
       behind a red frame, latched from 5 cycles on, and frames across a
       disable both latched and not.
   * - ``env_mark_red_clear``
     - Clears of each member latch, met by a flood of minimum frames, and
       red frames aimed 1 to 4 cycles before a clear. Requires frames
       latched just before the clear and colored on their buckets after it,
       dropped sets, and ``IRQ_MARK_RED`` as the model has it.
   * - ``env_ptp_step``
     - Steps of 5 s and of 3 us each way under traffic, with envelope 28
       busy, 29 drained and then idle across each step and 30 lightly
       loaded. Requires in-range frames timed at dispatch in the step window
       and out-of-range frames on an envelope.
   * - ``env_zero_octet``
     - A member with a maximum SDU of 200 octets and a member on a closed
       gate. Requires updates without a charge from a frame that failed the
       SDU check and from one that failed the gate.
   * - ``env_sweep``
     - A full sweep pass with envelopes 40 and 41 idle. Requires a refresh of
       every meter, the members' own ``t_last`` moved on and the envelopes'
       ``t_last`` unchanged.
   * - ``env_ecc``
     - Single and double errors in the envelope row, the envelope state and
       each configuration bank, found by frames on the members, commits
       while a row is lost, errors in another member row under descriptors,
       commits, a reset and an enabling commit, and a lost envelope row of
       the disabled group 49, whose meters go on metering. Both error
       counters and ``ECC_LAST`` are compared with the model after every
       step.
   * - ``env_random``
     - Rates, caps and bursts over their full ranges on five envelopes,
       random traffic and random commits while it runs (seeds 1 to 3).
       Requires green, yellow and red frames and a committed overflow.

``make test ONLY=env SIM_LISTS="dv/tests_top.list dv/tests_unit.list"`` runs
the 14 envelope runs of the top-level list, the 14 of ``tb_hm_envelope`` and
the three envelope runs of ``tb_hm_meter`` in the simulator, and all 31
passed in the run made for these notes. ``line_rate_env`` sustained
71.42 Mpps over 75,996 descriptors with 1,858 host commands, none lost, with
a latency of 39 cycles in every result and 25,072 frames that followed a
frame of another member of the same envelope in the cycle before. The
model's own checks found no violation in any of the 14 top-level runs
(75,511 token balances and 755,110 bound checks in ``line_rate_env``
alone). The Verilator build of these tests and their coverage were not run
for these notes.

Cover points
~~~~~~~~~~~~

``cg_result`` covers every drop reason, crossed with fast and slow ports, DE,
identification and ``o_res_recovered``. ``cg_command`` covers every op, table and command error
seen at the host. ``cg_ecc`` covers the table named by ``ECC_LAST`` crossed
with the error kind, sampled whenever a test checks ``ECC_LAST``. The
filter and meter counter tables and the meter state are not reached by it,
because their reports are never the last one checked.

Three groups cover recovery as the model saw it, sampled once per cycle:

- ``cg_seq_outcome``: a first frame (take-any), in order, ahead, late,
  duplicate, rogue, tagless passed and dropped, the wrap, lost numbers, a
  timeout served by a frame and by a sweep visit, a latent error test
  within and above the threshold, a flag raised, a latent error reset, a
  frame dropped on a lost map and on a lost configuration row, a lost state
  row rewritten by a frame, a visit, a command and a scrub, and a lost
  counter row.
- ``cg_seq_counter``: an update of each of the eight counters.
- ``cg_seq_command``: each recovery table crossed with no error, an index,
  op or range error. A range error on the state and counter tables, which
  take no write, and on the map, whose function field cannot name one beyond
  the default 1,024, is waived.

``cg_ats`` covers every frame that reached the ATS step, sampled from the
dispatch log of the ATS tests. Its outcome (passed at its arrival, passed
and held back, passed on a disabled scheduler, discarded for its residence
time, dropped with ``REASON_ECC``, dropped by recovery after ATS passed it)
is crossed with its spacing (no frame of its group in the cycle before, a
frame of its scheduler there, a frame of another scheduler of its group
there), and the port class is covered apart. The disabled and recovery
outcomes are not crossed.

``cg_ats_command`` covers every command on tables 19 to 23 that the host
completes, sampled where ``cg_command`` is. Its bins are a read and a write
of both configuration tables, a read and a reset of both state tables, a
read and a read-and-clear of the passed and of the residence counter, and
every error these tables can give: ``CERR_OP`` and ``CERR_INDEX`` on each
table, ``CERR_RANGE`` on a scheduler configuration write, and
``CERR_TABLE`` on table 24.

The ATS step outcomes are covered by cover properties at the end of
``hm_ats``, where the term that sets E is visible. They count a frame passed
with E = a, with E = GET and with E = T, a residence discard, a frame on a
disabled scheduler, a frame dropped for each of the four rows it uses
(scheduler and group configuration, scheduler and group state), an update
of each counter, a lost state row rewritten by a sweep visit, a scrub, a
host read and a host reset, and a corrected row in each of the four tables.
The unit tests reach them as well as the top-level ones.

All groups are read from the coverage data of the Verilator builds
(``make coverage``), not from the testbench.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - Measurement
   * - Sustained rate with the host writing at full rate, no descriptor lost
     - ``line_rate``, ``line_rate_seq`` and ``line_rate_ats``: dispatched descriptors over the measurement window at
       96 MHz (``rate_mpps``), offered minus returned (``lost``), ready low
       counted as an error
   * - Latency at most 40 with zero variation
     - every test: ``latency_min`` and ``latency_max``
   * - No bucket or color mismatch across random rates
     - ``mismatches`` and ``bucket_mismatches`` of every test, in
       particular ``random_traffic`` on three seeds
   * - Gate transitions 1 ns before and at, with config changes
     - ``gate_timing``
   * - Every frame on envelope members at 71.4 Mpps with the host writing at
       full rate, none lost
     - ``line_rate_env``: ``rate_mpps``, ``lost`` and ready low as for
       ``line_rate``
   * - ``L`` constant and at most 39 with envelopes
     - every test: ``latency_min`` and ``latency_max`` equal to 39
   * - No mismatch of any color, bucket or counter of the envelopes
     - ``mismatches`` and ``bucket_mismatches`` of every ``env_*`` test, the
       group read-back of ``env_group_check``, and ``env_random`` on three
       seeds
   * - No envelope gains a token, and the green and yellow bounds hold
     - the model's ``envelope_checks`` (``flows``, ``bounds``,
       ``violations``) in every envelope test

Unit verification of the meter and the gate
-------------------------------------------

``hm_meter`` and ``hm_gate`` each have a testbench of their own
(``tb_hm_meter``, ``tb_hm_gate``) that drives the unit at its ports as they
are connected in ``hm_psfp`` and compares every output with the
transaction-level model in ``dv/model`` (``hm_ref_meter``, ``hm_ref_gate``).
The model classes are the same ones that the top-level scoreboard calls. They
were written from the interface specification without reading the RTL, and
expected values always come from them.

The unit testbenches share their driver steps, host command tasks, ECC event
checks, size selection and verdict through the include files
``dv/unit/tb_unit_*.svh``. Each testbench declares its own slot type and the
fields that differ between units (``op_fields``).

Reference model
~~~~~~~~~~~~~~~

``hm_ref_meter`` keeps the configuration, both buckets in nano-bits,
``t_last`` and the mark-all-red latch of every meter. Products and sums use
128-bit vectors, so the time step, refill, coupling overflow, clamp and
charge are exact. Its operations are ``commit``, ``refresh``, ``frame``,
``clear_latch`` and ``ecc_reinit``, applied in dispatch order.

The model also checks the green-bytes bound. Every green frame is placed at
its effective meter time (``t_last`` after its time step), and the charged
green bits in every window ``[a, b]`` must stay within
``CBS x 8 x 10^9 + CIR x (b - a)``. A running minimum over the window starts
makes this one compare per green frame. The bound restarts at every commit,
rebase and ECC reinitialization, because each of these starts a new epoch of
the bucket.

``hm_ref_gate`` is analytical. A gate's schedule is a list of epochs (a hold
of the admin state, or a run of a list from a start time with its cycle time,
and the cycle that a config change ends). The entry in force at any ``t`` is
computed from the epoch, the cycle start and the interval sums. The model
never steps a clock. The same schedule gives the next boundary after any
time, which the gate testbench uses to aim frames at transitions. Octet
counts are kept per entry run, keyed by the run's start time within its
epoch, so a run that starts later always counts from zero.

The model also knows when a pending change is taken into the schedule. The
earliest take is the later of ``ConfigChangeTime - 2^17 + 1`` and the third
boundary of the current schedule before ``ConfigChangeTime``, since from
there at most two other boundaries come first. The engine visits the gate
within one round of ``GATES + 16`` cycles after that, so a take, a cancel or
a step inside that round has two correct outcomes. The model answers
``TAKE_NO``, ``TAKE_YES`` or ``TAKE_OPEN`` for any time.

- A cancel is refused once the take is certain. In the open round the
  testbench follows the unit's answer.
- Reads of the operational list and configuration return the new ones once
  the take is certain, and either in the open round.
- A step recomputes every change not yet taken from the step reference time.
  A taken change keeps its time, and when the step lands at or past that
  time it completes at once and the gate resynchronizes on the new
  schedule. Otherwise the hold ends at that time. For a gate whose
  take was open at the step, the testbench reads the status and calls
  ``resolve_step``, which redoes that gate's step with the unit's outcome
  (no pending change after a forward step, or the old ``ConfigChangeTime``
  after a backward one, means taken).

A step or a restart replaces the whole schedule of a gate. The hold of the
admin state covers every time before the first boundary of the resumed
list, so a frame decided after the re-sync visit sees it also when it is
stamped before the step. The visit can come anywhere in the round after the
step (two rounds after a restart, or the specified rewrite bound after the
frame that found a bad window row when the test gives that frame's local
time), and until then the gate may still run its prior schedule. The model
keeps that schedule for the round, and a frame of the top level decided in
it is open unless every state the prior schedule can show is the one the
model gives. The top-level testbench fails on an open frame, because its
result is not fixed. Before a step the testbench brings the model to the
local time of the cycle before, which decides the takes.

Testbenches
~~~~~~~~~~~

Both testbenches run one test selected by ``+TEST=<name>``, reset the unit,
run the init sweep over every row, and drive inputs on the falling clock edge
only. Reset and the init sweep are driven from the same process as the ops, so
a test can reset the unit in mid-traffic and queue an op or a command for the
first cycle after init. Each testbench holds the unit at the reduced size and
at the full size. The instance a test does not use is reset and then left
without a clock. One op enters stage 16 per cycle. The host command bus is
held from one cycle before the command's op (or the direct pulse) until the
cycle after the response, as ``hm_csr`` does. A watchdog ends a hung test as a
failure. Each run ends with ``TEST PASSED <name> checks=<n>`` or ``TEST FAILED
<name> errors=<n>`` and a non-zero exit.

``tb_hm_meter`` uses ``METERS = 16``, and 1,024 for ``full_size``. The gate
result of each op is driven seven cycles after its stage-16 inputs. Ten cycles
after its inputs every op is checked: ``o_op``, ``o_sid``, ``o_flt`` and
``o_gate`` must equal what was driven, and for a descriptor ``o_mtr`` must
match the model. A state or configuration read returns the model's row
exactly. Meter time is free in this testbench, so tests move the local time by
anything from nanoseconds to seconds between ops.

``tb_hm_gate`` uses ``GATES = 16`` and ``LIST_LEN = 16``, and 128 gates of
64 entries for ``full_size`` and ``change_all_step``. ``tb_hm_gate_round37``
is the same testbench with 37 gates at the reduced size, whose engine round
is one cycle longer than a division of a base in the past, and it holds only
``div_handover``. ``i_local_ns`` advances by 10.417 ns per cycle in whole
nanoseconds, and a descriptor carries the local time of its dispatch 16
cycles earlier. The result is checked seven cycles after the inputs. Probes send a frame 1 ns before and one exactly at
every boundary of the gates under test, with a port lag drawn from 0 to 4 us,
and filler frames go to random gates in between.

Tests
~~~~~

.. list-table:: ``tb_hm_meter``
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``random_modes``
     - Random configurations on all meters (rates 1 kb/s to 40 Gb/s, bursts up
       to 2^24 octets, every mode and flag, signed overhead), frames with lags
       up to 4.4 us, refreshes, state reads and commits under traffic
     - Color, drop and metered flag of every frame, every state read, green
       bound
   * - ``modes_each``
     - Every combination of mode, coupling, color awareness, drop-on-yellow
       and mark-all-red on one meter, one op per cycle
     - As above, latch clear and read-back
   * - ``back_to_back``
     - One meter, one op per cycle for 6,000 cycles, with refreshes, reads,
       commits and gate drops interleaved
     - Forwarding between every pair of ops in flight
   * - ``commit_in_flight``
     - Frame, commit and two frames of one meter in consecutive cycles
     - Old configuration for the first frame, new for the later ones
   * - ``exact_bucket``
     - CIR of 8 Gb/s (one octet per nanosecond), frames equal to the full
       bucket and to an exact refill, then one octet more and exactly the rest
     - The frame equal to the contents is green and leaves zero
   * - ``shared_ooo``
     - Two ports on one meter, one stamped near the local time and one 3 to
       4 us late, interleaved
     - Zero elapsed time for older frames, green bound
   * - ``out_of_range``
     - Frames outside the range window, by microseconds and by seconds
     - Zero elapsed time, ``t_last`` kept
   * - ``rebase``
     - Local time stepped back by 2 s and by 2^19 ns, forward by 2 s, and
       frames exactly at and one past ``t_last - 2^20`` and at the elapsed
       limit
     - Rebase only beyond 2^20 ns, elapsed saturating at 2^27 - 1
   * - ``gate_drop_chain``
     - Gate-dropped frame followed in the next cycle by a frame of the same
       meter (CIR 1 Gb/s, 125 octets after 1,500 ns), then random gate drops
     - The dropped frame still refills
   * - ``sweep_interleave``
     - Refreshes between frames of the same meter at one op per cycle
     - Refresh neutrality through every later decision and read
   * - ``mark_red``
     - Mark-all-red meters driven into red, clears under traffic
     - Latch in the state read, one ``o_evt_mark_red`` per set
   * - ``commit_range``
     - Commits above 40 Gb/s or 2^24 octets, and at the limits
     - ``CERR_RANGE``, configuration and buckets unchanged
   * - ``cmd_errors``
     - Write, clear or read-and-clear on the wrong table, index beyond the
       table
     - ``CERR_OP`` and ``CERR_INDEX``, nothing changed
   * - ``ecc_inject``
     - One code bit injected on commits and clears, then traffic. Two bits
       on a clear (state row), read first by a frame or a refresh. Two bits
       on a commit (both rows), then a clean commit with refill
     - Results unchanged after one bit. Empty buckets and ``t_last`` equal
       to the op's time after two, ``o_mtr.ecc_err`` on every frame that
       read a bad row, ``o_ecc`` kind, table and index
   * - ``reset_traffic``
     - Reset with frames, refreshes and a commit or read in flight, a frame
       in the first cycle after init
     - No output from the ops in flight, every meter back to its empty row
   * - ``full_size``
     - 1,024 meters committed, random traffic over all of them, back-to-back
       frames on the first, middle and last meter
     - As ``random_modes``, every row read at the end
   * - ``scrub_interleave``
     - Scrub ops between frames, refreshes and commits of the same meters at
       one op per cycle, two meters with a corrected error in both rows
     - A scrub changes no result and no state read
   * - ``envelope``
     - Group 1 enabled, group 0 standalone. The testbench stands in for the
       envelope, with verdicts at stage 32 and latch sets on the four lanes.
       Directed cases put a frame of each member 1 to 3 cycles before a
       clear, and a red frame 4 + ``k`` cycles before a clear of member
       ``k``. Random frames, refreshes, clears, reads, member commits (some
       refused) and envelope table reads follow
     - ``o_latch`` of every member in every cycle against a timeline built
       from the lane sets and the cycles in which the clears act, the latch
       that each directed frame tests, one ``o_evt_mark_red`` per set that
       finds the latch clear, the group rows at stage 19, the envelope
       verdict in place of the meter's own
   * - ``envelope_ecc``
     - One or two code bits injected by commits on members of groups 0, 1
       (enabled) and 2, then frames, refreshes, member commits, clears, reads
       and commits and resets of the envelope tables 0 to 9 cycles later
     - The report of every op as in ``ecc_forward``, with the four member
       rows for a descriptor or commit on an enabled member, an envelope
       commit with its enable bit and an envelope reset

.. list-table:: ``tb_hm_gate``
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``transitions``
     - Random lists on every gate, base times in the past and future, then a
       second round of changes
     - Probes at every boundary, read-back of lists and configuration
   * - ``cycle_cut``
     - Lists whose last running entry is cut to 1 ns at the cycle end, and
       lists whose last entry holds
     - Probes at every boundary
   * - ``octets``
     - Back-to-back frames crossing a 3,000-octet maximum, one round filling
       it exactly, with and without the latch enable
     - ``REASON_OCTETS``, latch, clears
   * - ``latches``
     - Both latch enables, frames at 60% load, clears of random gates
     - ``REASON_GATE_LATCH`` after a set, the clear order, ``o_evt_latch``
   * - ``disabled``
     - Gates with ``enable`` clear, and gates with no operational
       configuration
     - Admin state and IPV, no octet maximum
   * - ``change_timing``
     - ConfigChangeTime inside the current cycle, inside the extension, beyond
       it and on a cycle end
     - Probes around the change, the truncated or extended cycle
   * - ``pending``
     - Admin writes and a second change while a change is pending, cancel,
       write after the cancel, cancel 2.5 us before the change
     - ``CERR_PENDING``, ``CERR_TOO_LATE``, the cancelled schedule unchanged
   * - ``change_step``
     - Change on every gate, then PTP steps of +2 s and -100 us
     - Status after the step, probes through the hold and the change
   * - ``step_known``
     - Forward step while every gate has a known ConfigChangeTime, half of the
       gates without an operational configuration
     - Recomputed change time in phase with the admin base time
   * - ``step_near_change``
     - Forward step 5 to 20 us before the pending changes
     - Changes already taken complete at the step, the others are
       recomputed
   * - ``all_gates``
     - Every gate on a 16 us cycle of eight 2 us intervals, one frame per
       cycle, stamped up to 4.4 us late or 1 us ahead
     - Every decision against the model
   * - ``tag_reuse``
     - Octet-limited entries, frames after pauses of up to 400 us
     - The count of a new run starts from zero
   * - ``ecc_inject``
     - One code bit on admin list and configuration writes, then a change
       and probes. Two bits, then host reads and a clean rewrite
     - Decisions and reads unchanged after one bit, ``o_ecc`` kind, table
       and index on every injected row, reads right after the rewrite
   * - ``reset_traffic``
     - Reset with frames and a status read in flight. A status read in the
       first cycle after init and a frame at the first stage-16 slot a
       descriptor dispatched after init can reach
     - No response to the lost command, every gate back to its empty
       configuration
   * - ``step_back``
     - Steps of -2 s, -100 us and +1 s under traffic, half of the filler
       stamped on the timeline before the step
     - Out-of-range frames resolved at the local time, through the hold and
       after the restart
   * - ``host_traffic``
     - Every gate on 2 us entries with a frame every cycle, while the host
       issues list writes and reads, configuration and status reads and
       occasional changes back to back
     - Every response and decision
   * - ``full_size``
     - 128 gates of 64 entries, the last two running all 64 entries
     - Probes, read-back of the last gate
   * - ``change_all_step``
     - 128 gates, ``CMD_CHANGE`` on every gate and a +2 s step right after
       the last one
     - Every gate's first boundaries after the step probed at -1 ns and 0,
       status of every gate
   * - ``cmd_errors``
     - Short intervals and cycles, list lengths of 0 and above the size,
       wrong ops and tables, indexes beyond the table, a change of a
       configuration never written, a cancel with nothing pending
     - ``CERR_RANGE``, ``CERR_OP``, ``CERR_INDEX``, ``CERR_TOO_LATE``,
       nothing changed
   * - ``step_take_window``
     - Changes on every gate, a forward step inside the round in which one
       gate may take its change
     - The outcome read from the status, then probes through the hold and
       the change

Cover points
~~~~~~~~~~~~

Verilator returns no covergroup hits to the testbench, so each testbench
also counts the same bins itself and prints them as ``COVER`` lines at the
end of a run. Every reachable bin is hit by at least one listed test.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Hit by
   * - ``tb_hm_meter.cg_frame``
     - mode x color awareness x color (12), coupling x color (6), drop (2)
     - ``random_modes``, ``modes_each``, ``commit_in_flight``
   * - ``tb_hm_gate.cg_decision``
     - pass, closed and octets, each with and without a probe
     - ``transitions``, ``cycle_cut``, ``change_timing``
   * - ``tb_hm_gate.cg_decision``
     - latch with and without a probe
     - ``latches``
   * - ``tb_hm_gate.cg_decision``
     - octet-limited entry
     - ``transitions``, ``octets``
   * - ``tb_hm_gate.cg_command``
     - read, write, change and clear against none
     - ``transitions``, ``latches``
   * - ``tb_hm_gate.cg_command``
     - write and change against pending, cancel against none and too late
     - ``pending``
   * - ``tb_hm_gate.cg_command``
     - write and change against range
     - ``cmd_errors``

The other crosses of ``cg_command`` cannot occur: a read or a clear is never
refused for a pending change, and only a cancel gets ``CERR_TOO_LATE``.

Each test also prints its counts of colors or reasons, so a test that drifts
into one outcome is visible in its log. A gate test that steps the time also
prints how many pending changes were taken, not taken or open at the step.

Rules where the specification is open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests stay clear of the following windows, or accept either outcome.

- A change is accepted in some cycle between the direct pulse and the
  response. Base times in the past are chosen so that no cycle start of the
  admin schedule falls within that window plus 2^18 ns.
- The take of a change, a cancel and a step within one engine round of the
  earliest take accept both outcomes, as described for the model.
- A gate with an enable that is clear has no boundaries for the take rule.
- A ``CMD_CHANGE`` whose admin configuration is outside the ranges of
  ``CERR_RANGE`` (for instance one never written) is refused with
  ``CERR_RANGE``.
- Admin list reads are not compared from the take of a change to the end of
  its copy-back, because the admin bank then still holds the old operational
  list.
- The status may show a change as pending, and ``oper_valid`` clear, for up
  to one round after ``ConfigChangeTime``. A ``CMD_CHANGE`` in that round or
  while the copy-back runs may be refused with ``CERR_PENDING``.
- After a backward step a taken change keeps its time, and the new list runs
  from ``ConfigChangeTime`` once the local time reaches it.
  ``gate_step_rewind``, ``gate_step_hold`` and ``gate_step_busy`` step
  backward while a change is taken.
- Admin configuration writes are not ordered with descriptors. A frame that
  sees the admin state and is stamped less than 6 us after such a write is
  not sent, and neither is a frame resolved at a time before a PTP step or
  within 6 us after it. The testbench reads the status of every gate two
  engine rounds after a step. Only ``gate_step_inflight`` and
  ``gate_restart_inflight`` send frames of a gate around its re-sync visit,
  and they check those results themselves.
- A gate that never had an operational configuration holds the admin
  configuration as written. After a PTP step a gate holds the admin state and
  IPV of its operational configuration.
- The enables of the latches come from the operational configuration while a
  list runs.
- Lists that overrun their cycle are given no extension, because which entry
  holds through an extension is then open. Extended lists end within their
  cycle, so the last entry holds.
- The first boundary after a step counts cycles of the operational schedule
  from ``OperBaseTime`` in both directions. Backward steps are kept small
  enough, or base times far enough in the past, that this boundary lies
  after the base time.
- Admin and operational list entries are compared up to the list length of
  their configuration only, since the copy-back may leave other entries.
- ``o_mtr.metered`` is set exactly for a frame that is colored, and a host
  state read makes no time step. Neither does a scrub op, which the model
  treats as no op at all.
- ``cmd.inject`` reaches the state row of a meter through a commit and
  through a latch clear. A frame that reads a bad meter row is only checked
  for ``ecc_err``. While a meter's configuration row is bad its state is not
  compared, and the following clean commit refills both buckets, so later
  results do not depend on how the bad row was handled.
- A gate admin row with two injected bits is only read by the host until it
  is rewritten. Its read data are not compared.
- At the unit level a descriptor reaches ``hm_gate`` at the earliest
  ``ST_FLT_OUT`` cycles after a dispatch, so the gate gets no frame in the
  first cycles after init. The meter test sends one in the first cycle.

Faults that survived the first mutant run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five meter rows of the mutant table were not caught by the tests above. Two
of them change behaviour at the ports and now have a test of their own.

.. list-table:: ``tb_hm_meter``, tests added for surviving faults
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``ecc_forward``
     - A clear or a commit with one or two injected code bits, then four
       frames of the same meter in consecutive cycles after a gap of 0 to 9
       cycles, so that each frame gets the row by forwarding or from the
       RAM. A commit with injected bits is followed by a clean commit.
     - Every frame result as in the other tests, and the report of every op
       in the cycle it leaves the unit (stage 21): the number of rows of each
       kind, and a logged row that the op read with that error. A row written
       with flipped bits is reported once by the next op that reads it (every
       op, for a configuration row, until the next commit), and a row
       rewritten by a frame is reported no more.
   * - ``excess_boundary``
     - Coupled CIR/EIR meters drained by a green and a yellow frame, then
       refilled over a span coprime with 8 x 10^9 so that the committed
       overflow takes the excess bucket to one nano-bit short of EBS, exactly
       to EBS and one nano-bit past it. A yellow frame charging exactly EBS
       follows, either on the refilling frame or on the next one.
     - Color of the frame equal to EBS (yellow only when the bucket is full)
       and the state read back exactly

The other three rows move a reset value of a register that is written in
every cycle outside reset (``ovr_cfg_r`` of ``hm_meter_fwd``, ``commit_r``
of ``hm_meter_bucket`` and ``hold_r`` of ``hm_meter``). We check them for
equivalence with a miter in ``formal/eq_meter.sv``. It holds ``hm_meter`` and
a copy with the fault, renamed ``hm_meter_mut``, both at ``METERS = 2``, with
the same inputs and every output compared by an immediate assertion. The unit
is held in reset in the first cycle and no op is sent while ``i_init_busy``
is set. The faulty copy is made by ``sed`` when the proof is built, so no
second copy of the RTL is kept.

Both copies must also start from the same state, because rows and pipeline
data are not reset and two free start states would differ at the outputs
for reasons that have nothing to do with the fault. The build lists every
register of ``hm_meter`` and turns the list into first-cycle assumptions
that tie each register of one copy to the same register of the other. The
start state itself stays free.

Run one task from ``formal`` with ``TMPDIR=/tmp``, for example
``sby -f -d ../build/formal/eq_m19 eq_meter.sby m19_pdr``. The task
``m03_zero`` plants the forwarding fault of the ECC report, which is not
equivalent, and must end in FAIL. It shows that the miter can fail.

.. list-table:: Equivalence runs
   :header-rows: 1

   * - Fault
     - Start state
     - Kind, depth
     - Result
     - Time
   * - ``ovr_cfg_r`` reset to 1
     - Free, tied
     - BMC, 5 cycles (SMT and ABC engines). PDR
     - No difference. PDR undecided
     - BMC stopped in cycle 6 after 4 to 6 min. PDR stopped after 27 min
   * - ``ovr_cfg_r`` reset to 1
     - All zero
     - BMC, 11 cycles
     - No difference
     - 2 min, cycle 12 still open after 19 min
   * - ``commit_r`` reset to 1
     - Free, tied
     - BMC, 5 cycles. PDR
     - No difference. PDR undecided
     - BMC stopped in cycle 6 after 3 min. PDR stopped after 27 min
   * - ``commit_r`` reset to 1
     - All zero
     - BMC, 11 cycles
     - No difference
     - 2 min, cycle 12 still open after 19 min
   * - ``hold_r`` reset to 1
     - Free, tied
     - BMC, 5 cycles. PDR
     - No difference. PDR undecided
     - BMC stopped in cycle 6 after 3 min. PDR stopped after 27 min
   * - ``hold_r`` reset to 1
     - All zero
     - BMC, 11 cycles
     - No difference
     - 2 min, cycle 12 still open after 19 min
   * - ECC report of a forwarded row (``m03_zero``)
     - All zero
     - BMC
     - FAIL at cycle 7, as intended
     - 100 s

None of the three is proved by this miter. m19 (``ovr_cfg_r``) was later
proved equivalent by a miter of ``hm_meter_fwd`` alone (Mutants, below), and
m20 and m24 are waived in ``dv/mutants.tsv``. We expect all three to be
equivalent, because each register is written again in the first cycle after
reset and its value is used only together with op flags that reset clears.
The BMC runs show no difference in the cycles where the faulty reset value
could act, from a free start state for five cycles and from an all-zero one
for eleven. Eleven cycles cover every cycle in which a faulty reset value
is still held (six at most, for the ``hold_r`` chain) and the output register
after it, but not a difference kept longer in unreset data. The solvers slow down sharply at the cycle where the first op
reaches the bucket step, because the two copies of the multipliers and ECC
decoders must then be shown equal. A proof will probably need
register-correspondence lemmas (every register equal once the reset has
passed through the pipeline) rather than a plain miter.

Ordering, error handling and the gate window
--------------------------------------------

The top-level testbench follows the dispatch trace. A pipeline command is
applied to the model in its dispatch cycle, among the descriptors, and its
error and read data are checked against the model at that point. It must be
dispatched exactly once, and a direct gate command or a statically refused
command never. Every sweep refresh is applied at ``T_local - 2^13`` of its
dispatch cycle, so meter state read-backs are compared exactly, also across
PTP steps. Refreshes must visit the meters in order, at most
``SWEEP_PERIOD + 32`` cycles apart, and scrubs must walk the rows from 0 and
wrap at a fixed row. No test keeps traffic away from a row while a command on
it runs.

The order tests apply each command under test to two more copies of the
model, one at the write of ``CMD`` and one at the command's completion, and
fail unless both copies differ from the model in some frame result or read
value. That shows that the chosen rates, levels and timing make the order
decide the outcome. Whether a frame lands between a command's issue and its
dispatch is left to the traffic, so in ``order_commit_keep`` and
``seq_order`` a pass of commands that leaves a probed table without both
differences is repeated, up to eight passes in all.

The margin of a command is the number of frames that a copy decides
otherwise while the copy lives (until the next probed command), or for a
counter read the distance between the two values read.
``order_read_clear``, ``order_latch_clear`` and ``order_sid_move`` fail
unless the widest command of every probed table reaches 8 in both copies.
In these three the ports flood the stream under test with frames stamped
as they are queued, so the pipeline takes a descriptor in every free cycle
and the margins do not rest on the exact host bus latency. In ``make
test`` at seed 1, and in the same runs at seeds 2 and 3, the narrowest was
9 (the meter counters at issue and the handle rewrite at completion). With
the earlier line-rate traffic it was 1 in ``order_read_clear`` and
``order_latch_clear`` and 2 in ``order_sid_move`` (seed 1).

.. list-table:: ``tb_top``
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``order_commit``, ``order_commit_keep``
     - CIR and EIR rewrites with and without refill while frames of the meter
       are in flight and the buckets partly full
     - Every result and the state read back against the model
   * - ``order_read_clear``
     - Read-and-clear of a filter counter and of a meter counter while every
       port floods the stream, about 45% green and 37% yellow
     - Values read and the counters afterwards, margin of 8 counts
   * - ``order_latch_clear``
     - Stream block, gate latch and mark-all-red clears while ten ports flood
       the stream of that filter, gate and meter
     - Every result against the model at dispatch, margin of 8 frames
   * - ``order_sid_move``
     - A copy-then-delete move of a SID entry while every port floods its
       key, and a handle rewrite in place
     - No frame misses, every result against the model, margin of 8 frames
   * - ``order_filter_idx``
     - Filter-index rewrites under traffic on the same handle
     - Every result against the model
   * - ``cmd_follow``
     - Each first command (``TBL_SID_WAY``, ``TBL_SID_CAM`` and
       ``TBL_FILTER_IDX`` read and write, ``TBL_FILTER`` read, write and
       clear, ``TBL_GATE_ST`` clear) followed by a read or read-and-clear on
       each of the four counter tables, and runs of eight counter commands,
       while every port floods one stream with a filter, meter, ATS
       scheduler and recovery function. The host writes ``CMD_INDEX`` and
       ``CMD`` while the command before runs, so the block holds them and
       the next command starts as soon as that one completes
     - Every counter value and error against the model at dispatch, each
       command answered once and after its dispatch, and no
       ``IRQ_CMD_DONE`` and no change of ``DATA`` or ``CMD_STATUS`` while no
       command runs. Fails unless every pair of first command and counter
       table had a counter command issued within 40 cycles of the first
       command's dispatch
   * - ``cmd_follow_idle``
     - The same chains with the ports quiet, each after a burst of frames
     - The same
   * - ``cmd_follow_direct``
     - Each first command of ``cmd_follow`` (both clears on a set latch)
       followed at once by a direct gate command (``TBL_GATE_ST`` read of a
       gate with its invalid-receive or octets-exceeded latch set,
       ``TBL_GATE_CFG`` read, write, change and cancel, ``TBL_GATE_ADMIN``
       write), then by a counter command, under the traffic of
       ``cmd_follow``. The gates and filters that the direct commands name
       hold latches that no command clears
     - Errors, every word read and ``DATA`` after each command against the
       model, the rows of both commands and the latches read back, one
       response each as in ``cmd_follow``. Fails unless every pair of first
       and direct command had a direct command start within ``L`` cycles
       of the first command's dispatch
   * - ``sweep_ptp_steps``
     - A third build with ``SWEEP_PERIOD = 8``, six PTP steps of 1 to 5 s
       forward and back on 48 meters with rates down to 1 Mb/s
     - Zero bucket and color mismatches and the green-bytes bound; refreshes
       that rebase or cap meters in use are counted (30 and 53 at seed 1)
   * - ``gate_step_rewind``
     - A backward step after a change was taken and before its change time
     - Gate states at the probes against the model
   * - ``gate_step_hold``
     - Steps of +856 us, -856 us, -1 s and +1 s over gates holding closed
       and open, one with a change taken and one with a change pending.
       Frames stamped from almost 6 us before each step to 2.4 us after it
       are sent once the re-sync round is over, others probe the first
       boundaries after the hold
     - Every result against the model. Each gate must have frames stamped
       before each step that saw the hold and frames after it that saw its
       list, and the status after each step
   * - ``gate_step_busy``
     - The steps of ``gate_step_hold``, twice, while the host keeps a gate
       holding closed and one with a taken change busy with direct commands
       back to back. Each step follows a completion, so the next command
       reaches the gate before its re-sync visit
     - The same, every command and status read, and ``IRQ_GATE_CHANGE``
       within ``GATES + 16`` cycles of a forward step. Fails unless a chosen
       command took effect within ``GATES + 16`` cycles after each strobe
   * - ``gate_cmd_step``
     - Gates 35, 77 and 120 run four entries of 4,000 ns in a 16,000 ns
       cycle and hold closed, open with IPV 6 and open without an IPV. The
       host writes each of them its own admin configuration in every engine
       visit, from 5 us before the step or from the step on, until 40 us past
       the step reference. Gate 99 runs the same list, holds closed and takes
       no writes. Four steps of +1, -2, +3 and -3 us, each followed by one
       frame per gate every 40 cycles and probes 1 ns before and at ``B``, the
       first cycle boundary at or after the step reference, and at each entry
       start after it
     - Every result against the hold before ``B``, the list from entry 0 at
       ``B`` and the model. Every write accepted, and no visit of a written
       gate without a write from the one after its re-sync visit to the end
       of the first cycle after ``B``. Fails unless every gate showed the
       hold and every entry and the frame at ``B`` saw entry 0
   * - ``gate_step_inflight``
     - Gates 17 and 18 hold closed over a list of three open entries of
       6,000 ns with an octet maximum of 100. In each of eight rounds a
       64-octet frame per gate fills a run, then 64-octet frames stamped in
       that run go to both gates from 40 cycles before a step of a few
       hundred ns to ``max(GATES, 16) + 60`` cycles after it, on every port
       at line rate. The strobes fall at eight phases of the engine round,
       16 cycles apart
     - Every burst frame dropped with ``REASON_OCTETS`` or
       ``REASON_GATE_CLOSED``, one change between them per gate in dispatch
       order, no ``REASON_GATE_CLOSED`` before ``n - 6`` and no
       ``REASON_OCTETS`` after ``n + max(GATES, 16) - 8`` (strobe in cycle
       ``n``), and the filter counters. Fails unless both reasons were seen,
       one change had at most 6 cycles between its two sides and one came
       within 24 cycles of a limit
   * - ``gate_restart_inflight``
     - The frames of ``gate_step_inflight`` in four rounds, with a double
       error planted in the engine state row of each gate in place of the
       step
     - The same, with the limits taken 16 cycles before the error and
       ``max(GATES, 16) + 8`` cycles after it, and one uncorrectable report
       per row in ``ECC_UNCORR_COUNT``, ``ECC_LAST`` and the interrupt
   * - ``gate_step_late``
     - Sixteen gates take a change to one ``ConfigChangeTime`` C, and the
       time then steps back to land between the last cycle before C and
       1,450 ns before C, one landing per round over eight rounds. Frames
       stamped from C - 1 to C + 8,000 follow the re-sync round
     - Each result against the hold before C and the new list from C, and
       against the model. ``IRQ_GATE_CHANGE`` within ``GATES + 16`` cycles
       of C and every status read from then on. Fails unless one round has
       every re-sync visit before C and one every visit after it
   * - ``gate_step_reach``
     - The changes of ``gate_step_late`` with landings 30 ns to 1,600 ns
       before C over ten rounds. Frames at C + 1,999, C + 2,000, C + 7,999
       and C + 8,000 are dispatched as early as the 2^10 ns reach and the
       re-sync rule allow, from cycle ``n + max(GATES, 16) - 7`` on
     - The same. The model's re-sync window is cut to that cycle for these
       gates
   * - ``sid_placement_quarter``, ``sid_placement_half``
     - 4,096 identities with one in four and one in two IPv6, placed as a
       driver would (a free row, else a breadth-first search over move
       chains, else the CAM), then every identity looked up by a frame
     - All placed and found. One in two fails (known issues)
   * - ``ecc_count``
     - Single-bit errors in two SID ways and both tables of the filter, the
       meter and the statistics, read by frames in consecutive cycles, then
       two and four bad ways read by frames and a host lookup
     - ``ECC_CORR_COUNT`` and ``ECC_UNCORR_COUNT`` rise by exactly the number
       of bad rows read, and ``ECC_LAST`` names one of them
   * - ``scrub_gate_rams``
     - Single and double flips in the window, octet count and engine state
       RAMs of two idle gates
     - Found within the visit bound, counters, ``ECC_LAST``, interrupt, row
       rewritten clean, nothing on the next pass
   * - ``scrub_gate_restart``
     - The engine state row of a running gate lost
     - Hold state, frames 1 ns before and at the resume boundary, one report
   * - ``gate_restart_reach``
     - Sixteen gates with a change taken get a bad window row each, found by
       one frame per gate before ``ConfigChangeTime`` C, spread over 1.5 us
       in the first two rounds and back to back in the other 32. The last
       comes as late as the rewrite bound allows, and C moves by four cycles
       against the engine round from one round to the next. After each
       rewrite, frames stamped C - 1, C, C + 1,999, C + 2,000 and C + 8,000
       at the earliest ``T_local`` that the range allows
     - Each result against the model and the rule of its case, one
       uncorrectable report per gate and round, ``ECC_LAST``, the interrupt
       and the status after C. Fails unless every case had frames
   * - ``gate_cmd_irq``
     - Eight gates take a change from two closed entries to an open list,
       each at its own ``ConfigChangeTime`` C and place in the engine round,
       in two passes. From C - 4 us to C + 4 us the host sends the gate one
       command after the other, so that every engine visit serves a
       configuration write or a cancel, with list writes between them in a
       third of the windows. A status read replaces the first command after
       ``GATES + 16`` cycles. Frames stamped from C - 1 to C + 18,000
     - Every write refused with ``CERR_PENDING`` and every cancel with
       ``CERR_TOO_LATE``, ``IRQ_GATE_CHANGE`` within ``GATES + 16`` cycles
       of C and not before it, both status reads with the change complete,
       and the frames against the model. Fails unless the commands covered
       every visit from before C to two rounds after it
   * - ``gate_cmd_retry``
     - Three rounds of two gates (34 and 98, 2 and 66, 18 and 82) on four
       entries of 4,000 ns take a change, with ConfigChangeTime 96.6 us past
       the reference time, from a base in the past, cutting an entry,
       on an old boundary, 1 ns into a cycle and inside a cycle extension.
       The host writes ``TBL_GATE_CFG`` of each in every engine visit from
       the command to C + 4 us. Frames every 40 cycles up to 3 us behind
       the local time, and 1 ns before and at every boundary
     - Every result against the model and the lists as written, every
       retry refused with ``CERR_PENDING``, the status 12 us before the
       reference time known with the model's ConfigChangeTime,
       ``IRQ_GATE_CHANGE`` within ``GATES + 16`` cycles of C and not
       before it, and the status after it. Fails unless each gate's
       commands are answered at most 1.5 rounds apart
   * - ``gate_cmd_churn``
     - Five or seven neighbours of a target gate, visited 2 to 6 and 32 to
       34 cycles before it, take one ``CMD_CHANGE`` and one ``CMD_CANCEL``
       per engine round, each change cancelled within 60 rounds. The plan
       keeps a neighbour's divider job running at every visit of the target
       whether a job starts only in a visit without a command or also in the
       visit that serves the change. Under this churn gates 64 and 100 take
       a change with their admin base time far back, and frames run from 20 us
       before the reference time to 50 us after C. The time then steps by
       -3 us under the churn around gate 20, with frames around B
     - Each result against the old schedule before C and the new list from
       C (or the hold before B and the list from B) and the model, the
       status read 12 us before the reference time (C known and equal to the
       model's), ``IRQ_GATE_CHANGE`` within ``GATES + 16`` cycles of C and
       the status after it. Every churn command accepted and answered in the
       planned visit. The host needs 25 cycles from one answer to the visit
       that serves its next command, so one early and one late neighbour
       command fit in a round, and the target's commands take the late
       slot. Fails unless every case had frames on both sides of C or B and
       at it
   * - ``ecc_log``
     - Single and double errors, one table at a time and with no traffic, in
       the meter configuration and state, a filter and a meter counter row,
       a gate configuration half and gate list entries, found by host reads,
       a commit, the engine visit or the list walk. Commands on the log-only
       and unused table codes
     - ``ECC_LAST`` names the row after the op that finds it, the counter of
       its kind rises within the expected range and the other not at all,
       and the other table codes are refused with ``CERR_TABLE``
   * - ``scrub_stuck_rows``
     - A data bit held wrong in the RAM model of one SID way row, one
       filter-index row and one filter row for the whole test, and a fresh
       single-bit error in the next row of each table before every pass.
       Flop RAM build only, no traffic
     - Each pass adds exactly six to ``ECC_CORR_COUNT``, and the rows next
       to the held ones are written back clean

.. list-table:: ``tb_hm_gate`` and ``tb_hm_meter``
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``tb_hm_gate.gate_double_short``
     - Every gate on a 16,001 ns cycle whose last entry is cut to 1 ns, then
       a change that truncates the next cycle, each gate at its own phase
       against the engine; frames at and 1 ns before every boundary,
       dispatched up to 2^10 ns ahead of their time and up to 4 us behind
     - Every decision against the model, and ``a_boundary_reach``
   * - ``tb_hm_gate.zero_interval``
     - 128 gates with lists whose length covers unwritten rows, then changes
       to lists written past the first zero entry
     - Probes at every boundary minus 1 ns and at it, read-back
   * - ``tb_hm_gate.step_rewind``
     - A backward step over changes already taken
     - Every decision and status read against the model
   * - ``tb_hm_gate.step_stale``
     - Steps of +856 us, -856 us, +2 s and -1 s. Eight gates have a change
       taken, two a copy-back running, two open entries behind a closed
       admin state and two no operational configuration. After every re-sync
       visit, frames stamped from 3 us before the step to 3 us after it
     - Every decision against the model, which gives the hold up to its end
       for a frame stamped before the step, then status and read-back. With
       the flush on restarts alone, frames stamped before the step fail
   * - ``tb_hm_gate.step_back_near``
     - 128 gates with changes taken 50 ns apart, then backward steps that
       land 1.6 us and 3.6 us before the first of them
     - Every decision against the model, the new list from each
       ConfigChangeTime. With the hold as the only append of a re-sync
       visit, the gates whose change comes within a round fail
   * - ``tb_hm_gate.flush_inflight``
     - One gate with a closed admin state and one open entry with an octet
       maximum, in four rounds of forward and backward steps of 1 to 4 us.
       Each round fills the run to within 63 octets of its maximum, then
       sends a frame of that run in every cycle from the step until eight
       frames have read the rewritten row
     - The rewrite within the bound of the specification, every frame before
       it dropped with ``REASON_OCTETS``, every frame from it on dropped
       closed, none passed. With the fresh flags set in the cycle of the
       rewrite, the four frames that read the row just before it pass
   * - ``tb_hm_gate_round37.div_handover``
     - 37 gates, so that the engine round is one cycle longer than a
       division of a base in the past. Three running gates divide such a
       base for a change and for the re-sync after a forward step, and a
       change command on one of them is served in the visit that picks its
       re-sync result
     - The handover in the cycle of the early pick for both kinds of result
       (a bench count of the unit's divider signals), each ConfigChangeTime
       past its reference time, the visit sum assertions, probes and
       read-back. With the handover left out of a scratch copy of the RTL
       the test fails on ``a_chg_rel`` and ``a_start_at_ref``. In
       ``tb_hm_gate`` the test fails at once, because its round is 16
       cycles
   * - ``tb_hm_gate.change_under_writes``
     - 128 gates. Five gates get a refused configuration write in every
       engine visit: four with a change 4 s ahead, one of them running a
       schedule, and a running gate whose change divides a base in the
       past. The jobs of the four keep the divider busy at the visit of
       the last command. A forward step then comes while the four are
       written
     - Every write refused with ``CERR_PENDING`` and every visit of the
       five serving a command. The change known within the wait bound of
       the divider order plus the division and a round (150 visits, then
       36 cycles and 128, 378 cycles at seed 1) with ConfigChangeTime equal to the model's, one ``o_evt_change`` within
       ``GATES + 16`` cycles of that time (692 ns at seed 1) and the change
       no longer pending then, probes through the change. The re-sync job
       started in a visit that serves a write, and frames 1 ns before and
       at the end of the hold, the first boundary at or after the step
       reference. With visits that serve a command left without divider
       work and completion, the change never becomes known and the hold
       never ends
   * - ``tb_hm_gate.div_stuck_row``
     - 128 gates. The engine state row of gate 10, which has a change
       pending, gets a double error in every round for 250 rounds, so
       every visit restarts it with a re-sync and a change job. Gate 90
       takes a change meanwhile
     - Gate 90's change job started within the wait bound of the divider
       order after its command (122 cycles at seed 1), frames and probes
       of gate 90 and both gates' status against the model after the
       restarts end. With a restarted gate kept in the old generation, its
       jobs hold up gate 90 past the bound
   * - ``tb_hm_gate.zero_take``
     - 128 gates, twelve of sixteen on short cycles whose lists end at an
       unwritten row, then a change on each
     - The take (the engine's taken flag) between the model's earliest take
       and one engine round later, two after a zero entry or when the lead
       decides, and at least one take in that second round (7 of 12 at
       seed 1, ``make test``)
   * - ``tb_hm_gate.step_take_lists``
     - 128 gates, fourteen of them on seven list shapes (three entries,
       disabled with an open admin state, entry 0 or entry 1 of zero
       interval, one entry, entry 0 cut at the cycle end, entry 0 longer
       than 2^17 ns), each with a change taken. Five backward steps land
       from 1.45 us to 1 ns before the first change, so some re-sync visits
       come before C and some after it
     - Frames at C - 1, C, the end of entry 0 less 1 ns and at it, and the
       written start of entry 2 less 1 ns and at it, each 2^10 ns ahead of
       its local time where the visit allows and 3 to 5 us behind, against
       the model and against the rules computed in the test. Every case
       seen, visits on both sides of C (28 before and 42 after at seed 1)
   * - ``tb_hm_gate.restart_take_lists``
     - The same gates, with the hold started by a window row found bad by
       a frame. The restart visit of each gate is aimed from the phase of
       its visits, with C from 1.5 us down to 1 ns after its local time
     - The frames of ``step_take_lists``, the rewrite in the visit aimed at,
       one report per error
   * - ``tb_hm_gate.scrub_idle``, ``scrub_busy``, ``scrub_race``
     - Single and double flips in the window, octet count and engine state of
       idle and running gates, and repeated flips under 70% traffic
     - One report per error, rows rewritten clean, decisions unchanged
   * - ``tb_hm_gate.scrub_flush``
     - A single flip in every window slot of every gate, a scrub op every
       other cycle and then a step, twelve times
     - ``a_scrub_restores_slot`` on every write-back, every decision against
       the model. With a flush shown to the scrub hold as a write of one
       slot, the assertion fails
   * - ``tb_hm_gate.copy_back``
     - A change with no entry fetch and no host command in the way, then one
       on a gate with 2,000 ns entries in 16,001 ns cycles while the host
       retries a configuration write to it and reads other busy gates
     - Admin writes refused before the earliest end of the copy-back and
       accepted at its latest end, and the first accepted write under load
       within the bound of the specification
   * - ``tb_hm_gate.ecc_engine``, ``ecc_window``, ``ecc_count``, ``ecc_config``
     - Double errors in each gate RAM and configuration half on running,
       disabled and unconfigured gates, with a change taken or a copy-back
       running
     - One report per error, the restart bound and every decision after it
   * - ``tb_hm_meter.ecc_stale_reinit``, ``ecc_reinit_ops``
     - A lost state row first read by an out-of-range descriptor, a host
       read, a clear, a commit, a scrub or a refresh
     - Restart at ``T_local + 2^10``, every color and the state read back
   * - ``tb_hm_meter.ecc_restart_bound``
     - A meter's burst spent, then its state row lost and found by a lagging
       frame or a refresh
     - Colors and the green-bytes bound across the restart
   * - ``tb_hm_meter.ecc_cfg_uncorr``
     - A lost configuration row read by frames, refreshes, reads and a scrub,
       then a commit 0.1 s later
     - The state and configuration read back and 125 green octets in total

Unit verification of sequence recovery
--------------------------------------

``hm_seqrec`` has a testbench of its own, ``tb_hm_seqrec``, written from the
specification (sections Sequence recovery, ECC, Scrubbing, Statistics and
Where requests meet) without reading the unit's RTL. Its reference runs one op
at a time. The step of an op is kept as SystemVerilog functions in
``dv/unit/seqrec_ref_pkg.sv``, so that the formal wrapper uses the same code.

Reference step
~~~~~~~~~~~~~~

``seq_step`` takes a configuration, a state row, the op (a frame or a sweep
visit) with its sequence number and its tick, and returns the new row and the
outcome: the drop and its reason, ``recovered``, the counter flags, the lost
count and whether ``lat_flag`` went from clear to set. It serves the latent
error points, then the reset timer, then judges the frame, as the
specification orders them. ``seq_arm``, ``seq_recovery_reset``,
``seq_lost_state`` and ``seq_init_state`` give the rows that a configuration
write, ``CMD_RESET``, a lost state row and initialization leave.

The testbench keeps the map, configuration and state row of every handle and
function. Every op is applied to them in its dispatch cycle, in dispatch
order, and every expected value comes from them.

Testbench
~~~~~~~~~

- The unit is built with ``HANDLES = 16`` and ``FUNCS = 8``, and at full size
  (4,096 and 1,024) for ``full_size`` on a second instance, which is left
  without a clock otherwise. Initialization runs over 32 rows, and over 8,192
  at full size, as the top level's does.
- The driver plays the pipeline. An op dispatched in cycle ``d`` is shown on
  ``i_op_sid`` and ``i_sid`` in cycle ``d + 8`` and on ``i_op_act`` and
  ``i_act_pass`` in cycle ``d + 29``, after ATS, and its outcome is read in
  cycle ``d + 31``. Fields of the op that the unit must not use get random
  values.
- The testbench runs its own prescaler and tick count from ``i_tick_div``.
  ``o_tick`` is compared with that count in every cycle, and an op's tick is
  the count of its dispatch cycle.
- ``o_seq`` is compared in every cycle: drop, reason (``REASON_NONE`` unless
  dropped), ``recovered`` and ``upd.valid``, and for a valid update the
  function and the counter effect (one for each flag, ``lost`` for the lost
  counter). It must be all zero in a cycle without an op.
- The host command bus is set one cycle before the command's dispatch and
  held until the cycle after its response. Each command on the three
  recovery tables must get exactly one response, within 64 cycles of its
  outcome stage, with the error and the read data of the reference. A
  command on any other table must get none. Responses are zero while not
  valid.
- ``o_evt_latent`` must pulse once for every ``lat_flag`` the reference sets,
  no earlier than stage 8 and no later than 8 cycles after stage 31.
- In every reset cycle the outputs must be zero, and ``o_tick`` must be zero
  in the first cycle after reset.

Every run ends with ``OUTCOME`` lines (reasons, timeouts, latent events) and
``COVER`` lines, and each test fails unless the cases it is written for were
reached.

ECC counts
~~~~~~~~~~

The specification counts a row each time an op reads it from its RAM, and not
when the op takes the row from an older op in flight. It does not say when an
op reads, so the testbench counts for every row two bounds of the reports it
expects, and a read raises the upper one always and the lower one only when
the read surely comes from the RAM. That is the case when the row's last
write, and for a state row the last op on the function, lies at least 24
cycles back, and no earlier op may already have rewritten a corrected row
(a host read, or an op that leaves the row as it was, may or may not write
it back). A scrub's write-back of a corrected row counts as landed once its
RAM has been left alone for 40 cycles. Reports are matched to rows through
``o_ecc.last`` when a cycle reports one row, and by totals otherwise. Tests
that inject errors leave 24 cycles after the injecting command before the
next op on that row, so that a lost row has one outcome. An op one cycle
behind an older op on the same function takes the state row from that op
and reads nothing from the RAM, so it counts no error in that row and finds
no lost row. The exception is a reset or clear that wrote the state row with
injected code bits. The next op on that function counts the row and handles
it as a read from the RAM, at any distance, so its report is sure and two
bits restart the row at that op's tick.

A configuration write reads the state row only. An error in the
configuration row that it replaces is counted by the frames, sweep visits,
reads and scrubs that read the row before the write, and by nothing after
it.

Tests
~~~~~

Each test runs with ``+TEST=<name>`` and a fixed seed, from a random
two-state start of the unit, and ``+ECC_TRACE`` prints every read of a bad
row and every report.

.. list-table:: ``tb_hm_seqrec``
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``back_to_back``
     - Ops on function 0 with 0 to 6 cycles of other functions' frames,
       sweeps and frames that failed earlier stages between them, over two
       handles, with sweeps, scrubs and every state and configuration command
       on function 0 in the stream
   * - ``vector``
     - Directed sequences for history lengths 8, 2 and 32 (in order, late,
       lost, duplicate, both history edges), then 6,000 random frames over
       history lengths 2 to 32
   * - ``match``
     - Directed sequences across 65535 and random frames with repeated
       numbers
   * - ``rogue``
     - Numbers at ``±H`` and ``±(H - 1)`` of the last accepted one, 32767
       and 32768 ahead, for history lengths 2, 8 and 32
   * - ``duplicates``
     - Two handles per function, the second copy of most numbers up to three
       frames later (vector) or right behind (match)
   * - ``wrap``
     - Sequences through 65535 to 0, late numbers across the wrap, the first
       frame after a reset at 0 and at 65535
   * - ``hist_len``
     - ``hist_len`` raised and lowered between frames, 300 configuration
       writes with frames in the cycles around them
   * - ``take_no_seq``
     - Frames without a number on functions that take them and that drop
       them, and the setting toggled in mid-stream
   * - ``reset_timer``
     - Timers of 1,024 and 1,500 ticks. Ops in the last cycles of the tick
       before the timeout and in the first cycles of the timeout tick, by
       frames and by sweep visits, a rogue frame and a host reset while the
       timer runs, and a silent function visited again
   * - ``latent``
     - Seven functions with two paths in step, one path lost, test and reset
       at the same tick, three paths, match, detection off and a threshold
       never met. Sweep visits one tick before and at a test point and a
       reset point, a cleared flag set again by a frame, and a rearming
       configuration write
   * - ``latent_edge``
     - Latent error tests with ``|lat_acc|`` equal to ``lat_diff`` and one
       above it, positive and negative, with 2 and 15 paths
   * - ``latent_reset_duplicate``
     - A duplicate as the first op at or after a latent error reset point,
       exactly at its tick and 3 and 40 ticks later, with the test point at
       the same tick and later, vector and match, then two duplicates in turn
       at a reset point and the tests that judge the negative difference
   * - ``host_cmds``
     - Every command of the map, configuration and state tables between
       frames of the same function, commands on other tables, and handles
       moved between functions
   * - ``cmd_errors``
     - Every op on the three tables, indexes at and beyond each table, map
       rows naming a function beyond ``FUNCS``, every range of ``seq_cfg_t``
       just outside and at its limit, and the order op, index, range
   * - ``ecc_inject``
     - One and two flipped code bits in map rows (write), configuration rows
       (write) and state rows (reset and clear), found by frames that pass
       and that failed earlier stages, sweep visits, host reads and a
       configuration write, and three bad rows read by one frame
   * - ``ecc_cfg_write``
     - Configuration writes over configuration rows with one and two flipped
       bits: rows that nothing read before the write, rows read first by a
       frame, a sweep visit, a host read or a scrub (whose write-back the
       write cancels), two writes in turn with the first one bad, and a
       write over a lost configuration row and a lost state row together
   * - ``ecc_state_forward``
     - A lost state row found by a frame, a sweep visit, a scrub, a reset, a
       clear, a configuration write or a state read, with frames of the same
       function 1 to 3 cycles behind it, which take the restarted row from
       that op and count nothing
   * - ``ecc_inject_forward``
     - Resets and clears that write the state row with one or two flipped
       code bits, each followed in the next cycle by a frame, a tagless
       frame, a sweep visit or a scrub of the same function (every kind
       after both commands with one and two bits). The report of each is
       sure, and after two bits the next frame with a number is accepted as
       the first after a reset
   * - ``scrub``
     - Scrubs under traffic on clean rows, corrected rows in all three tables
       written back, lost rows (the state row restarts), a host write between
       the scrub read and its write-back, a corrected state row under frames
       in every cycle, and two corrected rows of one table
   * - ``reset_traffic``
     - Eight resets of 1 to 4 cycles in mid-traffic, one during
       initialization and some with a command in flight, each followed by a
       frame or a map write at stage 8 in the first cycle after
       initialization
   * - ``random``
     - Random configurations, maps and traffic over all functions for
       20,000 ops (seeds 1 and 2), with injected errors in the second half
   * - ``random_sparse``
     - 5,000 random ops spread over some 5,000 ticks, so that timeouts,
       latent tests and reset points fall among frames, sweeps and commands
   * - ``tick_div``
     - ``i_tick_div`` changed every 50 ops between 95 and 1,000 under random
       traffic, then a timeout
   * - ``full_size``
     - Random traffic on 16 functions spread over the full tables (function
       1,023 and handle 4,095 included) and a lost state row

Rules where the specification is open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The specification does not say when an op reads its state row, only that
  an op which takes the row from an older op in flight counts nothing. We
  take it that an op one cycle behind an older op on the same function takes
  the row from it, because the older op cannot have written the row by then.
- A descriptor with a handle reads its map row whether or not it passed the
  earlier stages, so an error in that row is counted for every such
  descriptor. The configuration and state rows count only for frames that
  reach recovery.
- A frame that does not reach recovery, and every op other than a frame or a
  sweep visit, has an all-zero outcome. A lost map row drops a frame with
  ``REASON_ECC`` only when it passed the earlier stages.
- The specification says both that every history write clears the bits at
  and above ``hist_len`` and that a longer history starts with its new bits
  clear. The two differ when ``hist_len`` is lowered and raised again with no
  history write between. No test raises ``hist_len`` while such bits may
  remain, and a state read may return them set or clear.
- Match recovery leaves the history as it is.
- A refused command may or may not read its rows.
- The unit gives every response and latent error event at stage 31. The
  testbench accepts a window, and the formal wrapper fixes both to stage 31.
- In ``reset_traffic`` the op in the first cycle after initialization was
  dispatched during it, which the top level never does.
- ``i_tick_div`` is at least 95 at the port, so a timeout takes at least
  98,304 cycles, and the tick count never wraps at 2^32 in simulation.

Results
~~~~~~~

``make test ONLY=tb_hm_seqrec`` runs the 25 tests in about 45 s of CPU
time, and every one passes. The same tests built with Verilator for
coverage give the same results.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``back_to_back``
     - 29,831
   * - ``vector``, ``match``, ``rogue``, ``duplicates``, ``wrap``
     - 22,663, 19,411, 13,807, 15,419, 13,083
   * - ``hist_len``, ``take_no_seq``
     - 38,122, 14,126
   * - ``reset_timer``, ``latent``, ``latent_edge``,
       ``latent_reset_duplicate``
     - 609,401, 1,162,982, 299,593, 1,183,092
   * - ``host_cmds``, ``cmd_errors``
     - 49,947, 20,309
   * - ``ecc_inject``, ``ecc_cfg_write``, ``ecc_state_forward``,
       ``ecc_inject_forward``, ``scrub``
     - 9,029, 8,443, 34,642, 15,361, 12,892
   * - ``reset_traffic``
     - 28,593
   * - ``random`` (seeds 1 and 2), ``random_sparse``, ``tick_div``
     - 76,989, 78,830, 1,456,091, 326,787
   * - ``full_size``
     - 59,169

The only points of the recovery unit that ``make coverage ONLY=tb_hm_seqrec``
does not reach are the saturation of ``lat_acc`` at ``±(2^31 - 1)`` in
``hm_seqrec_step``, and they are waived in ``dv/coverage_waivers.txt``. The
figures of the unit are in the README (Measured results). The specification
allows the saturation, but an accepted frame adds at most 14 and a duplicate
takes away one, and every reset point clears the difference. The positive
limit therefore takes at least 153,391,690 accepted frames of one function
within one reset period, which is 1.6 s of frames in every cycle, and the
negative one 2^31 - 1 duplicates (22.4 s). That is far beyond a simulation.
The step proof (``hm_seqrec.step``) compares the step with the reference for
every state row, these values included.

To see that the tests can fail, we ran them by hand on 30 copies of the RTL,
each with one line of ``rtl/hm_seqrec*.sv`` drawn at random and changed with
the operator list of ``scripts/mutants.py``. We did not look at the changed
lines, to keep the tests independent of the RTL. 29 of the 30 were caught (18
by ``back_to_back``). The survivor, in ``hm_seqrec_step.sv``, fails the formal
task ``hm_seqrec.step``, whose counterexample is a latent error test with
``|lat_acc|`` exactly at ``lat_diff``. ``latent_edge`` was written for that
case and catches it. ``latent_edge`` did not exist in the run above.

Unit verification of ATS
------------------------

``hm_ats`` has a testbench of its own, ``tb_hm_ats``, with a reference that
runs one op at a time. The step of the specification is kept as functions
in ``dv/unit/ats_ref_pkg.sv``. The testbench keeps the configuration and
state rows of every scheduler and group, with the code bits injected into
each, applies every op to them in dispatch order and takes every expected
value from them.

Testbench
~~~~~~~~~

- The unit is built with 8 schedulers in 4 groups. ``tb_hm_ats_tiles``
  builds it at the default sizes with the RAM wrappers tiled from the SRAM
  macro models (``dv/tests_tiles.list``).
- The driver plays the pipeline. An op dispatched in cycle ``d`` is shown at
  the linearization stage in cycle ``d + 2``, at the filter output in
  ``d + 16`` and at the action output in ``d + 27``, and its outcome is read
  in ``d + 29``. Fields that the unit must not use get random values.
- The testbench keeps its own ATS time, increment, loads and step window.
  ``o_ats_time`` and the nanosecond output are compared with it in every
  cycle.
- The driver changes the increment and loads the ATS time without looking
  at ``o_ats_busy``. The tests change the increment at most four times
  within the lag of the late copy of the ATS time (``random``, seed 2),
  which its queue holds, and a change that found the queue full would stop
  the test through ``a_inc_room``.
- ``o_ats``, the residence discard event and every command response are
  compared with the reference. A command on another table must get no
  response, and in every reset cycle the outputs must be zero.
- Every read of a row with flipped code bits is one expected ECC report.
  The tests keep the reads of such a row apart, so the counts are exact.
- At the end every row is read back once no op is in flight. Each test
  fails unless the outcomes it was written for were reached.

Tests
~~~~~

.. list-table:: ``tb_hm_ats``
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``step``
     - Frames of 64 to 3,964 octets on three schedulers with ages of -500
       to 943 ns, spaced 1,500-octet frames on a 1 Gb/s scheduler, and frames
       of 16,383 and 1 octets
   * - ``back_to_back``
     - Frames of one scheduler, then of two schedulers of one group, in
       consecutive cycles, then random frames with some dropped before ATS
   * - ``residence``
     - Residence times of 0 and 5 ns on two groups, frames that outstay
       them, then the largest residence time
   * - ``enable_and_pass``
     - A disabled scheduler, a frame dropped before ATS, a frame with no
       scheduler and one naming a scheduler beyond the table
   * - ``host_cmds``
     - Reads of every row, then state reads and resets and configuration
       writes between frames on the same rows
   * - ``cmd_errors``
     - Every refused op, indexes at the table ends, octet times and bursts
       just outside and at their limits, and commands on other tables
   * - ``sweep``
     - Sweep visits of rows at and below their floors, with frames and state
       reads between them, at the largest increment
   * - ``ats_time``
     - The smallest and largest increments, PTP steps with frames in and out
       of the window, loads of the ATS time, one across the wrap of the
       nanosecond field, and steps and loads in consecutive cycles
   * - ``ecc_inject``
     - One and two flipped code bits in each of the four tables, found by
       frames, host reads, a sweep visit and a reset, with a frame dropped
       before ATS and a disabled scheduler that read no state row
   * - ``ecc_forward``
     - Resets that write a state row with flipped bits, followed 0 to 5
       cycles later by frames of the same scheduler and group
   * - ``scrub``
     - Corrected and lost rows of every table found by a scrub, and a host
       write between a scrub read and its write-back
   * - ``random``
     - 6,000 random frames, sweeps, scrubs, commands, PTP steps and
       increments on clean rows (seeds 1 and 2)

The tiled build runs ``step``, ``back_to_back``, ``host_cmds``, ``sweep``,
``ecc_inject``, ``ecc_forward``, ``scrub`` and ``random``. A ``tb_hm_ats`` run
takes about 2 s (``make test ONLY=tb_hm_ats``). The same tests built with
Verilator count toward the ATS unit figure of ``make coverage``.

Unit verification of the envelopes
----------------------------------

``hm_envelope`` has a testbench of its own, ``tb_hm_envelope``, written from
the specification with a reference of its own, independent of the top-level
model's envelope class (see Top-level verification, Envelopes). The proofs of
the unit are under Formal verification. The update, the coloring and
the time step are functions in ``dv/unit/env_ref_pkg.sv``. They compute in
128-bit signed integers and saturate nothing, neither the elapsed time nor
a product, so every result of the unit is compared with the exact
algorithm and the saturation argument of the specification is checked along
with it. The testbench keeps the member rows as the meter holds them, the
envelope rows and enables, the state of every envelope and the code bits
written into each row, and applies every op to them in dispatch order.

Testbench
~~~~~~~~~

- The unit is built with 16 meters in 4 groups.
- The driver plays the ingress and the meter. An op dispatched in cycle
  ``d`` shows its jump sum and step window in ``d + 2``, its op, filter
  result and command in ``d + 16``, the four rows of its group with their
  lost flags and the meter's verdict on its commit in ``d + 19``, and its
  charge and whether it is colored in ``d + 23``. Its verdict is read in
  ``d + 32``, and ``o_member`` in ``d + 19``.
- The testbench keeps the local time, the sum of the jumps and the step
  window, and it drives the times of the ops itself. Op times more than
  2^51 ns apart and rates whose products pass 2^61 are therefore reached in
  a short simulation.
- The mark-all-red latches are kept as the meter would hold them. A red
  frame of a member with ``mark_red_en`` sets its latch from the cycle after
  its excess stage, and a test can set or clear a latch 40 cycles ahead, as
  a standalone frame or a clear would. Each lane of ``o_latch_set`` is
  compared in every cycle with the op in that lane's excess stage.
- Every verdict of a descriptor on an enabled member, every command response
  on the two envelope tables (error, and the data of every read) and
  ``o_enable`` between commits are compared with the reference. A command on
  another table must get no response, and outputs must be quiet in reset.
- Every ECC report must name a row with injected bits of the kind reported,
  and every read of such a row that the reference sees must be reported at
  least once. Lost member rows come from meter commits with two flipped bits,
  as the meter would report them.
- At the end every row is read back once no op is in flight, and each test
  fails unless the outcomes it targets were reached.

Tests
~~~~~

.. list-table:: ``tb_hm_envelope``
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``random_rates``
     - Members with rates of zero, 1 kb/s, 40 Gb/s and log-uniform between,
       bursts of zero, 2^24 octets and between, caps that bind and do not,
       every CF and CF0, then 12,000 random frames, commits, resets, reads,
       scrubs, PTP steps and idle gaps (seeds 1 and 2)
   * - ``back_to_back``
     - Frames on one envelope in every cycle, pairs at every distance from 1
       to 18 cycles with state reads between, then two envelopes interleaved
   * - ``two_envelopes``
     - A frame on one envelope and one on the other 0 to 19 cycles later, in
       both orders, and a frame on the other envelope just ahead of a pair
       16 cycles apart
   * - ``coupling``
     - All 32 patterns of the four coupling flags and CF0, with state reads
       after each frame
   * - ``saturation``
     - Op times 2^51 ns to 2^53 ns apart and 60 ms to 1.1 s apart, so that the
       elapsed time and the products saturate
   * - ``commits``
     - Enable, disable, envelope row commits with and without refill, member
       commits that clamp and refill, with frames 0 to 19 cycles behind, and
       commits refused for an RFC 2698 member and rates below 1 kb/s
   * - ``mark_red``
     - Frames 1 to 17 cycles behind a red frame on a mark-all-red member, a
       disable, and latches set and cleared as the meter would
   * - ``host_cmds``
     - Reads and resets between frames on the same envelope, and a reset and
       read of a group that is not enabled
   * - ``cmd_errors``
     - Every refused op, indexes at the table ends, enables refused for
       member rows, and commands on other tables
   * - ``ecc_inject``
     - Corrected and lost state rows found by a frame, a read and an envelope
       commit, a corrected and a lost envelope row with frames and commits,
       a lost member row with commits on it and on another member, and a
       lost envelope row of a group that is not enabled
   * - ``scrub``
     - Scrubs of every index with corrected and lost rows, and 600 ops with
       scrubs between frames
   * - ``reset_traffic``
     - Resets in the middle of random traffic, with a frame or a state read
       in the first cycle after initialization
   * - ``steps``
     - PTP steps of plus and minus 5 s and of a few microseconds under
       traffic, with idle envelopes across each step

Cover points
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``cg_color``
     - rank x color (12)
   * - ``cg_update``
     - CIRmax binding at each rank, EIRmax binding at each rank, a coupled
       overflow to the excess bucket at each rank, a committed overflow
       passed down from ranks 4 to 2
   * - ``cg_saturation``
     - saturated elapsed time, a product saturated with the elapsed time
       not, CF0 feeding E4, E1 overflow lost
   * - ``cg_distance``
     - 1 to 18 cycles between two updates of one envelope

The testbench also has cover properties on the ports (each lane of
``o_latch_set``, each color, an ECC drop and a refused command), and each
test counts its outcomes by name and prints them as ``COVER`` lines.

The RTL of the unit carries cover properties of its own: an enable, a
disable, an enable forwarded to a descriptor, a refused commit, a lost state
row, a commit on a member while a row is lost, every wavefront stage busy,
each color, a latch set and a latched frame, the envelope row forwarded from
a commit and a drained scrub write-back, the time fed back and found by the
search of the older ops, the write-back captured in the override register,
and a bucket taken from the result bus before the write-back. ``make
coverage`` reads them with the other RTL cover properties. It has not run
on this tree, so whether every one is hit is not known (see the known
issues).

Rules where the specification is open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests take these readings until the specification settles them:

- The group rows of a member commit at ``d + 19`` are the rows before the
  commit, and the new limits come from the command data.
- ``o_latch_set`` of a red frame is high in the cycle of its excess stage,
  and a member tests ``i_latch`` in its committed stage.
- A refused commit changes nothing. A descriptor that is not colored gets a
  verdict with ``metered`` clear.
- A lost state row is restarted by a descriptor, a commit, a read or a scrub
  that finds it. The tests do not find one with a disable or with a
  descriptor on a group that is not enabled.
- A response may come at any stage up to 64 cycles after dispatch. The data
  of a commit or reset response is not checked.

Results
~~~~~~~

``make test ONLY=tb_hm_envelope SIM_LISTS=dv/tests_unit.list`` passes all
14 runs of the list in the simulator (seeds 1 and 2 of ``random_rates``,
seed 1 of the others), in about 21 s of CPU, also within the run under
Top-level verification, Envelopes. The Verilator build of the
testbench was not run for these notes.

The mutant table has no rows in ``hm_envelope`` and its modules, or in the
banked meter configuration, so no planted fault has yet shown that these
tests can fail.

Unit verification of the RAM wrappers
-------------------------------------

``tb_hm_ram`` holds one ``hm_ram_1p`` or ``hm_ram_2p`` of every shape that
the full-size ``hm_psfp`` instantiates and checks each against a reference
array of its own. It was written from the wrappers' port lists and the
behaviour given in the architecture notes (RAM wrappers). Where those leave a
point open, the flop build is the reference, and the tiled build must give the
same output in every cycle. ``tb_hm_ram_tiles`` is the same testbench built
with ``HM_RAM_TILES`` and ``HM_RAM_MACROS`` on the PDK's SRAM macro models, as
``tb_top_tiles`` is.

.. list-table:: Shapes
   :header-rows: 1

   * - Wrapper
     - Depth x width
     - Used for
   * - ``hm_ram_1p``
     - 1,024 x 144, 1,024 x 41, 2,048 x 232, 4,096 x 128, 4,096 x 16,
       8,192 x 77
     - Recovery configuration, filter configuration, SID ways, filter index,
       recovery map, gate list banks
   * - ``hm_ram_2p``
     - 1,024 x 144, 153, 187, 189, 298 and 394
     - Meter configuration, meter counters, meter state, recovery state,
       filter counters, recovery counters
   * - ``hm_ram_2p``
     - 128 x 1,180, 304, 390 and 494
     - Gate window, engine configuration, octet counts, engine state

The list was taken from the elaborated design. A unit that adds a shape must
add it here and in the testbench, because nothing checks the list.

Testbench
~~~~~~~~~

- Inputs change on the falling edge. Every RAM draws its own accesses, and
  an idle cycle or an unused port still gets random addresses, data and
  masks with its enable low.
- A read issued in cycle ``c`` is compared from cycle ``c + 2`` and in every
  cycle after it until the next read's data arrives, so the output register
  and its hold across writes and idle cycles are checked.
- A write changes the reference row under its mask. In ``hm_ram_2p`` a read
  of the row written in the same cycle expects the new bits under the mask
  and the old row elsewhere. ``hm_ram_1p`` never gets a read and a write in
  one cycle.
- Arrays start from random values, so only bits that the testbench has
  written are compared.
- Addresses are the first row (10%), the last row (10%), a row next to a
  power of two (15%), one of four hot rows, or any row. Masks are all ones
  (35%), none (5%), random bits (30%) or one random field of bits.
- Each RAM must reach every case below, or the test fails: reads and writes
  of the first and the last row, reads back to back, a read after an idle
  cycle, a read of the row written in the cycle before, a read of a row last
  written under part of a mask, an output held after its read, and a read of
  a fully written row. A one-port RAM must also see a write right after a
  read, and a two-port RAM a read and a partial write of one row in one
  cycle and a read and a write of different rows in one cycle.

Every run prints one line per RAM with its reads, writes and held cycles.
In the simulator the whole testbench starts from random two-state values,
because it holds instances of both wrappers.

.. list-table:: ``tb_hm_ram``
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``sweep``
     - Every row written in order with a full mask (a two-port RAM reads each
       row back in the next cycle), read in order back to back, then
       rewritten under random masks: a one-port RAM writes each row and reads
       it in the next cycle from the last row down, and a two-port RAM reads
       and writes every row in one cycle. A last read in order follows.
       Phases are separated by idle cycles.
   * - ``random``
     - The same fill, then 20,000 cycles of random traffic. A one-port RAM
       is idle in 20% of the cycles and reads in half of the others. A
       two-port RAM reads and writes in half of the cycles each, and 30% of
       the cycles with both use one row. Hot rows take 20% of the addresses,
       and runs of 1 to 16 idle cycles start in 3% of the cycles.
   * - ``collide``
     - As ``random`` with 60% hot rows, 70% writes and 60% of the two-port
       cycles with both on one row
   * - ``sparse``
     - No fill, 20,000 cycles with 60% idle cycles, idle runs in 10% of the
       cycles and 30% hot rows

Results
~~~~~~~

``make test ONLY=tb_hm_ram`` runs the 16 listed tests (``sweep`` on one
seed, ``random`` on three, ``collide`` and ``sparse`` on two, in both builds)
in about 60 s of CPU time, and all pass. ``sweep`` makes 606,806 checks,
``random`` and ``collide`` about 402,000 and ``sparse`` about 320,000. ``make
vlt ONLY=tb_hm_ram`` passes the same 16 runs, and its two builds take about
100 s each.

``make coverage ONLY=tb_hm_ram`` gives these figures, with the ``pick_shape``
waiver of the wrappers applied. ``hm_ram_1p_tile`` and ``hm_ram_2p_tile``
hold only the macro instances when ``HM_RAM_MACROS`` is defined, so they have
no coverage points. Their behavioral models are built in no testbench.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``hm_ram_1p``
     - 6 of 6
     - 4 of 4
   * - ``hm_ram_2p``
     - 14 of 14
     - 8 of 8
   * - ``hm_ram_read``
     - 13 of 13
     - 2 of 2

To see that the tests can fail, we ran the four tests by hand, outside make,
on copies of the RTL, each with one planted fault. Every fault below failed
all four tests.

- The bank select of ``hm_ram_read`` inverted, and driven by the read bank
  one cycle early
- The tile select of ``hm_ram_1p`` inverted
- ``A_REN`` of the one-port macro driven by its memory enable, so that a
  write also reads
- ``B_ADDR`` of the two-port macro driven by the write address
- The collision flag of ``hm_ram_2p`` held at zero, also in the flop build
- The read enable of the flop array in ``hm_ram_1p`` ignored

``A_DLY`` tied to 0 was not caught, because the functional macro models
ignore it. No shape of the design has a two-port RAM more than one macro
deep, so the read bank of a deep ``hm_ram_2p`` is never exercised.

Formal verification
-------------------

We prove with SymbiYosys the properties that random simulation is most likely
to miss: ordering, exactly-once delivery, one op per cycle, bounded waits and
counter updates that meet a read-and-clear. The units are proved at reduced
sizes through wrappers in ``formal/``, and ``make formal`` runs every task.
The list of properties with their results and run times is in
``formal/README.rst``.

What is proved
~~~~~~~~~~~~~~

Dispatch arbiter, at full size (15 requesters, 32-slot calendar), by
k-induction of depth 34:

- At most one grant per cycle, only to a requester, none while disabled, and
  a grant whenever someone requests.
- A requester that keeps its request is granted within 32 cycles. A cover
  shows a 1GbE port granted after 31 waiting cycles, so the bound is reached.

Port FIFO, at depths 2, 3 and 4, unbounded (PDR):

- Descriptors leave in acceptance order, each exactly once, the occupancy
  never exceeds the depth, and ready is high exactly when the FIFO will have
  room after initialization.

Ingress, with all 12 ports and FIFO depths 2 and 4, by k-induction of depth 4
with proof lemmas:

- Every port's descriptors are dispatched in acceptance order, exactly once,
  with the port's own number.
- At most one op enters the pipeline per cycle, and the op kind in stage 0 is
  that of the grant.
- A port holding a descriptor sees a dispatch after at most 32 waiting
  cycles, and the host, sweep and scrubber are granted within 32 cycles. A
  cover reaches the 32 cycles.
- Ready stays low after reset until initialization has ended, and nothing is
  granted before.

Statistics, at 2 and 4 rows of filter, meter and recovery counters, by
1-induction with the decoders cut free and bounded with the real decoders:

- A read or read-and-clear of a counter returns exactly the number of
  increments since the last clear, or for the lost counter of a recovery
  function the sum of the lost counts, with updates on the same row in every
  cycle before and after the command. Commands with a bad index or op return
  the specified error and no data, every command is answered within 8
  cycles, and no ECC event is raised without error injection.

Sequence recovery, at 4 handles and 2 functions, against the reference step
of the unit testbench:

- The unit's step computes the reference step for every row, configuration,
  tick and op (unbounded).
- Every op steps from the row that the previous op on its function left,
  with its own configuration, number and flags, and the outputs carry the
  step's outcome (bounded, with the step cut free). The outcome of every op
  and every response equals the reference end to end (bounded).
- The tick count follows the specification and the late copy that the step
  uses is the count 29 cycles before (unbounded, for every divider from 95).

Envelopes, against references written in the wrappers:

- The bucket stage computes the per-stage rules of the specification for
  every legal input (unbounded).
- Saturating the elapsed time, the products and the sums changes no bucket:
  the lemmas of each step of the argument, at full width (unbounded). The
  whole update computed both ways runs in simulation only.
- With two envelopes, every op reads at the time stage and at each bucket
  stage what the previous op on its envelope left, with every older op in
  flight (bounded, with the bucket results and time steps cut free).

The descriptors in the ingress proof carry only their acceptance number and
port. The other fields are zero and the local time is tied to zero, because no
property above depends on them. Every proof above starts in reset and leaves
the reset free afterwards, so a reset in mid-traffic is covered. The ATS
proofs are the exception: their first cycle is the only reset, and they
start after initialization from any rows that it or earlier ops could leave.

Sizes and kinds
~~~~~~~~~~~~~~~

The depth of every task is given once, with its engine and run time, in the
task table of ``formal/README.rst``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Kind
   * - ``hm_arbiter``
     - full
     - k-induction (unbounded)
   * - ``hm_ingress_fifo``
     - depth 2, 3, 4
     - PDR (unbounded)
   * - ``hm_ingress``
     - 12 ports, FIFO depth 2 and 4
     - k-induction (unbounded)
   * - ``hm_stats``
     - 2 and 4 rows of each table, decoders cut free
     - 1-induction (unbounded)
   * - ``hm_stats``
     - 2 and 4 rows, real decoders
     - bounded, from reset
   * - ``hm_psfp`` (order and latency)
     - reduced sizes, unit results and requests cut free
     - k-induction (unbounded)
   * - ``hm_meter`` (forwarding)
     - 2 meters, arithmetic cut free, stand-in codec
     - PDR for the write, latch and response properties; bounded for the
       state and configuration an op steps from, comparing four bits per
       field and, to a smaller depth, every bit
   * - ``hm_gate_decide`` (octet counts)
     - 2 gates, all slots
     - 1-induction with lemmas for stray writes; bounded for the count an
       op reads and for the decision result
   * - ``hm_seqrec_step``
     - every input
     - 1-induction (combinational)
   * - ``hm_seqrec`` (forwarding)
     - 4 handles, 2 functions, step cut free, stand-in codec
     - bounded, ops at most 5 cycles apart
   * - ``hm_seqrec`` (end to end)
     - as above, real step, tick count free
     - bounded
   * - ``hm_seqrec`` (tick)
     - every divider from 95
     - 1-induction with lemmas (unbounded)

The statistics induction closes with lemmas on every op in flight once the
three SECDED decoders are cut free and assumed to pass an op's word unchanged.
No solver proved that a RAM row stays a code word when it is written through
its multiplexer, so that part rests on the RAM wrapper as written, and the
bounded tasks with the real decoders stay in the set. That the decoder passes
every code word of the three row widths unchanged is proved on its own
(``hm_ecc.prove``).

The order proof runs on ``hm_psfp`` itself at reduced sizes, with the unit
results (the recovery outcome among them), commands, port configuration,
requests and ingress times cut free. The recovery unit and the merge stage
of ``hm_action`` stay in the pipeline. It checks that the op kind and port
or index leave exactly ``L`` (39) cycles after dispatch, with the result port, and
that the op is unchanged from stage 2. With the ingress proof of one op per
cycle this gives "once, in dispatch order". Its base case reaches no op at
the end of the pipeline, so a fault there ends as UNKNOWN rather than as a
trace.

The forwarding proofs keep a shadow of each meter and gate slot, updated from
what each op writes when it retires, and check what the next op on the same
row starts from. The bounded meter task checks every op entering in cycles 3
to 19, so the previous op on the meter can be 1 to 16 cycles ahead, which
spans every forwarding stage, a write landing during the RAM read and reads of
older writes. ``hm_ecc.prove`` shows that the real codec gives the same
outputs as the stand-in for every row that the units write.

What is not proved
~~~~~~~~~~~~~~~~~~

- The local time, linearization, range window and malformed checks of the
  ingress, and the data fields of a descriptor other than its port.
- Counter wrap at 2^48, and reads during initialization (the host interface
  holds commands until it ends).
- The meter's time, bucket and configuration forwarding and the gate's count
  forwarding beyond their bounded depths, and the meter arithmetic itself, which
  simulation checks against the model.
- Sequence recovery ops more than 5 cycles apart on one function, rows read
  back from the RAM after an op wrote them, and every ECC path. The unit takes
  one host command at a time and answers it only at the end of its pipeline
  (microarchitecture, Sequence recovery, Host commands), so a bounded trace of
  about 30 cycles holds one command, and the solver time doubled with every
  further cycle. Simulation covers these.
- The full-size ingress FIFOs (depth 4) are proved, but the other units only
  at reduced sizes. The pipeline and forwarding logic do not depend on the
  row count.

Simulation of the same properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every property is also written as a concurrent assertion in its wrapper.
``formal/tb_fv.sv`` drives six wrappers (arbiter, port FIFO, ingress,
statistics, order and SID row check) with random traffic at a load that
changes every 1,000 cycles, a mid-run reset every 3,000 cycles and commands
aimed half of the time at the tracked counter. ``tb_fv_fwd.sv``,
``tb_fv_seqrec.sv`` and ``tb_fv_ats.sv`` drive the others. ``make
formal-sim`` runs each of them with seed 1. We also ran ``tb_fv.sv`` by hand
in the simulator for 20,000 cycles with seeds 1 to 30, with no assertion
failure.
Nine of these seeds track a recovery counter, one of them (seed 13) the
lost counter.
With ``FV_RESET_READY`` defined the simulator reports the reset ready check
failing at every mid-run reset, as the proof does.

To check that the proofs can fail, we ran them once by hand on copies of the
RTL with one line changed. With the forwarding from stage 6 of ``hm_stats_rmw``
removed, the statistics check failed at step 10 on the lemma
``f_stage_is_shadow``, and ``a_read_value`` failed in simulation. With the
FIFO non-empty flag taken from the old count, the ingress induction failed,
and a bounded check failed at step 6 on the lemma ``f_fifo_state``.

Coverage
--------

Line and branch coverage of the RTL is measured with Verilator, because the
simulator counts none. ``make coverage`` builds every testbench of the unit
and top-level test lists a second time with Verilator's line and user
coverage, runs every listed test once with its own seed, merges the data of
all runs and checks the result against the targets. ``make vlt`` runs the same
build without coverage, to show that every test also passes in Verilator, and
it also builds the tiled testbenches.

The tests on the tiled builds (``dv/tests_tiles.list``, with ``tb_top_tiles``
and ``tb_hm_ats_tiles``) run in the simulator and in ``make vlt``, but not in
the coverage run, to save their builds and runs. ``tb_hm_ram_tiles`` of the
unit list, whose build takes about two minutes, covers the tiling of every
RAM shape of the design. It does not reach the read bank of a two-port RAM
more than one macro deep, which no shape of the design has.

Builds and runs
~~~~~~~~~~~~~~~

Both targets build each unit testbench once and each top-level testbench
(``tb_top``, ``tb_top_tiles``) once for all of its listed tests, with the
options below, and start the tests of a build as soon as it is done
(``tb_top.g1`` in the output folder). Past ``GROUP_TESTS`` (120) tests in
``scripts/vlt_build.py`` a testbench is built in groups of at most that
many, in list order.

Verilator inlines every test task that the test selection in ``run_test``
reaches into one model, with every task that it calls. Each case item of the
selection is guarded by its own ``TB_TEST_<name>`` define, and a build that
defines ``TB_SELECT`` holds only the tests that it names. Without
``TB_SELECT`` every test is selectable, as in the simulator, the mutants and
the netlist simulation. A test that is not in a build fails as an unknown
test.

A wait on a local variable of an inlined task becomes one trigger per copy,
which the model evaluates at every step. ``host_request`` used to wait with
``wait (host_served > ticket)`` on its own ``ticket``, which gave 1,532
triggers in a build of the first 43 tests. Every test then ran two to three
times slower in a large build than in a small one (``basic`` 14.6 s against
5.6 s of CPU, ``line_rate`` 58.9 s against 17.9 s, in builds of 47 and 13
tests), and all tests together needed more than 12 GB to verilate, so the
tests were built in groups of at most 15. The task now waits with
``while (host_served <= ticket) @(host_served)``, one trigger for every copy.
The verilation of the coverage build of ``tb_top`` with the 80 tests of the
CI run under Run time took 52 s of CPU and 1.0 GB (``make coverage``),
against 30 s and 0.4 GB for ``basic`` alone. The list now holds 101 runs of 97
tests, and that build has not been timed with them. Every build compiles the C++ of the
three instances of the design again, so one build of all tests replaced
five.

.. list-table::
   :header-rows: 1

   * - Option
     - Purpose
   * - ``--cc --exe --main --timing --assert``
     - Testbench timing and every concurrent assertion of the RTL
   * - ``+define+TB_SELECT +define+TB_TEST_<name>`` (top-level builds)
     - The tests of the build's group
   * - ``--timescale 1ns/1ps``
     - The same default time unit as the simulator
   * - ``--x-assign unique --x-initial unique``
     - Random values for X assignments and initial state
   * - ``-Wno-fatal``
     - Warnings are listed in the build log, and those of ``rtl/`` are
       counted in the script's output
   * - ``lint_off WIDTHEXPAND, WIDTHTRUNC`` for ``dv/*``
     - The model and the testbenches mix ``int``, ``longint`` and narrow
       fields on purpose. The RTL keeps every warning.
   * - ``coverage_off`` for ``dv/*`` (coverage build only)
     - Coverage is counted on ``rtl/`` only. Cover groups are still recorded.
   * - C++ at ``-O1``, and at ``-O0`` for code that runs once, for a file
       with a function past 50,000 lines and, in the top-level builds, for a
       file made mostly of the testbench's processes (Verilator's
       ``__Vtiming`` and ``__Vfork`` functions), Verilator's runtime library
       at ``-O2``
     - The top-level tests run about 3.5 times faster than at ``-O0``, for
       2.4 times the compile time. The testbench processes took 298 of the
       803 s of CPU of the C++ of a build of the 15 recovery tests at
       ``-O1``, and 93 s at ``-O0``, for tests 6 to 10% slower. A unit
       testbench keeps them at ``-O1``, because the tests of ``tb_hm_gate``
       took 595 s of CPU against 347 s with its process file at ``-O0``.
   * - The runtime library through ``ccache``, with its cache in the output
       folder
     - The library is the same in every build of a step, so only the first
       build compiles it. ``.ci/run`` installs ``ccache`` when it is missing
   * - ``+verilator+seed+<seed> +verilator+rand+reset+2``
     - Run options: the seed of the test list and a random initial state

A test passes when it prints ``TEST PASSED <name>``, prints no
``TEST FAILED`` and exits with 0.

Note that Verilator and the simulator draw different random streams from the
same seed, so a random test sees different stimulus in the two. Verilator
also starts the whole testbench from random values, not the design alone.

Counting
~~~~~~~~

Verilator writes one coverage point per block of statements (type ``line``,
comment ``block``), per arm of an ``if``, ``else if`` chain or ``case`` and
per arm of a conditional operator (type ``branch``, comments ``cond_then``,
``cond_else``). Depending on the form of the statement, an arm of an ``if``
or ``case`` has type ``line`` with comment ``if``, ``elsif``, ``else`` or
``case``, or type ``branch`` with comment ``if`` or ``else``. Each point names its first line and the source lines it spans.
``verilator_coverage --annotate-points`` shows the type and comment of every
point. We count as follows.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted items
     - Covered when
   * - Lines
     - Every source line of ``rtl/`` that lies in the span of a point other
       than ``cond_then`` and ``cond_else``
     - At least one of those points, in any instance and any test, has a
       count above zero
   * - Branches
     - Every point of type ``branch``, and every point of type ``line`` whose
       comment is not ``block``, told apart by file, line, column and comment
     - Its count, summed over all instances and tests, is above zero

Instances of one module, and the parameter sets of one module, are merged, so
a line counts once however often it is instantiated. Lines and branches under
``dv/`` are not counted.

The run fails when any of the following holds:

- line coverage or branch coverage of ``rtl/`` is below 90% after waivers,
- a testbench does not build, a test fails or a test leaves no data,
- ``verilator_coverage`` fails to merge or annotate,
- a module of the RTL file list has no coverage point, because no testbench
  elaborates it,
- a waiver has no reason, or matches no point or bin,
- a bin of a test plan cover group is neither hit nor waived,
- an RTL cover property is not hit,
- a unit named in ``COVER_UNITS`` of the ``Makefile`` (the recovery, ATS
  and envelope units) is below 90% of its lines or branches by itself.

Outputs
~~~~~~~

All outputs are placed in ``build/coverage``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``report.txt``
     - Figures per file, every missed line and arm with its source text,
       waived points, RTL cover properties and cover group bins
   * - ``annotated/``
     - Sources annotated by ``verilator_coverage`` with every point
   * - ``merged.dat``, ``merged.info``
     - Merged data, and the same in lcov format
   * - ``data/``, ``logs/``
     - Data file and log of every test

``scripts/coverage.py --reuse`` recomputes the figures from the data files of
the last run without building or running, for example after a waiver is
changed.

Waivers
~~~~~~~

``dv/coverage_waivers.txt`` holds one waiver a line: a file pattern, the lines
and a reason. Lines are given as a range (``118-120``), a ``/pattern/`` that
selects matching source lines, or ``/start/../end/`` that selects each region
from a line matching the first pattern to the next line matching the second.
For a cover group bin the ``/pattern/`` is matched against the bin name
(``cg_command.x_op_err.read_x_pending``). Patterns hold no spaces (``\s`` is
used instead).

The file groups its waivers by kind, each with its reason: constant
functions that Verilator evaluates while elaborating, default arms of state
updates that enum values never reach, cover group crosses and ``ECC_LAST``
codes that the specification rules out, recovery and ATS bins that cannot
occur or are not crossed, and the saturation of the latent error difference
in the recovery step.

Cover points
~~~~~~~~~~~~

The cover groups of the test plan are read from the merged data, since
Verilator returns no hits to the testbench. Every bin must be hit or waived,
and every RTL cover property hit.

Measured figures
~~~~~~~~~~~~~~~~

The figures of ``make coverage`` over every test of the unit and top-level
lists, with the waivers applied, are in the README (Measured results). The
test listed as failing (``tb_top.sid_placement_half``) is counted only when
it passes. The time and builds of the coverage step are given under Run
time, below.

The lowest file in ``make coverage`` is ``hm_filter`` (84.9% of lines, 73.9%
of branches): its command checks that the host interface already refuses
(the same errors raised again in the unit) are reached by no test. The
per-file figures are in ``build/coverage/report.txt`` after a run.

Run time
~~~~~~~~

``make ci`` runs every step in one make with ``JOBS`` slots, coverage
included, and starts the longest first: the coverage builds, then the
slowest formal tasks (``FORMAL_FIRST`` in the ``Makefile``). Each top-level
test runs once, in the coverage build, which also gives its verdict, and the
simulator runs the unit and tiled lists and every mutant. The closing line
adds the tests of ``make test`` and of the coverage run.

We measure a full ``.ci/run`` on a clean clone with an empty ``HOME``,
pinned to two cores of the 8-core machine with ``taskset -c 0,1`` (so
``JOBS=2``), and take the wall and CPU time from ``/usr/bin/time``.

.. list-table::
   :header-rows: 1

   * - Tree
     - Wall
     - CPU
     - Result
   * - the registered chip boundary, five ``tb_top`` builds of up to 15
       tests, the rest of the machine idle
     - 67.4 min
     - 5,672 s in the coverage step alone
     - passed
   * - with ATS, one ``tb_top`` build, other work loading the other six
       cores (load average up to 25)
     - 44.3 min
     - 5,248 s
     - exit 0, ``326 passed, 0 failed``
   * - the tree before the layout commits (``893cb03``), the rest of the
       machine idle
     - 41.1 min
     - 4,927 s
     - exit 0, ``327 passed, 0 failed``, every formal task passed, mutants
       46 caught, 2 proved, 2 waived
   * - the tree with the unit layouts (``3484e5f``), the rest of the machine
       idle
     - 42.8 min
     - 5,134 s
     - the same
   * - the tree before the envelopes (``64b26bd``), the rest of the machine
       idle
     - 42.1 min
     - 5,040 s
     - the same
   * - the tree with the envelopes (``2be420b``), layouts and other runs on
       the other six cores
     - 47.8 min
     - 5,717 s
     - exit 2: 375 tests passed, every formal task passed, but the coverage
       step missed the RTL cover property ``c_incs_queued`` of
       ``hm_ats_time`` and the mutant m46 survived (both mended after, in
       the ATS unit testbench and in the mutant table)
   * - the mended tree (``3050827``), not pinned, on the 8-core machine
     - 13.7 min
     - 5,951 s
     - exit 0, ``375 passed, 0 failed``, every formal task passed, mutants
       58 caught, 4 proved, 2 waived, 5 listed survivors
   * - the tree with the command drain and the step rewrite (``34bb2af``),
       pinned to six cores (``taskset -c 2-7``) beside two layouts and a
       stopped two-core run (load average about 11)
     - 33.4 min
     - 10,297 s
     - exit 0, ``388 passed, 0 failed``, every formal task passed, mutants
       58 caught, 4 proved, 2 waived, 5 listed survivors
   * - the tree with the step classification and the two-boundary take
       (``d1b6f46``), pinned to two cores (``taskset -c 0,1``), the other
       six cores idle but for a few short runs
     - 42.2 min
     - 5,064 s
     - exit 0, ``399 passed, 0 failed``, every formal task passed, mutants
       58 caught, 4 proved, 2 waived, 5 listed survivors
   * - the same tests on the current gate RTL (``7736faa``), pinned to two
       cores (``taskset -c 0,1``), the other six cores idle
     - 53.9 min
     - 6,458 s
     - the same
   * - the tree with the gate's divider order (``0ee4f75``), pinned to two
       cores (``taskset -c 0,1``), the other six cores idle but for short
       runs
     - 42.0 min
     - 5,027 s
     - exit 0, ``405 passed, 0 failed``, every formal task passed, mutants
       61 caught, 4 proved, 2 waived, 5 listed survivors
   * - the same tests with the gate's round and job length in its package
       and the shared result lookup of the top-level watches (``e78fe6b``),
       pinned the same way
     - 49.4 min
     - 5,924 s
     - the same, coverage unchanged
   * - the tree with the sign-off checks and settings of every unit layout
       (``b2c29ae``), the same CI steps, beside ``make pnr`` on the other
       six cores
     - 85.1 min
     - 9,868 s
     - exit 0, ``405 passed, 0 failed``, every formal task passed, mutants
       61 caught, 4 proved, 2 waived, 5 listed survivors
   * - the same tests with the layout notes after that run (``84c4174``),
       the other six cores idle
     - 83.3 min
     - 9,680 s
     - the same, coverage unchanged

The runs of the last six rows kept both cores busy. No process of the
first five held more than 2.5 GB, and the largest process of the last one
held 3.0 GB. The CPU time of the run of ``893cb03`` went to the
following steps, as the logs of the run give them:

.. list-table::
   :header-rows: 1

   * - Step
     - CPU
     - Notes
   * - ``make coverage``
     - about 2,400 s
     - 7 builds in 1,321 s (``tb_top.g1`` with all 80 top-level tests
       698 s, its verilation 52 s and 1.0 GB), 197 runs in 1,066 s (the 82
       top-level runs in 671 s)
   * - ``make formal``
     - about 1,700 s
     - 46 tasks, the slowest ``hm_stats.rows4_prove`` (217 s) and
       ``hm_seqrec.fwd`` (159 s)
   * - ``make test``
     - 454 s
     - 131 runs of the unit and tiled lists
   * - ``make mutants``
     - 260 s of runs
     - 46 caught, 2 proved, 2 waived
   * - ``make lint``, ``make elab``
     - not timed
     - a few seconds each when run alone

The five ``tb_top`` builds of the first row compiled the C++ of the design
five times (500 to 722 s of CPU each). The single build of the current tree
compiles 120 MB of C++ once. The simulator takes 1,317 s of CPU for the 82
top-level runs (``make test SIM_LISTS=dv/tests_top.list``) against 671 s in
the coverage build, so they are left out of its CI run (see
``tools/README.rst``).

Mutants
-------

``scripts/mutants.py draw`` drew 30 one-line faults once with ``shuf`` from a
fixed seed, 15 on control lines and 15 on data lines across the units, and
picked each fault from a fixed list of operators. The table
``dv/mutants.tsv`` was committed before the first run and names the test that
catches each row. ``make mutants`` applies each row to a copy of ``rtl/`` and
runs its test, and a row counts as caught only when the test fails at run
time (a build error is no catch).

The first run caught 13 of the 29 rows then in CI with the tests first
assigned (the gate row joined later). A search of the existing tests found
catching tests for six more (the gate ``latches`` test among them), and seven
were caught by new tests (``scrub_correct``, ``filter_reads_under_traffic``,
``scrub_race``, ``ecc_tables``, ``reset_values``, ``ecc_forward`` and
``excess_boundary``). Of the other four, m19 and m20 are waived as equivalent
(a reset value of a register that is loaded every cycle before any op can
arrive, with an 11-cycle bounded miter), and m18 and m24 remained listed
survivors, with the reasons in the table.

None of these four can be caught by a test, because each is equivalent at the
ports. m18 and m19 are now proved equivalent by unbounded tasks of
``make formal`` (``hm_sid_row_ok.m18_prove``, a k-induction on ``hm_sid``
showing that a lookup reads all four ways, and ``eq_meter_fwd.m19_prove``, a
miter of ``hm_meter_fwd`` and its faulty copy with every register matched,
whose one assumption ``eq_meter.m19_env`` proves on ``hm_meter``). m20 and m24
are the two waived rows: their faulty reset values land in meter data
registers while no op is present, and the two-copy meter miter does not close
beyond 11 cycles. Row m26 left the table when the held event of
``hm_ecc_join`` was replaced by counts, since its line was gone, and one data
row (m31, in ``hm_ecc_log``) was drawn in its place with the same script.
Rows on the files that were split into modules follow their lines.

Rows m32 to m39 are on the recovery unit and its command path. Seven are
caught by the recovery tests. m34 survived every test until
``seq_scrub_inject`` was written for it, because it applies the injection
bits of the last command to the scrub write-back of a corrected map row. In
no other test does the scrubber reach a map row while the last command is a
map write with ``ECC_INJECT`` set.

Rows m40 and m41 are on the AXI register slice, drawn with
``make mutants-draw FILES=rtl/hm_axil_slice.sv`` and committed before they
ran. ``tb_top.basic`` catches both: m40 through the slave's response checks,
and m41, which loses a transfer taken while the slice output is held, through
the cycle watchdog. The same draw on ``rtl/hm_reset.sv`` and
``rtl/hm_sync.sv`` found no line that the fixed operator list can change,
so the rows of those two files were written by hand (m67 to m70, below).

Rows m71 to m73 are on the divider order of the gate engine and were
written by hand, since the order was new and a draw might miss it. They
were committed before they ran. ``tb_hm_gate.div_stuck_row`` catches m71,
which keeps a restarted gate in the old generation, ``tb_top.gate_cmd_churn``
catches m72, which starts jobs without the order, and
``tb_hm_gate_round37.div_handover`` catches m73, which drops the handover
of a result in the cycle of the early pick.

Rows m42 to m51 are on the ATS unit and its wiring. The script drew them
with its fixed seed and operator list: eight from ``rtl/hm_ats*.sv``
(``scripts/mutants.py draw --count 8``, four control and four data lines),
and two from line ranges that hold the ATS lines of ``hm_action``,
``hm_cmd_ctrl``, ``hm_csr``, ``hm_stats`` and ``hm_filter`` (``--count 2``),
which fell on the result merge in ``hm_action``. The rows were committed with
the default test before any run. We then ran each ATS row against all 13
``tb_hm_ats`` runs and each ``hm_action`` row against all 15 top-level ATS
tests (``make mutants-try``), and took the fastest test that fails.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Caught by
   * - m42
     - GET set to a whenever a is the largest term, for every op
     - ``tb_hm_ats.step``
   * - m43
     - E taken from T when T is above only one of a and GET
     - ``tb_hm_ats.step``
   * - m44
     - A residence discard leaves the drop flag clear
     - ``tb_hm_ats.step``
   * - m45
     - The unit's own op, index and range checks skipped on the
       configuration tables
     - ``tb_hm_ats.cmd_errors``
   * - m46
     - Reset value of the first read flag of a state table
     - not caught on the tree with the envelopes, listed (below)
   * - m47
     - Inverted compare of T with a - (f - d) for the new BET
     - ``tb_hm_ats.step``
   * - m48
     - Write-back forwarded to a read of another row
     - ``tb_hm_ats.step``
   * - m49
     - A residence discard raised on every op that is not a frame
     - ``tb_hm_ats.step``
   * - m50
     - An ATS drop keeps the frame's pass
     - ``tb_top.ats_residence``
   * - m51
     - A frame dropped by recovery keeps its eligibility time
     - ``tb_top.ats_review_recovery``

Every row was caught by a test that already existed, so none was written for
them. A ``tb_hm_ats`` run takes about 2 s. m46 makes a state table read a
row right after reset. Before the envelopes, ``step`` caught it through the
assertion of ``hm_ats_state`` that the step sees the row its older ops
left. On the tree with the envelopes and the late copy of the ATS time it
survives ``step`` and six other ATS and reset tests (``make mutants-try``),
so the row is listed as a known issue.

The ATS registers and command checks moved two older lines whose text is not
unique in their files, so m12 (``hm_csr``) and m16 (``hm_cmd_ctrl``) were
set to the new line numbers of the same statements, and both are still
caught by their tests.

Rows m52 to m66 are on the envelope unit and the banked meter
configuration. The script drew twelve of them from the seven
``rtl/hm_envelope*.sv`` files with RTL logic (``--count 12``, six control and
six data lines) and three from ``hm_meter_cfg`` and the group read lines of
``hm_meter`` and ``hm_meter_stage`` (``--count 2``, then ``--count 1 --kind
control``). All fifteen were committed with the default test before any run.
We ran each row against ``tb_top.env_random`` (seed 1), then every survivor
against the other twelve top-level envelope runs. ``tb_hm_meter.envelope``
was not used, because that testbench did not build on the tree of the draw.

Rows m67 to m70 are on the reset synchronizer and its unit copies. The draw
script cannot change those lines, so we wrote the faults by hand and ran each against the test named in the
table with ``make mutants-try``. These four rows were run before they were
committed, which breaks the rule that a row is committed before its first
run. Each fails at run time, as the table below gives.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Caught by
   * - m52
     - Op kind and host flags of the envelope pipeline cleared outside reset
     - ``tb_top.env_random``, through an assertion of ``hm_envelope``
   * - m54
     - Every op in a member's excess stage sets that member's latch
     - ``tb_top.env_random``, through ``a_latch_set_red``
   * - m56
     - Write-back forwarding flag of the envelope state cleared outside reset
     - ``tb_top.env_random``, through ``a_time_sees_older``
   * - m57
     - A read or reset of ``TBL_ENV_ST`` refused with ``CERR_OP``
     - ``tb_top.env_random``
   * - m58
     - An enable refused when every member runs the CIR/EIR mode
     - ``tb_top.env_random``
   * - m61
     - Every member frame enters the wavefront green
     - ``tb_top.env_random``
   * - m62
     - Envelope time of ops outside the step window adds the PTP jumps
       instead of subtracting them
     - ``tb_top.env_ptp_step``
   * - m63
     - Op kind and host flag never reach the write-back stage
     - ``tb_top.env_random``, through an assertion of ``hm_envelope``
   * - m66
     - A commit at the write-back stage forwarded to the wrong banks
     - ``tb_top.env_random``, through ``a_one_bank_forwarded``
   * - m53
     - The cap check reads a fifth member, out of range
     - not caught, listed
   * - m55
     - Rank 1 excess stage passes its overflow on
     - not caught, listed
   * - m59
     - Reset value 1 of the colorable flags of the wavefront
     - not caught, listed
   * - m60
     - Forwarding loop of a state bucket runs one stage past its arrays
     - not caught, listed
   * - m64
     - Write-back forwarding loop of the banks runs one bank past its vector
     - ``formal:eqy_m64``, proved
   * - m65
     - Loop of older times in ``hm_meter`` runs one stage past its array
     - ``formal:eqy_m65``, proved
   * - m67
     - The reset copy of ``hm_csr`` one register shorter
     - ``tb_top.reset_pulse``, through the assertion
       ``a_reset_copies_equal`` of ``hm_psfp``
   * - m68
     - The second stage of the synchronizer bypassed, so the internal reset
       follows ``i_rst_n`` by two cycles
     - ``tb_top.reset_pulse``, through the testbench assertion that no
       port is ready in reset and the check of ``o_ats_time`` from the
       first cycle
   * - m69
     - The reset copy of ``hm_ats`` held in reset
     - ``tb_top.ats_smoke``, through ``a_reset_copies_equal`` of
       ``hm_psfp`` and ``a_copies_equal`` of ``hm_reset``
   * - m70
     - The reset copy of ``hm_ingress`` one register shorter
     - ``tb_top.reset_first_cycle``, through ``a_reset_copies_equal``

Three of the four are caught first by the assertion that every unit copy
of the reset holds the same value. We did not run them with that assertion
off, so whether the port checks of the reset tests alone would catch a copy
one register shorter is not known.

The ATS time change moved two ATS rows again: m44 and m45 were set to the
new line numbers of the same statements in ``hm_ats``.

The table holds 50 rows that must be caught, 2 proved and 2 waived. The
result of the last ``make mutants`` is in the README (Measured results).

Five rows are caught only by an assertion, which is enough because the
tests run with assertions on. Six rows survived every envelope test. Four of
them write past the end of an array inside a loop (m60, m64 and m65) or read
past it (m53), and one feeds logic whose result is unused (m55, whose rank 1
overflow goes to no stage). An out-of-range write is dropped by the language
rules, so m60, m64 and m65 change no net.

We prove m64 and m65 with eqy (``make formal-eqy_m64`` and
``make formal-eqy_m65``) and tried m55 and m60 the same way. The
mutant script writes the clean and the faulty copy of ``rtl/`` side by side
(``scripts/mutants.py apply``), and eqy compares the module that holds the
line at a small size, with its submodules as black boxes where the fault
stays outside them. Every signal is collected into one partition, which sby
proves by induction. Note the following points:

- The same set-up applied to m66 ends in FAIL, and so does a copy of
  ``hm_meter`` whose ``o_mtr_commit`` is taken one stage late, so it can
  fail.
- With the default partitions, one per signal bit, the ``sat`` strategy
  passed m66, and the ``sby`` strategy took several minutes per row. Neither
  is used.
- For m55 the register ``pass_r`` and the signals of stage 7 were left
  unmatched, because the fault changes them and only what they drive must
  agree.

.. list-table:: Equivalence runs
   :header-rows: 1

   * - Row
     - Module, size
     - Result
     - Time
   * - m64
     - ``hm_meter_cfg``, 8 meters
     - PASS
     - 58 s
   * - m65
     - ``hm_meter``, 8 meters, submodules as black boxes
     - PASS
     - 13 s
   * - m55
     - ``hm_envelope_wave``, 8 meters, with its buckets
     - not finished at depth 5 or 1
     - stopped after 20 and 18 min
   * - m60
     - ``hm_envelope_state``, 2 envelopes
     - not finished at depth 2 or 1
     - stopped after 12 and 18 min
   * - m66 (control)
     - ``hm_meter_cfg``, 8 meters
     - FAIL
     - 56 s

m53, m55, m59 and m60 stay in the table as listed survivors, because no
further row may be waived:

- m53 makes the cap check of ``hm_envelope`` read member 4 of a four-member
  row. The value is X by the language rules. The simulator takes a condition
  that is X as false, so no commit is refused, and the command controller
  refuses bad caps before they reach the unit anyway. Synthesis may give the
  X any value, so the row is not equivalent and cannot be proved. The row
  builds, so it is kept.
- m55 makes the rank 1 excess stage pass its overflow on. Its next offer and
  take are unused, so only logic without a load changes, but the proof on
  ``hm_envelope_wave`` with its eight buckets in one partition did not finish.
- m59 sets the colorable flags of the wavefront to 1 in reset. They shift
  out within the pipeline depth, and while they do, no op is in those stages
  and the meter reports no colored frame, so the ports cannot show the
  fault. A proof needs a two-copy miter of the unit from reset, as for m20
  and m24, which has not been written.
- m60 changes no net, as m64 does, but its proof on ``hm_envelope_state``
  did not finish either. Both need smaller partitions than one for the whole
  module, and no eqy configuration is kept for them.

The rows whose text is not unique in their file are m52, m53 and m63 in
``hm_envelope``, m60 in ``hm_envelope_state`` and m64 in ``hm_meter_cfg``.
A change above their lines that moves them makes them "line gone", and they
must then be set to the new line numbers by hand.

The table holds 55 rows that must be caught, 4 proved, 2 waived and
4 listed. The result of the last full ``make mutants`` is in the
README (Measured results), from before rows m52 to m66 joined.


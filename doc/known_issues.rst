Known issues
============

Each line gives the issue and the reason it stands. Nothing here fails the
per-landing checks. Figures name the make target that measured them.

Failing tests
-------------

- ``tb_top.sid_placement_half`` fails (``make test``, listed in
  ``dv/known_failing.list``). With one in two identities IPv6 the placement
  of a driver (a free row, a breadth-first search over move chains, then the
  CAM) places 3,848 of 4,096. The CAM is full, and 234 IPv6 and 14 other
  identities find no room, because a double-wide entry has only two candidate
  row pairs. With one in four IPv6 all 4,096 are placed. The guaranteed
  capacity of the specification therefore holds up to one in four IPv6
  identities.

Layout and sign-off
-------------------

- The full-size layout (``make pnr-top``) was not pursued after the runs
  below. It was not run with the ATS unit or with the envelopes, and layout
  sign-off is per unit.

- The global route of every unit but ``hm_meter`` prices Metal5 at the
  platform's 0.086 fF/um, where the extraction of the routed meter gives
  0.144 fF/um. Repair after global route therefore sizes drivers on long
  Metal5 wires for less load than they carry, and only the sign-off
  extraction shows it. Every other unit met every target on the platform's
  value in ``make pnr`` (``syn/README.rst``, Layout results), so only the
  meter, which missed with it, takes the extracted value
  (``syn/route_rc.tcl``).

- The full-size layout on the RTL with the registered chip boundary (``make
  pnr-top``) is not routed. Three runs stopped at global route with
  congestion between the SRAM macros, where above a macro only Metal5 is
  open to signals, and a fourth was stopped in detailed route:

  - signals up to Metal5, cell density 0.60, the ways of ``u_sid`` built
    from 1,024-word macros (186 macros): 2.2% of the die over capacity, up
    to 201%, between two way macros of ``u_sid``;
  - the same RTL, signals up to TopMetal2, cell density 0.45: 1.8% of the
    die over capacity, up to 205%, in a field of ``u_meter``, ``u_seqrec``
    and ``u_stats`` macros that stand 28 to 30 um apart;
  - the ways back on 2,048-word macros (170 macros), with the settings of
    the second run: 9.9% of the die over capacity, up to 874%, mostly on
    nets of ``u_gate`` and ``u_sid``;
  - the same RTL with the settings of the layout before the boundary change
    (Metal5, density 0.60, now in ``syn/config.mk``): global route passed
    (0.8% over capacity, up to 143%) but missed setup at the slow corner by
    2.27 ns inside ``u_seqrec`` (``func_r`` through the forwarding compare
    into ``u_fwd.o_state``, launched at the end of a 5.3 ns clock branch),
    and detailed route had 2,005 violations after six passes when it was
    stopped, 58 minutes in.

  The full-size design therefore has no routed netlist, GDS, routed timing
  or equivalence verdict on this RTL. The timing of the second run after the
  clock tree, with wires estimated from the placement, has no failing
  endpoint at either corner (worst setup +0.050 ns, ``i_desc[5050]`` into
  an ingress FIFO entry, worst hold +0.011 ns), so the chip inputs that
  missed by up to 0.949 ns on the layout before the boundary change now
  land in registers in time. The layout made before the boundary change,
  with the settings of the first run and 2,048-word way macros, did route.
  The macro placement with wider halos is the next thing to try.
- The path from a way macro of ``u_sid`` to its output register missed by
  0.010 ns in the layout before the boundary change. Building the ways from
  1,024-word macros removed it in synthesis but added 16 macros and left
  the first full-size run congested, so the ways are back on 2,048-word
  macros and the path is as before.
- ``hm_ingress`` meets setup at the slow corner by only +0.161 ns (``make
  pnr-block-hm_ingress``), from the unit input ``i_host_req`` through the
  arbiter into the stage 0 descriptor register. The input counts as valid
  2.5 ns after the clock, as every unit input does.
- The unit check of ``hm_meter`` in the equivalence of a full-size netlist
  gave no answer, in a run by hand on the synthesis netlist of the second
  run. One check of the whole design with the synthesis stages as hints
  proved that netlist, and ``make pnr-top`` hands an unanswered unit check to
  it. The routed netlist has not been through it. The times and memory of
  these checks are in ``syn/README.rst`` (Full-size layout).
- ``hm_gate`` is laid out with 16 of its 128 gates, at 40% utilization. At 30%
  it missed setup by 0.711 ns (``make pnr-block-hm_gate`` with
  ``CORE_UTIL_hm_gate`` at 30), on the wires of the engine state row from the
  macro output register through the decoder to ``st_d_r``.
- The equivalence checks of ``hm_gate`` and ``hm_csr`` count an x of the RTL
  as a don't care. In both it is the no-match value of a ``unique case``.
- Only the router's DRC was run. KLayout DRC and LVS on the GDS, IR drop
  against a limit and the typical corner were not.
- The netlist simulation runs ``tb_top.basic`` only. The scrubber and sweep
  tests need the second and third instances of the testbench, which the
  netlist build leaves out.

Verification
------------

- The ``cg_ecc`` bins of the meter state depend on which row the design logs
  when an op finds a bad configuration row and a bad state row together. The
  specification leaves this free, and the test accepts either.
- ``.ci/run`` took 83.3 minutes (9,680 s of CPU) on two cores of the
  machine of the last runs (``taskset -c 0,1``, the other six cores idle),
  against the 60 minutes of the requirements. The CI steps were the same as
  in the run of 49.4 minutes (5,924 s) in ``doc/verification.rst``: the
  commits between change only the layout targets, their scripts and
  documents. Why the same steps took 63% more CPU on that machine was not
  looked into.
- In ``make ci`` the top-level tests run once, in the Verilator coverage
  build, which also gives their verdicts. The simulator runs the unit and
  tiled lists and every mutant there, and all lists in ``make test``. It was
  not seen to fail on the top-level tests, which are left out of its CI run
  to keep CI within 60 minutes on two cores (see ``tools/README.rst``).
- The formal time limits count wall time: 600 s for the meter and codec
  tasks and 2,000 s for the gate octet tasks (the ``timeout`` of their
  ``.sby`` files), and 2,400 s for every task. In the two-core CI run of
  the design before the envelopes every task passed, the slowest in 201 s
  (``hm_stats.rows4_prove``, ``make ci``), and every task passed in the
  last runs on the design with them.
- The statistics proofs are unbounded only with the SECDED decoders cut free.
  That every word read from a counter RAM is a code word rests on the RAM
  wrapper as written, and is checked in simulation and by the 13-step
  bounded runs (``make formal``). The decoder itself is proved to pass every
  code word unchanged (``hm_ecc.prove``).
- The meter's time, bucket and configuration forwarding and the gate's
  octet count forwarding are proved bounded only, the meter comparing four
  bits per field and, to a smaller depth, every bit (``make formal``, depths
  in ``formal/README.rst``).
- The base case of the top-level order proof reaches no op at the end of the
  pipeline, so a fault there ends as UNKNOWN rather than as a trace.
- Two planted faults are waived as equivalent: m20 (reset value of
  ``commit_r``) and m24 (reset value of the ``hold_r`` chain). Their bounded
  miters find no difference in 11 cycles, and the two-copy meter miter does
  not close (``make formal-eq``, outside CI).
- The planted fault m46 (reset value of the first read flag of an ATS state
  table) is no longer caught. Its test ``tb_hm_ats.step`` and six other
  ATS and reset tests pass with it (``make mutants-try``). It only changes
  a read flag in the first cycle after reset, which no op follows until
  long after, so the row is listed, not waived.
- Four planted faults of the envelope unit survive every test and are
  listed in the mutant table, because no further row may be waived. m53
  reads a cap past the end of the envelope row, which the simulator cannot
  show and which is not equivalent in gates. m59 (reset value of the
  colorable flags) needs a two-copy miter from reset. m55 and m60 change
  only logic without a load or no net at all, but their eqy proofs on
  ``hm_envelope_wave`` and ``hm_envelope_state`` did not finish within
  20 minutes.
- The top-level model rewrites a lost meter state row only when the bits
  were injected by a meter commit, and it does not compare host reads of an
  uncorrectable meter configuration row. The other ways to a lost meter
  state row and those reads are checked only by ``tb_hm_meter``.
- Errors in the gate window, octet count and engine state RAMs are injected
  through hierarchical paths into the RAM models, so those tests run only on
  the flop RAM build. Only the engine state case of the gate recovery has a
  top-level test; the window, count and configuration cases are tested in
  ``tb_hm_gate``.
- The scrub walk is checked only for its order and a constant wrap row.
- The stuck bits of ``tb_top.scrub_stuck_rows`` are held through the RAM
  models, so that test runs only on the flop RAM build, with no traffic.
  The write-back delay under full load (``tb_top.scrub_load_writeback``)
  is also measured on the flop RAM build only.
- The descriptor hold checks of the block (``a_desc_stable``) and of the
  testbench (``a_valid_held``) compare the descriptor with a copy taken at
  every edge. Written with ``$stable``, both failed in Verilator two edges
  after a reset with the descriptor held (``tb_top.seq_reset``), while the
  simulator passed them. The cause inside Verilator was not looked into.
- The recovery proofs (``make formal``, ``hm_seqrec.*``) close unbounded for
  the step logic alone (``step``) and for the tick count with every
  ``SEQ_TICK`` from 95 (``prove``). The forwarding is proved bounded: each op
  starts from the row that the previous op on its function left, for ops up to
  five cycles apart (``fwd``), and the outputs equal the reference end to end
  (``bmc``), to the depths given in ``formal/README.rst``. No proof injects
  ECC errors. Longer distances and every error path are checked in simulation
  only (``tb_hm_seqrec``, ``make formal-sim``).

- The ATS forwarding proof (``hm_ats.fwd``, ``make formal``) is bounded, to
  the depth given in ``formal/README.rst``. It starts from rows of 8 bits,
  cuts the products ``n x P`` and ``cbs x P`` free, drives every arrival at
  its dispatch time, skips initialization and runs one host command per trace.
  k-induction and PDR did not close it. The step itself is proved complete at
  full width, and the products, arrival ages and longer traces are checked in
  simulation only (``tb_hm_ats``, ``tb_top.ats_*``, ``make formal-sim``).
- A load of the ATS time holds in a cycle that the monitor has already
  applied, and the top-level model takes that cycle back and applies its
  ops again at the loaded time (``tb_top.ats_load_traffic``). The copies of
  the order probes are not taken back, so a load that holds in a cycle with
  an op while they run stops the test. No test loads the ATS time while
  probing. The testbench's own tallies of frames per recovery function and
  the ATS cover samples keep the first decision of a replayed frame. Only
  the recovery tests require those tallies, and they do not load the ATS
  time.
- The top-level model counts the errors of the meter and envelope rows only,
  and only ``tb_top.env_ecc`` compares its count. It takes a row that a
  scrub corrects as clean for every op dispatched after the scrub, although
  an op that reads the row before the write-back lands counts it again, so
  the test keeps its bad rows out of the scrub's reach. The model does not
  count the configuration row that host reads and clears of
  ``TBL_METER_ST`` also read, and no test compares a count after such a
  command on a bad configuration row. One rule that the specification
  leaves open is taken as follows and not tested: a descriptor that finds a
  group row lost leaves a correctable error of the envelope state row in
  place.
- The top-level model does not model ``ECC_CORR_COUNT`` for other tables,
  ``ECC_LAST`` or the write-back of corrected ATS configuration rows, so the
  single-bit cases of ``tb_top.ats_ecc`` check a range of counts, and the
  exact counts rest on ``tb_hm_ats``.
- The gate model resumes a schedule on a grid point before
  ``OperBaseTime`` when a backward step puts that base ahead of the local
  time, where the specification holds until ``OperBaseTime``.
  ``tb_hm_gate.step_stale`` keeps its base times two seconds back for this
  reason.
- The gate model ends a pending change at ``ConfigChangeTime`` exactly and
  refuses admin writes for ``GATE_LIST_LEN - 1`` engine rounds after it, the
  shortest copy-back. The specification allows the end of pending up to
  ``GATES + 16`` cycles later and a longer copy-back, so ``tb_top.gate_cmd_irq``
  checks the responses and status around ``ConfigChangeTime`` against those
  bounds itself.
- ATS range errors for a scheduler or group index beyond the tables cannot
  be reached at the default sizes, where every index of the field exists.
  They are checked by ``tb_hm_ats`` at its reduced sizes only.
- ``tb_top.scrub_seq_ecc`` accepts one error count per sweep visit or scrub
  that reads a lost recovery row in the window between the rewrites of the
  map and the configuration row, which the pipeline moved a visit into when
  it grew to L = 32. It demanded zero before.
- The rows m67, m69 and m70 of ``hm_reset`` are caught first by the
  assertion that all unit copies of the reset are equal. Whether the port
  checks of the reset tests alone catch a copy one register shorter was not
  tried.
- The envelope forwarding proofs (``hm_envelope.fwd_time``, ``fwd_c4`` to
  ``fwd_e1``, ``make formal``) are bounded, at depths 22 and 27 to 34, with
  the bucket results and time steps cut free, two envelopes, and no code bits
  flipped. The saturation of the whole update (``fv_env_saturation``) is
  checked in simulation only, and the proof rests on the stage lemmas and on
  arithmetic facts about the products that the solver does not check.
- Envelope ECC rules as far as they are tested. ``tb_top.env_ecc`` and
  ``tb_hm_envelope.ecc_inject`` inject single and double errors in the
  envelope row, the envelope state and each member row, with descriptors,
  commits on that member and on another member, a reset and an enabling
  commit, and a lost envelope row of a group that is not enabled.
  ``tb_hm_meter.envelope_ecc`` checks the four member rows that an op on an
  enabled member reports. Not tested: a lost state row found by a disable
  or by a descriptor on a group that is not enabled, the data of a commit or
  reset response in the unit testbench, and a scrub that corrects a row of
  the groups in ``env_ecc`` while the test runs, which the test avoids
  because the model counts such a row once (above).
- The clear of a member latch is tested at its test stage by
  ``tb_top.env_mark_red_clear`` and ``tb_hm_meter.envelope``, with frames 1
  to 3 cycles before the clear and red frames whose sets land in or after
  the cycle in which it acts. Both tests run only with the group enabled
  throughout, which the one-command rule of the specification makes the
  only case.
- ``tb_top.reset_short_pulses`` (resets of 1 to 4 cycles under full
  traffic) also passes with the reset condition of the assertions as it was
  before. The difference between the two conditions shows only on single
  assertions, not in this test.

Design
------

- The full-size synthesis estimate meets 96 MHz by +0.016 ns, on the
  elapsed time into the first product stage of ``hm_envelope``
  (``make synth``). The layout estimates of the unit synthesis of
  ``hm_meter`` and ``hm_envelope`` met with +0.080 ns and +0.091 ns
  (``make pnr``). Synthesis gives up spare time for area up
  to the period, so shorter logic alone widens this margin little.
- A corrected row of the recovery configuration table is written back in the
  first cycle in which no op reads or writes that table. Every frame of a
  mapped stream and every sweep visit reads it, so under traffic that keeps
  every cycle busy with such ops no bound holds for the write-back. The row
  keeps its single-bit error meanwhile, which every reader corrects.

- Each one-port pipeline table and each gate slot RAM holds one corrected
  row for write-back, and a row corrected while another is held replaces
  it. The replaced row is corrected on a later pass, and a row that another
  row replaces on every pass (both failing, with no free cycle of the table
  between their reads) is reported but not corrected.
- A gate's copy-back shares the gate's own engine visits with the entry
  fetches of its schedule, which can take three visits in four at the default
  size. The specification bounds it at 816 visits (1.09 ms after
  ``ConfigChangeTime``) under any load, and the test ``copy_back`` measures
  340 us with the densest schedule and a retrying host (``make test
  ONLY=tb_hm_gate.copy_back``). Admin writes of the gate are refused for that
  long.
- The gate list banks have no guaranteed scrub rate. Their scrubber takes
  only the bank cycles that the engine and the host leave free, so a pass
  takes at least ``2 x GATES x GATE_LIST_LEN x 4`` cycles (0.68 ms at the
  default size) and longer under load.
- A gate restarted after one bad window slot holds its admin state for at
  least 2^18 ns, although its schedule could have carried on.
- A bad octet count read by a frame and by a scrub op within three cycles is
  reported twice.
- A bad admin configuration half drops the frames of its gate even while the
  operational half runs correctly.
- A lost meter state row restarts at ``T_local + 2^10``. After a backward PTP
  step that bound can lie below a time that an op used before the step.
- A lost ATS state row is rewritten with the latest time it could have held,
  2^33 ns after the op for a group and ``D`` (about 39 hours) beyond that for
  a scheduler. Every later frame of that group or scheduler is then
  discarded for its residence time until the host resets the row, which the
  uncorrectable-error interrupt asks for.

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
  row pairs. With one in four IPv6 all 4,096 are placed (23 in the CAM). The
  guaranteed capacity of the specification therefore holds up to one in four
  IPv6 identities.

Layout and sign-off
-------------------

- ``hm_ingress`` misses setup at the slow corner by 0.081 ns on 5 endpoints
  (``make pnr``), from the PTP time input ``i_ptp_sec`` through the op time
  linearization into ``u_lin_op.part_lo_r``. The input keeps the chip budget,
  whose minimum delay of 0 from the clock source puts 1.2 ns of hold buffers
  on the path, and the linearization takes 7.0 ns. A second layout at 65%
  utilization missed by 0.253 ns, so 60% stays. The fix is in the RTL:
  register ``i_ptp_sec`` and ``i_ptp_ns`` in the dispatch cycle and linearize
  the registered copy a stage later, which keeps the time that an op is
  given but moves the time result one stage. A chip budget counted from the
  clock at the registers would also remove the buffers. Neither was done
  here.
- ``hm_sid`` misses setup at the slow corner by 0.028 ns on 2 endpoints
  (``make pnr``), from the reset ``i_rst_n`` into the host response register
  ``u_host.o_rsp``, through 5 ns of hold and repair buffers against a clock
  tree of 2.7 ns. A second layout at 40% utilization missed by 0.404 ns, so
  30% stays. The reset keeps the chip budget in every unit. Registering the
  reset once in the top level, and giving the unit reset inputs the unit
  budget, would remove those buffers. That is a change of the RTL and the
  SDC, and was not made.
- The full-size layout (``make pnr-top``) routes with every net routed and
  no router violation, and meets hold at both corners (+0.146 ns slow,
  +0.070 ns fast) and setup at the fast corner, but misses setup at the slow
  corner by 0.949 ns on 1,506 endpoints. All but four are reached from chip
  inputs (the reset, the PTP time and the host bus), which carry 4 to 8 ns
  of hold buffers for a clock tree of 4.5 ns. The four others lie inside
  units: the configuration decoder of ``hm_seqrec`` (-0.376 ns, a decoder
  output that drives a long wire with the smallest XOR cell), a macro output
  of ``hm_sid`` (-0.010 ns) and a FIFO entry of ``hm_ingress`` (-0.003 ns).
  The RTL of the paths in ``hm_seqrec`` and ``hm_sid`` has been changed since
  (``syn/README.rst``, Full-size layout), and the full-size layout has not
  been made again.
  Every path between two units meets, so the unit budgets of the SDC held
  on this layout. The run has no GDS merge and no equivalence check.
- ``hm_gate`` is laid out with 16 of its 128 gates, at 40% utilization. At
  30% it missed setup by 0.711 ns, on the wires of the engine state row
  from the macro output register through the decoder to ``st_d_r``.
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
- CI is not within 60 minutes on a 2-core machine. A full run of
  ``.ci/run`` on a clean clone took 42.6 minutes of wall time on the 8-core
  machine and 240 CPU minutes (``make ci``), so two cores need at least 120
  minutes. ``make ci`` was not run pinned to two cores on the current tree.
  The coverage run took 130 CPU minutes of that (7,829 s). In the CI run
  before the group builds, with the top-level testbench verilated whole and
  the tiled top-level build included, it took 291. Most of the rest is the formal tasks and the simulator runs of
  ``make test`` and ``make mutants``. Each of the eight group builds of
  ``tb_top`` compiles the design's C++ again, about 600 CPU seconds a group,
  and compiling the design once for all groups was not tried.
- The formal time limits count wall time: 2,000 s for the gate octet tasks
  and 2,400 s for every task. In a run of ``.ci/run`` beside layout jobs on
  the 8-core machine, every task passed, the slowest in 1,267 s
  (``hm_stats.rows2_bmc``) and 1,261 s (``hm_gate_octets.bmc``). On a
  slower or busier machine these two are the first to reach their limits.
  ``hm_gate_octets.prove`` passed in 154 to 408 s in three runs and ran out
  of its 2,000 s in a fourth, on the same model, because the run time of
  its engine (``abc pdr``) varies widely from run to run (65 to 137 s in
  three runs by hand). Its task now races two runs of that engine. That
  lowers the chance of a time-out but does not remove it, and it has not
  been through a full CI run.
- The Verilator build of the whole top-level testbench needed 14 to 20 GB,
  and runs of ``.ci/run`` lost it to the out-of-memory killer. It is now
  built once per group of at most eight tests. In the full run above no
  process passed 2.5 GB. ``make ci`` still runs the coverage after the
  other checks, alone, and has not been tried with the two overlapped.

- The statistics proofs are unbounded only with the SECDED decoders cut free.
  That every word read from a counter RAM is a code word rests on the RAM
  wrapper and the decoder as written, and is checked in simulation and by the
  15- and 13-step bounded runs (``make formal``).
- The meter's time, bucket and configuration forwarding and the gate's
  octet count forwarding are proved bounded only: the meter to 30 cycles
  comparing four bits per field and to 18 cycles on every bit, the gate to 20
  cycles and its decision result to 12 (``make formal``).
- The base case of the top-level order proof (32 steps) reaches no op at the
  end of the pipeline, so a fault there ends as UNKNOWN rather than as a
  trace.
- Two planted faults are waived as equivalent: m20 (reset value of
  ``commit_r``) and m24 (reset value of the ``hold_r`` chain). Their bounded
  miters find no difference in 11 cycles, and the two-copy meter miter does
  not close (``make formal-eq``, outside CI).
- The top-level model does not model the loss of a meter state row, and it
  does not compare host reads of an uncorrectable meter configuration row.
  Both rules are checked only by ``tb_hm_meter``.
- Errors in the gate window, octet count and engine state RAMs are injected
  through hierarchical paths into the RAM models, so those tests run only on
  the flop RAM build. Only the engine state case of the gate recovery has a
  top-level test; the window, count and configuration cases are tested in
  ``tb_hm_gate``.
- The scrub walk is checked only for its order and a constant wrap row.
- No test hits the case in which the divider hands over a result in the
  cycle that the gate engine picks the results of that gate a cycle ahead of
  its visit. A test run with that case left out of the RTL passed, so only
  the assertions on the visit sums would catch a fault there.
- The stuck bits of ``tb_top.scrub_stuck_rows`` are held through the RAM
  models, so that test runs only on the flop RAM build, with no traffic. The
  write-back delay under full load, up to ``SWEEP_PERIOD + 48`` cycles, is
  not tested.
- The descriptor hold checks of the block (``a_desc_stable``) and of the
  testbench (``a_valid_held``) compare the descriptor with a copy taken at
  every edge. Written with ``$stable``, both failed in Verilator two edges
  after a reset with the descriptor held (``tb_top.seq_reset``), while the
  simulator passed them. The cause inside Verilator was not looked into.
- The recovery proofs (``make formal``, ``hm_seqrec.*``) close unbounded for
  the step logic alone (``step``) and for the tick count with ``SEQ_TICK``
  from 95 to 127 only (``prove``). The forwarding is proved bounded: each op
  starts from the row that the previous op on its function left, for ops up
  to five cycles apart (``fwd``, 31 cycles), and the outputs equal the
  reference end to end for 30 cycles (``bmc``). No proof injects ECC errors.
  Longer distances and every error path are checked in simulation only
  (``tb_hm_seqrec``, ``make formal-sim``).
- The take of a change one engine round later after a zero-interval entry is
  specified but not tested, and no test forces a division slower than
  2^17 ns.

Design
------

- The full-size synthesis estimate meets 96 MHz by only 0.060 ns, on a PTP
  time input into the ingress linearization, and the meter multiplier and
  bucket step follow at +0.063 to +0.067 ns (``make synth``). Synthesis gives
  up spare time for area up to the period, so shorter logic alone widens
  this margin little. The recovery step no longer sets it, and the recovery
  unit's layout on the current RTL meets setup with +0.402 ns at the slow
  corner (``make pnr``).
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
  fetches of its schedule, which can take three visits in four at the
  default size. The specification bounds it at 816 visits (1.09 ms after
  ``ConfigChangeTime``) under any load, and the test ``copy_back`` measures
  340 us with the densest schedule and a retrying host. Admin writes of the
  gate are refused for that long.
- The gate list banks have no guaranteed scrub rate. Their scrubber takes
  only the bank cycles that the engine and the host leave free, so a pass
  takes at least 0.68 ms at the default size and longer under load.
- A gate restarted after one bad window slot holds its admin state for at
  least 2^18 ns, although its schedule could have carried on.
- A bad octet count read by a frame and by a scrub op within three cycles is
  reported twice.
- A bad admin configuration half drops the frames of its gate even while the
  operational half runs correctly.
- A lost meter state row restarts at ``T_local + 2^10``. After a backward PTP
  step that bound can lie below a time that an op used before the step.

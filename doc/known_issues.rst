Known issues
============

Each line gives the issue and the reason it stands. Nothing here fails the
per-landing checks. Figures name the make target that measured them.

Sign-off steps not yet run
--------------------------

- Layout (``make pnr``), the equivalence check of the routed netlist, hold
  sign-off, the fast corner and the netlist simulation from an unknown state
  have not been run. The block has no ``pnr`` target yet, because synthesis of
  the full design was the first timing step taken.
- The full-size synthesis meets 96 MHz only by the synthesis tool's layout
  estimate, with +0.18 ns of slack (``make synth``). The unbuffered netlist
  shows -11.3 ns on high fan-out nets (reset, gate RAM addresses) that layout
  is expected to buffer. The SRAM data-in hold time at the slow corner needs
  hold buffers in layout.
- ``make coverage`` is not part of CI. The Verilator build of the top-level
  testbench takes 12 to 19 minutes because the host tasks are inlined into one
  coroutine, which would push CI past its half hour. Its last full run gave
  97.7% of lines and 95.8% of branches. It missed four top-level cover bins,
  which the later test ``tb_top.cover_gaps`` reaches, but the coverage run has
  not been repeated since. The macro tiling of the RAM wrappers is simulated by
  no test, so the target reports a failure.
- The statistics proofs are bounded (15 steps at 2 rows, 13 at 4 rows). Their
  induction did not close. The meter and gate forwarding have no formal proof.

Design
------

- The gate window, octet count and engine state RAMs are not scrubbed. They
  are rewritten by normal operation, and the engine state of a gate on every
  visit, but a row that is not rewritten keeps a correctable error until it is.
- Each pipeline table holds one corrected row for write-back, so a second
  correctable row found by a scrub while one is held is corrected on a later
  pass.
- A lookup that reads several bad SID rows reports one error event, so the
  error counters count one.
- The filter, meter and statistics units merge the error events of their two
  tables through a one-event hold. When both tables report in one cycle while
  an earlier event is still held, one event is not counted. No test reaches
  this.
- ``hm_meter.sv`` (about 700 lines of logic), ``hm_sid.sv`` and
  ``hm_filter.sv`` are above the 600-line guideline and are not yet split.
- A meter state row that cannot be corrected is reinitialized with ``t_last``
  at the op's time, also when the op is an out-of-range descriptor whose time
  is stale.
- A gate list with many zero-interval entries in the middle (unwritten rows)
  costs one engine visit per entry, so at 128 gates the next boundary can be
  fetched late.
- The SID capacity test places 4,096 identities with one in eight IPv6
  (``make test``, ``tb_top.sid_capacity``). With one in four IPv6 the
  testbench's placement (first fit with one move of a narrow entry) placed
  4,047, so the guaranteed capacity for that share is not shown.

Verification
------------

- The top-level testbench sees host commands complete but not their dispatch
  cycle, so the model applies a command at completion and tests keep traffic
  away from a row while its command runs.
- The meter model skips sweep refreshes and relies on their neutrality, which
  the bucket read-back checks. Across a backward PTP step a refresh that
  rebases ``t_last`` before a meter's next frame can give that frame tokens
  the model does not expect, with an estimated chance of about 1 in 10,000 per
  step.
- Two planted faults survive every test and are listed in ``dv/mutants.tsv``
  (``in_ci`` = listed): m18, argued equivalent at the ports with a bound
  assertion in simulation, and m24, a reset value that is overwritten before
  any op can reach the meter. Two more (m19, m20) are waived as equivalent on
  a structural argument and an 11-cycle bounded miter (``make formal-eq``);
  their unbounded proofs did not close.
- A backward PTP step that rewinds a change already taken is built but not
  reached by any test.

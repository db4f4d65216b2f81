# Homam-PSFP

Homam-PSFP is an IEEE 802.1Qci per-stream filtering and policing subsystem
for the ingress of a 12-port TSN bridge (four 10GbE and eight 1GbE ports). It
identifies the stream of every frame descriptor, selects its stream filter,
checks the stream gate at the frame's own timestamp, meters the frame
exactly, alone or in an envelope whose meters share unused tokens by rank
(after MEF 10.3), gives it an IEEE 802.1Qcr ATS eligibility time and runs
IEEE 802.1CB sequence recovery on the frames that pass, returning one
decision per descriptor a fixed 39 cycles after dispatch. It is written in
SystemVerilog for one clock at 96 MHz on IHP SG13G2.

```
 ports 0..11 ──► hm_ingress ──► hm_sid ──┬──► hm_filter ──┬──► hm_meter ◄──► hm_envelope
 (valid/ready)   FIFOs,         hashed    │    filter      │     ▲     │       (ranks C4 to E1)
                 calendar,      ways, CAM │    index, SDU, └─► hm_gate │
                 linearize,               │    block latch             ▼
                 jump sum                 │                        hm_action ──► result
                                          │                         ▲  ▲  │
                                          ├──► hm_ats ──────────────┘  │  └──► hm_stats
                                          └──► hm_seqrec ──────────────┘
 host AXI4-Lite ──► hm_csr ──► table commands (pipeline ops or direct to hm_gate)
 hm_sweep ──► meter refreshes, recovery and ATS visits   scrubber ──► scrub ops   SECDED on every table
```

## Features

- Twelve descriptor ports with valid/ready, a 32-slot dispatch calendar with
  guaranteed slots for every port, the host, the sweep and the scrubber, and
  one op per cycle at a constant latency of 39 cycles from dispatch.
- Timestamp linearization to 64-bit nanoseconds, a range check against the
  local PTP time, and malformed descriptor detection.
- Stream identification (null, source MAC and VLAN, IP with a per-port field
  mask) in a 4-way hashed table of 4 x 2,048 rows with double-wide IPv6
  entries and a 32-entry overflow CAM, and copy-then-delete moves without a
  miss.
- 4,096 x 8 filter-index entries, 1,024 stream filters with the maximum SDU
  check and the latched oversize block.
- 128 stream gates with admin and operational lists of 64 entries, config
  change at an exact cycle boundary with cycle-time extension and truncation,
  base times in the past through a shared divider, PTP step re-sync,
  IntervalOctetMax and both closed latches. Frames are decided at their own
  timestamp against a window of recent boundaries.
- 1,024 meters in nano-bit units, exact to the nanosecond (RFC 2698 and
  CIR/EIR with coupling, color-blind and color-aware, drop-on-yellow,
  mark-all-red), with forwarding so that back-to-back frames on one meter are
  exact, and a shadow commit that applies a rate change at a defined instant.
- Envelopes with token sharing after MEF 10.3 on 256 groups of four meters.
  The meters of an enabled group are ranked 4 to 1 and hand unused committed
  and excess tokens down the ranks, limited by a CIRmax and an EIRmax per
  member, with CF0 passing what rank 1 overflows to the excess chain. An
  envelope is updated only by its own ops, on a timeline that a PTP step
  does not move. The arithmetic is exact, and the saturation of the elapsed
  time and of the products changes no bucket and no color. A group that is
  not enabled meters as four ordinary meters.
- IEEE 802.1CB sequence recovery on 1,024 functions, chosen per stream
  handle: vector and match recovery with a history of 2 to 32, rogue and
  duplicate discard, TakeNoSequence, the recovery reset timer on a
  free-running tick, and latent error detection with exact test and reset
  points. Only frames that pass the filter, gate and meter are judged, and
  two copies of a frame in consecutive cycles are exact through forwarding.
  Sequence generation and tag handling are outside the block.
- IEEE 802.1Qcr ATS eligibility times on 1,024 schedulers in 256 groups,
  chosen per filter: the scheduler state machine in exact integer time units
  of 2^-20 ns with the octet time programmed per scheduler, the residence
  time discard, a free-running ATS time that a PTP step does not move, driven
  out on `o_ats_time`, and forwarding on both rows so that back-to-back
  frames on one scheduler or group are exact. Only frames that pass the
  filter, gate and meter reach ATS, and only frames that ATS passes reach
  recovery. Transmission selection and the queues are outside the block.
- 48-bit per-filter, per-meter, per-recovery-function and per-ATS-scheduler
  counters with atomic read-and-clear.
- SECDED on every RAM with error counters that count every bad row, a log
  and error injection, a scrubber that visits every RAM and writes corrected
  rows back, and a defined recovery from every uncorrectable row.
- AXI4-Lite host interface, indirect table commands and interrupts. The
  register header is `sw/hm_psfp_regs.h`.
- A registered chip boundary: every input lands in a register before any
  logic (descriptor FIFOs, PTP time registers, a register slice on each AXI
  channel), every output leaves from a register, and the reset passes a
  synchronizer and one register per unit, so the internal reset follows
  `i_rst_n` by three cycles in both directions.
- A dispatch trace (`o_disp_valid`, `o_disp_op_valid` and their fields) that
  shows where every descriptor, host command, refresh and scrub enters the
  pipeline, so that the order of every op on a row can be seen at the ports.

The documents are the interface specification (`doc/interface.rst`), the
microarchitecture (`doc/architecture.rst`), the verification plan
(`doc/verification.rst`) and the design review with the test of each finding
(`doc/design_review.rst`).

Release 1.0 plus IEEE 802.1CB sequence recovery, the registered chip
boundary, IEEE 802.1Qcr ATS eligibility times and envelopes with token
sharing. Every feature of the
specification is built and tested. A few error cases are tested only in the
unit testbenches, as listed in the known issues. `doc/known_issues.rst` lists
what is not met, with the best figure reached, and every other open point.

## Use

```
make lint      # Verilator -Wall and slang on the full-size top
make test      # every unit and top-level test in the simulator
make elab      # synthesis elaboration: no latch, loop, undriven or multiply driven net
make mutants   # planted one-line faults that the tests must catch
make ci        # lint, elab, formal, test, mutants and coverage, as CI runs them
make vlt       # the testbenches built and run with Verilator
make formal    # SymbiYosys proofs at small sizes, and their concurrent forms
make synth     # full-size synthesis and timing at the slow corner
make coverage  # line and branch coverage in Verilator
make pnr       # layout and equivalence per unit, full-size netlist simulation (outside CI)
make pnr-top   # full-size layout of the top level (outside CI)
```

`make test`, `make vlt`, `make coverage`, `make elab`, `make synth`, `make
netlist-sim`, `make pnr`, `make pnr-top` and `make ci` need `PDK_ROOT` to
point at the PDK's installation, for the SRAM macro models of the tiled
builds, the libraries of synthesis and the cell models of the netlist
simulation. `make pnr` and `make pnr-top` also need `FLOW_HOME` to
point at the flow folder of OpenROAD-flow-scripts. The full-size design has
over 700,000 cells, so `make pnr` signs off its layout unit by unit: each of
the 16 unit instances of the top level is synthesized, laid out and proved
equal to its RTL on its own, from one configuration (`syn/config.mk`) and
one set of constraints (`syn/hm_psfp.sdc`). `hm_gate` is laid out at a
reduced size of 16 of its 128 gates, and every other unit at the size the top
level gives it. The two instances of `hm_sweep` are laid out at their own
sizes, the scrubber as `hm_scrub`. `make pnr` runs two layouts at a time on 4
cores each (`PNR_JOBS`, `PNR_CORES`), and the largest layout took 3.2 GB.
The full-size design is synthesized and timed by `make synth`. The layout is
described in `syn/README.rst`.

The test command is `make ci`. The tools behind each target, and their
versions, are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sustained descriptor rate, minimum-size frames on all ports, host writing at full rate | 71.4 Mpps, none lost | 71.42 Mpps over 75,904 descriptors with 2,867 host commands, 0 lost, ready never low; with every frame on a recovery function, 71.42 Mpps over 75,904 descriptors with 2,230 host commands, 0 lost; with every frame on an ATS scheduler, 71.42 Mpps over 75,904 descriptors with 2,294 host commands, 0 lost; with every frame on an envelope member, 71.42 Mpps over 75,996 descriptors with 1,858 host commands, 0 lost; pipeline commands at least L + 2 cycles apart | `make test` (`tb_top.line_rate`, `tb_top.line_rate_seq`, `tb_top.line_rate_ats`, `tb_top.line_rate_env`) |
| Latency from dispatch | at most 40 cycles, no variation | 39 cycles in every test, min = max, also asserted in the RTL | `make test` (every `tb_top` test) |
| Sequence recovery results and counters against the model | 0 mismatches | 0 mismatches over two and three paths with loss, reordering within the history, rogue numbers, the wrap from 65535 to 0, history length changes, match recovery, TakeNoSequence, timeouts one tick before and at their tick, latent error points with the sweep shifted, commands under traffic and errors in every recovery table | `make test` (`tb_top.seq_*`, `tb_hm_seqrec.*`) |
| ATS results, eligibility times, counters and state against the model | 0 mismatches | 0 mismatches with frames back to back on one scheduler and on the schedulers of one group from two ports, frames at BucketFullTime and 1 unit before it, E at a + MaxResidenceTime and 1 unit past it, rates of 1 kb/s and 40 Gb/s, bursts up to 2^24 octets, frames longer than the burst, rewrites and resets in flight, the ATS time across its wrap, PTP steps of +7 us, -5 us and ±2 s, single and double bit errors in every ATS table, and ATS with recovery; the model's own checks (octets of every window within max(CBS, longest frame) plus rate times window, order within a group, the residence bound, the rounding) found no violation over 49,288 eligibility times in `line_rate_ats` | `make test` (`tb_top.ats_*`, `tb_top.line_rate_ats`, `tb_hm_ats.*`) |
| Bucket and color mismatches against the model | 0 | 0, also across six PTP steps of 1 to 5 s with the sweep running and with host commands applied at their dispatch | `make test` (`tb_hm_meter.*`, `tb_top.*`, `tb_top.sweep_ptp_steps`) |
| Envelope colors, buckets and counters against the model | 0 mismatches | 0 mismatches with frames back to back on the four ranks of one envelope from four ports, two ports on one member with out-of-order timestamps, caps binding on committed and excess buckets, CF0 with and without CF on each rank, frames equal to the refreshed bucket at every rank, rate rewrites, envelope row commits, enables and disables under traffic, mark-all-red 1 to 8 cycles behind a red frame and beside a clear, PTP steps of ±5 s and of microseconds, zero-octet requests, the sweep beside envelopes, and single and double bit errors in every new table; the model's token balance and green and green-plus-yellow bounds found no violation | `make test` (`tb_top.env_*`, `tb_top.line_rate_env`, `tb_hm_envelope.*`) |
| Frames 1 ns before and at every gate transition | old and new state | old and new state at every probe, config changes, a cut plus a truncation and frames up to 2^10 ns ahead included, also at a taken change that ends the hold after a PTP step landing 1 ns to 1.6 us before it, with the re-sync visit before or after it, or after a restart 1 ns to 1.5 us before it, over seven list shapes | `make test` (`tb_hm_gate.transitions`, `cycle_cut`, `change_timing`, `gate_double_short`, `step_take_lists`, `restart_take_lists`, `tb_top.gate_step_late`, `gate_step_reach`, `gate_restart_reach`) |
| Gate change and re-sync with a host command in every engine visit of the gate, or with neighbour gates taking changes and cancels in every round | `IRQ_GATE_CHANGE` within `GATES + 16` cycles of ConfigChangeTime, ConfigChangeTime known before the reference time, the hold after a PTP step ending at its boundary, every frame against the model | `IRQ_GATE_CHANGE` 12 to 132 cycles after ConfigChangeTime over 16 changes with a refused write or cancel in every visit; ConfigChangeTime known 12 us before the reference time under retried writes and under neighbour churn; the hold ending at its boundary under writes in every visit over four steps; 0 wrong frames; a divider job that waits starts within 150 visits of its gate, asserted in every test | `make test` (`tb_top.gate_cmd_irq`, `gate_cmd_retry`, `gate_cmd_step`, `gate_cmd_churn`, `tb_hm_gate.change_under_writes`, `div_stuck_row`) |
| Stream identities placed and found | 4,096 | 4,096 with one in eight IPv6 (11 in the CAM) and with one in four (23 in the CAM); not met with one in two, see the known issues | `make test` (`tb_top.sid_capacity`, `sid_placement_quarter`, `sid_placement_half`) |
| Clock at the slow corner (1.08 V, 125 C), full size, synthesis | 96 MHz | met by +0.016 ns on the layout estimate of synthesis (latest path: the elapsed time into the first product stage of `hm_envelope`), 712,803 cells of which 127,159 registers, 53.22 mm², 225 SRAM macros | `make synth` |
| Layout per unit at 96 MHz, slow and fast corners | no negative slack, every net routed, no router violation | met in all 16 unit instances of the top level (`hm_gate` at 16 of its 128 gates, the rest at the sizes of the top level), from a clean checkout by plain `make synth` and `make pnr`: every net routed, no router violation, no negative setup or hold slack at either corner, the clock at 10.417 ns with a propagated tree, no port without a minimum and a maximum delay, no timing exception, the GDS merged; least setup slack at the slow corner +0.161 ns in `hm_ingress` and +0.199 ns in `hm_meter`, +0.291 to +0.663 ns in the others; 47.5 minutes, two layouts at a time; see `syn/README.rst` | `make pnr` |
| Routed netlist equal to its RTL | proved per unit | proved for all 16 unit layouts of the same `make pnr` run (`hm_gate` and `hm_csr`, whose RTL holds the x of a `unique case`, with that x taken as a don't care) | `make pnr` |
| Full-size layout at 96 MHz, slow and fast corners | no negative slack, every net routed, no router violation | not met: on the RTL with the registered chip boundary three runs stopped at global route with congestion between the SRAM macros, and the fourth passed global route (0.8% of the die over capacity) but missed setup by 2.27 ns at the slow corner inside `u_seqrec` and was stopped in detailed route with 2,005 violations; after the clock tree of the second run, with wires estimated from the placement, no endpoint failed at either corner (worst setup +0.050 ns, hold +0.011 ns); no routed netlist, GDS or equivalence verdict at full size; see `syn/README.rst` | `make pnr-top` |
| Full-size netlist, one top-level test from X | passes, control outputs known after reset | `tb_top.basic` passes on the synthesized netlist from X: 1,207 descriptors, 0 lost, 0 mismatches, latency 39, control outputs known from the first cycle after the internal reset | `make netlist-sim` |
| Planted one-line faults | 30 caught, at most two waived | 61 caught (9 in the ATS unit and its wiring, 9 in the envelope unit and the banked meter configuration, 2 in the AXI register slice, 4 written by hand in the reset synchronizer and its unit copies, 3 written by hand in the gate's divider order and early pick), 4 proved equivalent, 2 waived; 5 survive and are listed as known issues (m46 in ATS, m53, m55, m59 and m60 in the envelope unit) | `make mutants` (`dv/mutants.tsv`) |
| Formal properties | proved at small sizes | arbiter, ingress, top-level order and latency at L = 39, statistics with the recovery and ATS counters (decoders cut free), the meter's write and response properties, the gate's stray writes, the recovery step and tick, and the ATS time of an op unbounded; the ATS step against a reference step complete at full width (combinational, in six tasks); meter, gate, recovery and ATS forwarding bounded (depths in `formal/README.rst`, the ATS depth covering every older op in flight on both rows) | `make formal` |
| Envelope properties | proved at small sizes | the bucket stage against a reference stage and the saturation argument as stage lemmas at full width, both complete, and the forwarding of `t_last` and of every bucket stage with two envelopes, bounded at depths 22 and 27 to 34. Every task passed (`formal/README.rst`) | `make formal` (`hm_envelope.*`) |
| Line and branch coverage of the RTL | 90% each, also for the recovery, ATS and envelope units alone, every cover point | 99.4% of lines (5,151 of 5,182) and 98.8% of branches (2,020 of 2,045); recovery and ATS units 100% of both, each with the shared configuration read module; envelope unit 99.8% of lines (529 of 530) and 99.6% of branches (234 of 235); 412 of 412 cover group bins hit (26 waived) and 63 of 63 RTL cover properties, from the coverage step of the last full run of `.ci/run` | `make coverage` |
| CI time on a 2-core machine | within 60 minutes | not met in the last runs: 83.3 minutes and 9,680 s of CPU for a full run of `.ci/run` on two cores (`taskset -c 0,1`, clean clone, empty `HOME`, the other six cores idle) of `84c4174`, exit 0, `405 passed, 0 failed`; the same CI steps took 49.4 minutes (`e78fe6b`) and 42.0 minutes (`0ee4f75`) in earlier runs; see the known issues and doc/verification.rst, Run time | `make ci` |

## Known issues

See `doc/known_issues.rst`.

# Homam-PSFP

Homam-PSFP is an IEEE 802.1Qci per-stream filtering and policing subsystem
for the ingress of a 12-port TSN bridge (four 10GbE and eight 1GbE ports). It
identifies the stream of every frame descriptor, selects its stream filter,
checks the stream gate at the frame's own timestamp and meters the frame
exactly, returning one decision per descriptor a fixed 28 cycles after
dispatch. It is written in SystemVerilog for one clock at 96 MHz on IHP
SG13G2.

```
 ports 0..11 ──► hm_ingress ──► hm_sid ──► hm_filter ──┬──► hm_meter ──► hm_action ──► result
 (valid/ready)   FIFOs,         hashed      filter      │       ▲           │
                 calendar,      ways, CAM   index, SDU, └─► hm_gate ─┘       └──► hm_stats
                 linearize                  block latch
 host AXI4-Lite ──► hm_csr ──► table commands (pipeline ops or direct to hm_gate)
 hm_sweep ──► meter refresh ops     scrubber ──► scrub ops     SECDED on every table
```

## Features

- Twelve descriptor ports with valid/ready, a 32-slot dispatch calendar with
  guaranteed slots for every port, the host, the sweep and the scrubber, and
  one op per cycle at a constant latency of 28 cycles from dispatch.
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
- 48-bit per-filter and per-meter counters with atomic read-and-clear.
- SECDED on every table with error counters, a log and error injection, and
  a scrubber that walks the tables and writes corrected rows back.
- AXI4-Lite host interface, indirect table commands and interrupts. The
  register header is `sw/hm_psfp_regs.h`.

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the test plan `doc/verification.rst` and the review
findings with their tests `doc/design_review.rst`.

Layout, the equivalence check of the netlist and the netlist simulation have
not been run yet. `doc/known_issues.rst` lists these and every other open
point.

## Use

```
make lint      # Verilator -Wall and slang on the full-size top
make test      # every unit and top-level test in the simulator
make elab      # synthesis elaboration: no latch, loop, undriven or multiply driven net
make mutants   # planted one-line faults that the tests must catch
make ci        # lint, test, elab, mutants and formal, as CI runs them
make vlt       # the testbenches built and run with Verilator
make formal    # SymbiYosys proofs at small sizes, and their concurrent forms
make synth     # full-size synthesis and timing at the slow corner
make coverage  # line and branch coverage in Verilator
```

The test command is `make ci`. The tools behind each target, and their
versions, are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sustained descriptor rate, minimum-size frames on all ports, host writing at full rate | 71.4 Mpps, none lost | 71.42 Mpps over 75,900 descriptors, 0 lost, ready never low | `make test` (`tb_top.line_rate`) |
| Latency from dispatch | at most 40 cycles, no variation | 28 cycles in every test, min = max | `make test` (every `tb_top` test) |
| Bucket and color mismatches against the model | 0 | 0 | `make test` (`tb_hm_meter.*`, `tb_top.*`) |
| Frames 1 ns before and at every gate transition | old and new state | old and new state at every probe, config changes included | `make test` (`tb_hm_gate.transitions`, `cycle_cut`, `change_timing`) |
| Stream identities placed and found | 4,096 | 4,096 with one in eight IPv6, 11 in the CAM | `make test` (`tb_top.sid_capacity`) |
| Clock at the slow corner (1.08 V, 125 C), full size | 96 MHz | met by +0.18 ns on the layout estimate of synthesis, 358,682 cells, 34.96 mm² of which 28.45 mm² in 135 SRAM macros | `make synth` |
| Planted one-line faults caught | 30, at most two waived | 26 caught, 2 waived as equivalent, 2 survivors listed | `make mutants` (`dv/mutants.tsv`) |
| Formal properties (order, exactly once, bounded wait, counters) | proved at small sizes | ingress and arbiter unbounded, statistics bounded to 13 and 15 steps | `make formal` |
| Line and branch coverage of the RTL | 90% each | 97.7% lines, 95.8% branches (before the last top-level test was added; the RAM macro tiling is not simulated) | `make coverage` |

## Known issues

See `doc/known_issues.rst`.

Stream gates
============

hm_gate keeps the control lists of every gate, runs each gate's schedule in a
background engine, and decides every frame against a short window of the
schedule that the engine has already worked out. The engine writes the window
and the pipeline only reads it, so a frame never waits for the schedule and
the schedule never waits for a frame. The unit is split into these modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``hm_gate``
     - List banks, arbitration of the list RAMs, response and ECC event merge
   * - ``hm_gate_engine``
     - Round-robin visits, engine state and configuration RAMs, write-back,
       per-gate flags
   * - ``hm_gate_sequence``
     - First visit stage: configuration and status commands, step re-sync,
       divider jobs and results, change completion
   * - ``hm_gate_boundary``
     - Later visit stages: cycle rule, boundary choice, list bank access for
       fetch and copy-back, next engine state
   * - ``hm_gate_window``
     - Window RAM, ring pointers, slot encode and decode
   * - ``hm_gate_decide``
     - Boundary compares, slot selection, octet counts, closed latches, latch
       clear
   * - ``hm_gate_div``
     - Shared radix-4 divider for ConfigChangeTime and the step restart time
   * - ``hm_gate_host``
     - Direct host commands: list reads and writes in free bank cycles, the
       rest handed to the engine
   * - ``hm_gate_pkg``
     - Engine state and visit types shared by the engine modules

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_init_busy``, ``i_init_idx``, ``i_init_done``
     - in
     - 1, 16, 1
     - Table init, registered once inside the unit (see below)
   * - ``i_op``, ``i_flt``
     - in
     - ``op_t``, ``flt_res_t``
     - Op and filter result at stage 16
   * - ``i_local_ns``
     - in
     - 64
     - Linearized local time, aligned with ``op.local_ns`` at stage 2
   * - ``i_ptp_step``
     - in
     - 1
     - Step strobe, aligned with ``i_local_ns``
   * - ``i_cmd``, ``i_cmd_direct``
     - in
     - ``cmd_t``, 1
     - Host command, held until ``o_rsp``, and the start pulse of a direct one,
       which also samples the reference time of a change
   * - ``o_gate``
     - out
     - ``gate_res_t``
     - Gate result, registered at stage 23
   * - ``o_rsp``
     - out
     - ``cmd_rsp_t``
     - One response per command, zero when not valid
   * - ``o_ecc``
     - out
     - ``ecc_evt_t``
     - Corrected and uncorrectable errors
   * - ``o_evt_latch``
     - out
     - 1
     - A closed latch went from clear to set
   * - ``o_evt_change``
     - out
     - 1
     - A config change completed

The init inputs are registered once because they fan out to the write port
of every RAM, so the unit finishes init one cycle after ``i_init_done`` rises.
An op in that first cycle reads the window while the last init row is written.
That is safe, because every row below ``GATES`` has been written by then and a
write to the row being read is forwarded by the RAM. The assertions check only
that no read runs ahead of the init index.

Window
------

Every gate has a ring of eight slots. A slot holds a boundary time and the
state that starts there: gate state, IPV and its valid bit, the octet maximum
of the entry and the two latch enables of the configuration in force. It also
holds the state before the boundary, which is used when a frame is older than
every slot. The engine appends one slot per write at the gate's ring pointer
and moves the pointer on. The pointer lives in flops beside the RAM, and a
read in the cycle of an append sees the new pointer together with the slot
that the RAM forwards.

The engine appends the next boundary of a gate when it lies less than 2^17 ns
ahead of the local time and fewer than three appended boundaries lie ahead,
which it tells from the third latest appended time. With intervals of a few
microseconds this keeps three boundaries ahead after every visit and at least
five behind, which covers the 4.4 us of timestamp lag plus the pipeline. The
cut at the cycle end and the truncation at a config change give at most two
short intervals in a row, so one boundary is still ahead when both have passed
before the next visit. A gate whose next boundary is further away than 2^17 ns
has none ahead until it comes within reach, which is correct because the
state in force holds until then.

The 2^17 ns reach is below the 2^18 ns reference allowance of a config
change. A boundary appended before ``CMD_CHANGE`` therefore lies before the
reference time, and while ConfigChangeTime is not yet known no boundary at or
after the reference time is appended. No boundary beyond ConfigChangeTime is
ever in the window, so none has to be replaced when the cycle rule cuts the
cycle.

The ring slot number is the tag of an entry run. Each slot also has a fresh
flag in flops, set when the engine writes the slot and cleared by the first
frame counted in it. A frame that finds the flag set starts from a count of
zero, so a reused slot never inherits the count of its previous run.

Decision pipeline
-----------------

A frame is decided when it is a descriptor that passed the filter stage
(``gate_valid`` set, no ``sdu_fail``, ``blocked`` or ``ecc_err``, not
malformed) and its gate number is below ``GATES``. Every other op passes with
``pass`` set and changes nothing. The frame's time is ``time_ns``, or
``local_ns`` when the op is out of range.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 16
     - Op and filter result arrive, window row read issued
   * - 18
     - Window row out of the RAM, counter row read issued
   * - 19
     - Window row decoded and registered, eight signed compares ``t - b >= 0``
   * - 20
     - Compare mask registered, latest match in ring order selected, room
       left under the octet maximum computed
   * - 21
     - Counters decoded, count chosen, limit and latch checks, latch and
       fresh flag updates at the end of the cycle
   * - 22
     - Counter write, result register
   * - 23
     - ``o_gate``

The latest boundary at or before ``t`` is the last set bit of the compare mask
read in ring order from the oldest slot. Slots left behind by a backward step
may hold later times, but they sit at the old end of the ring and lose to any
newer match. When no slot matches, the state before the oldest slot applies
and no octet maximum is checked.

The checks run in the order of the drop reasons: an uncorrectable window row,
or an uncorrectable counter that the frame needs, gives ``REASON_ECC``; a set
latch gives ``REASON_GATE_LATCH``; a closed state gives
``REASON_GATE_CLOSED`` and sets the invalid-receive latch when the slot's
``inv_rx_en`` is set; a count that would pass the octet maximum gives
``REASON_OCTETS`` and sets the octets latch when ``octets_en`` is set. A frame
that passes adds its length to the run's count (saturating at 2^32 - 1) and
gets the slot's IPV when the slot has one.

Octet counts and forwarding
---------------------------

The counters sit in a two-port RAM with one row per gate and one 32-bit
counter per slot, each with its own code. The row is read at stage 18 and the
count is used at stage 21, so the three ops decided in the three cycles before
may have written the row after the read. We keep those three writes (gate,
slot, count) in a history, and the count of a frame is, in this order:

#. zero when the slot's fresh flag is set,
#. the newest history entry for the same gate and slot,
#. the counter read from the RAM.

A write in the cycle of the read is covered by the RAM's own forwarding. The
limit check compares the count against the room (octet maximum less frame
length) worked out at stage 20, which keeps the add off the one-cycle
recurrence. The latches are flops written at the end of stage 21, so the next
frame of the gate sees a latch that the frame before it set. A latch clear
(``CMD_CLEAR`` on ``TBL_GATE_ST``) is an ``OP_HOST`` op that clears both
latches of ``cmd.index`` at stage 21 and answers at stage 22, with
``CERR_INDEX`` for an index of ``GATES`` or more.

Gate engine
-----------

The engine visits gate ``v`` in cycle ``v`` of a round of
``max(GATES, 16)`` cycles, so every gate is visited every 1.33 us at the
default size. A visit is a pipeline with one gate per stage.

.. list-table::
   :header-rows: 1

   * - Visit stage
     - Module
     - Work
   * - 0
     - ``hm_gate_engine``
     - Engine state and configuration rows read
   * - 3
     - ``hm_gate_sequence``
     - Rows decoded. Host command, switch-over time reached, step, divider
       result and job, status
   * - 4
     - ``hm_gate_boundary``
     - ``CycleStart + OperCycleTime``, ConfigChangeTime less ``CycleStart``,
       compares against the local time, the reach and the reference time
   * - 5
     - ``hm_gate_boundary``
     - End of the current cycle by the cycle rule, boundary chosen, list bank
       read or copy-back access
   * - 7
     - ``hm_gate_boundary``
     - List entry out of the RAM
   * - 8
     - ``hm_gate_boundary``
     - Entry decoded, boundary and next engine state computed
   * - 9
     - ``hm_gate_engine``
     - Engine state and configuration written back, window slot appended,
       per-gate flags updated, host response

The engine state of a gate is held apart from the window, so the engine never
reads the window.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``chg``, ``chg_time``
     - Change state (none, waiting for the divider, dividing, known, taken
       into the window, rewound by a backward step) and the reference time or
       ConfigChangeTime
   * - ``sync``
     - Step re-sync state, the restart time is kept in ``cycle_start``
   * - ``force_hold``
     - Append a hold boundary at the next visit (after a step)
   * - ``cycle_start``
     - Start of the current cycle
   * - ``next_start``, ``idx``
     - Start time of entry ``idx``, the next entry to begin
   * - ``cur``
     - State after the last appended boundary
   * - ``w1``, ``w2``, ``w3``
     - Times of the last three appended boundaries
   * - ``copying``, ``copy_idx``, ``copy_full``, ``copy_buf``
     - Copy-back position and the entry in transit

The engine schedules a gate from one configuration, the operational row
until the change is taken and the admin row from the take on. The admin row
cannot change while a change is pending, so it is the new configuration. The
operational row and ``oper_valid`` are only written when the change
completes. A gate runs its list when that configuration exists and has
``enable`` set, and it is not waiting for a step restart. Otherwise it holds
the admin state of that configuration, or of its admin configuration when it
has none, and the engine appends a hold boundary at the local time whenever
that state (or a latch enable) differs from ``cur``.

For a running gate the end of the current cycle is worked out at every visit:
it is ConfigChangeTime when that is known and at most
``CycleStart + OperCycleTime + OperCycleTimeExtension``, and
``CycleStart + OperCycleTime`` otherwise. Entry ``idx`` is the next boundary
while ``idx < list_len``, ``next_start`` is before the cycle end and before
``CycleStart + OperCycleTime``. An entry with an interval of zero that is not
the last of the list is passed over without a slot, because the next entry
starts at the same time and replaces it. Such entries come from list rows that
were never written, which init leaves at zero. Without the skip a run of three
of them would fill the boundaries kept ahead with one time, and the gate would
have none ahead once that time had passed. Otherwise the cycle end is the next boundary:
either a new cycle with entry 0, or the change. This gives the last entry's
hold, the cut at the cycle end, the extension of the last entry and the
truncation, and it applies the cycle rule both at each cycle start and as soon
as ConfigChangeTime is known. A cancel simply drops the change, and the next
visit works out the old cycle end again.

Host access to the list RAM
---------------------------

Each list bank is a one-port RAM of ``GATES x LIST_LEN`` entries
(``gate_entry_t`` with an 8-bit code). A per-gate flag says which bank is
operational, and the switch-over flips it. In every cycle the engine decides
at visit stage 5 whether it reads a bank (entry fetch or copy-back read) or
writes one (copy-back write). ``hm_gate_host`` issues a list read or write on
the bank that the command addresses in the first cycle that the engine leaves
that bank free, and answers a read three cycles later. While a list command
waits, the engine makes no copy-back access. Without this a config change on
every gate keeps both banks busy with copy-back for about 85 us and starves
the host. Entry fetches keep their priority. An admin list write is refused
with ``CERR_PENDING`` while the gate's change is pending or its copy-back
runs.

Configuration and status commands (``TBL_GATE_CFG`` read, write, change and
cancel, ``TBL_GATE_ST`` read) are served in the engine's visit of the
addressed gate, so they see and change the engine state in one place. A visit
that serves a write, change or cancel makes no schedule step, which is why a
cancel and the taking of ConfigChangeTime into the window can never happen in
the same visit. Such a command completes within ``max(GATES, 16) + 10``
cycles.

Config change
-------------

``CMD_CHANGE`` is refused with ``CERR_PENDING`` while a change is pending or
the copy-back runs, and with ``CERR_RANGE`` when the admin configuration has a
cycle below 16,000 ns or a list length outside 1 to ``LIST_LEN``. Otherwise
the visit stores the reference time and queues the gate for the divider.

The reference time is the local time plus 2^18 ns, taken in the cycle of the
``i_cmd_direct`` pulse that starts the command and not in the visit that
serves it. The command may wait up to one round for that visit, and a cycle
boundary that falls inside the wait would otherwise move ConfigChangeTime by
a whole cycle depending on the gate's place in the round. A PTP step while the
command waits replaces the sampled value with the step reference, which is
what the re-sync visit gives every change that is already pending. The change then goes through these steps:

#. A later visit hands the job to the divider when it is free. The divider
   finds the remainder of ``ref - AdminBaseTime`` by ``AdminCycleTime``, two
   dividend bits per cycle with the largest of one, two or three cycles
   subtracted, and returns ``ref + (cycle - rem)``, or ``ref`` when the
   remainder is zero, or ``AdminBaseTime`` when that is not before ``ref``. A
   job takes 36 cycles.
#. The result waits in a four-entry buffer for the visit of its gate, so the
   divider starts the next job meanwhile. A visit picks every entry of its
   gate. 256 jobs (a change on every gate followed by a step) finish in about
   100 us. That is inside the 2^17 ns between the step reference and the
   earliest take, so the take never waits for the divider.
#. While the change is queued or dividing, no boundary at or after the
   reference time is appended, because the change may cut the cycle before
   it.
#. When the cycle end is the change, the engine appends the change boundary
   with entry 0 of the admin bank (or the admin hold state when the new
   configuration is disabled), flips the bank flag and marks the change as
   taken. This is the visit at which ConfigChangeTime lies less than 2^17 ns
   ahead and at most two appended boundaries lie before it. From here on
   operational list reads return the new list through the bank flag,
   ``TBL_GATE_ST`` returns the admin row as the operational configuration,
   and a cancel is refused with ``CERR_TOO_LATE``.
#. At the first visit with the local time at or after ConfigChangeTime the
   change completes: ``o_evt_change`` pulses, the pending flag clears, the
   admin row is copied into the operational one, ``oper_valid`` is set and
   the copy-back starts. It copies one entry per visit from the operational
   bank to the admin bank, one read and one write in different banks, and
   takes ``LIST_LEN + 1`` visits.

PTP step
--------

``i_ptp_step`` stores the step reference (local time plus 2^18 ns), advances a
step epoch and flags every gate. Each gate re-syncs at its next visit, also
when that visit serves a command, and appends a hold boundary at the local
time at the next visit without a command. A running gate queues a restart
job, which finds the first ``OperBaseTime + N x OperCycleTime`` at or after
the step reference, and holds until that boundary, where entry 0 starts.

The re-sync visit treats the change by its state:

- Queued, dividing or known: requeued with the step reference. A change that
  the visit's own command issued or cancelled is left alone.
- Taken, with ConfigChangeTime reached (a forward step): the change
  completes in this visit, and the restart job runs on the new
  configuration.
- Taken, with ConfigChangeTime still ahead (a backward step): the change is
  rewound. It keeps its time and stays taken for cancels and reads, but the
  schedule goes back to the old configuration and the old list, which is
  still in the other bank. The cycle rule takes the change again as for a
  known change, and it completes when the local time reaches it. A gate
  that never had an operational configuration therefore holds its admin
  state until then.

Divider results carry the epoch of their job, and a result from before the
step is dropped. A visit that was already in the pipeline when the step came
makes no schedule step and sets no running flag, because its times were
worked out against the old local time. A status read in the re-sync visit
shows the state after the re-sync.

ECC
---

.. list-table::
   :header-rows: 1

   * - RAM
     - Type
     - Rows x bits
     - Code
   * - List bank (x2)
     - 1P
     - ``GATES x LIST_LEN`` x 77
     - per entry, 69 + 8
   * - Window
     - 2P
     - ``GATES`` x 944
     - per slot, 110 + 8
   * - Octet counters
     - 2P
     - ``GATES`` x 312
     - per counter, 32 + 7
   * - Engine state
     - 2P
     - ``GATES`` x 492
     - per row, 482 + 10
   * - Configuration
     - 2P
     - ``GATES`` x 304
     - per half (admin, operational), 143 + 9

Single-bit errors are corrected on every read. Errors are reported on
``o_ecc`` with these tables and indexes: window and counter rows and the
engine state as ``TBL_GATE_ST`` with the gate, configuration rows as
``TBL_GATE_CFG`` with the gate, list entries as ``TBL_GATE_ADMIN`` or
``TBL_GATE_OPER`` with ``gate x LIST_LEN + entry``. Only window and counter
errors affect a frame. A bad counter heals when its slot is next written,
because the fresh flag makes the next count start from zero. ``cmd.inject``
is applied to host list writes and admin configuration writes. Init writes
zero rows, whose code is zero, to every RAM and row below its depth, and the
engine starts with ``i_init_done``.

Assertions
----------

- Every running gate (operational list, enabled, no change pending, not
  waiting for a step restart, next boundary within reach) has a slot ahead of
  the local time in its window in every cycle. The engine drops the running
  flags on a step.
- A running gate has its next boundary ahead of the local time at every visit,
  and every appended entry or cycle boundary lies ahead of it. Visits that a
  step overtook are left out of both.
- After every append, at most three window slots of the gate lie ahead of the
  local time. The slot times are kept beside the RAM for the check, and a
  step marks them all stale, because a backward step leaves old boundaries
  ahead.
- The divider takes a job only when idle, and a result is picked only in a
  visit.
- The count used by every frame equals a reference count kept from the
  decisions alone, which checks the forwarding.
- One response per command, responses are zero when not valid, and a list
  bank has one user per cycle.

Known limits
------------

- A frame older than every slot of its window, or one that reads the oldest
  slot while the engine rewrites it, is resolved with the stored state before
  the oldest slot and without an octet maximum.
- The engine appends one boundary per visit. When several boundaries before
  ConfigChangeTime come within reach in one visit (short intervals after a
  cut), the change is taken one or two visits after the visit that the rule
  names.
- ``o_evt_change``, the end of pending and the copy-back follow at the first
  visit after ConfigChangeTime, or at the re-sync visit after a forward step.
- Each skipped zero-interval entry takes one visit. A long run of them can
  delay the next boundary by that many rounds, past the two intervals that
  the engine normally has in hand.
- With truncation right after a cut, ConfigChangeTime can be taken about 2 us
  before it rather than 4 us.
- After a step the old schedule stays in force until the gate's next visit
  (at most one round).
- Configuration and status commands can take up to ``GATES + 10`` cycles,
  which is above 128 cycles at the default size.
- Two ECC events in one cycle from the same source keep only one.

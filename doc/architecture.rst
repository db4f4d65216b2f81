Homam-PSFP microarchitecture
============================

Every op passes one in-order pipeline. An op is a frame descriptor, a host
table command, a refresh of the sweep or a scrub access. The ingress
picks at most one op per cycle from the port FIFOs and the other requesters,
and every later stage takes one op per cycle and never stalls. A unit receives
the op in a fixed stage and hands it on in a fixed stage, so the result of a
descriptor leaves exactly 39 cycles after its dispatch. The stage numbers live
in ``hm_pkg`` (``ST_OP``, ``ST_SID_OUT``, ``ST_FLT_OUT``, ``ST_GATE_OUT``,
``ST_ENV_FIRST``, ``ST_MTR_OUT``, ``ST_ACT_OUT``, ``ST_ATS_OUT``,
``ST_SEQ_OUT``, ``LATENCY``), with ``ENV_STAGES`` for the envelope
wavefront.

::

   ports 0..11 --> hm_ingress --> hm_sid --> hm_filter --+--> hm_meter --> hm_action --> result
   host (AXI) ---> hm_csr ---^       |                   |     ^       ^      ^  ^    |
   hm_sweep ------------------^      |                   +--> hm_gate  |      |  |    +--> hm_stats
                                     |                   +--> hm_envelope     |  |
                                     |                   +--> hm_ats ---------+  |
                                     +--------------------> hm_seqrec -----------+
   (ops and results flow left to right. hm_envelope works beside hm_meter,
   takes the group rows from it and the jump sum from hm_ingress, and its
   verdict replaces the meter's for a member of an enabled group. hm_action
   hands each op with its pass bit to hm_ats and then to hm_seqrec)

Pipeline
--------

Stage ``s`` is the cycle in which the op is held in the registers of that
stage, counted from dispatch (stage 0, ``o_disp_valid`` high).

.. list-table::
   :header-rows: 1

   * - Stages
     - Unit
     - Work
   * - 0
     - ``hm_ingress``
     - Dispatch register, key descriptor to ``hm_sid``
   * - 1 to 2
     - ``hm_ingress``
     - Timestamp and local time linearization, range and malformed checks
   * - 1 to 8
     - ``hm_sid``
     - Key register, hashes into the way address, way read and ECC, compare,
       select, handle out
   * - 8 to 16
     - ``hm_filter``
     - Filter-index read and ECC, filter configuration read and ECC, SDU check
       and blocked latch
   * - 16 to 23
     - ``hm_gate``
     - Window read, boundary compares, octet count and closed latches
   * - 16 to 33
     - ``hm_meter``
     - State and banked configuration read, time step, refill products,
       bucket step with the gate result of stage 23, write-back at 25, own
       verdict delayed to 32 and merged with the envelope's, out at 33
   * - 16 to 33
     - ``hm_envelope``
     - Envelope configuration and state read, envelope time step at 19,
       sixteen products at 20 to 22, the wavefront of eight bucket stages at
       24 to 31, write-back and verdict at 32, command response at 33 (``J``
       and the step window are taken at stage 2)
   * - 16 to 36
     - ``hm_ats``
     - Scheduler and group configuration read, state read, the ATS step on
       frames that passed, outcome register (the op's ATS time is taken at
       stage 2)
   * - 8 to 38
     - ``hm_seqrec``
     - Recovery map read with the handle, configuration and state read, the
       recovery step on frames that ATS passed, outcome register
   * - 33 to 34
     - ``hm_action``
     - Merge by reason priority, PSFP result register
   * - 36 to 37
     - ``hm_action``
     - ATS outcome merged
   * - 38 to 39
     - ``hm_action``
     - Recovery outcome merged, result register
   * - 39 to 44
     - ``hm_stats``
     - Counter read-modify-write after the result

Host commands on pipeline tables travel as ops of kind ``OP_HOST``. Each unit
decodes such an op from the command bus of ``hm_csr``, which holds the bus up
to the cycle in which ``hm_stats`` decodes the op (stage ``ST_CMD_LAST``).
The gate lists, configurations and status are served by ``hm_gate`` directly,
in cycles its engine leaves free.

RAMs
----

Every RAM is an ``hm_ram_1p`` or ``hm_ram_2p`` wrapper. Arrays of more than
4,096 bits map to IHP SG13G2 SRAM macros in synthesis, and every macro output
is registered with no logic in front, so a read takes two cycles and the SECDED
decode a third. The sections below give each unit's tables, macros, code
layout and forwarding paths.

Chip boundary and reset
-----------------------

Every chip input lands in a register before any logic other than a write
enable, and every chip output is driven straight from a register. We keep to
this because the full-size layout puts 4 to 8 ns of hold buffers behind the
chip inputs, which leaves no time for logic on those paths.

.. list-table::
   :header-rows: 1

   * - Port
     - First or last register
   * - ``i_desc[p]``, ``i_desc_valid[p]``
     - FIFO entry (written whenever ready is high) and FIFO pointer and count
       in ``hm_ingress_fifo``
   * - ``o_desc_ready[p]``
     - ``ready_r`` in ``hm_ingress_fifo``
   * - ``i_ptp_sec``, ``i_ptp_ns``, ``i_ptp_step``
     - ``ptp_sec_r``, ``ptp_ns_r``, ``ptp_step_r`` in ``hm_ingress``
   * - ``i_axi_*``, ``o_axi_*``
     - ``hm_axil_slice`` of each channel in ``hm_csr``
   * - ``o_disp_*``
     - Stage 0 registers of ``hm_ingress``
   * - ``o_res_*``
     - Result register of ``hm_action``
   * - ``o_irq``
     - ``irq_r`` in ``hm_csr``
   * - ``i_rst_n``
     - First stage of ``hm_sync``

The reset passes ``hm_reset``. Its ``hm_sync`` instance takes ``i_rst_n``
through two stages, and ``hm_reset`` then registers one copy for each unit
instance of ``hm_psfp`` (``unit_rst_n``, indexed by the ``RST_*`` constants of
the top level). All copies load the last synchronizer stage at the same edge,
so every unit enters and leaves reset in the same cycle, three cycles after
``i_rst_n``. The copies carry a ``keep`` attribute, so synthesis does not join
them and the layout can place each one near its unit. ``hm_sync`` is the only
synchronizer in the design, so a library cell can take its place.

The last synchronizer stage also leaves ``hm_reset`` as ``rst_next_n``. It is
the value that every copy takes at the next edge, and ``hm_ingress`` and
``hm_csr`` take it beside their own copy. The descriptor ready registers and
the chip-facing ready and valid registers of the host slices load from it, so
they are low in every cycle of internal reset without any gate between the
reset and the port. The host readies rise in the first cycle after the
internal reset. The descriptor readies wait for the end of initialization.

The synchronizer stages and the copies have no reset of their own. They start
low in simulation, so a simulation starts in reset. Synthesis drops that start
value, and in silicon the first three cycles after power-up run from an
unknown state until the reset arrives.

Ingress and shared building blocks
----------------------------------

``hm_ingress`` is where every op enters the pipeline. Each of the twelve ports
writes its descriptors into its own FIFO, a slot calendar picks one requester
per cycle, and the chosen op leaves two cycles later with its time converted
to a 64-bit nanosecond count and checked against the local time.

Ingress
~~~~~~~

The unit holds twelve ``hm_ingress_fifo`` instances, one ``hm_arbiter`` and
two ``hm_linearize`` instances. One linearizer converts the op time and the
other converts the local time in every cycle, so both come out with the same
delay. We count cycles from dispatch, which is the cycle in which the op sits
in the stage 0 register.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
     - Outputs
   * - -1
     - The arbiter sees the FIFO non-empty flags (registers) and the host,
       sweep and scrub requests, and grants at most one. The granted FIFO is
       popped and its head goes into the stage 0 register through a one-hot
       AND-OR mux. A sweep or scrub index is taken with its grant. The PTP
       inputs of this cycle go into their own registers.
     - ``o_host_gnt``, ``o_sweep_gnt``, ``o_scrub_gnt`` (combinational)
   * - 0
     - Dispatch. The registered PTP time is sampled and both linearizers form
       their partial sums. The malformed test, the three seconds comparisons
       and the nanosecond difference are formed from the descriptor register.
     - ``o_disp_valid``, ``o_disp_port``, ``o_disp_op_valid``,
       ``o_disp_op_kind``, ``o_disp_op_index``, ``o_key_kind``, ``o_key_desc``
   * - 1
     - The linearizers add their partial sums. The window test runs on the
       registered comparisons.
     -
   * - 2
     - The op is complete.
     - ``o_op``, ``o_local_ns``, ``o_ptp_step``, ``o_evt_malformed``,
       ``o_evt_range``, ``o_env_jump``, ``o_env_window``

``o_local_ns`` always equals ``o_op.local_ns``. Both come from the PTP
inputs of cycle -1, and ``o_ptp_step`` is the ``i_ptp_step`` of cycle -1,
delayed to line up with them. ``o_disp_op_valid`` has a register of its own,
loaded with a grant to the host, sweep or scrubber, so that every dispatch
output leaves from a register.

Port FIFOs
^^^^^^^^^^

Each FIFO holds ``FIFO_DEPTH`` descriptors of 533 bits in flops. A push is
``i_desc_valid[p]`` and ``o_desc_ready[p]`` in the same cycle. Ready is a
register computed from the occupancy after this cycle's push and pop and from
``rst_next_n``. The unit takes ``i_init_done`` into a register of its own
(``init_done_r``), which alone enables the FIFOs and the arbiter, so that the
input reaches no logic. Ready is thus high from the second cycle after
``i_init_done`` rises for as long as the FIFO will have room, and low in
every cycle of internal reset. The
non-empty flag is registered the same way. A descriptor accepted in cycle
``c`` can be dispatched in ``c+2`` at the earliest.

The entry at the write pointer is free whenever ready is high, so it is
written in every such cycle, and only the write pointer and the count wait for
valid. Each entry has its own registered write enable (``load_r``), loaded
with the next ready and write pointer. Neither valid nor ready then reaches
the enables of the wide entries, which the full-size layout missed by 3 ps
when ready and valid gated them.

The default depth of four is enough for a port that keeps to its line rate.
The top-level testbench fails a test if ready is ever low on such a port
after initialization.

Dispatch calendar
^^^^^^^^^^^^^^^^^

The calendar has 32 slots, one per cycle, grouped in five frames of 6, 6, 7, 6
and 7 slots. Every frame starts with ports 0 to 3, so each 10GbE port owns
five slots at most seven apart (15.0 M slots per second against its 14.88 Mpps).
The host owns two slots, 13 and 19 apart.

.. list-table::
   :header-rows: 1

   * - Slots
     - Owners in slot order
   * - 0 to 5
     - P0, P1, P2, P3, host, P4
   * - 6 to 11
     - P0, P1, P2, P3, P5, P6
   * - 12 to 18
     - P0, P1, P2, P3, P7, host, P8
   * - 19 to 24
     - P0, P1, P2, P3, sweep, P9
   * - 25 to 31
     - P0, P1, P2, P3, P10, scrubber, P11

The table is the ``CALENDAR`` parameter of ``hm_arbiter``, one byte per slot
holding the requester number of ``hm_pkg`` (ports 0 to 11, then ``REQ_HOST``,
``REQ_SWEEP`` and ``REQ_SCRUB``). The rules are:

- The owner of the current slot is granted when it requests.
- Otherwise the slot goes to the first requester at or after a round-robin
  pointer over all 15 requesters, and the pointer moves past it. The pointer
  only moves on such a spare grant.
- No slot is left idle while anyone requests.
- Every request is masked while the enable is low. The ingress drives it
  from ``init_done_r``, so grants start in the cycle after ``i_init_done``
  rises.

Linearization
^^^^^^^^^^^^^

``hm_linearize`` computes ``sec x 10^9 + ns`` modulo 2^64 without a
multiplier, using

``10^9 = 2^30 - 2^26 - 2^23 + 2^21 - 2^18 - 2^16 - 2^14 + 2^11 + 2^9``

The first stage registers two partial sums. One holds the five upper terms.
The other holds the four lower terms plus the nanoseconds, minus 2^13 when
``i_lag`` is set. The second stage adds them. Host, sweep and scrub ops take
their time from the local time with the lag applied, and descriptors use
their own timestamp.

Envelope timeline
^^^^^^^^^^^^^^^^^

The ingress keeps the jump sum ``J`` of the specification in a 64-bit
register, zero after reset. In the cycle that ``o_ptp_step`` marks, it adds
the local time of that cycle less the local time of the cycle before, both
as the linearizer gives them, so the envelope time ``T_local - J`` stands
still for that cycle. The step window of the envelopes is worked out beside
it: on a strobe the envelope time is stored as the base, and the window stays
open while the envelope time less the base is below 2^13 (an unsigned 64-bit
compare). ``o_env_jump`` and ``o_env_window`` leave with the op at stage 2,
for its own dispatch cycle.

Range and malformed checks
^^^^^^^^^^^^^^^^^^^^^^^^^^

With ``dsec = t_sec - l_sec`` and ``dns = t_ns - l_ns`` (33 bits, signed), the
offset ``t - T_local = dsec x 10^9 + dns`` lies in ``[-2^13, 2^10]`` only in
three cases:

- ``dsec = 0`` and ``-2^13 <= dns <= 2^10``
- ``dsec = 1`` and ``dns <= 2^10 - 10^9``
- ``dsec = -1`` and ``dns >= 10^9 - 2^13``

This holds because ``|dns| < 10^9`` for a well-formed descriptor. Stage 1
registers the three seconds comparisons and ``dns``, and stage 2 compares
``dns`` with constants.

A malformed descriptor (port field, ``ns >= 10^9``, ``sec >= 2^34`` or length
zero) is not range checked. It leaves with ``in_range`` set and raises only
``o_evt_malformed``.

Other ops leave with these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Host
     - Sweep and scrub
   * - ``in_range``
     - 1
     - 1
   * - ``malformed``
     - 0
     - 0
   * - ``port``, ``length``, ``pcp``, ``dei``
     - 0
     - 0
   * - ``index``
     - 0
     - The index taken with the grant

RAM wrappers
~~~~~~~~~~~~

Every RAM in the design sits behind ``hm_ram_1p`` or ``hm_ram_2p``. Both take
``DEPTH`` and ``WIDTH`` as parameters and use ``i_rst_n`` only in their
assertions.

.. list-table::
   :header-rows: 1

   * - Port
     - ``hm_ram_1p``
     - ``hm_ram_2p``
   * - Read
     - ``i_re``, ``i_addr``, ``o_rdata``
     - ``i_re``, ``i_raddr``, ``o_rdata``
   * - Write
     - ``i_we``, ``i_addr``, ``i_wdata``, ``i_wmask``
     - ``i_we``, ``i_waddr``, ``i_wdata``, ``i_wmask``

The behaviour at the ports is the same in every build:

- A read issued in cycle ``c`` shows its row on ``o_rdata`` in cycle ``c+2``.
  The macro output arrives in ``c+1`` and the wrapper's output register in
  ``c+2``. ``o_rdata`` then holds the row until the data of the next read
  arrives.
- A write changes only the bits selected by ``i_wmask``.
- ``hm_ram_1p`` must not see a read and a write in the same cycle. An
  assertion checks it.
- In ``hm_ram_2p``, a read of the row written in the same cycle returns the
  new data on the mask bits and the old row on the others. The macros have no
  collision logic, so the wrapper carries a collision flag, the write data and
  the mask beside the read and merges them after the output register. The
  gate window, whose writes hold at most two distinct slot values, clears
  the parameter ``FORWARD`` and does this merge itself with two slots in
  place of the row.
- Arrays are never initialized. The init engine writes every row after reset.

In simulation the array is behavioral. In synthesis (``SYNTHESIS`` defined) an
array of 4,096 bits or fewer stays in flops, and a larger one is tiled in depth
and width from a single IHP SG13G2 macro shape. The wrapper picks the shape of
least total macro area from the datasheet figures, among the shapes that have
bit masks:

- Single port: 64 x 64, 256 x 8/16/32/48/64, 512 x 8/16/32/64,
  1024 x 8/16/32/64, 2048 x 64 and 4096 x 8/16.
- Two port: 256 and 512 x 8/16/32, 1024 x 16/32. Port A writes and port B
  reads.

Some choices at the default sizes:

.. list-table::
   :header-rows: 1

   * - Array
     - Shape
     - Tiles
   * - SID way, 2,048 x 232 (1P)
     - 2048 x 64
     - 4 wide
   * - Filter index, 4,096 x 128 (1P)
     - 2048 x 64
     - 2 deep, 2 wide
   * - Gate list bank, 8,192 x 77 (1P)
     - 4096 x 16
     - 2 deep, 5 wide
   * - Meter state, 1,024 x 187 (2P)
     - 1024 x 32
     - 6 wide

The width is padded with masked-off bits. ``A_DLY`` is tied to 1 and the BIST
pins are tied off. Every macro output goes straight into its register because
the macros take up to 9.4 ns from clock to data at the slow corner. The bank
select of a deep array is an AND-OR mux after those registers, driven by the
registered read bank.

The macros are instantiated in ``hm_ram_1p_tile`` and ``hm_ram_2p_tile``.
Without ``SYNTHESIS`` these modules hold behavioral macro models, and defining
``HM_RAM_TILES`` in simulation builds the synthesis tiling from them, so the
tiling and the forwarding can be simulated before synthesis.

SECDED code
~~~~~~~~~~~

``hm_ecc_enc`` and ``hm_ecc_dec`` are combinational and take any ``DATA_W``.
The code has ``CODE_W = hm_pkg::ecc_code_w(DATA_W)`` bits:

- ``code[CODE_W-2:0]`` are the Hamming check bits. Check bit ``j`` sits at
  position ``2^j`` and the data bits fill the other positions in order, from
  position 3 up.
- ``code[CODE_W-1]`` is the overall parity of the data and check bits, so the
  XOR of every data and code bit is zero.

Rows are stored as ``{code, data}``, so ``ECC_INJECT`` flips code bits 0 and 1.

.. list-table::
   :header-rows: 1

   * - Decoder output
     - Asserted for
     - ``o_data``
   * - ``o_corr``
     - A single error in the data or the code
     - Corrected
   * - ``o_uncorr``
     - A double error, or a syndrome that points outside the word
     - Raw data

Error log
~~~~~~~~~

``hm_ecc_log`` takes the event of every source and adds each ``corr`` and each
``uncorr`` flag of a cycle to two 32-bit counters, which wrap. It keeps the
event of the lowest-numbered source that reports in a cycle as the last
error. Its outputs are registers, so a cycle's events show in the next cycle.

Init counter
~~~~~~~~~~~~

``hm_init`` holds ``o_busy`` high with ``o_idx`` at 0 during reset and in the
first cycle after it (cycle 0). It then counts ``o_idx`` up to ``ROWS-1``, one
row per cycle. In cycle ``ROWS`` it drops ``o_busy`` and raises ``o_done``,
which stays high until the next reset.

Assertions
~~~~~~~~~~

We check these properties in every simulation:

- FIFO overflow, underflow, occupancy range and the non-empty flag
- ready low while the FIFO is disabled or full, until init ends and in every
  reset cycle, and the entry enables at the write pointer while ready is high
- one grant per cycle, grants only to requesters, the slot owner served, no
  idle slot while anyone requests, and the pointer range
- no grant before init, and every host, sweep and scrub grant requested
- a port FIFO is only popped while it holds a descriptor
- events only with a descriptor op, and never both at once
- RAM address ranges and no one-port read with a write
- the last logged event is an error
- the init counter range, busy and done never together, and done held

The port side is covered by assumptions: valid and the descriptor are held
until ready.

Verification
~~~~~~~~~~~~

The ingress is exercised by every top-level test, which checks the order and
contents of every result, the fixed latency from dispatch and ready at line
rate. The ingress has no unit testbench. The RAM wrappers have a testbench
of their own, ``tb_hm_ram``, which runs every shape of the design in the
flop and the tiled build.

Stream identification (hm_sid)
------------------------------

The unit turns a descriptor into a stream handle in a fixed eight-stage
pipeline. It builds the key in the dispatch cycle, hashes it into four row
addresses, reads the four ways and compares the CAM in the op's own stage 2,
corrects the rows, compares, selects and registers the result in stage 8
(``ST_SID_OUT``). Every op, whatever its kind, takes the same path, so the op
leaves with its result and the unit never stalls.

The unit is split into these modules. ``hm_sid`` keeps the ports, the key
stage, the hashes and the op pipeline, and passes each module the stage
registers it needs.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``hm_sid``
     - Key source, row addresses, op decode, op and key pipeline, CAM, match
       and result
   * - ``hm_sid_key``
     - Port configuration, function by frame class, field mask and key layout
   * - ``hm_sid_hash``
     - CRC row hash of one way
   * - ``hm_sid_ways``
     - The four way RAMs, write data and code, enables and addresses, SECDED
       decode and the decoded-row register
   * - ``hm_sid_match``
     - Narrow and pair compare of the four rows
   * - ``hm_sid_select``
     - Match register, candidate priority and multi-hit
   * - ``hm_sid_ecc``
     - Error counts and logged event, capture and write-back of a row
       corrected by a scrub
   * - ``hm_sid_host``
     - Command decode, command pipeline, host row capture and response
   * - ``hm_sid_cam``
     - The 32-entry overflow CAM

Pipeline
~~~~~~~~

Stage numbers count from dispatch. A register "at stage n" holds the op
during cycle n.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work in the cycle
     - Registered at its end
   * - 0
     - Key source select (descriptor, or the lookup data of a host op), port
       configuration, function by frame class, key layout and field mask
     - Key (368 bits), port, function on, default handle
   * - 1
     - Four CRC row hashes, and the command row with its select taken from
       the command bus
     - Hash of every way, command row and its select, each in its own
       register
   * - 2
     - Way address (hash or command row, or the scrub index), op decode from
       ``i_op`` and the command bus, way read or write, CAM compare or write
     - Read enables, op class, CAM match vector
   * - 3
     - Macro access. CAM summary: first match, its handle, OR of the
       matching handles and of their complements
     - Macro output register, CAM summary
   * - 4
     - SECDED decode of the four rows
     - Decoded rows, correctable and uncorrectable flags per way
   * - 5
     - Narrow and pair compare, ECC event select, capture of a host row read
     - Match bits, row handles, ``o_ecc``
   * - 6
     - Candidate priority and multi-hit
     - Hit, handle, location, multi-hit
   * - 7
     - Default handle, result and command response
     - ``o_op``, ``o_sid``, ``o_rsp``, ``o_evt_multi_hit``

The op (``op_t``) is carried from stage 2 to stage 8. Only its valid bit and
the control bits of the unit are reset, so ops in flight are dropped by reset.

Tables
~~~~~~

Each way is one ``hm_ram_1p`` of ``ROWS`` words of 232 bits: the 223-bit
``sid_way_row_t`` in bits [222:0] and its 9-bit code above it. Code bit 8 is
the overall parity and bits [7:0] are the Hamming check bits of
``hm_ecc_enc``. At the default size the wrapper builds every way from four
2,048 x 64 macros (24 bits unused), so the unit holds 16 macros. A read in
stage 2 gives its row in stage 4, and the decoder output is registered in
stage 5.

The CAM is 32 entries of ``sid_cam_row_t`` (393 bits) in flops, packed so that
synthesis does not take it for a memory. Only the valid bits are reset.

We write in stage 2 only. A host write uses its own slot, so a write and a
read never meet on a way, and a descriptor dispatched after a write sees it.
The CAM handles are read in stage 3, one cycle after the compare. That is safe
because the only writer is a host op in stage 2, whose write lands at the end
of that cycle, after the older op has read the handles.

Key and hashes
~~~~~~~~~~~~~~

The key layout follows the specification: a narrow key has its function code
at K[183:182] and its fields right aligned, a wide key (IP function on an IPv6
frame) has K[367:365] set. An IP key on a frame of class other takes the low
32 address bits, as an IPv4 frame does. A port number of 12 or more has every
function off and no default handle.

The CRC is linear in the key, so each row bit is a constant XOR mask over the
key plus the contribution of the 0xFFFFFFFF seed. The masks are computed at
elaboration from the polynomial, and only the low ``log2(ROWS)`` bits are
built, 11 XOR trees of about 184 inputs per way (8 to 9 levels of XOR2).

Match and select
~~~~~~~~~~~~~~~~

- A row takes part only when it was read by a lookup. An uncorrectable row
  takes part with its raw bits, so a host lookup shows what the row holds.
- The odd way compares its key half with K[367:184] when the row is wide and
  with K[183:0] otherwise, so each way needs a single 184-bit comparator.
- Candidates are taken in the order pair 0/1, way 0, way 1, pair 2/3, way 2,
  way 3, then CAM by index. A pair gives the even row's handle and location.
- Two matches differ when some handle bit is one in one match and zero in
  another. We OR the matching handles and their complements (the CAM does it
  for its 32 entries in stage 3), and a multi-hit is any bit set in both.
  Equal handles in two places are therefore no multi-hit.

Host commands
~~~~~~~~~~~~~

Commands on ``TBL_SID_WAY`` and ``TBL_SID_CAM`` act when their host op reaches
stage 2 and are answered in stage 8 with exactly one response.

.. list-table::
   :header-rows: 1

   * - Command
     - Action in stage 2
     - Response data
   * - Way write
     - Row ``index mod ROWS`` of way ``index / ROWS``, code XOR ``inject``
     - Zero
   * - Way read
     - Read of that row
     - Corrected row
   * - Lookup
     - Full lookup of the ``desc_t`` in the data
     - ``sid_lookup_t``
   * - CAM write
     - Entry ``index``
     - Zero
   * - CAM read
     - None, the entry is read in stage 7
     - Entry

The command data is 512 bits wide and ``desc_t`` is 533, so the data holds
every field but the sequence number fields and the port, which lead the
struct. A lookup therefore takes its port from
``CMD_INDEX[3:0]``. On a miss the lookup returns handle zero, as it reports
table matches only, and a lookup raises no multi-hit event.

An op that the unit does not support on its tables is answered with
``CERR_OP`` and changes nothing. The host interface refuses such commands
before they are issued, so this is a guard only.

ECC and initialization
~~~~~~~~~~~~~~~~~~~~~~

Every row that an op reads is decoded and a correctable error is corrected.
A descriptor that read an uncorrectable row gets ``sid_res_t.ecc_err`` and no
handle, not even the default, because its identity cannot be trusted. The
multi-hit flag of such a descriptor is still given. Every op reports in stage
6 the number of correctable and of uncorrectable rows it read (up to four),
and logs the uncorrectable row of the lowest way, or else the corrected row
of the lowest way. The index of the logged row is ``way x ROWS + row``.

While ``i_init_busy`` is high, row ``i_init_idx`` of every way is written with
an empty row and its code, and every CAM entry is cleared. The init select
sits after the encoder, so it is off the XOR trees.

Timing
~~~~~~

An early synthesis of the unit alone at the slow corner (1.08 V, 125 C),
run by hand with 3 ns of input delay on every input before the unit budgets
existed, met 10.42 ns with about 1.1 ns to spare in the layout estimate. The
latest paths were the macro output into the wrapper register, then the
command bus into the macro enables (stage 2) and into the key register
(stage 0). The unit had about 94,000 cells, 18,500 of them flops, and 16
macros. The synthesis step of ``make pnr-block-hm_sid`` gives the current
figures.

Stream filter, result merge and statistics
------------------------------------------

These notes describe ``hm_filter``, ``hm_action`` and ``hm_stats`` (with its
``hm_stats_rmw`` pipelines). Cycle numbers count from dispatch (cycle 0), and a
stage number is the cycle in which a register holds the op.

Stream filter
~~~~~~~~~~~~~

``hm_filter`` receives the op and the identification result in stage 8 and
registers the op, the delayed identification result and ``flt_res_t`` in
stage 16. Two one-port tables are read in sequence, each at its own fixed
stage, so a lookup and a host access of the same table never meet.

``hm_filter`` keeps the command decode, the op pipeline, the response and the
ECC join. The index stage (stages 8 to 11) is ``hm_filter_idx``, with
``hm_filter_scrub`` for the scrub of an index row. The configuration stage
(stages 11 to 16) is ``hm_filter_cfg``, which holds the filter table, the SDU
check, the stream blocked latch and the result register. Both take the stage
numbers of ``hm_filter`` as parameters and check at elaboration that they fit
the RAM latency.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 8
     - Index read issued at row ``handle``, or a host index read or masked write
   * - 9
     - Macro access
   * - 10
     - RAM output register, entry select by ``pcp`` (or the command's index)
       and SECDED decode
   * - 11
     - Decoded entry registered, filter table read or host write issued
   * - 12
     - Macro access
   * - 13
     - RAM output register and SECDED decode
   * - 14
     - Decoded configuration registered, SDU compare
   * - 15
     - Stream blocked latch read, set and clear, result formed
   * - 16
     - ``o_op``, ``o_sid``, ``o_flt``, ``o_rsp`` and ``o_evt_blocked`` registered

Only an ``OP_DESC`` op that is not malformed and carries a handle below
``HANDLES`` reads the index table. A descriptor whose entry is invalid, or
whose entry names a filter at or above ``FILTERS``, gets ``filter_valid`` clear.
Every other op passes with ``o_flt`` all zero.

Tables
^^^^^^

.. list-table::
   :header-rows: 1

   * - Table
     - Rows x width
     - Layout
     - Macros (default size)
   * - Filter index
     - ``HANDLES`` x 128
     - Entry ``pcp`` at bits ``16 pcp + 15 : 16 pcp``, each entry 11 data bits
       and 5 code bits above them
     - 4 x ``RM_IHPSG13_1P_2048x64`` (2 deep, 2 wide)
   * - Filter configuration
     - ``FILTERS`` x 41
     - ``filter_cfg_t`` in bits 33:0, 7 code bits above
     - 3 x ``RM_IHPSG13_1P_1024x16``
   * - Stream blocked latch
     - ``FILTERS`` x 1
     - Flops
     - None

Each index entry carries its own code, so a host write of one entry is a
masked write of 16 bits and never reads the row. Init writes whole rows with
the code of zero data while ``i_init_busy`` is high.

Stream blocked latch
^^^^^^^^^^^^^^^^^^^^

The latch is read, set and cleared in stage 15 only. An op one cycle behind on
the same filter therefore sees the value written by the op ahead of it, and a
``CMD_CLEAR`` applies to exactly the ops dispatched after it. A descriptor
sets the latch when its filter is known, its configuration decoded without an
uncorrectable error, the SDU check failed, ``block_en`` is set and the latch
was clear. ``o_evt_blocked`` pulses with that descriptor's result. The frame
that sets the latch reports ``sdu_fail`` with ``blocked`` clear, and every later
frame of the filter reports ``blocked``.

Host commands
^^^^^^^^^^^^^

The command is decoded in stage 8, and the decode (table, error) travels with
the ``OP_HOST`` op. ``i_cmd`` is stable until the response, so later stages read
the op code, index and data from it directly. Index reads and writes act in
stage 8, filter reads and writes in stage 11, the latch clear in stage 15. The
response is registered in stage 16 for every command on ``TBL_FILTER_IDX`` and
``TBL_FILTER``, including refused ones.

.. list-table::
   :header-rows: 1

   * - Check, in order
     - Error
   * - Op not read or write (index table), not read, write or clear (filter table)
     - ``CERR_OP``
   * - Index at or above ``HANDLES x 8`` or ``FILTERS``
     - ``CERR_INDEX``
   * - Written entry valid with ``filter_id`` at or above ``FILTERS``, or written
       configuration naming a gate at or above ``GATES`` or a meter at or above
       ``METERS``
     - ``CERR_RANGE``

The range checks only matter at reduced sizes, because at the default sizes
every id fits its table.

ECC
^^^

A descriptor decodes only the entry it selects. A correctable error is
corrected and reported. An uncorrectable error in the index entry gives
``filter_valid`` clear and ``ecc_err`` set. An uncorrectable error in the
configuration row gives ``filter_valid`` set with ``ecc_err`` set, and clears
``gate_valid``, ``meter_valid``, ``sdu_fail`` and ``blocked``, so the gate and the
meter ignore the frame. Host reads are decoded and reported in the same way
and return the decoder's data. ``cmd.inject`` is XORed into code bits 1:0 of
every host write. The identification result's ``ecc_err`` passes through in
``o_sid``. A frame carrying it does not set the blocked latch, because it is
dropped with ``REASON_ECC``.

Events are reported with the table's own index (``handle x 8 + pcp`` or the
filter). The index and configuration events of two different ops fall in the
same cycle when the ops are three cycles apart. ``hm_ecc_join`` adds the
counts of both tables and logs one of the two rows, the uncorrectable one
when there is one, so no error goes uncounted.

Result merge
~~~~~~~~~~~~

``hm_action`` takes every unit result in stage 33 and forms the PSFP result
and the counter update in one cycle. Both are registered in stage 34
(``ST_ACT_OUT``), where the op and the pass bit of the result go to
``hm_ats`` (``o_op_act``, ``o_act_pass``). They are delayed to stage 36
(``ST_ATS_OUT``) and merged there with the ATS outcome ``i_ats`` of the same
op. In that stage the op and the pass bit after ATS go to ``hm_seqrec``
(``o_op_ats``, ``o_ats_pass``). The merged result is delayed to stage 38
(``ST_SEQ_OUT``), merged there with the recovery outcome ``i_seq`` and
registered in stage 39. Every op is passed on in ``o_op``. Only ``OP_DESC``
gives a result and filter, meter and ATS updates, while the recovery part of
the update may also come from an ``OP_SWEEP`` op.

.. list-table::
   :header-rows: 1

   * - Term
     - Definition
   * - ECC
     - ``ecc_err`` of identification, filter, gate or meter
   * - Filter pass
     - ``filter_valid`` with ``blocked`` and ``sdu_fail`` clear
   * - Gate pass
     - No gate, or the gate's ``pass``
   * - Colored
     - Filter pass, gate pass, ``meter_valid`` and ``metered``

The reason is the first of: malformed, ECC, blocked, SDU, the gate's reason
(filter pass, gate present, gate not passed), red (colored red), yellow
(colored yellow with ``drop``), otherwise none. IPV is the gate's IPV when the
frame passed a present gate whose entry has one, and ``pcp`` otherwise. DE is
set for a frame colored yellow, otherwise ``dei``. Malformed and ECC-dropped
frames always take ``pcp`` and ``dei``, and a malformed frame has no handle.

A frame with a filter (and not malformed) increments matching. When it also
has no ECC error, it increments passing or not passing when it passed the
filter stage (no gate counts as passing), passing SDU or not passing SDU, red
when colored red, and the meter's color counter when colored.

ATS only judges a frame whose PSFP result is a pass, so in stage 36 its drop
can only turn a pass into a drop, with the reason of ``i_ats``
(``REASON_RESIDENCE`` or ``REASON_ECC``). A pass takes ``elig_valid`` and
``elig_time`` from ``i_ats``, and the ATS counter update ``i_ats.upd`` is
copied into the update. Recovery only judges a frame that is still a pass,
so in stage 38 its drop can only turn a pass into a drop, with the reason of
``i_seq``, and then clears ``elig_valid`` and ``elig_time``. ``recovered`` is
copied from ``i_seq``. The filter and meter increments are those formed in
stage 33, and the ATS increments those of stage 36, so a frame that ATS or
recovery drops still counts as passed in the filter and meter counters, and
one that recovery drops after ATS passed it counts as passed by ATS. The
recovery counter update ``i_seq.upd`` is copied into the update unchanged,
for sweep ops too.

Statistics
~~~~~~~~~~

``hm_stats`` receives the update and the op in stage 39 and feeds four
read-modify-write pipelines, one each for filter rows, meter rows, recovery
function rows and ATS scheduler rows. An update may touch one row of each in
the same cycle. A counter command is an op of its own and never carries an
update. A recovery update holds every counter of its function, so all of them
change in one read-modify-write and a read-and-clear never sees part of a
frame's counts.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - 0
     - 39
     - Read issued
   * - 1
     - 40
     - Macro access
   * - 2
     - 41
     - RAM output register, SECDED decode, hazard compare against stages 3 to 5
   * - 3
     - 42
     - Row select (forwarded or read), clear, add
   * - 4
     - 43
     - Row registered, encoded and written
   * - 5
     - 44
     - ``o_rsp`` registered; stages 5 and 6 keep the rows written before

.. list-table::
   :header-rows: 1

   * - Table
     - Rows x width
     - Layout
     - Macros (default size)
   * - Filter counters
     - ``FILTERS`` x 298
     - Counter ``k`` at bits ``48 k + 47 : 48 k``, 10 code bits above bit 287
     - 10 x ``RM_IHPSG13_2P_1024x32``
   * - Meter counters
     - ``METERS`` x 153
     - Color ``c`` at bits ``48 c + 47 : 48 c``, 9 code bits above bit 143
     - 5 x ``RM_IHPSG13_2P_1024x32``
   * - Recovery counters
     - ``SEQ_FUNCS`` x 394
     - Counter ``k`` at bits ``48 k + 47 : 48 k``, 10 code bits above bit 383
     - 13 x ``RM_IHPSG13_2P_1024x32``

The lost counter adds ``upd.lost`` (up to 31) through the ``ADD_SLOT`` and
``ADD_W`` parameters of ``hm_stats_rmw``, and every other counter adds its
``inc`` bit. The error reports of the filter and meter pipelines are joined
by one ``hm_ecc_join``, those of the recovery and ATS pipelines by a second,
and a third joins the two sums, so the four tables reach the error log in the
same cycle. A recovery counter event names ``TBL_SEQ_CNT`` with index
``f x 8``.

Forwarding
^^^^^^^^^^

An op reads its row in stage 0 and writes it in stage 4. The writes of the
three ops ahead of it land after its read (the write in the same cycle as the
read is returned by the two-port wrapper). The rows written by those ops are
kept in stages 4, 5 and 6, and the op in stage 3 takes the newest of them that
matches its row, or the RAM row when none does. The row compares are done in
stage 2 and registered, so stage 3 only selects and adds (a 48-bit increment
per counter).

Every op writes its row back. A read writes the same row, a read-and-clear
writes it with the counter zeroed, and an update writes the incremented row.
An update one cycle after a read-and-clear therefore counts from zero, and an
update one cycle before it is included in the value returned.

ECC
^^^

Only a row taken from the RAM is checked, because a forwarded row has just
been written with a fresh code. A correctable error is corrected, written back
and reported. An uncorrectable row is taken as zero before the op's own
increment or clear, written back with a valid code and reported. A read of
such a row returns zero. ``cmd.inject`` applies to the write of a
read-and-clear, which is the only host write of these tables. Events carry
``filter x 8`` or ``meter x 4`` as index. The filter and meter pipelines share
one ``hm_ecc_join``.

Verification
~~~~~~~~~~~~

Three self-checking testbenches drive each unit alone, with expected values
from a sequential model in the bench. The filter bench covers entry select by
``pcp``, wildcards, invalid entries and handles, the SDU check with and without
``block_en``, the latch set and cleared under back-to-back traffic, refused
commands, single and double flips on both tables, and a reset under traffic.
The statistics bench runs random updates on four rows with counter commands
in between, a read-and-clear at every offset inside a burst on one row, flips
on both tables and a reset under traffic. The action bench compares random
unit results against the merge rules. All three pass in the simulator and in
Verilator with assertions on. Counter wrap at 2^48 is not exercised.

Stream gates
------------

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
   * - ``hm_gate_scrub``
     - Walk over both list banks in free bank cycles
   * - ``hm_gate_slot_scrub``
     - Scrub check, hold and write-back of one window or octet count slot
   * - ``hm_gate_pkg``
     - Engine state and visit types shared by the engine modules

Ports
~~~~~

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
     - ``ecc_rep_t``
     - Counts of corrected and uncorrectable rows, one of them logged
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
~~~~~~

Every gate has a ring of ten slots. A slot holds a boundary time and the
state that starts there: gate state, IPV and its valid bit, the octet maximum
of the entry and the two latch enables of the configuration in force. It also
holds the state before the boundary, which is used when a frame is older than
every slot. The engine appends one slot per write at the gate's ring pointer
and moves the pointer on, from slot 9 back to slot 0. The pointer lives in
flops beside the RAM, and a read in the cycle of an append sees the new
pointer together with the slot that the window forwards. The window, not
the RAM wrapper, forwards a write of the read's cycle: it keeps the written
slot, its index and, for a write of the whole row, the value of the other
slots, two slots in place of the ten that the wrapper would carry.

The engine appends the next boundary of a gate when it lies less than 2^17 ns
ahead of the local time and one of these holds:

- fewer than three appended boundaries lie ahead, which the engine tells from
  the third latest appended time,
- the latest appended boundary lies less than the lead ahead of the local
  time. The lead is 2^10 ns plus ``3 x max(GATES, 16) + 16`` cycles, which is
  5,191 ns at the default size.

The first rule keeps three boundaries ahead while the intervals are long. The
second one is needed for short intervals. The cut at the cycle end and the
truncation at a config change give at most two short intervals in a row, so
three boundaries can fall within 2 ns. For a cycle of 16,001 ns made of
2,000 ns entries with the change 1 ns after a cycle start, they are
``C + 16,000``, ``C + 16,001`` and ``C + 16,002``. They count as three
boundaries ahead, so the first rule alone stops appending until they have
passed, and a frame at ``C + 18,002`` dispatched at ``C + 17,100`` would find
no slot later than ``C + 16,002``. The three boundaries take three visits to
append, and the lead keeps the latest appended boundary at least 2^10 ns
ahead of the local time until the third append lands. A frame at the far end of the range ahead therefore finds every
boundary up to its timestamp.

A visit that serves a configuration write, change or cancel appends as well,
from the state after the command. Without that, back-to-back commands on one
gate would let its window fall behind the local time.

The lead is below three intervals of 2,000 ns, so at most six slots lie ahead
after an append and at least four lie behind. Six lie ahead only when both
short intervals do, and then the four behind span at least three full
intervals. In every case the slots behind cover at least 6 us before the
local time. That is above the 4.4 us from timestamp to dispatch plus the 14
cycles by which the local time at the window read is ahead of ``T_local``, so
every frame that keeps to that bound is resolved with its exact state and
octet count. A frame older than
the oldest slot gets the state in force just before that slot and no octet
maximum. A gate whose next boundary is further away than 2^17 ns has none
ahead until it comes within reach, which is correct because the state in
force holds until then.

The 2^17 ns reach is below the 2^18 ns reference allowance of a config
change. A boundary appended before ``CMD_CHANGE`` therefore lies before the
reference time, and while ConfigChangeTime is not yet known no boundary at or
after the reference time is appended. No boundary beyond ConfigChangeTime is
ever in the window, so none has to be replaced when the cycle rule cuts the
cycle.

The ring slot number is the tag of an entry run. Each slot also has a fresh
flag in flops, set when the engine writes the slot, for the frames that read
the row from then on, and cleared by the first frame counted in it. A frame that finds the flag set starts from a count of
zero, so a reused slot never inherits the count of its previous run.

Decision pipeline
~~~~~~~~~~~~~~~~~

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
     - Window row decoded and registered, ten signed compares ``t - b >= 0``
   * - 20
     - Compare mask registered, latest match in ring order selected, room
       left under the octet maximum computed
   * - 21
     - Counters decoded, count chosen, limit and latch checks, latch updates
       and fresh flag clear at the end of the cycle
   * - 22
     - Counter write, result register
   * - 23
     - ``o_gate``

The latest boundary at or before ``t`` is the last match in ring order from
the oldest slot. The ring runs from the oldest slot up to slot 9 and on from
slot 0, so the highest match below the oldest slot wins, and the highest
match at or above it wins when there is none below. This needs no modulo
adder. Slots left behind by a backward step may hold later times, but they
sit at the old end of the ring and lose to any newer match. When no slot
matches, the state before the oldest slot applies and no octet maximum is
checked.

A slot index has four bits and ten valid codes. The selection keeps a
one-hot copy of the chosen slot beside its index, and every read of a slot
array by index (the chosen slot's state, octet maximum, count and flags, the
state before the oldest slot, and the slot of a scrub check) is an AND-OR
over the ten slots. A spare code then reads zero in simulation and in the
netlist alike, where a plain indexed read would give X in one and any value
in the other.

The checks run in the order of the drop reasons: an uncorrectable window row,
or an uncorrectable counter that the frame needs, gives ``REASON_ECC``; a set
latch gives ``REASON_GATE_LATCH``; a closed state gives
``REASON_GATE_CLOSED`` and sets the invalid-receive latch when the slot's
``inv_rx_en`` is set; a count that would pass the octet maximum gives
``REASON_OCTETS`` and sets the octets latch when ``octets_en`` is set. A frame
that passes adds its length to the run's count (saturating at 2^32 - 1) and
gets the slot's IPV when the slot has one.

Octet counts and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counters sit in a two-port RAM with one row per gate and one 32-bit
counter per slot, each with its own code. The row is read at stage 18 and the
count is used at stage 21, so the three ops decided in the three cycles before
may have written the row after the read. We keep those three writes (gate,
slot, count) in a history, and the count of a frame is, in this order:

#. zero when the slot's fresh flag is set,
#. the newest history entry for the same gate and slot,
#. the counter read from the RAM.

A write in the cycle of the read is covered by the RAM's own forwarding.

The fresh flags must describe the row that the frame read at stage 16, not
the row as it stands at stage 21. An engine write therefore sets its fresh
flags through a delay of four cycles, at the end of the cycle in which the
first frame that read the row in the write's own cycle reaches stage 20, so
they are seen by exactly the frames that read the rewritten row. A frame
that clears a flag in the cycle of such a set read the row before the write,
and the set wins. A frame that read a row before a flush therefore counts
against its old run and writes that count back, and the first frame that
read the flushed row starts every run from zero. The delay costs four
registers of the write's gate, slot and kind.

The limit check compares the count against the room (octet maximum less frame
length) worked out at stage 20, which keeps the add off the one-cycle
recurrence. The latches are flops written at the end of stage 21, so the next
frame of the gate sees a latch that the frame before it set. A latch clear
(``CMD_CLEAR`` on ``TBL_GATE_ST``) is an ``OP_HOST`` op that clears both
latches of ``cmd.index`` at stage 21 and answers at stage 22, with
``CERR_INDEX`` for an index of ``GATES`` or more.

Gate engine
~~~~~~~~~~~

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
       result and job, status. The visit sums from the decoded row
   * - 4
     - ``hm_gate_boundary``
     - Visit sums registered, compares against the local time, the reach and
       the lead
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
     - Re-sync state. The reference time waits in ``cycle_start`` for the
       divider, and the restart time is kept there once known
   * - ``force_hold``
     - Append a hold boundary at the next visit (after a step or a restart)
   * - ``flush``
     - The next append is written into every window slot (after a step or a
       restart)
   * - ``cycle_start``
     - Start of the current cycle
   * - ``next_start``, ``idx``
     - Start time of entry ``idx``, the next entry to begin
   * - ``cur``
     - State after the last appended boundary
   * - ``w1``, ``w2``, ``w3``
     - Times of the last three appended boundaries
   * - ``copying``, ``copy_idx``, ``copy_full``, ``copy_buf``
     - Copy-back position and the entry in transit. While a change is
       pending, ``copy_buf`` holds entry 0 of its list from the first take
   * - ``copy_yielded``
     - The copy-back left its last access to a waiting host list command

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
``CycleStart + OperCycleTime``. Otherwise the cycle end is the next boundary:
either a new cycle with entry 0, or the change. This gives the last entry's
hold, the cut at the cycle end, the extension of the last entry and the
truncation, and it applies the cycle rule both at each cycle start and as soon
as ConfigChangeTime is known. A cancel simply drops the change, and the next
visit works out the old cycle end again.

The sums and compares that stage 4 needs (``visit_sums_t``) are worked out at
stage 3 from the decoded row and the divider results, not from the visit's
result. On the visit's result they followed a 64-bit compare of the local
time (switch-over reached) and the muxes of the command, step and result
logic, and the difference ConfigChangeTime less ``CycleStart`` was the
latest path of the full-size synthesis and missed by 0.12 ns in the gate
layout. Each value is used only in some states, and in those its inputs come
from few sources, which are chosen by signals from registers:

.. list-table::
   :header-rows: 1

   * - Value
     - Used when
     - Sources
   * - ``CycleStart + OperCycleTime``
     - the schedule runs
     - decoded ``CycleStart`` plus the admin or the operational cycle time,
       both registered and chosen at stage 4
   * - ConfigChangeTime less ``CycleStart``, ConfigChangeTime before the
       horizon
     - the change is known
     - decoded ConfigChangeTime, or the gate's change result when the gate
       was dividing
   * - ``CycleStart`` before the horizon
     - the re-sync time is known
     - decoded ``CycleStart``, or the gate's re-sync result when the gate was
       dividing
   * - ``CycleStart`` at or after ConfigChangeTime
     - the re-sync time is known and the change is queued or dividing
     - as above, against the decoded ConfigChangeTime, or the command's
       reference when the visit takes a change command
   * - next entry start at or after ConfigChangeTime
     - the change is queued or dividing
     - against the decoded ConfigChangeTime, the command's reference, or the
       re-sync reference when a re-sync queues the change again

The divider results of a gate are picked at stage 2, a cycle ahead of its
visit, and registered, so every one of these sums starts from registers. A
gate has at most one result of each kind in flight, and the visit at stage 3
in that cycle picks the results of another gate, so the early pick can only
miss a result that the divider hands over in that cycle, and that one is
taken from the divider's output. Assertions compare each value with the
expression on the visit's result in every state where it is used, and check
that no gate has two results of one kind. At full size the four latest
register paths of the synthesis estimate are then all in the meter (+0.074
to +0.174 ns in the last run), where the latest were
``CycleStart + OperCycleTime`` (+0.079 ns) and ConfigChangeTime less
``CycleStart`` (+0.127 ns) before. The divider hands a result over in the
cycle of the early pick only when the round is 37 cycles (37 gates), and
then it does so for each result, because each job ends in the cycle before
the next visit of its gate. ``tb_hm_gate_round37.div_handover`` runs the
unit at that size.

Entries of zero interval
~~~~~~~~~~~~~~~~~~~~~~~~

A list row that was never written holds zero, which init leaves there, and a
host write of an interval below 2,000 ns is refused. An interval of zero
therefore marks a row that the host never wrote, and a list whose
``list_len`` covers such rows is a configuration mistake that the block must
still run in a defined way. We end the list at the first such entry. When the
engine fetches an entry of zero interval it appends nothing and parks ``idx``
past every list length, so the next boundary is the cycle end and the entry
before the zero one holds until then. When entry 0 itself is zero, the cycle
end appends the hold state (admin gate state, IPV and latch enables of the
configuration of the new cycle) with no octet maximum, and the list is parked
the same way, so every cycle holds that state.

The rule was chosen for these reasons:

- The states that frames see follow from the list and the cycle alone. The
  earlier behavior skipped zero entries one per visit, so a long run of them
  made the engine fetch the next boundary late at 128 gates, and frames with
  correct timestamps got the wrong state.
- A zero entry costs exactly one visit per cycle, whatever the number of
  zero rows behind it, so the engine keeps its two intervals in hand. With
  entries of at least 2 us a cycle of length T needs at most T / 2 us + 1
  fetches, which take at most 0.67 T + 1.3 us of visits at the default size,
  less than T for every cycle of 16 us or more.
- It reads the same as the intervals ending early, which users already know,
  and the host can shorten a list by leaving its tail unwritten.
- A refusal of ``CMD_CHANGE`` for unwritten rows was the other candidate. It
  needs either a search of the list RAM or a written flag per row and bank
  (16,384 flops at the default size), and a row of the admin bank that the
  copy-back fills would still need the same rule.

The visit that fetches the zero entry makes no other step. When the change is
due at that visit, it is taken one round later, which the specification
states.

Host access to the list RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each list bank is a one-port RAM of ``GATES x LIST_LEN`` entries
(``gate_entry_t`` with an 8-bit code). A per-gate flag says which bank is
operational, and the switch-over flips it. In every cycle the engine decides
at visit stage 5 whether it reads a bank (entry fetch or copy-back read) or
writes one (copy-back write). ``hm_gate_host`` issues a list read or write on
the bank that the command addresses in the first cycle that the engine leaves
that bank free, and answers a read three cycles later. Entry fetches keep
their priority. While a list command waits, the visit's copy-back gives way
and makes no access, because a config change on every gate would otherwise
keep both banks busy with copy-back for at least 85 us and starve the host.
A copy-back gives way at most once between two of its own accesses
(``copy_yielded``), so a host that keeps issuing list commands cannot stop it
either. An admin list write is refused with ``CERR_PENDING`` while the gate's
change is pending or its copy-back runs.

Configuration and status commands (``TBL_GATE_CFG`` read, write, change and
cancel, ``TBL_GATE_ST`` read) are served in the engine's visit of the
addressed gate, so they see and change the engine state in one place. The
visit then does all the work of any other visit, from the state after the
command: it picks the gate's divider results, starts a divider job, completes
a change whose time is reached and appends the next boundary. Commands to a
gate in every visit therefore delay none of these. A result of a change that
the command cancelled is dropped, and a change that the command issued can
start its job in the same visit. A cancel leaves no change to take and an
issued change is not yet known, so neither meets the take of ConfigChangeTime
in the same visit. A completion never meets an accepted command, because
every write, change and cancel is refused while a change is taken. Such a
command completes within ``max(GATES, 16) + 10`` cycles.

Config change
~~~~~~~~~~~~~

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

#. That visit, or a later one, hands the job to the divider when the
   divider is idle and the divider order lets the gate start (see Divider
   order). The divider
   finds the remainder of ``ref - AdminBaseTime`` by ``AdminCycleTime``, two
   dividend bits per cycle with the largest of one, two or three cycles
   subtracted, and returns ``ref + (cycle - rem)``, or ``ref`` when the
   remainder is zero, or ``AdminBaseTime`` when that is not before ``ref``.
   A job takes 36 cycles from its start to its result, also when
   ``AdminBaseTime`` is not before ``ref`` and no division is needed. The
   divider is idle one cycle later, so jobs start at least 37 cycles apart.
#. The result goes to a buffer in the cycle it is ready and waits there for
   the next visit of its gate, while the divider runs the next jobs. A visit
   picks every entry of its gate. A result waits at most one round (at most
   ``max(GATES, 16) - 36`` cycles when the round is 37 cycles or longer),
   and results come at least 37 cycles apart, so a buffer of
   ``max(4, max(GATES, 16) / 37 + 1)`` entries never fills. That is four
   entries at the default size. 256 jobs (a change on every gate followed by
   a step) finish in about 100 us. That is inside the 2^17 ns between the
   step reference and the earliest take, so the take does not wait for the
   divider.
#. While the change is queued or dividing, no boundary at or after the
   reference time is appended, because the change may cut the cycle before
   it.
#. When the cycle end is the change, the engine appends the change boundary
   with entry 0 of the admin bank (or the admin hold state when the new
   configuration is disabled), flips the bank flag and marks the change as
   taken. This is the visit at which ConfigChangeTime lies less than 2^17 ns
   ahead and either at most two appended boundaries lie ahead of the local
   time or the latest one lies less than the lead ahead. From here on
   operational list reads return the new list through the bank flag,
   ``TBL_GATE_ST`` returns the admin row as the operational configuration,
   and a cancel is refused with ``CERR_TOO_LATE``.
#. At the first visit with the local time at or after ConfigChangeTime the
   change completes: ``o_evt_change`` pulses, the pending flag clears, the
   admin row is copied into the operational one, ``oper_valid`` is set and
   the copy-back starts (see Copy-back).

Divider order
~~~~~~~~~~~~~

A job can start only in the visit of its gate. Without an order, a host
that issues changes and cancels on the gates visited just before a gate
could keep the divider busy across that gate's visit in each round, and its
job would never start. We therefore start waiting gates in generations:

- A gate waits when its visit leaves a re-sync or change job ready but not
  started (``waiting_r``).
- When no gate of the old generation (``old_r``) is left waiting, all
  waiting gates become the old generation.
- While an old gate waits, only old gates start jobs.
- A gate stays old while it waits, so in one generation it starts at most
  its re-sync job and its change job.
- A restart takes the gate out of the old generation, so a gate whose state
  row fails in every visit, and restarts each time, holds up no other gate.

Whether the next visit may start a job is registered a cycle ahead from
the gate of that visit (``start_allowed_r``), so the visit sees a single
flop in place of the order logic.

The visit of an old gate finds the divider busy only when a job started in
the 36 cycles before it. When the round is 37 cycles or longer, such jobs
belong to the 36 gates visited just before it, at most two each, or to the
one job that was running when the generation began. An old gate therefore
starts its jobs within 2 x 36 + 3 = 75 of its visits. A gate that starts to wait during
a generation waits for that one to end and then for its own, so its jobs
start within 150 visits after the first visit that left it waiting
(19,200 cycles or 200 us at the default size), whatever the host does. A
re-sync visit of the gate starts the count again. In a round of R < 37
cycles one job covers up to ``ceil(36 / R)`` visits of a gate, and a
generation ends within ``2 x GATES x ceil(36 / R) + ceil(36 / R) + 2``
visits. ``a_job_wait_bounded`` checks twice the generation bound.

Without a step or restart a gate has at most its change job, so a
generation ends within 36 + 3 visits, and a change job starts within 78
visits (104 us at the default size), which is inside the 2^17 ns before the
earliest take. After a step the 150 visits are longer than 2^17 ns, and a
change that the host issues just after the step may then be taken later
than the earliest take. The schedule is still correct, because no boundary
at or after the reference is appended while the time is unknown, and the
time is known more than 50 us before the window needs the change boundary.

Copy-back
~~~~~~~~~

After the switch-over the admin bank still holds the old operational list,
so the new list is copied back from the operational bank, one entry at a
time in the gate's own visits. Stage 5 of a visit writes the entry read in
the visit before into the admin bank and reads the next one from the
operational bank. The read shares the operational bank with the visit's
entry fetch, which has priority, so a visit that fetches an entry makes no
read. The entry in transit is kept in the engine state (``copy_buf``).

The copy-back was meant to take ``LIST_LEN + 1`` visits (87 us at the
default size). Admin writes were still refused about 300 us after a change
in two tests, and a directed run at full size with entries of 2,000 ns in
cycles of 16,001 ns showed why: the schedule fetched in 208 of the 278
visits that the copy-back took (370 us). At 128 gates a visit comes every
1.33 us and a schedule can fetch an entry every 1.78 us on average, so up to
three visits in four carry a fetch. Two more things could stop the
copy-back altogether. A visit that served a write, change or cancel of the
gate made no copy-back access, so a host retrying a refused admin write once
per round kept the copy-back from moving, and a host list command that
waited in the visit's cycle suppressed it too, so a host that issued list
commands in step with the round could starve it.

Every write, change and cancel of a gate is refused while its copy-back runs,
so the copy-back now also runs in the visits that serve them. The copy-back
still gives way to a waiting host list command, but at most once between two
of its own accesses. Each entry then costs at most three visits without a
fetch, two in which the copy-back gives way and one in which the entry is
read. A schedule fetches at most 9 entries in 16,000 ns, because entries
start at least 2,000 ns apart and cycles of at least 16,000 ns add one fetch
at each cycle end. Any span adds at most 2 at its edges, and at most 7 are
appended or read ahead of the local time. The bound of the specification,
``ceil((3 x LIST_LEN + 12) / (1 - f))`` visits with ``f`` equal to 9 / 16,000
of the visit period in nanoseconds, follows. It is 816 visits at the default
size, and 300 visits with no host list command. The test ``copy_back``
measures 340 us (255 visits) with the densest schedule and a host that keeps
retrying.

The bound needs ``f`` below 1, which holds up to 170 gates. A larger build,
or one that must bound the copy-back closer, would need bank cycles for it
outside the gate's own visit.

PTP step
~~~~~~~~

``i_ptp_step`` stores the local time after the step and the step reference
(that time plus 2^18 ns), advances a step epoch and flags every gate. Each
gate re-syncs at its next visit, also when that visit serves a command. A
running gate queues a restart job, which finds the first ``OperBaseTime + N x
OperCycleTime`` at or after the step reference, and holds until that
boundary, where entry 0 starts.

The re-sync visit appends a hold boundary at the local time and flushes the
window with it (see Flush under Uncorrectable rows). Otherwise a frame
stamped before the hold boundary would still be resolved against the slots
from before the step, to the state in force at a forward step, or after a
backward step to the state before the oldest slot, which can be an open
entry while the gate holds. A frame that reaches the gate before the re-sync
visit is resolved against those slots.

The re-sync visit treats the change by its state:

- Queued, dividing or known: requeued with the step reference. A change that
  the visit's own command issued or cancelled is left alone.
- Taken, with ConfigChangeTime at or before the local time after the step
  (a forward step past it): the change completes in this visit, and the
  restart job runs on the new configuration.
- Taken, with ConfigChangeTime after the local time after the step: the
  change is rewound. It keeps its time and stays taken for cancels and
  reads, but the schedule goes back to the old configuration and the old
  list, which is still in the other bank. The cycle rule takes the change
  again as for a known change, and it completes when the local time reaches
  it. A gate that never had an operational configuration therefore holds its
  admin state until then.

The test against the local time after the step, not against the local time
of the visit, matters for a backward step that lands less than one round
before ConfigChangeTime. The visit then comes after that time, and the
change must still end the hold there and not at the restart boundary. Such
a change is marked late in the decode stage and completes at its take in
the same visit, described next, also when the visit serves a command, which
is then refused because the change is pending. A restart tests against the
local time of its visit. When a step and a restart meet in one visit, the
step's test applies, with the restart reference. A state row rebuilt after
an uncorrectable error has no change time, so its taken change completes at
once.

The flush removes the boundary of a rewound change from the window, and the
change may lie closer than one round after the re-sync visit, or up to one
round before it. Two rules take it again in time. While the restart job is
queued or dividing, ``cycle_start`` holds the step reference, which is never
after the restart time, so a change at or before the reference ends the hold
without waiting for the divider, which after a step may be busy with the
jobs of every other gate for about 100 us. When the change ends the hold and
lies within the 2^17 ns reach, the re-sync visit appends the change boundary
as its flush in place of the hold boundary, with the hold as the state
before it. That take writes two boundaries. Every slot but the newest holds
ConfigChangeTime with entry 0 of the new list, which the first take of the
change kept in ``copy_buf``, and the newest slot holds the start of entry 1,
which the visit reads from the new bank. The slots at ConfigChangeTime take
what a normal take appends there, the admin hold state of the new
configuration when it is disabled or when entry 0 has an interval of zero.
Entry 1 is left out, and the next visit goes on as after a normal take,
when the list has one entry, when entry 0 or entry 1 has an interval of
zero (the index is parked), when entry 0 reaches the cycle end, when its
start lies beyond the 2^17 ns reach, or when the new configuration is
disabled. Otherwise the next visit goes on from entry 2. The last three
appended times become the start of entry 1 and twice ConfigChangeTime.

One boundary would not do. A change that lies less than one round ahead of
the visit, or behind it, is followed by the start of entry 1 at least
2,000 ns later, which can lie within 2^10 ns of the local time before the
gate's next visit. With the step at most ``max(GATES, 16) - 1`` cycles
(1,323 ns at the default size) before the visit, ConfigChangeTime lies after
the local time of the visit less that span, so the start of entry 2 lies at
least 2,677 ns after the local time of the visit. The frames read before the
next visit's append reach no further than 2,274 ns after it (``T_local`` at
most 120 cycles later, plus 2^10 ns). After a restart the change lies ahead
of the visit, which leaves more room. From then on each visit appends one
boundary of at least 2,000 ns in a round of 1,333 ns, so the gate regains
the lead well before the first cycle end of the new list.

Divider results carry the epoch of their job, and a result from before the
step is dropped. A visit that was already in the pipeline when the step came
makes no schedule step and sets no running flag, because its times were
worked out against the old local time. A status read in the re-sync visit
shows the state after the re-sync, except that a late change, which
completes only at the take in the visit's last stage, still shows as
pending.

ECC
~~~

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
     - ``GATES`` x 1180
     - per slot, 110 + 8
   * - Octet counters
     - 2P
     - ``GATES`` x 390
     - per counter, 32 + 7
   * - Engine state
     - 2P
     - ``GATES`` x 493
     - per row, 483 + 10
   * - Configuration
     - 2P
     - ``GATES`` x 304
     - per half (admin, operational), 143 + 9

Single-bit errors are corrected on every read. Errors are reported on
``o_ecc`` with these tables and indexes: window rows as ``TBL_GATE_WIN``,
counter rows as ``TBL_GATE_CNT`` and engine state rows as ``TBL_GATE_ENG``,
each with the gate, configuration rows as ``TBL_GATE_CFG`` with the gate, list
entries as ``TBL_GATE_ADMIN`` or ``TBL_GATE_OPER`` with
``gate x LIST_LEN + entry``. The three gate codes above 11 take no command.
A visit that finds errors in both configuration halves and the state row
counts each of them. ``cmd.inject`` is applied to host list writes and
admin configuration writes. Init writes zero rows, whose code is zero, to
every RAM and row below its depth, and the engine starts with
``i_init_done``.

Uncorrectable rows
~~~~~~~~~~~~~~~~~~

The specification gives every uncorrectable gate row a recovery. We build
them from the step re-sync and the window append that the engine already
has, plus a few per-gate flags.

.. list-table::
   :header-rows: 1

   * - Flag (one bit per gate)
     - Module
     - Set
     - Cleared
   * - ``taken_r``, ``copying_r``
     - ``hm_gate_engine``
     - at every write-back, from the state row written
     - at every write-back
   * - ``admin_bad_r``, ``oper_bad_r``
     - ``hm_gate_engine``
     - by a visit that decodes the half as uncorrectable
     - when the visit writes that half (admin write, change completion)
   * - ``bad_r``
     - ``hm_gate_window``
     - by a frame or scrub read that finds an uncorrectable slot
     - by the flush of the gate's row

Engine state. The decode stage replaces an uncorrectable state row with a
rebuilt one before the visit register (stage 3), one more 2:1 mux after the
decoder. The rebuilt row has its boundaries at the local time, the list index
parked, and the change and copy-back state from the flags: a copy-back starts
again, a taken change gets ConfigChangeTime equal to the local time so that
the visit completes it, and an untaken change is queued with the restart
reference. The visit then restarts the gate.

Restart. ``hm_gate_sequence`` takes a restart input beside the step flag and
runs the same re-sync code with the restart reference (local time plus 2^18
ns, registered every cycle) instead of the step reference, and sets ``flush``
as every re-sync does. The re-sync stores its reference in ``cycle_start`` with
``SYNC_REQ``, and the divider job reads it from there, so a job that waits
for the divider keeps the right reference. A restart does not touch the step
epoch or the step flags, so a step that comes at the same time still
re-syncs the gate with the step reference at the next visit.

Flush. The append of a visit with ``flush`` set, the hold boundary at the
local time or the boundary of a rewound change that ends the hold, is
written with a write mask of the whole row, and its state before the
boundary is the hold state. The window takes two slots for it, the pushed
slot at the ring pointer and a fill for every other slot, which are the
same except when the take of a change also writes the start of entry 1
into the pushed slot. Every slot then holds that boundary, and
``hm_gate_decide`` sets every fresh flag of the gate, four cycles later (see
Octet counts and forwarding). The append is made in
the re-sync visit itself, also when that visit serves a command. Only a step
that overtakes the visit leaves ``flush`` pending, and the step's own re-sync
visit writes it then.

A flush also reaches the window scrub. A corrected slot of the gate that
waits in the scrub hold is dropped, and a scrub read of the gate in the three
cycles before the flush is not captured, because either would write a slot
from before the flush back into the row. The counter RAM is left alone,
because the fresh flags restart every count of the gate.

Window errors. A frame read and a scrub read are checked three cycles after
the read. The first that finds an uncorrectable slot sets ``bad_r`` and is
reported, and later finds are not. The engine restarts a gate whose flag is
set at its next visit, unless ``flush`` is already pending in the state row.
A read issued before a flush of its gate and checked after it is stale and
sets no flag, or it would flag the clean row again. The uncorrectable reports
of the window now come from ``hm_gate_window`` alone, and the frame path of
``hm_gate_decide`` reports only corrected window rows.

Octet counts. An uncorrectable count is taken as zero. The frame that read it
writes its count back also when it is dropped (zero, or its length when it
passes), and the counter scrub captures zero into its hold. A frame dropped
for its window or configuration reads no count.

Configuration halves. A half is reported only while its flag is clear. The
flags of both halves are ORed into one vector that ``hm_gate_decide`` reads at
its decision stage, like the latches, and a set bit gives ``REASON_ECC``. A
bad operational half clears the schedule's ``oper_valid`` in the sequence
stage, and a bad admin half refuses ``CMD_CHANGE``. A completion while the
admin flag is set writes the operational half with code bits 1:0 flipped, so
the copy is never read as good.

The additions are 4 x ``GATES`` flag bits in the engine, ``GATES`` in the
window, a 64-bit restart reference register, one state bit, the stale
pipelines of the window (about 30 flops) and one 2:1 mux on the decoded state
row. Every new path starts and ends at a register except that mux.

Scrubbing
~~~~~~~~~

Each gate RAM is scrubbed in cycles that its owner leaves free.

- The engine state and configuration rows are read at every visit of their
  gate. The state row is written back at every visit, so the visit is its
  scrub. A configuration half with a corrected error is written back from
  the decode stage, or at the next visit when the visit writes that row
  itself.
- The list banks are walked by ``hm_gate_scrub``, one entry of one bank at a
  time, in cycles in which init, the engine and the host leave the bank free.
  A host or engine write of the entry between the read and the write-back
  cancels the write-back.
- The window and counter RAMs have their read ports taken by frames, but a
  scrub op of the pipeline is not a frame, so its cycle is free on both. Each
  scrub op reads one slot of one gate in both RAMs, from a pointer in
  ``hm_gate_decide`` that steps through the gates and then the slots, so it
  does not depend on the row index that the op carries. The window row is
  read at stage 16 and the counter row at stage 18, through the same address
  muxes as frames, and both are decoded by the decoders the frames use. The
  chosen slot is checked three cycles later from the registered decode.

``hm_gate_slot_scrub`` takes that check, reports the slot with its table code,
and holds a corrected slot in an ``hm_scrub_hold`` until the RAM's write
port is free of its owner (engine appends for the window, count writes for
the counters, and init). An owner write of the slot in the three cycles after
the read refuses the capture, and one while the slot is held drops it, so the
owner's value always wins. A slot corrected while another is held replaces
it, and the replaced slot is corrected on a later pass.

The scrub adds no RAM port. It adds a scrub pointer of 11 bits, a scrub flag
and slot index in the decision pipeline, two slot holds (about 150 and 65
flops with their write history), two report registers, two more
``hm_ecc_join`` stages and one encoder on each RAM's write data. Every new
path starts and ends at a register, except the read and write address muxes
of the two RAMs, which add one mux level each.

Assertions
~~~~~~~~~~

- Every running gate (operational list, enabled, not waiting for a step
  restart, next boundary within reach, with or without a pending change) has
  every boundary up to the local time plus 2^10 ns in its window in every
  cycle. The engine works out at each write-back, from the state written,
  the first boundary that it has not yet appended, as the gate's next visit
  will, and this time must lie past the local time plus 2^10 ns. An append
  in the same cycle counts. The engine drops the running flags on a step.
- A running gate has its next boundary ahead of the local time at every visit,
  and every appended entry or cycle boundary lies ahead of it, except the
  change that a flush takes, which a step may have landed just before. Visits that a
  step overtook are left out of both.
- After every append, at most six window slots of the gate lie ahead of the
  local time. The slot times are kept beside the RAM for the check, a step
  marks them all stale, because a backward step leaves old boundaries ahead,
  and the copies of one boundary that a flush writes count once.
- A flush that takes a change does so only for a rewound change, and a late
  change completes at that take.
- The divider takes a job only when idle, and a result is picked only in a
  visit.
- A scrub read of the window never meets a frame read, and no scrub op comes
  during init. A scrub write-back of the window or counters is made only in a
  cycle without an owner write, and its gate is below ``GATES``.
- The engine writes the state row of every gate that it visits.
- Every re-sync sets ``flush``, and every visit with ``flush`` pending that
  no step overtook writes the whole row of its gate. The flush is the hold
  or the change that ends it, with the hold as the state before it, and it
  clears the window flag of its gate.
- A scrub write-back of a window slot restores the slot exactly as the
  engine last wrote it, which a copy of every slot beside the RAM checks,
  and no slot of a gate is written back within three cycles of a flush.
- An entry of zero interval appends no entry boundary, and the cycle end that
  fetches one appends the hold state.
- The count used by every frame equals a reference count kept from the
  decisions alone, which checks the forwarding.
- One response per command, responses are zero when not valid, and a list
  bank has one user per cycle.

Known limits
~~~~~~~~~~~~

- A frame older than every slot of its window, or one that reads the oldest
  slot while the engine rewrites it, is resolved with the stored state before
  the oldest slot and without an octet maximum.
- The engine appends one boundary per visit, or two when a flush takes a
  change. When several boundaries before
  ConfigChangeTime come within reach in one visit (short intervals after a
  cut), the change is taken one or two visits after the visit that the rule
  names.
- ``o_evt_change``, the end of pending and the copy-back follow at the first
  visit after ConfigChangeTime, or at the re-sync visit after a step that
  landed past it or that the visit came late for. A status read served in
  the visit of a late change still shows it pending.
- A list that ends at an entry of zero interval before ConfigChangeTime can
  have its change taken one round later than the rule names, because the
  visit that fetches the zero entry makes no other step.
- A frame that reaches the gate between a step and the gate's re-sync visit
  (at most one round) is still decided on the slots from before the step.
- Configuration and status commands can take up to ``GATES + 10`` cycles,
  which is above 128 cycles at the default size.
- A restart holds the gate for at least 2^18 ns, also when only one window
  slot was bad and the schedule could have gone on.
- A frame that read a bad window row before the flush is dropped with
  ``REASON_ECC`` even when it is decided after the flush.
- A bad octet count read by a frame and by a scrub op before either rewrote
  it is reported twice. This needs the scrub pointer on that slot within
  three cycles of the frame.
- The list banks have no guaranteed scrub rate. Their scrubber takes only the
  bank cycles that the engine and the host leave free.
- The copy-back shares the gate's own visits with the schedule's fetches,
  which can take three visits in four at the default size, so it can last up
  to 816 visits (1.09 ms) where ``LIST_LEN + 1`` visits would do with bank
  cycles of its own.

Flow meters
-----------

``hm_meter`` is a read-modify-write pipeline over two two-port RAMs, the
meter state and the meter configuration. Every op that uses a meter reads both
rows in the cycle it enters the unit, steps the meter time, multiplies the
rates by the elapsed time, refills, colors and charges, and writes the state
back ten stages later. One op enters per cycle and nothing stalls. Ops on the
same meter in consecutive cycles see each other's results exactly, because
every older op that has not yet written back is forwarded. The verdict is
delayed to stage 33, where the verdict of ``hm_envelope`` replaces it for a
member of an enabled group (see Envelopes).

The unit is split into eleven modules. Stage numbers and row widths are
shared through ``hm_meter_pkg``, and each module keeps the stage flags that
only it uses.

- ``hm_meter``: the state RAM and its decoder, the merged ``t_last`` and
  configuration registered for the time step, and the connections between
  the modules below.
- ``hm_meter_cfg``: the four configuration banks with their decoders and the
  commit forwarding of each bank.
- ``hm_meter_stage``: op classes and host command checks at the read stage,
  the shared stage flags and meter index, the command in flight (commit
  configuration, refill flag and new limits), the op time, length and DEI,
  and the pass-through of the op to stage 33.
- ``hm_meter_fwd``: the merge of the RAM rows with the older ops at the decode
  stage.
- ``hm_meter_ecc``: the injection flags of host writes, the error flags of the
  state row the op really reads (forwarded or from the RAM), the two error
  reports joined by ``hm_ecc_join``, the reinitialization and hold flags, and
  the request to write back a corrected configuration row for a scrub.
- ``hm_meter_time``: the time step, a one-cycle recurrence.
- ``hm_meter_carry``: the buckets and the mode flags from the time step to the
  bucket step, renewed from the write-back bus, and ``t_last`` up to the
  write-back.
- ``hm_meter_mul``: the refill products (36 x 27 bits, three register stages,
  saturated), the bucket limits and the frame charge.
- ``hm_meter_bucket``: threshold precompute and the bucket step, the second
  one-cycle recurrence.
- ``hm_meter_wb``: the write-back of both rows with their codes and injected
  bits, the init writes, the host and result flags, the command response and
  the frame result.
- ``hm_meter_latch``: the mark-all-red latches, set by the bucket step and by
  the envelope's excess stages, and the clears with their ordering.

Stages
~~~~~~

Cycle numbers count from dispatch. Stage ``s`` is the cycle in which the op's
registers of that stage hold it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 16
     - ``i_op``, ``i_sid``, ``i_flt`` arrive. Op classes, host command checks,
       both RAM reads issued at the meter index. A commit's configuration and
       refill flag are captured.
   * - 17
     - RAM read in flight. A write-back to the same meter is captured in the
       override register.
   * - 18
     - RAM data, SECDED decode, merge with the older ops (``hm_meter_fwd``).
   * - 19
     - Time step: elapsed time and new ``t_last``.
   * - 20
     - Multiply, partial products of three 9-bit slices of the elapsed time.
       Limits ``CBS x 8 x 10^9``, ``EBS x 8 x 10^9`` and the charge
       ``8 x 10^9 x max(0, length + overhead)`` by constant products.
   * - 21
     - Multiply, carry-save reduction.
   * - 22
     - Multiply, final add and saturation at 2^58.
   * - 23
     - Products out, ``i_gate`` in. Thresholds precomputed, mark-all-red latch
       read.
   * - 24
     - Bucket step: refill, clamp, coupling overflow, decision and charge.
   * - 25
     - Write-back of the state row (and of the configuration row for a
       commit), latch update, response formed.
   * - 26 to 32
     - The op, its own verdict and the results of the earlier units carried.
       At 32 the envelope's verdict (``i_env_mtr``) replaces the own verdict
       when ``i_env_mtr_valid`` is set.
   * - 33
     - ``o_op``, ``o_sid``, ``o_flt``, ``o_gate`` and ``o_mtr`` registered
       (``ST_MTR_OUT``).

``o_ecc`` carries every row error of an op in one cycle, when the op is at
stage 21. The state row event and the configuration report are both
registered at stage 20, and ``hm_ecc_join`` adds one more register. The
configuration report is formed at stage 19, where ``i_env_member`` arrives.
A descriptor or a commit on a member of an enabled group, a commit of
``TBL_ENV_CFG`` with its enable bit set and a ``CMD_RESET`` on
``TBL_ENV_ST`` report the four member rows of the banked read instead of the
own row, each once and logged as ``TBL_METER_CFG`` with the meter as index.
Every other op reports its own rows.

Op classes
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Op
     - Reads and writes state
     - Time step
     - Colored
   * - ``OP_DESC``, not malformed, ``meter_valid``
     - yes
     - when in range
     - when it passed the filter stage (no ``sdu_fail``, ``blocked`` or
       ``ecc_err`` in SID or filter) and the gate (``pass``, no gate
       ``ecc_err``), and its meter is not a member of an enabled group
       (``i_env_member``)
   * - ``OP_SWEEP``, meter in ``index``
     - yes
     - yes
     - no
   * - ``CMD_COMMIT`` on ``TBL_METER_CFG``
     - yes, and writes the configuration
     - yes
     - no
   * - ``CMD_READ`` or ``CMD_CLEAR`` on ``TBL_METER_ST``
     - yes, state written back unchanged
     - no
     - no
   * - ``CMD_READ`` on ``TBL_METER_CFG``
     - configuration read only
     - no
     - no

A host read of the state writes the row back unchanged so that every state
change, including the reinitialization of a bad row, goes through the one
write-back port. Every other op passes through with ``o_mtr`` zero.

RAMs and ECC
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - Rows x bits
     - Row layout
     - Macros at the default size
   * - State
     - ``METERS`` x 187
     - code [186:178], ``meter_state_t`` [177:0]
     - 6 x RM_IHPSG13_2P_1024x32
   * - Configuration, four banks
     - ``ENVELOPES`` x 144 each
     - code [143:135], ``meter_cfg_t`` [134:0]
     - 4 x 5 x RM_IHPSG13_2P_256x32

The state RAM and each bank are ``hm_ram_2p`` with one write port (stage 25,
or the init engine) and one read port (stage 16). Bank ``k`` holds meter
``4e + k`` at row ``e`` (see Banked meter configuration). The code is the 9-bit SECDED code of
``hm_ecc_enc``. ``cmd.inject`` is XORed into code bits [1:0] of the rows a
host op writes: both rows for a commit, the state row for a clear. A host read
never injects. The decoder output is registered at stage 19.

During init every row below ``METERS`` is written with zero data and its
valid code. The 1,024 mark-all-red latches are flops cleared by reset.

Forwarding
~~~~~~~~~~

Let op X enter at stage 16 and let Y be an older op on the same meter that
entered ``k`` cycles earlier. Y writes back when X is at stage ``25 - k``, so
X's RAM read misses Y for ``k`` from 1 to 8 (at ``k`` = 9 the write and the
read are in the same cycle, and ``hm_ram_2p`` returns the new row). Only the
youngest such Y matters, because its result already includes every older op.

State, time step (X at stage 19):

- ``k`` = 1: Y is at stage 20, its ``t_last`` feeds back directly
  (``hm_meter_time``). This is the recurrence.
- ``k`` = 2 to 6: Y is at stages 20 to 24 when X is at 18. The youngest match
  is taken at stage 18 and registered.
- ``k`` = 7: Y writes back while X is at 18 (snoop at 18).
- ``k`` = 8: Y writes back while X is at 17 (override register).
- ``k`` >= 9: the RAM.

State, buckets (X at stage 24):

- ``k`` = 1: Y is at stage 25, its buckets feed back directly
  (``hm_meter_bucket``). This is the recurrence.
- ``k`` = 2 to 8: Y writes back while X is at stages 17 to 23, and every
  stage replaces X's copy of the buckets from the write-back bus when the
  meters match. Write-backs come in order, so the last replacement is the
  youngest Y.
- ``k`` >= 9: the RAM.

Configuration (X at stage 18): commits are the only writers. A commit at
stages 19 to 25 on the same meter (``k`` = 1 to 7) or one that wrote back
while X was at 17 (``k`` = 8) supersedes the RAM row, and X takes the
configuration captured from the command. For the group rows handed to
``hm_envelope`` the same holds for a commit on any member of X's group, in
that member's bank. At most one host command is in
flight, so one register holds it. A commit itself steps and refills with the
old configuration, then clamps to the new limits (from the same register).

Mark-all-red latch: the latch array is written at stage 25. X reads it at
stage 23 with a bypass from stage 25 (``k`` = 2) and at stage 24 takes the
result of stage 25 (``k`` = 1). The envelope's set lanes are described under
Envelopes.

A clear acts on the latch array at stage 24, except on member ``k`` of a group
that is enabled at the clear's stage 16. There it acts at stage ``24 + k``,
the committed stage of the member, because the envelope tests the latch of
member ``k`` at that stage and the ops dispatched before the clear must still
find the sets that reached it earlier. ``hm_meter_latch`` holds such a clear
in one register, since one host command is in flight at most. A lane set of
an op older than the clear is dropped when it arrives in the cycle of the
action or later, and one that arrives earlier is kept until the clear acts.
The event of lane ``k`` (a set that finds the latch clear) looks up only the
latches of member rank ``k``, 256 at full size, because a lookup over every
meter missed setup in layout and lane ``k`` only ever names member ``k`` of
a group. An assertion checks the lane's meter.

ECC through forwarding: a row that a host op wrote with injected code bits
must look the same to X whether X reads the RAM or forwards. The stage
registers carry a flag for such ops, and a forwarded row from one of them is
reported correctable or uncorrectable exactly as the decoder would.

The assertions check completeness against reference copies kept beside the
pipeline (simulation only): the ``t_last`` used by the time step and the
buckets used by the bucket step must equal the last value written for that
meter by an older op, and the configuration seen at stage 19 must equal the
last committed one.

Bucket step
~~~~~~~~~~~

The step must fit one cycle with its feedback, so everything that does not
depend on the previous op's buckets ``x`` and ``y`` is formed at stage 23. With
``Pc`` and ``Pe`` the refills, ``CBS`` and ``EBS`` the limits in nano-bits and
``T`` the charge (or the new limit for a commit):

- ``x >= CBS - Pc``: the committed bucket fills.
- ``y >= EBS - Pe``, or with coupling overflow ``x + y >= EBS - Q`` where
  ``Q = Pe + Pc - CBS``: the excess bucket fills.
- ``x >= T - Pc``, ``y >= T - Pe``, ``x + y >= T - Q``: a bucket covers ``T``.
- ``x + Pc``, ``y + Pe``, ``x + y + Q`` and the same sums minus ``T``: the
  refilled and charged buckets.

At stage 24 each of these is one carry-save layer and one 62-bit carry chain,
all in parallel, followed by a few levels of selection. The refills are
saturated at 2^58, which leaves every result unchanged because a larger
refill fills both buckets anyway. A commit reuses the charge compares with
``T`` set to the new limits.

An early synthesis at the slow corner (1.08 V, 125 C), run by hand,
estimated the whole unit at the default size at 46,500 cells and 8,700
registers, meeting 10.42 ns with 0.21 ns to spare, the latest path being the
bucket step. Synthesized alone and for speed, the bucket step was estimated
at about 2.8 ns to spare. The synthesis step of ``make pnr-block-hm_meter``
gives the current figures.

Errors
~~~~~~

- Uncorrectable state row: the op restarts the meter with empty buckets and
  ``t_last`` at its local time plus 2^10, ignores every older op's buckets,
  and writes the clean row back. ``hm_meter_stage`` forms the restart time
  from the op's local time at stage 18, one adder ahead of the time step. A
  descriptor is dropped with ``ecc_err`` and not colored.
- Uncorrectable configuration row: the op makes no time step and keeps the
  buckets unchanged (no refill and no clamp). The buckets are compared against
  limits that no bucket reaches, so the unknown limits never clamp them. A
  descriptor is dropped with ``ecc_err``. A commit makes the time step with
  the elapsed time forced to zero, then installs and clamps as usual.
- Correctable errors are corrected and reported. The configuration row keeps
  its error until the next commit, so it is reported by every op that reads
  it. A bank row taken from the commit in flight counts with the commit's
  injected bits, as the own row does.

Choices where the specification is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The mark-all-red latch marks frames red while it is set, whatever
  ``mark_red_en`` says after a commit.
- ``o_mtr.metered`` is set only for a colored frame. ``o_mtr.color`` is green
  and ``drop`` is clear for every other op.
- A frame whose ``meter_id`` is not below ``METERS`` is treated as unmetered.
- Host commands are checked again here (op, index, commit ranges) and refused
  with the same error codes as the host interface would give, changing
  nothing.

Sweep
~~~~~

``hm_sweep`` counts ``PERIOD`` cycles from ``i_init_done`` and then raises
``o_req`` with ``o_index``, the next row in round robin order. The request
and index are held until ``i_gnt``. A period that ends while the previous
request still waits is dropped, so requests never queue.

The top level walks ``max(METERS, SEQ_FUNCS, ATS_SCHEDS)`` rows, so the
refresh of row ``r`` reaches meter ``r``, recovery function ``r``, ATS
scheduler ``r`` and ATS group ``r``. Each unit ignores a row beyond its own
table. ``hm_psfp`` stops at elaboration when ``ATS_GROUPS`` exceeds the
rows, since a group beyond them would never be raised to its floor. The
sweep holds the calendar's guaranteed slot, so every row is visited within
``max(METERS, SEQ_FUNCS, ATS_SCHEDS) x SWEEP_PERIOD + 32`` cycles. ``hm_psfp`` stops at
elaboration when this bound is not below 98,304 cycles (1,024 ticks of 96
cycles), the shortest recovery timeout or period. The sweep never visits an
envelope, and its refresh of a member changes only the member's own row.

Envelopes
---------

``hm_envelope`` meters the four meters of an enabled group as one envelope,
with the token sharing by rank of MEF 10.3 (section 12.2). It works beside
the meter's bucket step and takes every op at stage 16 with the meter. It
never reads the meter configuration itself: ``hm_meter`` hands it the
group's four member rows at the meter's time stage and the frame's charge at
the gate stage, and takes back at stage 32 a verdict that replaces its own
for a member of an enabled group. The jump sum ``J`` and the step window of
the op's dispatch cycle come from ``hm_ingress`` at stage 2. One op enters
per cycle and nothing stalls. Frames of one envelope in consecutive cycles
are the normal case (four ports feeding the ranks of one customer), and
they see each other exactly, because every older op that has not yet
written a bucket back is forwarded to the stage of that bucket.

The unit has four modules of its own and three leaf modules. Stage numbers,
row widths, op kinds and bucket modes are shared through
``hm_envelope_pkg``, which also sets the work widths (``ENV_OFFER_W`` = 66
for offers and overflows, exact below 2^65, and ``ENV_PROD_W`` = 62 for a
product saturated at 2^61).

- ``hm_envelope``: op kinds and command checks, the envelope time, the enable
  flops, the classes and bucket modes at the time stage, the products, the
  ECC reports and the command response.
- ``hm_envelope_cfg``: the envelope configuration table, its forwarding of
  the commit in flight and its scrub write-back.
- ``hm_envelope_state``: the state table, the forwarding of ``t_last`` to the
  time step and of each bucket to its stage, and the write-back.
- ``hm_envelope_wave``: the eight bucket stages with their offers, limits,
  charges and the color of the op's member.
- ``hm_envelope_time``: the time step on ``t_last``, a one-cycle recurrence
  with direct feedback like ``hm_meter_time``.
- ``hm_envelope_mul``: the sixteen products of ``D`` with the ``CIR``,
  ``CIRmax``, ``EIR`` and ``EIRmax`` of each member (36 x 51 bits, three
  register stages like ``hm_meter_mul``, saturated at 2^61).
- ``hm_envelope_bucket``: one stage of the wavefront, purely combinational,
  in eight instances.

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 2
     - ``hm_ingress`` drives ``o_env_jump`` (``J`` of the dispatch cycle) and
       ``o_env_window`` with the op.
   * - 3 to 16
     - ``J`` and the window carried to the read stage.
   * - 16
     - ``i_op``, ``i_sid``, ``i_flt`` and ``i_cmd`` arrive. Op kind, group
       and command checks. Envelope time ``tE`` and the restart time of a
       lost row. Configuration and state reads issued at the envelope.
   * - 17
     - RAM reads in flight. A write-back to the same envelope is captured
       for ``t_last`` and for every bucket.
   * - 18
     - RAM data and SECDED decode. ``t_last`` merged with the older ops in
       flight. The op's enable formed from the flops and from a commit one
       or two stages ahead, and registered with ``o_member``.
   * - 19
     - ``i_grp_cfg``, ``i_grp_cfg_bad`` and ``i_mtr_commit`` from
       ``hm_meter``. Envelope row forwarded from the commit in flight.
       Checks of a commit that enables a group or keeps it enabled, op
       class, lost rows and the mode of each bucket. Time step.
   * - 20
     - ``t_last`` and ``D`` registered. Rates and caps of the four members
       into the products. An accepted commit writes the envelope row and
       its enable flop.
   * - 21 to 22
     - Products.
   * - 23
     - Products out, ``i_charge`` and ``i_colored`` in. Limits, the offer
       and take of C4 and the terms of every later stage registered.
   * - 24 to 31
     - The wavefront C4, C3, C2, C1, E4, E3, E2, E1, one bucket per stage.
       Member ``k`` is decided green or not at ``24 + k`` and yellow or red
       at ``28 + k``, where its latch set lane is driven.
   * - 32
     - State row written back. ``o_mtr`` and ``o_mtr_valid`` registered.
   * - 33
     - ``o_rsp`` registered.

``hm_ingress`` keeps ``J`` and the window because it already marks the step
strobe with the op. The 65 bits are carried through fourteen stages rather
than rebuilt from a delayed copy of ``J``, which would need a queue as deep
as the strobes that can arrive in fourteen cycles. ``o_ecc`` is not aligned
with the op.

The wavefront
~~~~~~~~~~~~~

Stage ``j`` of an op (0 to 7 for C4 to E1) is one ``hm_envelope_bucket``.
Every input except the bucket ``B`` itself is formed in the stage before and
registered. ``B`` comes from the RAM, an older op or the stage's own output
of the cycle before. The registered inputs are:

- the offer ``o``, a rate product plus the overflow passed in, and the take
  ``a = min(o, cap x D)``,
- the limit ``L`` (``CBS`` or ``EBS`` of the member in nano-bits),
- for the next stage the base ``Pn`` it adds to the overflow, its cap product
  ``Cn`` and whether this stage's overflow is passed on (``g``),
- the charge or new limit, and the decision and mode flags.

In the stage, ``s = B + a`` and ``full = s >= L`` give the new bucket
``full ? L : s``. The overflow is ``max(0, B + o - L)``, the next offer
``Pn + (g ? overflow : 0)`` and the next take ``min(next offer, Cn)``, both
registered for stage ``j + 1``. The loop is one carry-save layer, one carry
chain and a few multiplexers, like the meter's bucket step.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - ``Pn``
     - ``g``
   * - C(i)
     - C(i-1)
     - ``CIR(i-1) x D``
     - ``CF(i)`` clear
   * - C1
     - E4
     - ``EIR(4) x D + CF(4) x O_C(4)``
     - ``CF0`` set and ``CF(1)`` clear
   * - E(i)
     - E(i-1)
     - ``EIR(i-1) x D + CF(i-1) x O_C(i-1)``
     - always

E1 passes nothing on. The overflow ``O_C(i)`` travels with its op from the
committed stage and is added to the base of ``E(i)`` in the stage before
``E(i)``, outside every loop. The excess chain cannot start before C1,
because ``CF0`` feeds rank 4's excess bucket with what rank 1's committed
bucket overflows in the same update.

A stage colors when ``i_decide`` is set, that is in the committed stage of
the op's member, or in its excess stage for a frame not already green, and
when ``i_eligible`` is set (the frame is colored, not latched, and in the
committed stage has a green input). The stage covers the charge ``T`` when
the new bucket is at least ``T``, and then writes the bucket less ``T``. A
frame not covered in its excess stage is red. The overflow is formed from
``B``, so the charge never changes what is passed on.

Commits and restarts use four more controls. ``i_clamp`` writes
``min(new bucket, T)`` with ``T`` the new limit, ``i_fill`` writes ``T`` (the
limit to fill to), ``i_hold`` writes ``B`` and passes no overflow, and
``i_fresh`` takes ``B`` as zero for a restarted state row.

The mark-all-red latch of the member is tested in its committed stage
itself, with ``i_latch`` as ``hm_meter`` holds it, so a red frame that
decided in the cycle before is seen. ``o_latch_set`` is therefore driven by
the logic of the excess stage, and the constraints treat it as an output
with logic behind its register.

State table and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~

The state is one row per envelope, read at stage 16 and written back once at
stage 32. One row keeps one code, one error report and one restart decision
at the time stage, which the rules for lost rows and injected bits are
written for. It costs the bucket copies that each op carries to its
bucket's stage (about 4,800 flops) and the results carried on to the
write-back (about 1,600). One RAM per bucket, read just before its stage and
written just after it, would save most of them for two more macros. Every
op that writes the row writes all eight buckets, holding those it does not
change.

Let op X and the youngest older op Y on the same envelope be ``k`` cycles
apart. Y writes back when X is at ``32 - k``, so X's read misses Y for ``k``
from 1 to 15, and at ``k`` = 16 ``hm_ram_2p`` returns the row written in the
cycle of the read.

- ``t_last`` at the time stage: ``k`` = 1 feeds back in the time step
  (the recurrence), ``k`` = 2 to 14 is the youngest match among stages 20 to
  32 taken at stage 18, ``k`` = 15 the write-back captured at 17, and
  ``k`` >= 16 the RAM.
- Bucket ``j`` at its stage ``24 + j``: ``k`` = 1 feeds back from the
  stage's result register (the recurrence). X's copy is replaced at every
  stage from 17 on by the result of bucket ``j`` leaving its stage (``k`` =
  2 to ``8 + j``) or by the write-back (``k`` = ``9 - j`` to 15). Every op
  the result bus can still show is younger than any op the write-back
  brings later, so once the result bus has hit, the write-back is ignored
  for that bucket.

A restarted state row (``i_fresh``) ignores every older op's buckets and
``t_last``. A row that an older op wrote with injected code bits is reported
to X as the decoder would report the RAM row. Reference copies of ``t_last``
and of each bucket, kept beside the pipeline under the assertions, check
that every stage sees exactly what the last older op on the envelope wrote.

Tables and macros
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - Rows x bits
     - Row layout
     - Macros at the default size
   * - Envelope configuration
     - ``ENVELOPES`` x 299
     - code [298:289], ``env_cfg_t`` [288:0]
     - 10 x RM_IHPSG13_2P_256x32
   * - Envelope state
     - ``ENVELOPES`` x 531
     - code [530:520], ``env_state_t`` [519:0]
     - 17 x RM_IHPSG13_2P_256x32

Both are ``hm_ram_2p`` with the read port at stage 16 and the write port at
stage 20 for the configuration and at stage 32 for the state (or the init
engine). Init writes every row with zero data and its valid code. The
``ENVELOPES`` enable bits are flops, cleared by reset and written only by an
accepted commit, so that a lost configuration row never changes how a group
that is not enabled meters.

Banked meter configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~

The meter configuration table of ``hm_meter`` is four ``hm_ram_2p`` banks of
``ENVELOPES`` rows, and bank ``k`` holds meter ``4e + k`` at row ``e``. One
read at stage 16 returns the four rows of the op's group. A standalone op
uses the row of its own bank and reports only that row, so a group that is
not enabled meters and counts exactly as before. The four decoded rows,
after commit forwarding, go to ``hm_envelope`` at stage 19 (``o_grp_cfg``,
``o_grp_cfg_bad``). A commit writes its own bank at stage 25. A scrub of
meter row ``m`` reads bank ``m mod 4`` at row ``m / 4``. ECC events keep
``TBL_METER_CFG`` with the meter as index. At the default size each bank is
``ENVELOPES`` x 144 bits in 5 x RM_IHPSG13_2P_256x32.

The meter keeps its own two multipliers, so a commit on a member also steps
the member's own row on that row's elapsed time, and the sixteen products of
``hm_envelope`` serve the envelope alone.

Meter and envelope together
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``i_env_member`` (stage 19) marks a descriptor whose meter is a member of
  an enabled group. The meter steps and refills its own row as usual, but
  its bucket step treats the descriptor as not colored.
- ``o_charge`` and ``o_colored`` (stage 23) give the envelope the frame's
  charge and whether it is colored.
- The meter's own verdict is delayed from stage 26 to 32. Where
  ``i_env_mtr_valid`` is set, ``i_env_mtr`` replaces it, and ``o_mtr`` is
  registered at stage 33 (``ST_MTR_OUT``).
- A ``TBL_METER_CFG`` commit on a member of an enabled group is checked at
  stage 16 with ``i_env_enable`` (``MODE_MEF``, nonzero rates at least
  1,000 bit/s) and refused there, so it reads, counts and writes nothing.
  ``o_mtr_commit`` (stage 19) tells the envelope that the commit was
  accepted.
- The mark-all-red latches stay flops in ``hm_meter`` (``o_latch``).
  ``hm_envelope`` drives one set lane per member from its excess stage
  (``i_env_latch_set``, ``i_env_latch_meter``). A clear of member ``k``
  acts at stage ``24 + k``, and the meter drops the sets of ops dispatched
  before it, as described under Flow meters.

Enables and commits
~~~~~~~~~~~~~~~~~~~

The enables are flops written at stage 20 by an accepted commit of the
envelope row. The commit's checks on the member rows finish at stage 19, so
an op takes its enable at stage 18 from the flops, or from the command when
the commit is one stage ahead (and accepted) or two stages ahead. Ops one to
three stages behind the commit take the envelope row from the command bus,
which is held until the response. The table gives what each op does at
stage 19.

.. list-table::
   :header-rows: 1

   * - Op
     - Time step
     - Buckets
   * - Descriptor on an enabled member
     - ``tE``, none while a row of the group is lost
     - updated, the member colored; held while a row is lost
   * - Accepted meter commit on an enabled member
     - ``tE``, elapsed zero while a row is lost
     - updated, the member's two clamped to the new limits or filled; the
       others held while a row is lost
   * - Accepted commit, group stays enabled
     - ``tE``, elapsed zero while the row is lost
     - updated, all filled with the refill bit, held while the row is lost
   * - Accepted commit that enables the group
     - ``t_last = tE``
     - all filled
   * - ``CMD_RESET`` on ``TBL_ENV_ST``
     - ``t_last = tE``
     - all filled, zero for a member whose row is lost
   * - ``CMD_READ`` on ``TBL_ENV_ST``, scrub
     - none
     - held

A commit that disables a group installs the row and clears the enable, and
leaves the state as it is.

Errors
~~~~~~

- Lost state row: the op that finds it rewrites it with empty buckets and
  ``t_last`` at its local time less ``J`` plus 2^10, ignores every older
  op's buckets and writes the clean row back. A descriptor is dropped with
  ``ecc_err`` and not colored.
- Lost configuration (any of the five rows of an enabled group): a
  descriptor is dropped with ``ecc_err`` and holds every bucket with no time
  step. A commit makes the time step with ``D`` forced to zero
  (``hm_envelope_time`` ``i_zero``), holds every bucket, then clamps or fills
  its member's buckets, or for the envelope row fills every bucket with the
  refill flag. Every limit is taken as the largest meanwhile, so no bucket
  is clamped by an unknown limit.
- A commit that enables a group or keeps it enabled while a member row is
  lost, in RFC 2698 mode or with a nonzero rate below 1,000 bit/s is refused
  at stage 19 and writes nothing.
- ``cmd.inject`` is XORed into code bits [1:0] of the configuration row of a
  commit and of the state row of a reset. Every other state write has a good
  code.
- A scrub op with index ``e`` below ``ENVELOPES`` reads both rows, holds
  every bucket and writes the state back through the usual write-back,
  corrected and with a fresh code. A corrected configuration row is written
  back by the scrub op itself, and a commit that reaches the row after the
  scrub read cancels that write-back.
- Events carry ``TBL_ENV_CFG`` or ``TBL_ENV_ST`` and the envelope as index,
  and are joined with the meter's by ``hm_ecc_join``. The state row is
  reported by every op that writes it. The envelope row is reported by the
  ops that use it: descriptors and meter commits on members, reads and
  commits of the envelope row, and scrubs. A state read and a reset do not
  report it.

Synthesis and layout
~~~~~~~~~~~~~~~~~~~~

``make pnr-block-hm_envelope`` synthesizes and lays out the unit at the
default size. It holds 27 macros of 256 x 32 bits, meets both corners, and
its routed netlist is proved equal to the RTL. The figures are in
``syn/README.rst`` (Layout results). In the layout estimate of synthesis the
latest path runs from the elapsed time into the partial products of the
first product stage (36 x 17 bits).

Choices where the specification is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Responses for ``TBL_ENV_CFG`` and ``TBL_ENV_ST`` come from ``hm_envelope``
  on ``rsp[5]`` of ``hm_psfp``, registered at stage 33.
- A descriptor whose ``meter_id`` is not below ``METERS`` has no group.
- An enabling commit or a reset that finds a lost state row rewrites the
  whole row by its own rule (``t_last = tE``, buckets full) and does not
  restart it. The error is reported.
- ``o_member`` is set for descriptors only. A meter commit on a member is
  told by ``i_mtr_commit`` and the enable flops.
- The meter hands ``i_grp_cfg`` for the group of the op: the group of the
  meter for a descriptor or a meter commit, ``cmd.index`` for a commit of
  ``TBL_ENV_CFG`` and ``cmd.index / 2`` for ``TBL_ENV_ST``. For a meter
  commit the rows are the old ones, and the new limits come from the
  command.

Asynchronous traffic shaping
----------------------------

``hm_ats`` runs the ATS scheduler step on every frame that passed the
filter, gate and meter, and gives the frame its eligibility time. It sees
every op three times. At stage 2 (``i_op_lin``) it takes the op's ATS time
and the age of the descriptor, at stage 16 (``i_op_flt`` with the filter
result) it reads the scheduler configuration, and at stage 34
(``i_op_act``) ``i_act_pass`` tells whether a descriptor reached ATS. Both
state rows are read at stage 32, before that is known, so that the step can
run at stage 35 from registers. The outcome is registered in ``o_ats`` at
stage 36. One op enters per cycle and nothing stalls. Frames of one
scheduler, or of different schedulers of one group, in consecutive cycles
see each other exactly, because every older op that has not written back is
forwarded.

The unit is split into seven modules. Stage numbers, row widths, the op
kinds and the time offsets are shared through ``hm_ats_pkg``.

- ``hm_ats``: command checks and op kinds, the op pipeline from stage 16 to
  35, the age of the arrival and the outcome.
- ``hm_ats_terms``: the products ``d`` and ``f``, the arrival and the terms
  of the step, from the scheduler configuration at stage 20 to the step
  registers at stage 35.
- ``hm_ats_report``: the ECC events of the rows an op used and the command
  response.
- ``hm_ats_time``: the ATS time, its copy for the op at stage 2, the late
  copy that gives the ops at stages 32 and 34 the time of their dispatch,
  and the step window.
- ``hm_ats_cfg``: a configuration table with its code, reads and writes in
  the op's own slot and the scrub hold. It holds the scheduler and the group
  configurations.
- ``hm_cfg_read``: the read side of ``hm_ats_cfg`` and ``hm_seqrec_cfg``,
  from the read to the registered row. It holds the row register, the
  decoder, the registered flags and the scrub hold.
- ``hm_ats_state``: a state table with its code, the write-back and the
  forwarding. It holds ``BET`` of the schedulers and ``GET`` of the groups.
- ``hm_ats_step``: the step as one block of logic.

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 2
     - ATS time of the op's dispatch cycle (``tau``) and the step window.
       Age ``T_local - t`` of an in-range descriptor, zero for every other
       op and whenever the window is open.
   * - 3 to 32
     - The 16-bit age carried to stage 32. ``tau`` is not carried, the late
       copy of the ATS time gives it at stages 32 and 34.
   * - 16
     - ``i_op_flt``, ``i_flt`` and the command checks. Scheduler
       configuration read at ``ats_id``, or a host read or write, or a scrub
       read.
   * - 18
     - Scheduler configuration row out of the RAM, registered before its
       decoder, which runs at 19.
   * - 20
     - Scheduler configuration decoded and registered. The op names the
       group and the state rows it will use. ``P``, ``cbs`` and the length
       are taken on.
   * - 21
     - Group configuration read at the group, or a host read or write, or a
       scrub read.
   * - 23
     - Group configuration row out of the RAM, registered before its
       decoder, which runs at 24.
   * - 25
     - Group configuration decoded and registered.
   * - 26 to 31
     - The op, its kind, rows and configuration carried.
   * - 32
     - Both state reads issued. Partial products of ``d = n x P`` and
       ``f = cbs x P`` registered (two per product, on the halves of ``n``
       and ``cbs``).
   * - 33
     - ``d``, ``f`` and the arrival ``a = tau - age x 2^20`` registered.
       State reads in flight, a write-back to the same row captured.
   * - 34
     - First terms of the step registered (``a``, ``d``, ``f``, ``-d``,
       ``f - d``, ``a - d``, ``a - f``, both ceiling offsets and
       ``f >= d``). State rows out of the RAMs, decoded and merged with the
       older ops. ``i_op_act`` and ``i_act_pass`` arrive. The lost-row
       values and the floors are formed from ``tau``.
   * - 35
     - State rows and the second terms registered (``a - (f - d)``,
       ``f - 2d``, ``a + R``, ``a - d + R`` with ``R = max_residence x
       2^20``, both floors). The step.
   * - 36
     - ``o_ats``, ``o_evt_discard`` and ``o_rsp`` registered. Both state
       rows written back.

Every term registered at stages 33 to 35 is one two-input add of
registered values. ``o_ecc`` is not aligned with the op. The four row
events of an op are registered at stage 36 and reach ``o_ecc`` at stage 38
through two levels of ``hm_ecc_join``.

Op kinds
~~~~~~~~

The kind of an op is fixed at stage 16 and travels with it
(``ats_kind_e``). A scheduler is enabled when its configuration row is not
lost, has ``enable`` set and names a group below ``GROUPS``.

.. list-table::
   :header-rows: 1

   * - Op
     - Configuration rows
     - State rows
   * - Descriptor with ``ats_valid`` and ``ats_id`` below ``SCHEDS``
     - Scheduler read, group read when enabled
     - Both read when enabled, stepped and written back only when
       ``i_act_pass`` is set
   * - ``OP_SWEEP``, sweep row ``r``
     - None
     - Scheduler ``r`` and group ``r`` where they exist, raised to the floor
   * - ``OP_SCRUB``, row ``r``
     - Scheduler ``r`` and group ``r`` where they exist
     - Scheduler ``r`` and group ``r`` where they exist, written back
       unchanged
   * - ``CMD_READ`` or ``CMD_WRITE`` on ``TBL_ATS_CFG`` or
       ``TBL_ATS_GRP_CFG``
     - The addressed row
     - None
   * - ``CMD_READ`` on ``TBL_ATS_ST`` or ``TBL_ATS_GRP_ST``
     - None
     - The addressed row, raised to the floor and written back
   * - ``CMD_RESET`` on ``TBL_ATS_ST`` or ``TBL_ATS_GRP_ST``
     - None
     - The addressed row read, written with the floor

Every op that reads a state row writes it back, except a descriptor that
did not reach ATS. Such a descriptor writes nothing, counts nothing and is
passed over by the forwarding. A refused command takes kind
``ATS_KIND_NONE`` and is still answered.

RAMs
~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - Rows x bits
     - Row layout
     - Macros at the default size
   * - Scheduler configuration
     - ``SCHEDS`` x 85
     - code [84:77], ``ats_cfg_t`` [76:0]
     - 3 x RM_IHPSG13_1P_1024x32
   * - Group configuration
     - ``GROUPS`` x 64
     - code [38:32], ``ats_group_cfg_t`` [31:0]
     - 2 x RM_IHPSG13_2P_256x32
   * - Scheduler state
     - ``SCHEDS`` x 96
     - code [79:72], ``bucket_empty`` [71:0]
     - 3 x RM_IHPSG13_2P_1024x32
   * - Group state
     - ``GROUPS`` x 96
     - code [79:72], ``group_elig`` [71:0]
     - 3 x RM_IHPSG13_2P_256x32

The state rows are padded to 96 bits and the group configuration to 64, so
that the wrappers pick the 32-bit two-port macros that the design already
uses. The group configuration is a two-port RAM used like a one-port one,
with the same address on both ports.

Each configuration table is used by every op in one fixed stage (16 and
21), so a host write in the op's own slot is seen by exactly the ops
dispatched after it, and no forwarding is needed. The state tables are read
at stage 32 and written at stage 36.

Forwarding
~~~~~~~~~~

Both state tables forward the same way, each in its own ``hm_ats_state``,
so the group row is passed between frames of different schedulers of one
group as the scheduler row is between frames of one scheduler. Let op X
read a row at stage 32 and let Y be the youngest older op that writes the
same row back, ``k`` cycles older. Y writes at stage 36, when X is at
``36 - k``.

- ``k`` = 1: Y steps while X is at 34. Y's new row goes straight from the
  step into X's row register at stage 35, through one 2:1 mux whose select
  comes from registers. The recurrence is the step and nothing else.
- ``k`` = 2: Y writes while X is at 34 (snoop of the write-back register).
- ``k`` = 3: Y writes while X's read is in flight at 33 (override
  register).
- ``k`` >= 4: the RAM, with the two-port wrapper returning a write in the
  cycle of the read.

The youngest source wins in that order. A row that Y wrote with injected
code bits is taken by X as corrected or lost, exactly as the decoder would
take the RAM row. Under the assertions, a reference copy of the last row
written to every address checks that the step starts from it whenever that
row is not lost.

The step
~~~~~~~~

``hm_ats_step`` forms both new rows, the residence check and the
eligibility time in one cycle from ``BET``, ``GET`` and the registered
terms. ``T = BET + d`` and its rounded form are two adders. Every compare
is the sign of one difference between ``BET`` or ``GET`` and a term, or of
a three-input sum with one carry-save level, so all of them run beside
``T``:

- ``E`` is ``T`` when ``T > a`` and ``T > GET``, otherwise ``GET`` when
  ``GET > a``, otherwise ``a``.
- The frame misses its residence time when ``T > a + R`` or ``GET > a + R``.
- The new ``BET`` is ``max(T, E - (f - d))``, taken for each choice of
  ``E`` from ``f >= d``, ``T >= GET - (f - d)`` or ``T >= a - (f - d)``.
  The three values ``E - (f - d)`` are ``BET - (f - 2d)``,
  ``GET - (f - d)`` and ``a - (f - d)``.

Each new row is one AND-OR of its candidates (``T``, the three values
above, the floor and the old row for ``BET``, ``T``, ``a``, the floor and
the old row for ``GET``). The selects are exclusive because a frame never
raises or resets a row. The eligibility time is bits [71:20] of ``T``,
``GET`` or ``a`` with ``2^20 - 1`` added, chosen like ``E``.

ATS time and step window
~~~~~~~~~~~~~~~~~~~~~~~~

``hm_ats_time`` holds ``A`` in a 72-bit register that adds ``i_ats_inc``
every cycle or takes ``i_ats_load_value``. ``o_ats_ns`` is registered from
the same next value, so it shows ``floor(A / 2^20)`` of the same cycle.
Two more registers give the op at stage 2 the ``A`` of its dispatch cycle.

The step window is worked out on that late copy, so it is open or closed
for the op's own dispatch cycle. The step strobe of the ingress already
lines up with the op at stage 2, and a load is delayed three cycles so
that it opens the window for the first op dispatched with the loaded time.
On opening, the late ``A`` is stored as the base, and the window stays open
while the late ``A`` less the base is below 2^33 (an unsigned 72-bit
compare). A new strobe or load moves the base.

The age is ``local_ns - time_ns`` of the linearized op, kept in 16 bits
because an in-range descriptor has an age from -2^10 to 2^13 ns. It is
zero for an op that is not a descriptor, is out of range or malformed, or
was dispatched with the window open, so such an op arrives at ``tau``.

Late copy of the ATS time
~~~~~~~~~~~~~~~~~~~~~~~~~

The op at stage 32 (``S_RD``) needs the ``A`` of its dispatch cycle for the
arrival, and the op at stage 34 (``S_DEC``) for the floors and the lost-row
values. Carrying 72 bits with every op from stage 3 to 34 would take 2,304
flip-flops. Instead, a second counter runs ``TIME_LAG = S_MUL - 1`` cycles
(32 at ``S_MUL`` = 33) behind ``A``, and two registers behind it give the
time at stage 34. Both lags come from the stage constants, so they follow a
change of the pipeline depth.

The copy adds the increment that ``A`` added ``TIME_LAG`` cycles before,
or takes the value that ``A`` was loaded with then:

- Every load and every change of ``i_ats_inc`` is marked on a one-bit delay
  line (``load_line_r``, ``inc_line_r``), and its value waits in a short
  queue (two loads, four increments, ``TIME_LOADS`` and ``TIME_INCS``).
- When a load mark leaves its line, the copy takes the oldest load value.
  When an increment mark leaves its line one cycle earlier, the oldest
  increment becomes the copy's own increment.
- ``inc_prev_r`` resets to 0, so the increment of the first cycle after a
  reset is a change like any other and the copy starts from 0 as ``A``
  does.

``o_ats_busy`` is high while either queue has room for one more change at
most. ``hm_csr`` takes the flag into a register and holds a write of
``ATS_INC`` or ``ATS_TIME_HI`` on the register bus in the cycle after it was
high, so that no unit input reaches its load strobe. A change can therefore
still come in the cycle in which the flag rises, and a change of
``ATS_INC`` shows one cycle after its write, which the spare entry covers.
``a_load_room`` and ``a_inc_room`` check that no change meets a full queue.
The unit testbench drives the unit without the flag and changes the
increment up to four times within the lag, which the queues hold.

In simulation the old delay line is kept beside the copy as a reference, and
``a_mul_time`` and ``a_dec_time`` check the copy against it in every cycle
once the line is full.

ECC and scrubbing
~~~~~~~~~~~~~~~~~

Every row carries an extended Hamming code. ``cmd.inject`` is XORed into
code bits [1:0] of a host configuration write and of the state row written
by ``CMD_RESET``. Initialization writes every configuration row with zero
(every scheduler disabled) and every state row with its floor at ``A = 0``.

- Scheduler configuration lost: the frame is dropped with ``REASON_ECC``
  and reads no state row.
- Group configuration lost: the frame is dropped with ``REASON_ECC``. It
  has read both state rows and writes them back unchanged, so a bad state
  row is still repaired.
- State row lost: the row is replaced at stage 34 by ``tau + 2^53 + D``
  (``BET``) or ``tau + 2^53`` (``GET``), with the ``tau`` of the op that
  found it, and written back with a good code. A frame that finds it is
  dropped with ``REASON_ECC``.
- A host read of a lost configuration row returns the decoder's data,
  which equals the stored data bits, with no command error.

A frame reports only the rows that it used, and only when it reached ATS.
Each event carries its table (``TBL_ATS_CFG``, ``TBL_ATS_GRP_CFG``,
``TBL_ATS_ST``, ``TBL_ATS_GRP_ST``) and the row number.

A scrub op writes its state rows back through the step like any other op,
corrected and with a fresh code. A corrected configuration row is captured
in an ``hm_scrub_hold`` four cycles after the read, at stage 20 or 25, and
written back in the first cycle in which the op at the table's stage
neither reads nor writes it. A host write of the row after the scrub read
cancels the write-back.

Host commands
~~~~~~~~~~~~~

Commands on the four ATS tables are checked again at stage 16 (op, index,
and for a scheduler configuration write the group and the ranges of
``byte_time`` and ``cbs``) and refused with the codes of the host
interface, changing nothing. Every one is answered in ``o_rsp`` at stage
36, 20 cycles after it reached the unit. A configuration read returns the
decoded row and a state read the row raised to its floor at the read's ATS
time. The counters of ``TBL_ATS_CNT`` are not in this unit, whose outcome
carries their update (``o_ats.upd``).

Choices where the specification is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A state read writes back the raised row, as a sweep visit would. Raising
  a row to its floor changes no later outcome, so what software reads is
  the same either way.
- A scrub writes a state row back unchanged and does not raise it.
- ``CMD_RESET`` reads the old row and counts its error before it writes
  the floor.
- A configuration write reads nothing and counts no error.
- A descriptor whose filter names a scheduler at or above ``SCHEDS``, or
  whose scheduler names a group at or above ``GROUPS``, is taken as having
  no ATS or a disabled scheduler. The host interface refuses both rows, so
  these are guards only.
- A sweep visit of a row above ``GROUPS`` visits the scheduler alone.

Timing
~~~~~~

Synthesis of the unit alone at the default size and the slow corner, with
the block constraints (the synthesis step of ``make pnr-block-hm_ats``),
meets the clock in the layout estimate with a few tens of picoseconds to
spare. The latest paths are ``o_ats_busy``, two gates behind the queue
counts, against the unit output budget, and the adder of the late copy.
Before the late copy it was the path from the group state row through the
step into the eligibility time. Synthesis trades spare time for area, so
its margins are tighter than the layout. The unit's own layout meets every
target. The figures of both are in the synthesis notes (``syn/README.rst``,
Layout results).

Sequence recovery
-----------------

``hm_seqrec`` runs the IEEE 802.1CB recovery function on the main path. It
takes every op twice: at stage 8 (``i_op_sid`` with the identification
result), where it reads the recovery map with the handle, and again at stage
36 (``i_op_ats``), where ``i_ats_pass`` tells whether a descriptor passed
every earlier stage and ATS. In between it reads the configuration and state
rows of the op's function, so that both are decoded when the step runs at
stage 37. The outcome is registered in ``o_seq`` at stage 38. One op enters per cycle
and nothing stalls. Two frames of one function in consecutive cycles see each
other exactly, because every older op that has not written back is
forwarded.

The unit is split into seven files. Stage numbers, row widths and the op
kinds are shared through ``hm_seqrec_pkg``.

- ``hm_seqrec``: command checks, the op pipeline from stage 8 to 37, the state
  RAM with its encoder and decoder, the lost-row and arming values, the
  write-back, the outcome, the ECC reports and the command response.
- ``hm_seqrec_map``: the map RAM, its code, host access in the op's own slot
  and the scrub hold of a corrected row.
- ``hm_seqrec_cfg``: the configuration RAM, its code, reads and writes in the
  op's own slot and the scrub hold, whose read side is ``hm_cfg_read`` as in
  ``hm_ats_cfg``.
- ``hm_seqrec_fwd``: the merge of the state row with the older ops.
- ``hm_seqrec_step``: the step of the specification as one block of logic.
- ``hm_seqrec_tick``: the prescaler, the tick count and its late copy.

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 8
     - ``i_op_sid``, ``i_sid`` and the command checks. Map read at the handle,
       or a host map read or write, or a scrub read or write-back.
   * - 10
     - Map row out of the RAM, SECDED decode, map event formed.
   * - 11
     - Map row registered. A descriptor whose row is valid and names a
       function below ``FUNCS`` becomes a frame of that function.
   * - 32
     - Configuration read, host configuration write, or the write-back of a
       corrected row.
   * - 34
     - State read. Configuration row out of the RAM, registered before its
       decoder.
   * - 35
     - State read in flight. A write-back to the same function is captured.
       Configuration row decoded.
   * - 36
     - Configuration registered, state row out of the RAM and decoded, merged
       with the older ops. ``i_op_ats`` and ``i_ats_pass`` arrive. Tick ``T``
       of the op, arming points ``T + lat_test_ticks`` and
       ``T + lat_reset_ticks``, and the row that replaces a lost state.
   * - 37
     - The step.
   * - 38
     - ``o_seq``, ``o_evt_latent`` and ``o_rsp`` registered. State written
       back.

``o_ecc`` is not aligned with the op. A map event is reported from stage 11,
and configuration and state events from stage 38, merged by two
``hm_ecc_join`` stages.

Op kinds
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Op
     - Configuration row
     - State row
   * - Descriptor with a valid map row
     - read
     - read, and written back only when ``i_ats_pass`` is set
   * - ``OP_SWEEP``, ``index`` below ``FUNCS``
     - read
     - read and written back
   * - ``OP_SCRUB``, ``index`` below ``FUNCS``
     - read
     - read and written back unchanged
   * - ``CMD_READ`` on ``TBL_SEQ_CFG``
     - read
     - read and written back unchanged
   * - ``CMD_WRITE`` on ``TBL_SEQ_CFG``
     - written, not read
     - read, armed and written back
   * - ``CMD_READ``, ``CMD_CLEAR`` or ``CMD_RESET`` on ``TBL_SEQ_ST``
     - read
     - read and written back

A descriptor reads both rows before it is known to reach recovery, because
``i_ats_pass`` comes only at stage 36. One that does not reach it writes
nothing, reports nothing and is passed over by the forwarding. Every other op
in the table reaches the step, counts the errors of the rows it read and
writes its state row back, so a lost row is rewritten by the op that finds
it, whatever its kind.

RAMs and ECC
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - Rows x bits
     - Row layout
     - Macros at the default size
   * - Map
     - ``HANDLES`` x 16
     - code [15:11], ``seq_map_t`` [10:0]
     - 1 x RM_IHPSG13_1P_4096x16
   * - Configuration
     - ``FUNCS`` x 144
     - code [143:135], ``seq_cfg_t`` [134:0]
     - 5 x RM_IHPSG13_1P_1024x32
   * - State
     - ``FUNCS`` x 189
     - code [188:180], ``seq_state_t`` [179:0]
     - 6 x RM_IHPSG13_2P_1024x32

The map and the configuration are one-port tables. Every op uses each of them
in one fixed stage (8 and 32), so a host write in the op's own slot is seen
by exactly the ops dispatched after it, and no forwarding is needed. The
state is a two-port RAM, read at stage 34 and written at stage 38.
``cmd.inject`` is XORed into code bits [1:0] of a map or configuration write
and of the state row written by ``CMD_RESET`` or ``CMD_CLEAR``. The state row
of a configuration write is written with a good code.

During init every map and configuration row is written with zero and every
state row with the reset state (``take_any`` set, ``rec_seq`` 65535, every
other field zero), each with its valid code.

Forwarding
~~~~~~~~~~

Let op X read the state at stage 34 and let Y be the youngest older op on the
same function that writes its row back, ``k`` cycles older. Y writes at stage
38, when X is at ``38 - k``.

- ``k`` = 1: Y steps while X is at 36. Y's new row is taken straight from the
  step into X's stage 37 register, through one 2:1 mux whose select is known
  early. This is the recurrence, and the step starts from a plain register.
- ``k`` = 2: Y writes while X is at 36 (snoop of the write-back bus).
- ``k`` = 3: Y writes while X's read is in flight at 35 (override register).
- ``k`` >= 4: the RAM, with the two-port wrapper returning a write in the
  cycle of the read.

The youngest source wins in that order. A forwarded row from an op that wrote
with injected code bits is reported correctable or uncorrectable exactly as
the decoder would report the RAM row, and counts as such. A forwarded row from
any other op counts nothing. Under the assertions, a reference copy of the
last row written for every function checks that the row the step starts from
equals it whenever that row is not lost, and a reference copy of the
configuration checks the configuration read in the same way.

The step
~~~~~~~~

``hm_seqrec_step`` forms the next state, the verdict and the counter
increments of the specification in one cycle. Everything that does not
depend on the state is formed at stage 36: the op's tick, the arming points
and the lost-row value. In the step, the gaps to the three stored points,
the history window, ``delta`` and both saturated sums of ``lat_acc`` are
taken from the stored row in parallel, and the timeout, the reset point and
the verdict choose among them at the end. ``delta`` and its negation are
subtracted side by side, so the window shifts of a frame ahead take the low
bits of the one and the lookup of a frame behind the low bits of the other,
with no negation in between. The lost count (a population count of the bits
that leave the window) and the counter increments end at the outcome
register and are not fed back.

The lost counter bit is the OR of the bits that leave the window, not a test
of the count. The outcome marks its update valid without the OR of the
counter field: a frame always counts its verdict or its missing number, and
a visit counts only the two timeouts, whose bits are ready early. The
function number is set with the valid bit, so neither waits for the count.

A ``hist_len`` above 32 can only come from a corrupted row, and the step
takes it as 32.

Ticks
~~~~~

``hm_seqrec_tick`` keeps the 16-bit prescaler and the 32-bit tick count of
the specification, both zero in the first cycle after reset. The step needs
the tick count of the op's dispatch cycle. Instead of carrying 32 bits through
36 stages, the increment strobe runs down a 36-bit shift register and drives
a second counter, which therefore always holds the tick count of 36 cycles
ago. Both counters start at zero together, so the copy is exact also in the
first 36 cycles. The copy feeds stage 36 and is registered for the step.
``o_tick`` is the current count.

Errors
~~~~~~

- Map row: counted by every op that reads it (a descriptor with a handle, a
  host read, a scrub). A descriptor that passed every earlier stage and ATS and read
  an uncorrectable map row is dropped with ``REASON_ECC`` and touches no
  function.
- Configuration row, uncorrectable: a frame is dropped with ``REASON_ECC``
  with no counter and no step, a sweep visit makes no step, and a host read
  returns the decoder's data, which equals the stored data bits.
- State row, uncorrectable: the op rewrites it with the reset state, with
  ``lat_run`` set and both latent error points one period after the op's tick
  when the configuration has ``lat_en`` set and is not itself lost. The op
  then goes on from that row.
- Correctable rows are corrected and reported. The state row is rewritten with
  a fresh code by the op that found it.

Scrubbing
~~~~~~~~~

A scrub op reads map row ``index`` when it is below ``HANDLES`` and the
configuration and state rows when it is below ``FUNCS``. The state row is
written back through the step like any other op's. A corrected map or
configuration row is captured in an ``hm_scrub_hold`` three cycles after its
read and written back in the first cycle in which no op uses that RAM. For the
map, a scrub op that finds the hold full writes it back in its own slot and
leaves its own row to the next pass, as the filter-index table does. A host
write of the row after the scrub read cancels the write-back.

Host commands
~~~~~~~~~~~~~

Commands on ``TBL_SEQ_MAP``, ``TBL_SEQ_CFG`` and ``TBL_SEQ_ST`` are checked
again at stage 8 (op, index, map function and configuration ranges) and
refused with the codes of the host interface, changing nothing. Every one is
answered in ``o_rsp`` at stage 38, 30 cycles after it reached the unit, with
exactly one response. A map read returns the decoded row, a configuration
read the decoded configuration, and a state read the row the step starts
from, after a lost row has been rewritten.

Choices where the specification is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A configuration write reads the state row but not the configuration row it
  replaces, so it counts no configuration error.
- A configuration read, a state command and a scrub read both rows and count
  the errors of both.
- A lost state row is rewritten also by a frame or a sweep visit whose
  configuration row is lost. The rewritten row then has ``lat_run`` clear.
- A lost state row rewritten without latent error detection keeps
  ``timer_tick``, ``lat_test_tick`` and ``lat_reset_tick`` at zero, as after
  initialization.
- Match recovery leaves the history as it is. Only a timeout and
  ``CMD_RESET`` clear it.
- ``o_seq.upd.inc`` has the lost bit set only when ``upd.lost`` is not zero.
- A map row whose function is not below ``FUNCS`` is taken as invalid.

Timing
~~~~~~

Synthesis of the unit alone at the default size and the slow corner (1.08 V,
125 C), with the block constraints (the synthesis step of ``make
pnr-block-hm_seqrec``), gave 13,002 cells, 2,661 registers and 12 macros
(2.54 mm² of macros and 0.23 mm² of standard cells). It met 10.42 ns with
0.17 ns to spare in the layout estimate. The latest paths ran from the op's
tick through the latent error points of the step into the forwarded state,
and from the command data into the arming adders. In a run by hand with the
clock in the constraints set to 8.0 ns only the macro outputs into their
wrapper registers failed, so the step had more than 2 ns of real margin.
That run was made before the step took both differences side by side and was
not repeated.

ECC
---

Every table row is stored with an extended Hamming code (``hm_ecc_enc``) and
checked on every read (``hm_ecc_dec``). Every unit reports an ``ecc_rep_t`` on
its ``o_ecc`` port each cycle: the number of rows it found corrected, the
number it found uncorrectable, and one of them for the log, an uncorrectable
row ahead of a corrected one. ``hm_ecc_join`` adds the counts of two sources in
one registered stage, so two tables that report in the same cycle lose
nothing. ``hm_ecc_log`` adds the counts of every unit into ``ECC_CORR_COUNT``
and ``ECC_UNCORR_COUNT`` and keeps the logged row of the lowest reporting unit
for ``ECC_LAST``. The rest of this note covers
the scrubber, which finds errors in rows that no frame or command reads.

Scrubbing
~~~~~~~~~

A second ``hm_sweep`` (instance ``u_scrub``) sits beside the meter sweep and
asks the dispatch calendar for one op every ``SCRUB_PERIOD`` cycles (default
256). The op has kind ``OP_SCRUB`` and
carries a row index in ``op.index``, which walks from 0 to ``SCRUB_ROWS - 1``
and wraps. ``SCRUB_ROWS`` is the depth of the deepest pipeline table, the
largest of ``SID_ROWS``, ``NUM_STREAMS``, ``FILTERS`` and ``METERS`` (4,096 at
full size). The envelope tables, with ``METERS / 4`` rows, are never the
deepest. As with the sweep, a period that ends while the last request
still waits for its grant is dropped. The op flows through the pipeline like
any other, produces no result, and keeps latency and throughput unchanged.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_init_done``
     - in
     - Start after table initialization
   * - ``i_gnt``
     - in
     - Calendar grant of the request
   * - ``o_req``
     - out
     - Request, held until granted
   * - ``o_index``
     - out
     - Row index of the request

In each unit the scrub op reads row ``op.index`` of every table that has that
row, at the stage where the unit reads the table for a frame. The existing
decoder and event path report what it finds, so a scrubbed error is counted,
logged and raises its interrupt cause exactly like an error found by a frame.

.. list-table::
   :header-rows: 1

   * - Table
     - Port
     - Read at stage
     - Corrected row written
   * - SID ways
     - 1P
     - 2
     - In the next cycle that leaves its way free
   * - Filter index
     - 1P
     - 8
     - In the next cycle that leaves the table free, corrected entries only
   * - Filter configuration
     - 1P
     - 11
     - In the next cycle that leaves the table free
   * - Meter state
     - 2P
     - 16
     - Always, by its own write-back at stage 25
   * - Meter configuration (four banks)
     - 2P
     - 16, bank ``r mod 4`` at row ``r / 4``
     - At stage 19, when no commit writes back in that cycle
   * - Envelope state
     - 2P
     - 16
     - Always, by its own write-back at stage 32
   * - Envelope configuration
     - 2P
     - 16
     - By the scrub op itself, unless a commit reached the row after the read
   * - Filter and meter counters
     - 2P
     - after the result
     - Always, by its own write-back

One-port tables
^^^^^^^^^^^^^^^

The read port of a one-port table belongs to the op in that slot. At first
the next scrub op wrote the corrected row back in place of its own read,
which left that op's row unread until the next pass. A row with a bit that
failed for good was corrected again on every pass, so the row after it in
the walk was never read and a single-bit error there could grow into a
second. A scrub op now always reads its own row. The corrected row and its
address are kept in ``hm_scrub_hold``, three cycles after the read, and
written back in the first cycle in which the op in the table's RAM stage
neither reads nor writes that RAM (for the SID, that way). Every meter refresh
of the sweep leaves the SID ways and the filter tables free, and so do
bubbles, commands of other tables and scrub ops beyond a table's depth, so
the write-back waits at most ``SWEEP_PERIOD + 48`` cycles and mostly one or
two. A SID host write of any way counts as busy for every way, because the
ways share the write data and its encoder.

The hold keeps one row. A new capture replaces a row that is still held, so
a row that keeps failing cannot keep the rows read after it from being
corrected. The replaced row keeps its error, and the next pass finds it
again. The test ``scrub_stuck_rows`` holds a bit of one row of each of the
three tables at the wrong value through four passes and checks that the next
row of each table is read, counted and written back in every pass.

A host write must never be overwritten by an older scrub value. The hold
refuses a capture when a host write reached the same row in the cycles since
the scrub read it, and it drops a held row when a host write reaches that row
before the write-back. A filter-index write of any entry of the row counts as
a write of the row.

The SID counts every bad way that an op reads and logs one of them, an
uncorrectable way ahead of a corrected one and then the lowest way, and holds
the logged row for write-back. A corrected way
beside an uncorrectable one at the same index is therefore written back on a
later pass. The filter-index row has one code per entry, so
``hm_filter_scrub`` decodes all eight entries with their own decoders, reports
one event for the row (``handle x 8 + entry``, chosen the same way) and writes
back only the corrected entries with the RAM's write mask.

Read-modify-write tables
^^^^^^^^^^^^^^^^^^^^^^^^

For the meter, a scrub op is a state op with no time step, so the forwarding
treats it like any other op on that meter. An older op in flight wins, and a
younger op sees the row that the scrub writes. The scrub also sets the bucket
step's hold input, so the buckets are not clamped to the burst sizes and the
written row equals the row read, with a fresh code. An uncorrectable state row
is rewritten with empty buckets and ``t_last`` equal to the local time plus
2^10 ns, as for every other op that finds a lost state row. The configuration is written only by
commits, so a scrub writes a corrected configuration row itself in its time
stage, with the value after any older commit on the meter. A commit writing
back in the same cycle keeps the port, and the row is found again on the next
pass. A configuration row that cannot be corrected is kept.

For the counters, a scrub op enters both counter pipelines with no increment.
The row goes through the usual forwarding and is written back unchanged, or
cleared when it cannot be corrected.

Gate lists
^^^^^^^^^^

``hm_gate_scrub`` visits the two list banks of ``hm_gate`` row by row, both
banks of a row before the next row. It reads a row in a cycle where neither
the engine nor a host command uses that bank and decodes it two cycles later.
A corrected row is written back in a later free cycle of that bank, unless the
engine or the host wrote the row after the read. Events name the operational
or admin list by the gate's current bank and use ``gate x LIST_LEN + entry``.
The scrubber passes its event to the ECC merge in a cycle where the host
reports none. A row takes at least four cycles, five with a write-back, so a
pass over 2 x 8,192 rows takes about 0.7 ms when the banks are mostly free.

The engine reads the state and configuration rows of a gate on every visit,
once per round of ``max(GATES, 16)`` cycles. The state row is written back on
every visit anyway. A configuration half with a corrected error is written
back from the visit's decode stage (stage 3) with a fresh code, through the
write mask of that half. Visits of one gate never overlap, so no other write
to the row can fall between the read and this write. A visit that writes its
own configuration row in its write-back stage in the same cycle keeps the
port, and the next round repairs the row.

Coverage and limits
^^^^^^^^^^^^^^^^^^^

A pass of the pipeline tables takes ``SCRUB_ROWS x SCRUB_PERIOD`` cycles
(10.9 ms at full size and 96 MHz), and every row of every pipeline table is
read once in each pass.

These rows are not scrubbed: the SID CAM and the stream blocked latches (flops
without a code). The gate RAMs are scrubbed by the gate itself (see Stream
gates).

Host interface (hm_csr)
-----------------------

``hm_csr`` is the host's view of the block. It is split into four modules:

- ``hm_axil_slice`` is the register slice at the port of each of the five
  channels.
- ``hm_axil_slave`` takes AXI4-Lite transfers into holding registers and
  registers the responses.
- ``hm_csr`` decodes the address, keeps the registers, the event counters and
  the interrupt logic, and applies the holding rule.
- ``hm_cmd_ctrl`` runs one table command at a time: static checks, the wait for
  initialization and for the drain of the previous pipeline op, issue to the
  pipeline or to the gate, and completion.

Unit ports
~~~~~~~~~~

The AXI ports are those of the top level. The rest connect to the other units.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_rst_next_n``
     - in
     - Last reset synchronizer stage, for the ready and valid registers of
       the slices
   * - ``i_init_done``
     - in
     - Table initialization has ended, commands may issue
   * - ``o_cmd``
     - out
     - ``cmd_t``, stable from issue until the response. Table, index and
       inject of a pipeline command stay up to the cycle in which
       ``hm_stats`` decodes its op, unless a direct gate command issues
   * - ``o_host_req``, ``i_host_gnt``
     - out, in
     - Pipeline op request, valid/ready with the arbiter
   * - ``o_cmd_direct``
     - out
     - One-cycle strobe that hands a gate command to ``hm_gate``
   * - ``i_rsp[7]``
     - in
     - ``cmd_rsp_t`` of every responder, ORed, at most one valid
   * - ``o_port_cfg[12]``
     - out
     - ``PORT_CFG`` registers, to ``hm_sid``
   * - ``i_irq_evt``
     - in
     - One-cycle cause strobes by ``INT_STATUS`` bit
   * - ``i_ecc_corr_count``, ``i_ecc_uncorr_count``, ``i_ecc_last``
     - in
     - Error log of ``hm_ecc_log``, read through the ECC registers
   * - ``o_seq_tick``
     - out
     - ``SEQ_TICK``, to ``hm_seqrec``
   * - ``i_seq_tick_count``
     - in
     - Tick count of ``hm_seqrec``, read through ``SEQ_TICK_COUNT``
   * - ``o_irq``
     - out
     - Interrupt line, registered

AXI front end
~~~~~~~~~~~~~

Every channel first passes an ``hm_axil_slice``, placed in ``hm_csr`` so that
the unit's own layout also sees registered host ports. A slice is a two-entry
skid buffer. Its output valid and data and its input ready are registers, and
the second entry catches the transfer that arrives while the output is held,
so a slice takes one transfer per cycle and adds one cycle on its channel.
The slices of AW, W and AR face the host with their ready, and those of B and
R with their valid. These registers load from ``rst_next_n``, so they are low
in every cycle of internal reset, and the AW, W and AR readies are high in the
first cycle after it.

Behind the slices, each of the AW, W and AR channels has one holding register
in ``hm_axil_slave``. Its ready is a flop that is set when the holding
register will be empty in the next cycle. The flops reset to zero, so this
ready rises in the second cycle after reset. A transfer taken by a slice in
the first cycle reaches the slave in that second cycle and does not wait.

A write is performed when both its address and its data are held and no write
response is pending in the slave. It takes effect at the clock edge that
raises the slave's BVALID, which reaches the port one cycle later. A read
samples its register two cycles before RVALID rises at the port. With the host
ready for responses, the slave takes one write and one read every two cycles,
and the slices hold the transfers that the host offers in between.
Address bits [1:0] are ignored, so every access reads or writes a whole
register.

The register block can refuse to perform a held access (the holding rule
below). The transfer then stays in its holding register without a response,
and later transfers on the same channel wait behind it, as AXI ordering
requires. The other channel keeps running.

Registers
~~~~~~~~~

The register map is that of the specification. Writes apply byte strobes to
every writable register. An unmapped address returns SLVERR, with zero data on
a read. A write to a read-only register is dropped with OKAY.

- ``INT_STATUS`` is updated as ``(INT_STATUS & ~clear) | raise``, so a cause
  raised in the cycle of a write-1-to-clear of the same bit stays set.
  ``IRQ_CMD_DONE`` and ``IRQ_CMD_ERR`` are raised by the sequencer, the other
  causes come from ``i_irq_evt``.
- ``o_irq`` is a flop loaded with ``|(INT_STATUS & INT_ENABLE)`` of the next
  state. It therefore changes in the same cycle as the registers, one cycle
  after the event strobe.
- ``MALFORMED_COUNT``, ``RANGE_COUNT`` and ``MULTI_HIT_COUNT`` count the
  strobes of their causes. The ECC registers read the inputs directly.
- ``CMD`` keeps only its op and table fields (bits 3:0 and 12:8). A write of
  ``CMD`` starts a command whatever its byte strobes.
- ``SEQ_TICK`` resets to 95. A write below 95 stores 95, so a read returns the
  value in force. Ticks shorter than 96 cycles could let a recovery point fall
  due twice between two sweep visits.
- ``SEQ_TICK_COUNT`` reads the tick count of ``hm_seqrec`` directly.

Table commands
~~~~~~~~~~~~~~

The sequencer has five states.

.. list-table::
   :header-rows: 1

   * - State
     - Action
   * - ``CS_IDLE``
     - Waits for a write of ``CMD``
   * - ``CS_CHECK``
     - Runs the static checks on ``CMD``, ``CMD_INDEX`` and ``DATA``. An
       error completes the command. Otherwise the command issues when
       initialization has ended and, for a pipeline command, the drain has
       run out
   * - ``CS_WAIT``
     - Waits for ``i_init_done`` and the drain, then issues
   * - ``CS_REQ``
     - Holds ``o_host_req`` until the cycle with ``i_host_gnt``
   * - ``CS_WAIT_RSP``
     - Waits for the one valid ``i_rsp`` entry, then completes

The static checks are applied in this order, and the first that fails gives
the error:

1. ``CERR_TABLE`` for table codes 12 to 14 and above 25.
2. ``CERR_OP`` for an op outside the table's list in the specification. Op 0
   and ops above 9 fail on every table.
3. ``CERR_INDEX`` for an index at or beyond the table's rows at the configured
   sizes. Lookups skip this check. Filter counter slots 6 and 7 and meter
   counter slot 3 hold no counter, so they fail too. The recovery map has
   ``HANDLES`` rows, the configuration and state ``SEQ_FUNCS`` rows, and the
   recovery counters ``SEQ_FUNCS x 8``.
4. ``CERR_RANGE`` for a meter commit with ``cir`` or ``eir`` above
   ``RATE_MAX`` or ``cbs`` or ``ebs`` above ``BURST_MAX``, a gate admin entry
   write with an interval below 2,000 ns, a gate configuration write with a
   cycle time below 16,000 ns or a list length of 0 or above
   ``GATE_LIST_LEN``, a filter-index or filter write whose valid filter,
   gate or meter number is beyond the configured sizes, a valid recovery map
   row whose function is at or above ``SEQ_FUNCS``, and a recovery
   configuration with ``hist_len`` outside 2 to 32 or ``reset_ticks`` below
   1,024, or, with ``lat_en`` set, ``lat_paths`` below 2 or ``lat_test_ticks``
   or ``lat_reset_ticks`` below 1,024, and an envelope commit with a
   ``cir_max`` or ``eir_max`` that is neither 0 nor from 1,000 to
   ``RATE_MAX``. The member rules of an envelope depend on the rows and the
   enable bits, and are checked in the pipeline by ``hm_meter`` and
   ``hm_envelope``.

The checks read the data right aligned in ``DATA``, as the units will. A
statically refused command never reaches ``o_cmd``, the arbiter or the gate.

At issue the op, table, index and inject are loaded into the ``o_cmd``
registers. The write data is ``DATA`` itself, which cannot change while the
command runs. ``inject`` is the value of ``ECC_INJECT`` at the write of
``CMD``, kept in a register of its own until the issue, so a later write of
``ECC_INJECT`` only affects later commands. Commands on
``TBL_GATE_ADMIN``, ``TBL_GATE_OPER``, ``TBL_GATE_CFG`` and ``TBL_GATE_ST``
other than ``CMD_CLEAR`` pulse ``o_cmd_direct`` for one cycle. Every other
command raises ``o_host_req``. The op field of ``o_cmd`` returns to
``CMD_NOP`` after the response.

On the response the sequencer writes the error to ``CMD_STATUS``, raises
``IRQ_CMD_DONE`` and, on an error, ``IRQ_CMD_ERR``. ``DATA`` is loaded with
the 512 bits of ``rdata`` for a read, read-and-clear or lookup that returned
no error. A refused command leaves ``DATA`` unchanged. ``CMD_STATUS`` keeps
the previous error while a command runs.

Cycles are counted from the first cycle in which BVALID of the ``CMD`` write
is high at the port (cycle 0):

- A static error is visible in ``CMD_STATUS`` and ``INT_STATUS`` in cycle 0.
- ``o_host_req`` or ``o_cmd_direct`` is first high in cycle 0 when
  initialization has ended and, for a pipeline command, the drain has run
  out.
- A response in cycle ``r`` is visible in the registers and in ``o_irq`` in
  cycle ``r + 1``, and a held access to ``DATA`` is performed from then on.

Drain
^^^^^

The SID, filter and gate units answer a command long before its op reaches
the end of the pipeline, and every unit behind them still decodes the op from
``o_cmd``, ``hm_stats`` last at ``op_done``. A pipeline command issues only
once the op of the previous one has reached ``hm_stats``, or the next command
would be taken for it there. The drain count is loaded with ``ST_CMD_LAST``
at ``i_host_gnt``, a cycle before the dispatch, and reaches zero in the cycle
in which ``hm_stats`` decodes the op. The next pipeline command may issue in
that cycle, because ``o_cmd`` changes at its end, so two pipeline ops are
dispatched at least ``LATENCY + 2`` cycles apart.

A direct gate command does not wait. No unit acts on a gate table after
dispatch except on a latch clear, which is a pipeline command. The write data
is ``DATA`` and is held only until the response, which is enough, because no
unit reads a field of a command after the cycle in which the command is
answered.

Holding rule
^^^^^^^^^^^^

While the sequencer is not idle, ``hm_csr`` refuses to perform writes and
reads of ``CMD``, ``CMD_INDEX`` and ``DATA``. A command therefore always uses
the data written before it, a read of ``DATA`` after it returns its result,
and a second write of ``CMD`` waits until the first command completes. The
status, interrupt and counter registers stay accessible on a channel that is
not blocked by a held access, so software can poll ``STATUS`` while a command
runs.

Lookups
^^^^^^^

A ``desc_t`` is 533 bits, so its sequence number and ``port`` fields lie
above the 512-bit ``DATA``. ``hm_sid`` takes the port of a lookup from ``CMD_INDEX[3:0]``, and
``hm_csr`` passes the index of a lookup unchanged although it does not check
it.

Reset
~~~~~

Reset clears every register, including ``DATA`` and ``PORT_CFG``, and returns
the sequencer to idle. A command in flight is lost, and no unit answers it
because every unit takes its reset copy in the same cycle. AXI transfers held
in the slices or the slave are lost without a response.

Assertions
~~~~~~~~~~

- AXI: every valid is held with a stable payload until its ready, on the
  master and the slave side. Every response has a request, at most two
  transfers per channel are in flight, and ready is low after a reset cycle.
- Slices: ready and valid are low after a cycle with ``rst_next_n`` low, ready
  is high in the first cycle after reset, the second entry is full only while
  the output is held, and a held output keeps its data.
- Commands: ``CMD`` is written only while idle, at most one command is open,
  ``o_cmd`` is stable from issue to response, no pipeline command issues
  while the drain runs, a response comes only while one is awaited, at most
  one ``i_rsp`` entry is valid, and a response arrives within 1,024 cycles.
- Top level: at every stage of a host op up to ``hm_stats``, ``o_cmd`` still
  carries the table, index and inject that it had at the dispatch, and the
  same op or ``CMD_NOP``, unless a direct gate command has issued since.
- Handshakes: ``o_host_req`` stays high until its grant, ``o_cmd_direct`` lasts
  one cycle and never meets a request, commands issue only after
  initialization, and ``i_init_done`` never falls outside reset.

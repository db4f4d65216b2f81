Homam-PSFP interface specification
==================================

Homam-PSFP applies IEEE 802.1Qci per-stream filtering and policing to the
ingress of a 12-port bridge. Every frame descriptor enters one in-order
pipeline that identifies its stream, selects a stream filter, checks the
stream gate at the frame's own timestamp, meters the frame and returns one
result exactly ``L`` cycles after it entered. This document states what is seen
at the ports and registers. It is the reference for the testbench and the
transaction-level model.

The shared types named below (``desc_t``, ``result_t`` and the row structs)
are those of ``rtl/hm_pkg.sv``. A struct is packed with its first field in the
most significant bits.

Clock, reset and sizes
----------------------

The block has one clock, ``i_clk``, specified at 96 MHz, and one active-low
reset input, ``i_rst_n``, which may be asynchronous to the clock. There is one
clock domain, so a reset of the block resets everything.

``i_rst_n`` passes a two-stage synchronizer and then one register per unit, so
every unit enters and leaves reset in the same cycle. This internal reset is
``i_rst_n`` delayed by exactly three cycles, on assertion and on release, and
the unit registers reset synchronously from it. Below, cycle ``c`` is the cycle
whose closing rising edge samples ``i_rst_n``.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ``i_rst_n`` low
     - ``c``
   * - Internal reset low, no transfer on any port
     - ``c + 3``
   * - Every register holds its reset value
     - ``c + 4``
   * - ``i_rst_n`` high again
     - ``r``
   * - Internal reset high, the first cycle after reset
     - ``r + 3``

A low level in one cycle is the shortest pulse that is honoured. It gives one
cycle of internal reset, which is enough to reset every register and to restart
initialization. The level must meet the setup and hold time of the
synchronizer's first stage at that edge, so a source that is asynchronous to
``i_clk`` must hold ``i_rst_n`` low for at least two cycles.

During the three cycles of delay the block runs as before. Ports accept
transfers, results appear and host commands complete. Whatever is inside the
block when the internal reset goes low is lost: descriptors in the port FIFOs,
ops in the pipeline, host commands in flight and AXI transactions not yet
answered. In every cycle in which the internal reset is low,
``o_desc_ready``, ``o_axi_awready``, ``o_axi_wready``, ``o_axi_arready``,
``o_axi_bvalid`` and ``o_axi_rvalid`` are low, so no transfer takes place on a
descriptor port or on the host bus. The other outputs keep their last value in
the first cycle of internal reset and show their reset values (every valid low,
``o_irq`` low) from the second. Every time after reset in this specification,
such as the end of initialization or the first tick, counts from the first cycle
after the internal reset.

Table sizes are top-level parameters. The default build is the full size.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_STREAMS``
     - 4096
     - Stream handles, rows of the filter-index table
   * - ``SID_ROWS``
     - 2048
     - Rows of each of the four identification ways
   * - ``FILTERS``
     - 1024
     - Stream filters and their counters
   * - ``METERS``
     - 1024
     - Flow meters and their counters
   * - ``GATES``
     - 128
     - Stream gates
   * - ``GATE_LIST_LEN``
     - 64
     - Entries of each gate control list
   * - ``SEQ_FUNCS``
     - 1024
     - Sequence recovery functions and their counters
   * - ``ATS_SCHEDS``
     - 1024
     - ATS schedulers and their counters
   * - ``ATS_GROUPS``
     - 256
     - ATS scheduler groups
   * - ``FIFO_DEPTH``
     - 4
     - Descriptors held per port
   * - ``SWEEP_PERIOD``
     - 64
     - Cycles between two refreshes of the sweep

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Reset, active low, synchronized inside the block
   * - ``i_desc_valid[p]``
     - in
     - 12
     - Descriptor valid, one bit per port
   * - ``o_desc_ready[p]``
     - out
     - 12
     - Descriptor ready, one bit per port
   * - ``i_desc[p]``
     - in
     - 12 x ``desc_t``
     - Descriptor of each port
   * - ``i_ptp_sec``
     - in
     - 48
     - Local PTP time, seconds
   * - ``i_ptp_ns``
     - in
     - 32
     - Local PTP time, nanoseconds (below 10^9)
   * - ``i_ptp_step``
     - in
     - 1
     - One-cycle strobe, asserted in the first cycle that shows a stepped time
   * - ``i_axi_*``, ``o_axi_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit byte address, 32-bit data
   * - ``o_res_valid``
     - out
     - 1
     - Result valid
   * - ``o_res_port``
     - out
     - 4
     - Port of the descriptor, the interface index also for a malformed
       descriptor whose port field differs
   * - ``o_res_pass``
     - out
     - 1
     - Frame passes
   * - ``o_res_reason``
     - out
     - 4
     - Drop reason, ``REASON_NONE`` on a pass
   * - ``o_res_ipv``
     - out
     - 3
     - Internal priority value
   * - ``o_res_de``
     - out
     - 1
     - Drop eligible
   * - ``o_res_handle_valid``
     - out
     - 1
     - The frame was identified as a stream
   * - ``o_res_handle``
     - out
     - 12
     - Stream handle
   * - ``o_res_recovered``
     - out
     - 1
     - The frame passed a recovery function with a sequence number
   * - ``o_res_elig_valid``
     - out
     - 1
     - The frame passes with an ATS eligibility time
   * - ``o_res_elig_time``
     - out
     - 52
     - Eligibility time in ns, modulo 2^52
   * - ``o_ats_time``
     - out
     - 52
     - ATS time in ns, modulo 2^52
   * - ``o_disp_valid``
     - out
     - 1
     - A descriptor was dispatched into the pipeline this cycle
   * - ``o_disp_port``
     - out
     - 4
     - Its port, the interface index also for a malformed descriptor
   * - ``o_disp_op_valid``
     - out
     - 1
     - A host command, refresh or scrub op was dispatched this cycle
   * - ``o_disp_op_kind``
     - out
     - 2
     - Its kind: 1 host command, 2 sweep refresh, 3 scrub
   * - ``o_disp_op_index``
     - out
     - 16
     - The meter of a refresh or the row of a scrub, zero for a command
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, active high

Every output is driven from a register. Every input lands in a register
before any logic other than a write enable or the handshake of its port: the
descriptors in the port FIFOs, the PTP inputs in their own registers, the host
bus in a register slice on each channel and the reset in its synchronizer. The
valid and ready inputs pass the handshake logic that updates the FIFO
pointers and the slice state.

Descriptors
-----------

A port transfers a descriptor in a cycle in which ``i_desc_valid[p]`` and
``o_desc_ready[p]`` are both high. Valid must not depend on ready. Ready is low
in reset and until table initialization has ended (it rises two cycles after
``STATUS`` bit 0 is set, see Reset and initialization), and is otherwise high
while the port's FIFO has room.

A port is specified to offer descriptors no faster than its line rate: two
consecutive descriptors of a port are at least the wire time of the later frame
apart (its length plus 20 octets of preamble and gap, at 10 Gb/s for ports 0
to 3 and 1 Gb/s for ports 4 to 11). A port that keeps to this never sees ready
low after initialization.

.. list-table:: ``desc_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``seq_valid``
     - 1
     - The frame carries a sequence number
   * - ``seq_num``
     - 16
     - Sequence number, used only when ``seq_valid`` is set
   * - ``port``
     - 4
     - Port number, must equal the interface index
   * - ``ts_sec``
     - 48
     - Ingress timestamp, seconds
   * - ``ts_ns``
     - 32
     - Ingress timestamp, nanoseconds
   * - ``length``
     - 14
     - Frame length in octets
   * - ``pcp``
     - 3
     - Priority
   * - ``dei``
     - 1
     - Drop eligible indicator
   * - ``vlan_tagged``
     - 1
     - The frame carries a VLAN tag
   * - ``vid``
     - 12
     - VLAN ID, used only when ``vlan_tagged`` is set
   * - ``da``, ``sa``
     - 48 each
     - Destination and source MAC address
   * - ``l3_type``
     - 2
     - 0 none, 1 IPv4, 2 IPv6 (3 is treated as none)
   * - ``src_ip``, ``dst_ip``
     - 128 each
     - IP addresses, IPv4 in the low 32 bits
   * - ``dscp``
     - 6
     - DSCP
   * - ``ip_proto``
     - 8
     - IP protocol or IPv6 next header
   * - ``l4_valid``
     - 1
     - The L4 ports are present
   * - ``src_port``, ``dst_port``
     - 16 each
     - L4 ports

A descriptor is malformed when its port field differs from its interface
index, its nanoseconds are 10^9 or more, its seconds are 2^34 or more, or its
length is zero. A malformed descriptor is not looked up. Its result is a drop
with ``REASON_MALFORMED``, no handle, IPV equal to its ``pcp`` and DE equal to
its ``dei``. It increments ``MALFORMED_COUNT`` and raises ``IRQ_MALFORMED``.

Time
~~~~

Times inside the block are 64-bit nanosecond counts, ``sec x 10^9 + ns``.
``i_ptp_sec``, ``i_ptp_ns`` and ``i_ptp_step`` are registered before any logic,
so the block sees them one cycle late. The local time ``T_local`` of an op is
the linearized value of ``i_ptp_sec`` and ``i_ptp_ns`` sampled in the cycle
before the op's dispatch cycle, the cycle in which the op shows on
``o_disp_valid`` or ``o_disp_op_valid``. A strobe on ``i_ptp_step`` in cycle
``n`` acts in the block as the step of the time it marks, one cycle later. A descriptor's time is its own
linearized timestamp ``t``. Refresh ops of the sweep and meter commits use
``T_local - 2^13``.

A descriptor is in range when ``T_local - 2^13 <= t <= T_local + 2^10``.
An out-of-range descriptor is processed in full, except that its meter gets
zero elapsed time and keeps its last update time, and its gate is resolved at
``T_local`` instead of ``t``. It increments ``RANGE_COUNT`` and raises
``IRQ_RANGE``. A malformed descriptor is not range checked.

The time from a descriptor's timestamp to its dispatch is at most 4.4 us when
every port keeps to its line rate and delivers each descriptor at most 4 us
after its timestamp (the port lag).
The range window and the sweep lag rest on this bound.

Dispatch and latency
~~~~~~~~~~~~~~~~~~~~

One op enters the pipeline per cycle. An op is a descriptor, a host table
command, a meter refresh of the sweep or a scrub access. ``o_disp_valid``
is high with ``o_disp_port`` in the cycle a descriptor leaves its port FIFO.
The result of that descriptor is presented exactly ``L = 39`` cycles later.
Nothing stalls the pipeline after dispatch.

Every other op shows on ``o_disp_op_valid`` in the cycle it enters the
pipeline, with its kind and index, and never in the same cycle as a
descriptor. A pipeline host command, a refresh and a scrub take effect between
the descriptors dispatched before them and those dispatched after them, so the
dispatch outputs give the exact order of every op on a row. Direct gate
commands and commands refused by a static check are not dispatched and do not
show there.

Dispatch follows a 32-slot calendar. Ports 0 to 3 own five slots each, ports
4 to 11 one slot each, the host two slots, the sweep one and the scrubber one.
A slot whose owner has nothing to send goes to the next requester in round
robin order (ports, host, sweep, scrubber). Each 10GbE port is therefore
served at 15.0 Mpps or more and each 1GbE port at 3.0 Mpps or more. The host
is served in one of its own slots at the latest, and its commands are spaced
as given under Table commands.

Results
-------

The result port has no ready. Results leave in dispatch order, so every port
sees its results in the order its descriptors were accepted. Host commands,
refreshes and scrubs produce no result.

The drop reason is the first that applies, in this order.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - ``REASON_NONE``
     - The frame passes
   * - 1
     - ``REASON_MALFORMED``
     - Malformed descriptor
   * - 2
     - ``REASON_ECC``
     - An uncorrectable error in a row the frame read
   * - 3
     - ``REASON_BLOCKED``
     - The filter's stream blocked latch was set
   * - 4
     - ``REASON_SDU``
     - Length above the filter's maximum SDU
   * - 5
     - ``REASON_GATE_LATCH``
     - The gate is held closed by one of its latches
   * - 6
     - ``REASON_GATE_CLOSED``
     - The gate was closed at the frame's time
   * - 7
     - ``REASON_OCTETS``
     - The frame exceeds the interval's octet maximum
   * - 8
     - ``REASON_RED``
     - The meter or its envelope colored the frame red
   * - 9
     - ``REASON_YELLOW``
     - Yellow with drop-on-yellow
   * - 13
     - ``REASON_RESIDENCE``
     - ATS found the eligibility time beyond the arrival plus
       ``MaxResidenceTime``
   * - 10
     - ``REASON_DUPLICATE``
     - Sequence recovery found the number already accepted
   * - 11
     - ``REASON_ROGUE``
     - Sequence recovery found the number outside the history
   * - 12
     - ``REASON_TAGLESS``
     - No sequence number and the recovery function does not take such
       frames

The internal priority value is the gate's IPV when the frame passed a gate
whose current entry has an IPV, and the frame's ``pcp`` otherwise. DE is set
for a frame colored yellow, and otherwise equals the frame's ``dei``. The
handle fields give the stream handle when the frame was identified.

ATS runs only on frames that passed the filter, gate and meter, and
sequence recovery only on frames that ATS passed as well, so their reasons
(13, then 10 to 12, and ``REASON_ECC`` for their own tables) never replace an
earlier one.

Stream identification
---------------------

Each port applies one identification function to a frame, chosen by the port's
``PORT_CFG`` register and the frame class: IPv4 (``l3_type`` 1), IPv6
(``l3_type`` 2) or other. A frame is never tried against a second function.
A ``PORT_CFG`` write applies to every descriptor dispatched after the cycle in
which it takes effect.

.. list-table::
   :header-rows: 1

   * - Code
     - Function
     - Key fields, most significant first
   * - 0
     - off
     - none, the frame misses
   * - 1
     - null stream identification
     - ``da``, ``vid``
   * - 2
     - source MAC and VLAN
     - ``sa``, ``vid``
   * - 3
     - IP stream identification
     - ``da``, ``vid``, ``src_ip``, ``dst_ip``, ``dscp``, ``ip_proto``,
       ``src_port``, ``dst_port``

In every key, ``vid`` is the descriptor's VID when ``vlan_tagged`` is set and zero
otherwise. The L4 ports are zero when ``l4_valid`` is clear. For the IP
function the port's 8-bit IP field mask selects the fields: a field whose
mask bit is clear is zero in the key. The mask bits are, from bit 0: ``da``,
``vid``, ``src_ip``, ``dst_ip``, ``dscp``, ``ip_proto``, ``src_port``,
``dst_port``.

The key ``K`` is 368 bits. A narrow key (every function except IP on an IPv6
frame) is::

    K[367:184] = 0
    K[183:182] = function code
    K[181]     = 0
    K[180:0]   = fields, right aligned

where the IP fields of an IPv4 frame take the low 32 bits of each address, so
that they fill 170 bits. A wide key (IP function on an IPv6 frame) is::

    K[367:366] = 3
    K[365]     = 1
    K[364:0]   = fields with 128-bit addresses (362 bits), right aligned

Hash functions
~~~~~~~~~~~~~~

Way ``w`` is read at row ``h_w(K)``. Each hash is a 32-bit CRC over the 368
bits of ``K``, most significant bit first, with an initial value of
``0xFFFFFFFF``, no reflection and no final inversion. Per bit ``b``::

    f   = crc[31] ^ b
    crc = (crc << 1) ^ (f ? P_w : 0)

The row is the low ``log2(SID_ROWS)`` bits of the final CRC.

.. list-table::
   :header-rows: 1

   * - Way
     - Polynomial ``P_w``
   * - 0
     - ``0x04C11DB7``
   * - 1
     - ``0x1EDC6F41``
   * - 2
     - ``0x741B8CD7``
   * - 3
     - ``0x814141AB``

Table and matching
~~~~~~~~~~~~~~~~~~

The table has four ways of ``SID_ROWS`` rows (``sid_way_row_t``) and a 32-entry
overflow CAM (``sid_cam_row_t``). Software places entries with the hashes
above.

- A narrow entry sits in one way ``w`` at row ``h_w(K)``, with ``valid`` set,
  ``wide`` clear and ``key_half = K[183:0]``.
- A wide entry takes a way pair, ways 0 and 1 or ways 2 and 3. The even way
  holds ``K[183:0]`` at its own hash with ``upper`` clear, the odd way holds
  ``K[367:184]`` at its own hash with ``upper`` set. Both halves carry ``wide``
  and the same ``pair_tag``, which software keeps unique among the installed
  wide entries.
- A CAM entry holds the whole key.

A way matches when its row is valid and narrow, its key half equals
``K[183:0]``, the upper half of ``K`` is zero and the row's ``port_mask`` has
the frame's port. A pair matches when both rows are valid and wide, the even
row has ``upper`` clear and the odd row ``upper`` set, the pair tags are equal,
both halves equal the key's and the even row's port mask has the port. A CAM
entry matches when it is valid, its key equals ``K`` and its port mask has the
port.

Candidates are taken in the order pair 0 and 1, way 0, way 1, pair 2 and 3,
way 2, way 3, then CAM entries by index. The first match gives the handle.
When matches give different handles, ``MULTI_HIT_COUNT`` increments and
``IRQ_MULTI_HIT`` is raised. Matches that give the same handle are not a
multi-hit, so an entry can be moved copy-then-delete with no miss.

On a miss, or when the function is off, the port's default handle applies when
``default_valid`` is set. Otherwise the frame has no handle and passes
unpoliced, with IPV equal to ``pcp`` and DE equal to ``dei``.

The table holds 4,096 identities when at most one in four of them is IPv6,
placed by software with a free row, a breadth-first search over move chains
of the four ways and then the CAM. With one in two IPv6 identities that
placement falls short of 4,096, by the figure given in the known issues.
The placement tests show both (``make test``, tests ``sid_capacity``,
``sid_placement_quarter`` and ``sid_placement_half``).

Stream filters
--------------

The filter-index table has ``NUM_STREAMS x 8`` entries (``filter_idx_t``),
addressed by ``handle x 8 + pcp``. Software fills every priority of a handle
to express a wildcard. An invalid entry means the frame matches no filter and
passes unpoliced.

The filter table has ``FILTERS`` rows (``filter_cfg_t``) and one stream blocked
latch per filter.

- The SDU check fails when ``max_sdu`` is non-zero and ``length > max_sdu``.
- When the latch is set the frame is dropped with ``REASON_BLOCKED``.
- When the check fails the frame is dropped with ``REASON_SDU``, and the latch
  is set when ``block_en`` is set. ``IRQ_BLOCKED`` is raised when the latch
  goes from clear to set.
- The latch applies to every op dispatched after the frame that set it. A clear
  command applies to every op dispatched after the command.
- A frame that failed here is not seen by its gate and is not colored by its
  meter, but still refreshes the meter's buckets.

A filter's gate, meter and ATS scheduler are used when ``gate_valid``,
``meter_valid`` and ``ats_valid`` are set.

Stream gates
------------

Each gate has an admin and an operational configuration (``gate_cfg_t``) and an
admin and an operational control list of ``GATE_LIST_LEN`` entries
(``gate_entry_t``). Times are nanoseconds.

Operation
~~~~~~~~~

A gate without an operational configuration, and a gate whose ``enable`` is
clear, uses its admin gate state and IPV for every frame and applies no octet
maximum. Otherwise the operational list runs in cycles of ``OperCycleTime``
from ``OperBaseTime``. Within a cycle starting at ``CycleStart`` the entries
run in order. Entry ``i`` starts at ``CycleStart`` plus the sum of the
intervals of the entries before it. The last entry's state holds when the
intervals end before the cycle does, and an entry that would run past the cycle
end is cut there. The gate state and IPV in force at a time are those of the
entry running at that time.

An entry with an interval of zero ends the list for that cycle. Such an entry
is a row never written since initialization, because a write needs an
interval of at least 2,000 ns. The entries from it on do not run, and the
entry before it holds until the cycle ends, exactly as when the intervals end
early. When entry 0 has an interval of zero, every cycle runs on the admin
gate state and IPV of the operational configuration, with no octet maximum.

The gate decision for a frame uses the frame's time ``t`` (``T_local`` when it
is out of range). A frame at ``t`` sees the entry running at ``t``. A frame
timestamped 1 ns before a transition therefore sees the old state and a frame
timestamped exactly at it sees the new one. This holds for every ``t`` from
6 us before the local time at which the frame reaches the gate (``T_local`` plus
14 cycles) up to ``T_local + 2^10``, which covers every frame within the 4.4 us
bound above. An older frame gets the state in force just before the oldest
boundary that the gate still holds, which can differ from the state at ``t``,
and no octet maximum is applied to it. After a PTP step or a restart the
hold of the re-synchronized gate replaces the earlier schedule for frames
decided from its re-sync visit on (see PTP step).

Config change
~~~~~~~~~~~~~

The host writes the admin configuration and list, then issues ``CMD_CHANGE``.
The change is then pending. Its ``ConfigChangeTime`` is ``AdminBaseTime`` if that
is at or after the reference time, and otherwise ``AdminBaseTime + N x
AdminCycleTime`` for the smallest ``N`` that puts it at or after the reference
time. The reference time is the local time (as carried by the ops, three cycles
behind the PTP input) in the cycle in which the command reaches the gate, plus
2^18 ns. That cycle is the cycle in which ``BVALID`` of the ``CMD`` write
rises, or the first cycle after initialization ends. ``TBL_GATE_ST`` returns ``ConfigChangeTime`` once it is known.
At the default size it is known within 202 us of the command, before the
reference time, whatever commands the host issues to this gate or to others.

Cycle rule: at the start of every cycle, and when ``ConfigChangeTime`` becomes
known, if ``ConfigChangeTime <= CycleStart + OperCycleTime +
OperCycleTimeExtension`` the current cycle ends at ``ConfigChangeTime``. This
truncates the cycle when the change falls inside it and extends the last entry
when it falls inside the extension. Otherwise the cycle ends at
``CycleStart + OperCycleTime`` and the rule is applied again at the next cycle
start. A gate without an operational configuration holds its admin state and
IPV until ``ConfigChangeTime``.

At ``ConfigChangeTime`` the admin configuration and list become operational
and the first cycle starts there. ``IRQ_GATE_CHANGE`` is raised, and the change
stops being pending, within ``GATES + 16`` cycles after it. The block then
copies the new operational list back into the admin bank. While a change is
pending or the copy runs, writes of that gate's admin list and configuration
are refused with ``CERR_PENDING``.

The copy runs in the engine visits of the gate, which come every
``max(GATES, 16)`` cycles, from the visit that completes the change. Each
visit writes the entry read in the visit before and reads the next one,
except that it reads nothing when it fetches a list entry for the schedule.
A visit in which a host list command waits for a bank leaves the banks to
it, but the copy does so at most once between two of its own accesses. The
copy ends with the visit that writes entry ``GATE_LIST_LEN - 1``, and an admin
write issued after that visit is accepted. With no fetch and no waiting list
command the copy therefore takes ``GATE_LIST_LEN + 1`` visits, and its last
visit comes within ``GATES + 16 + GATE_LIST_LEN x max(GATES, 16)`` cycles of
``ConfigChangeTime``.

Under load the copy ends within ``N`` visits after the one that completes
the change, with ``N = ceil((3 x GATE_LIST_LEN + 12) / (1 - f))``. Here ``f``
is 9 / 16,000 of the visit period in nanoseconds (0.75 at the default size),
the largest share of visits in which a schedule can fetch, because entries
are at least 2,000 ns and cycles at least 16,000 ns long. At the default
size ``N`` is 816, so every copy ends within 1.09 ms of ``ConfigChangeTime``
whatever the schedules and the host do, and within 0.40 ms (300 visits) when
no host list command waits during it. The bound holds up to 170 gates.

A second ``CMD_CHANGE`` while a change is pending is refused with
``CERR_PENDING``. ``CMD_CANCEL`` withdraws a pending change. It is refused with
``CERR_TOO_LATE`` once ``ConfigChangeTime`` has been taken into the gate's
schedule. The gate takes it at the first engine visit at which it lies less
than 2^17 ns ahead of the local time and either no more than two other
boundaries of the current schedule lie between the local time and it, or the
boundary just before it lies less than the append lead ahead of the local time.
The append lead is 2^10 ns plus ``3 x max(GATES, 16) + 16`` cycles (5,191 ns at
the default size). When the lead decides, the boundaries before the change are
appended one per visit, so the take can come one engine round
(``max(GATES, 16)`` cycles) later. When the list of the current cycle ends
at an entry of interval zero before ``ConfigChangeTime``, the visit that reads
that entry makes no other step, so the take can also come one engine round
later. A cancel issued while ``ConfigChangeTime``
is 2^17 ns or more ahead therefore always succeeds. A cancel that is not
refused leaves the operational schedule exactly as if the change had never been
issued. Once the change is taken, reads of the operational list and
configuration return the new ones.

PTP step
~~~~~~~~

On ``i_ptp_step`` every gate re-synchronizes at its next engine visit, within
``GATES + 16`` cycles. It holds its admin gate state and IPV until the first
cycle boundary of its operational schedule at or after the step reference
time, the local time after the step plus 2^18 ns, and then runs its list from
entry 0. Every pending change that has not yet been taken into the schedule has
its ``ConfigChangeTime`` recomputed from ``AdminBaseTime`` with the step
reference time, and stays pending. A change already taken keeps its
``ConfigChangeTime``. When that time is at or before the local time after the
step, as after a forward step past it, the change completes at once: its
configuration and list become operational, and the re-synchronization above
runs on the new schedule. When it lies after the local time after the step,
the change completes when the local time reaches its ``ConfigChangeTime``, and
the hold ends there when that comes first. This holds also when the re-sync
visit comes after that time, and the change then completes in that visit. A
gate that never had an operational configuration holds its admin state and IPV
through a step, and ``oper_valid`` stays clear until its first change
completes.

The re-sync visit rewrites every window slot of the gate, and every octet
count of the gate starts from zero. Every frame of the gate is decided either
entirely before that visit or entirely after it. A frame decided after the
re-sync visit and timestamped before the end of the hold sees the hold state,
also when it is timestamped before the step, so it can set the invalid-receive
latch. A frame decided before that visit is still resolved against the
boundaries that the gate held before the step, and its octets count against
the run of the old schedule that it falls in. It sees the state after the
latest of those boundaries at or before its timestamp, or the state before the
oldest one.

The visit rewrites the row in one cycle ``w``. With ``i_ptp_step`` high in
cycle ``n``, ``w`` lies from ``n + 10`` to ``n + max(GATES, 16) + 9``. A
frame dispatched in cycle ``w - 16`` or later is decided after the re-sync
visit, and an earlier one before it, so the frames of one gate change over
once in dispatch order.

Octet maximum and latches
~~~~~~~~~~~~~~~~~~~~~~~~~

An entry's ``octet_max`` limits the octets of frames that pass the gate within
one run of that entry. Zero means no limit. A frame whose length would take
the count above ``octet_max`` is dropped with ``REASON_OCTETS`` and not counted.
Frames count against the run of the entry in force at their time, so a late
frame counts against its own interval. A count starts at zero when its entry
run starts.

- ``GateClosedDueToInvalidRx``: when ``inv_rx_en`` is set and a frame finds the
  gate closed, the latch is set.
- ``GateClosedDueToOctetsExceeded``: when ``octets_en`` is set and a frame is
  dropped for its octets, the latch is set.

While either latch is set every frame of the gate is dropped with
``REASON_GATE_LATCH``. A latch applies to every op dispatched after the frame
that set it, and ``IRQ_GATE_LATCH`` is raised when one goes from clear to set.
The clear command applies to every op dispatched after it.

Only frames that passed the filter stage reach the gate.

Flow meters
-----------

Units and state
~~~~~~~~~~~~~~~

Buckets are held in nano-bits (10^-9 bit). A meter has a configuration
(``meter_cfg_t``) and a state (``meter_state_t``): the committed bucket ``C``,
the excess bucket ``E`` (the peak bucket ``P`` in RFC 2698 mode) and the time of
the last update ``t_last``. Rates are bit/s and burst sizes octets, so the
bucket limits are ``CBS x 8 x 10^9`` and ``EBS x 8 x 10^9`` nano-bits. A frame
charges ``8 x 10^9 x max(0, length + overhead)`` nano-bits.

Time step
~~~~~~~~~

Every op that uses a meter makes one time step with its time ``t``. An
in-range descriptor, a refresh and a commit step as follows.

- ``t >= t_last``: elapsed is ``min(t - t_last, 2^27 - 1)``, ``t_last``
  becomes ``t``.
- ``t_last - 2^20 <= t < t_last``: elapsed is zero, ``t_last`` is kept.
- ``t < t_last - 2^20``: elapsed is zero, ``t_last`` becomes ``t``.

An out-of-range descriptor gets zero elapsed time and keeps ``t_last``.

Refill, with ``c = C + CIR x elapsed``::

    C' = min(CBS_nb, c)
    E' = min(EBS_nb, E + EIR x elapsed + (coupling ? max(0, c - CBS_nb) : 0))

Coupling applies in CIR/EIR mode only.

Every descriptor whose filter names a meter makes the time step and refill and
writes the meter back. Only a frame that passed the filter stage and the gate
is colored and charged.

Coloring
~~~~~~~~

The input color is green, or in color-aware mode yellow when ``dei`` is set.
With charge ``B``:

.. list-table::
   :header-rows: 1

   * - Mode
     - Input
     - Decision and charge
   * - RFC 2698
     - green
     - ``E < B``: red. Else ``C < B``: yellow, ``E -= B``. Else green,
       ``E -= B`` and ``C -= B``.
   * - RFC 2698
     - yellow
     - ``E < B``: red. Else yellow, ``E -= B``.
   * - CIR/EIR
     - green
     - ``C >= B``: green, ``C -= B``. Else ``E >= B``: yellow, ``E -= B``.
       Else red.
   * - CIR/EIR
     - yellow
     - ``E >= B``: yellow, ``E -= B``. Else red.

A frame equal to the bucket's contents takes it to zero. Red frames charge
nothing and are dropped with ``REASON_RED``. Yellow frames are dropped with
``REASON_YELLOW`` when ``drop_yellow`` is set, and otherwise pass with DE set.

With ``mark_red_en`` set, the first red frame sets the meter's mark-all-red
latch and raises ``IRQ_MARK_RED``. While the latch is set every frame that
would be colored is red and charges nothing. Outside an enabled envelope the
latch applies to every op dispatched after the frame that set it, and the
clear command to every op dispatched after it. Where requests meet gives the
reach of the latch in general.

A meter that is a member of an enabled envelope is colored by the envelope
instead (see Envelopes).

Commit
~~~~~~

``CMD_COMMIT`` on ``TBL_METER_CFG`` is a pipeline op at ``T_local - 2^13``. It
makes the time step and refill with the old configuration (with no refill
when that row is uncorrectable, see Uncorrectable meter rows), installs the
new one, clamps ``C`` and ``E`` to the new limits, and sets both buckets full
when ``COMMIT_REFILL_BIT`` of the data is set. Ops dispatched before the commit use
the old configuration and ops after it the new one. A commit with ``cir`` or
``eir`` above 40 Gb/s, or ``cbs`` or ``ebs`` above 2^24 octets, is refused with
``CERR_RANGE``. A commit on a member of an enabled envelope also updates the
envelope (see Envelopes).

Sweep
~~~~~

The sweep issues one refresh every ``SWEEP_PERIOD`` cycles, visiting rows 0
to ``max(METERS, SEQ_FUNCS, ATS_SCHEDS) - 1`` round robin. A refresh of row
``r`` refreshes meter ``r`` and visits recovery function ``r``, ATS
scheduler ``r`` and ATS group ``r`` where they exist. A refresh waits for
the sweep's own calendar slot when every other slot is taken, and a tick that
comes while one still waits is dropped. Under full load refreshes therefore
come at most once per 32 cycles, so a pass takes ``max(SWEEP_PERIOD, 32)``
cycles per row. Every meter is refreshed at least every 2^26 ns when
``max(METERS, SEQ_FUNCS, ATS_SCHEDS) x max(SWEEP_PERIOD, 32)`` cycles take
less than that (the default takes 0.68 ms). A refresh makes the time step of the previous section at
``T_local - 2^13``, so in normal operation it never creates or loses a token.
Across a PTP step it follows the same rules as any op: after a backward step a
refresh more than 2^20 ns behind ``t_last`` rebases ``t_last``, and after a
forward step the first op on a meter gets at most ``2^27 - 1`` ns of elapsed
time. The outcome then depends on where the refreshes fall among the
descriptors, which ``o_disp_op_valid`` shows.

Envelopes
---------

An envelope lets the four meters of a group share unused tokens by rank. It
runs the bandwidth profile algorithm of MEF 10.3 (Ethernet Services
Attributes Phase 3), section 12.2, which is stated here in full. There are
``ENVELOPES = METERS / 4`` groups, 256 at the default size, and ``METERS``
must be a multiple of 4.

Groups and members
~~~~~~~~~~~~~~~~~~

Group ``e`` holds meters ``4e`` to ``4e + 3``. Meter ``4e + k`` is member
``k`` of the group and has rank ``i = 4 - k``, so the first meter of a group
has the highest rank. Below, a value with a rank ``i`` belongs to member
``4 - i``.

Every group has an enable bit. The enable bits are clear after reset, and only
an accepted commit of ``TBL_ENV_CFG`` changes one.

- A group that is not enabled is four meters that behave exactly as under
  Flow meters, bit for bit.
- In an enabled group every member is metered by the envelope. The member's
  own meter state row is still read, stepped, refilled and written back by
  every op that does so under Flow meters (descriptors, refreshes, commits),
  but a descriptor on a member is never colored or charged on that row. It is
  handled there as a descriptor that failed the gate. A member therefore has
  a current row of its own when its group is disabled.

A member keeps its configuration row (``meter_cfg_t``), its three counters
and its mark-all-red latch. The envelope takes ``cir``, ``cbs``, ``eir``,
``ebs``, ``coupling``, ``color_aware``, ``drop_yellow``, ``mark_red_en`` and
``overhead`` from the member rows, and adds the envelope row
(``env_cfg_t``) with two caps per member and the flag ``CF0``.

.. list-table:: ``env_cfg_t`` (289 bits) and the enable bit of the commands
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 289
     - enable
     - The group is enabled. Outside the struct, in commit data and on reads
   * - 288
     - ``cf0``
     - ``CF0``
   * - ``72k + 71`` to ``72k + 36``
     - ``member[k].cir_max``
     - ``CIRmax`` of rank ``4 - k`` in bit/s
   * - ``72k + 35`` to ``72k``
     - ``member[k].eir_max``
     - ``EIRmax`` of rank ``4 - k`` in bit/s

Member ``k`` takes bits ``72k + 71`` to ``72k`` for ``k`` = 0 to 3, so member
3 (rank 1) is at bits 287 to 216 and member 0 (rank 4) at bits 71 to 0.

Ranges
~~~~~~

- ``cir_max`` and ``eir_max`` are 0 or from 1,000 to 4 x 10^10 bit/s.
- A member of an enabled group is in ``MODE_MEF``, and each of its ``cir``
  and ``eir`` is 0 or at least 1,000 bit/s. Its other limits are those of
  every meter (rates up to 4 x 10^10 bit/s, bursts up to 2^24 octets).

These rules are what make the bounded arithmetic of the block exact (see
Saturation). The following commits are refused with ``CERR_RANGE`` and
change nothing:

- A commit of ``TBL_ENV_CFG`` with ``cir_max`` or ``eir_max`` outside its
  range. This is a static check, so the command is not dispatched.
- A commit of ``TBL_ENV_CFG`` whose enable bit is set while one of the four
  member rows, as the commit sees it, is in ``MODE_RFC2698``, has a ``cir``
  or ``eir`` from 1 to 999, or cannot be corrected. This covers the commit
  that enables a group and the one that keeps it enabled.
- A commit of ``TBL_METER_CFG`` on a member of an enabled group whose new
  row is in ``MODE_RFC2698`` or has a ``cir`` or ``eir`` from 1 to 999.

The last two are decided in the pipeline. The command is dispatched and shows
on ``o_disp_op_valid``, writes no row, enable bit or state, and is answered
with ``CERR_RANGE``. A refused ``TBL_ENV_CFG`` commit counts the errors of
the rows it read (see Envelope errors), and a refused ``TBL_METER_CFG``
commit reads no row.

A group of fewer than four flows leaves its unused members with ``cir``,
``cbs``, ``eir`` and ``ebs`` zero and ``coupling`` clear. Such a member holds
no tokens and passes on every token that its rank is offered. Note that the
zero row written at initialization is in ``MODE_RFC2698``, so an unused member
must be committed in ``MODE_MEF`` before its group is enabled.

Envelope time
~~~~~~~~~~~~~

The sweep never refreshes an envelope, so its times run on a timeline that a
PTP step does not move. Otherwise a forward step would refill an idle
envelope by the size of the step, and a backward step would keep it empty for
as long.

Let ``T(k)`` be the local time of cycle ``k``, the ``T_local`` that an op
dispatched in cycle ``k`` carries (see Time). A strobe on ``i_ptp_step`` in
cycle ``n`` acts in cycle ``s = n + 1``. The jump sum ``J`` is zero in the
first cycle after reset, grows by ``T(s) - T(s - 1)`` in every cycle ``s`` in
which a strobe acts, and keeps its value in every other cycle. The envelope
time of cycle ``k`` is ``TE(k) = T(k) - J(k)``. All three are modulo 2^64.
``TE`` advances with the local time and stands still for one cycle at a
strobe.

The envelope step window opens in every cycle ``s`` in which a strobe acts.
It stays open in every cycle ``k >= s`` in which ``TE(k) - TE(s)``, taken as an
unsigned 64-bit difference, is below 2^13 ns, and a new strobe opens it again
from its own cycle. The window is closed after reset. It is separate from the
step window of the ATS time.

The envelope time ``tE`` of an op uses ``J`` of the op's dispatch cycle.

.. list-table::
   :header-rows: 1

   * - Op
     - ``tE``
   * - Descriptor in range, dispatched while the window is closed
     - ``t - J``
   * - Descriptor out of range, or dispatched while the window is open
     - ``T_local - J``
   * - Every other op (commits and resets)
     - ``T_local - 2^13 - J``

An update makes its time step on the envelope's own ``t_last``, with
differences modulo 2^64 taken as signed numbers:

- ``tE >= t_last``: ``D = min(tE - t_last, 2^51 - 1)``, and ``t_last``
  becomes ``tE``.
- ``t_last - 2^20 <= tE < t_last``: ``D = 0``, and ``t_last`` is kept.
- ``tE < t_last - 2^20``: ``D = 0``, and ``t_last`` becomes ``tE``.

Unlike a meter, an envelope steps on an out-of-range descriptor, at that
descriptor's dispatch time.

The update
~~~~~~~~~~

An update makes the time step and then refills the eight buckets in one
pass. All values are nano-bits, computed as exact integers. For rank ``i``,
``C(i)`` and ``E(i)`` are the committed and excess buckets as the previous
op on the envelope left them, after its charge, clamp or fill. ``CIR(i)``,
``EIR(i)``, ``CF(i)`` (the ``coupling`` bit), ``CBS(i) = cbs x 8 x 10^9`` and
``EBS(i) = ebs x 8 x 10^9`` come from the row of member ``4 - i``, and
``CIRmax(i)`` and ``EIRmax(i)`` from the envelope row.

The committed chain runs from rank 4 down to rank 1, with ``O_C(5) = 0`` and
``CF(5) = 0``::

    in_C(i) = CIR(i) x D + (1 - CF(i+1)) x O_C(i+1)
    C'(i)   = min(CBS(i), C(i) + min(in_C(i), CIRmax(i) x D))
    O_C(i)  = max(0, C(i) + in_C(i) - CBS(i))

The excess chain then runs from rank 4 down to rank 1, with
``O_E(5) = CF0 x (1 - CF(1)) x O_C(1)``::

    in_E(i) = EIR(i) x D + O_E(i+1) + CF(i) x O_C(i)
    E'(i)   = min(EBS(i), E(i) + min(in_E(i), EIRmax(i) x D))
    O_E(i)  = max(0, E(i) + in_E(i) - EBS(i))

- The overflow of a bucket counts every offered token that did not fit,
  before the cap. The cap only discards tokens that would have fitted, and
  those are lost.
- A committed overflow goes to the committed bucket of the next rank when the
  coupling flag of its own rank is clear, and to the excess bucket of its own
  rank when the flag is set. Rank 1's committed overflow goes to rank 4's
  excess bucket when ``CF0`` is set and ``CF(1)`` is clear, and is lost when
  both are clear. ``O_E(1)`` is lost.
- A cap of zero keeps its bucket from being refilled.
- Because every ``C(i)`` and ``E(i)`` above is taken before the op's own
  charge, the overflows of an update never depend on its frame.

A frame on member ``f`` that is colored (see Updates) is then colored on its
own refreshed buckets ``C'(f)`` and ``E'(f)``, with the charge
``B = 8 x 10^9 x max(0, length + overhead)`` and the member's own
``overhead``:

- Color-blind, or color-aware with ``dei`` clear: ``C'(f) >= B`` gives green
  and ``C'(f) -= B``. Otherwise ``E'(f) >= B`` gives yellow and
  ``E'(f) -= B``. Otherwise red.
- Color-aware with ``dei`` set: ``E'(f) >= B`` gives yellow and
  ``E'(f) -= B``. Otherwise red.

This is the coloring of a meter in CIR/EIR mode. A red frame charges nothing
and is dropped with ``REASON_RED``. A yellow frame is dropped with
``REASON_YELLOW`` when the member has ``drop_yellow`` set, and otherwise
passes with DE set. A frame that finds the member's mark-all-red latch set
(see Where requests meet for when it does) is red and charges nothing. A frame
colored red by its buckets sets the latch when the member row it used has
``mark_red_en`` set, and ``IRQ_MARK_RED`` is raised when the latch goes from
clear to set.

Updates
~~~~~~~

The algorithm is not neutral to refreshes. When a cap binds, splitting an
interval in two changes where the overflow lands, so the ops that update an
envelope are part of the specification. An envelope is updated only by the
ops below, in dispatch order, and never by the sweep, a scrub or a host read.

- Every descriptor whose filter names a member of an enabled group (not
  malformed, ``meter_valid`` set and ``meter_id`` below ``METERS``), in range
  or not. A descriptor that the meter would color under Flow meters (it
  passed the filter stage and the gate, and its own meter state row is not
  lost) is colored and charged as above. Any other such descriptor is a
  request for zero octets. It updates the envelope and is not colored.
- An accepted commit of ``TBL_METER_CFG`` on a member of an enabled group.
  The meter handles the member's own row as under Commit. The envelope is
  first updated to the commit's ``tE`` with the old member row, then the new
  row is installed, and the member's ``C`` and ``E`` are clamped to the new
  ``CBS`` and ``EBS``. With ``COMMIT_REFILL_BIT`` set, both are set to the new
  limits instead. The other members' buckets are only updated.
- An accepted commit of ``TBL_ENV_CFG``, as under Envelope commands. An
  enable sets the state, and a commit that keeps the group enabled updates
  it.
- An accepted ``CMD_RESET`` on ``TBL_ENV_ST``.

The exception is a group with a configuration row that cannot be corrected
(see Envelope errors).

Saturation
~~~~~~~~~~

The block bounds two values. ``D`` saturates at 2^51 - 1 ns, and each of the
sixteen products of a rate or cap and ``D`` saturates at 2^61 nano-bits. It
may also saturate any offer or overflow at 2^61. No bucket and no color
changes by this, so a model may compute without either bound and must agree
with the block bit for bit.

The largest bucket holds ``S = 2^24 x 8 x 10^9``, about 1.342 x 10^17
nano-bits, and ``9S`` is about 1.208 x 10^18. Both bounds lie above
``9S``: ``2^61`` is about 2.306 x 10^18, and the least nonzero rate times a
saturated ``D``, ``1,000 x (2^51 - 1)``, is about 2.252 x 10^18.

Compare the exact update with the bounded one. Call a pair of values, one
from each, matched at ``M`` when they are equal or both at least ``M``.

1. Every product is matched at ``9S``. When neither ``D`` nor the product
   saturates, the two are equal. A zero rate gives zero in both. Otherwise
   the product saturates, or ``D`` saturates and the rate is at least 1,000,
   and then both values are at least ``9S``.
2. A sum of nonnegative terms that are each matched at ``M`` or better is
   matched at ``M``. An offer or overflow saturated at 2^61 is matched at
   ``9S``.
3. Take one bucket with content ``x`` and limit ``L``, both at most ``S``,
   an offer matched at ``M >= S`` and a cap matched at ``9S``. If the offer
   or the cap differs, the token taken, ``min(offer, cap)``, is equal in both
   or at least ``S`` in both, because ``M`` and ``9S`` are at least ``S``. A
   take of at least ``S >= L - x`` fills the bucket, so the new content is
   equal in both. Its overflow ``max(0, x + offer - L)`` is equal when the
   offers are equal, and otherwise at least ``M - S`` in both.
4. A token from a product passes through at most seven buckets before it is
   offered to the last one (C4, C3, C2, C1, E4, E3, E2 before E1), so every
   offer is matched at ``9S - 7S = 2S`` or better, which is at least ``S``.

Every refreshed bucket is therefore equal in both updates, and so are the
colors and charges taken from them. The widths follow. ``D`` takes 51 bits
and a product 62 bits (at most 2^61). Each overflow goes to one place only, so
an offer or overflow carries at most the tokens of the eight rate products
(``CIR`` and ``EIR`` of every rank) and stays at or below 2^64, which is
below 2^65.

Envelope commands
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Table
     - Code
     - Index
     - Row
     - Ops
   * - ``TBL_ENV_CFG``
     - 24
     - envelope
     - ``env_cfg_t``, enable bit at bit 289
     - read, commit
   * - ``TBL_ENV_ST``
     - 25
     - ``envelope x 2 + part``
     - part 0 the eight buckets, part 1 ``t_last``
     - read, reset

Both are pipeline tables. An index of ``ENVELOPES`` or more for
``TBL_ENV_CFG``, or ``ENVELOPES x 2`` or more for ``TBL_ENV_ST``, is refused
with ``CERR_INDEX``, and any other op with ``CERR_OP``.

.. list-table:: ``TBL_ENV_ST`` data
   :header-rows: 1

   * - Part
     - Bits
     - Content
   * - 0
     - ``64k + 56`` to ``64k``
     - ``C`` of member ``k`` (rank ``4 - k``), ``k`` = 0 to 3
   * - 0
     - ``64(4 + k) + 56`` to ``64(4 + k)``
     - ``E`` of member ``k``
   * - 1
     - 63 to 0
     - ``t_last`` on the envelope timeline

Each bucket is right aligned in its 64-bit lane, and every other bit reads as
zero.

A commit of ``TBL_ENV_CFG`` at index ``e`` takes ``env_cfg_t`` in bits 288 to
0, the enable bit in bit 289 and the refill flag in ``COMMIT_REFILL_BIT``
(511). It is a pipeline op with the ``tE`` of a commit. What it does depends on
the enable bit before it and the one it writes.

.. list-table::
   :header-rows: 1

   * - Before
     - After
     - Effect
   * - not enabled
     - not enabled
     - The row is installed.
   * - not enabled
     - enabled
     - The member rows are checked (see Ranges), the row is installed, every
       bucket is set full (``CBS(i)`` and ``EBS(i)`` of the member rows) and
       ``t_last`` becomes ``tE``. Nothing is updated with the old row.
   * - enabled
     - enabled
     - The member rows are checked, the envelope is updated to ``tE`` with
       the old envelope row and the member rows, and the new row is
       installed. With the refill flag every bucket is then set full.
   * - enabled
     - not enabled
     - The row is installed and the group disabled. The state is kept as it
       is and no longer used.

The refill flag has no effect in the other cases. Ops dispatched after a
commit, on the meter row or the envelope row, see the new row and enable bit,
and ops dispatched before it the old ones.

``CMD_RESET`` on either part of ``TBL_ENV_ST`` sets every bucket full, to the
limits of the member rows as the reset sees them, and sets ``t_last`` to the
reset's ``tE``. A member whose row cannot be corrected gets empty buckets.
A reset is accepted whether the group is enabled or not.

``CMD_READ`` on ``TBL_ENV_ST`` returns the row as the ops dispatched before it
left it, without an update, and writes it back unchanged. Two reads of the
two parts are two ops, so traffic between them can change the row.
``CMD_READ`` on ``TBL_ENV_CFG`` returns the row with the enable bit.

The register header (``sw/hm_psfp_regs.h``) names these as follows.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
   * - ``HM_TBL_ENV_CFG``, ``HM_TBL_ENV_ST``
     - 24, 25
   * - ``HM_ENV_RANKS``
     - 4
   * - ``HM_ENV_CFG_BITS``
     - 289
   * - ``HM_ENV_CFG_ENABLE_BIT``
     - 289
   * - ``HM_ENV_CFG_COMMIT_REFILL_BIT``
     - 511
   * - ``HM_ENV_CFG_CF0_LSB``, ``HM_ENV_CFG_CF0_WIDTH``
     - 288, 1
   * - ``HM_ENV_MEMBER_BITS``
     - 72
   * - ``HM_ENV_CFG_MEMBER_LSB(k)``
     - ``72k``
   * - ``HM_ENV_MEMBER_CIR_MAX_LSB``, ``HM_ENV_MEMBER_CIR_MAX_WIDTH``
     - 36, 36 (within the member)
   * - ``HM_ENV_MEMBER_EIR_MAX_LSB``, ``HM_ENV_MEMBER_EIR_MAX_WIDTH``
     - 0, 36 (within the member)
   * - ``HM_ENV_RATE_MIN``
     - 1,000
   * - ``HM_ENV_ST_INDEX(env, part)``
     - ``env x 2 + part``
   * - ``HM_ENV_ST_PART_BUCKETS``, ``HM_ENV_ST_PART_TIME``
     - 0, 1
   * - ``HM_ENV_ST_LANE_BITS``
     - 64
   * - ``HM_ENV_ST_C_LANE(k)``, ``HM_ENV_ST_E_LANE(k)``
     - ``k``, ``4 + k``
   * - ``HM_ENV_ST_BUCKET_WIDTH``
     - 57
   * - ``HM_ENV_ST_T_LAST_LSB``, ``HM_ENV_ST_T_LAST_WIDTH``
     - 0, 64

Envelope errors
~~~~~~~~~~~~~~~

An op counts the rows of the envelope tables and member rows that it uses,
each time it reads them, and a row read twice by one op is counted once.

.. list-table::
   :header-rows: 1

   * - Op
     - Rows of group ``e`` it reads
   * - Descriptor or ``TBL_METER_CFG`` commit on a member of an enabled group
     - The four member rows, the envelope row and the state row, and the
       meter's own state row as under Flow meters
   * - Commit of ``TBL_ENV_CFG``
     - The old envelope row, and when its enable bit is set the four member
       rows and the state row
   * - ``CMD_READ`` on ``TBL_ENV_CFG``
     - The envelope row
   * - ``CMD_READ`` on ``TBL_ENV_ST``
     - The state row
   * - ``CMD_RESET`` on ``TBL_ENV_ST``
     - The state row and the four member rows
   * - Scrub op with index ``e``
     - The envelope row and the state row

Every other op on a meter reads only that meter's own rows, as under Flow
meters. A member row is logged as ``TBL_METER_CFG`` with the meter as index,
the envelope row as ``TBL_ENV_CFG`` with index ``e``, and the state row as
``TBL_ENV_ST`` with index ``e`` (not the command index ``e x 2 + part``). A
correctable error is corrected and reported, as elsewhere.

A state row that cannot be corrected is rewritten by the op that finds it,
with every bucket empty and ``t_last = T_local - J + 2^10``, the op's dispatch
time on the envelope timeline plus 2^10. The buckets of every older op are
ignored. The op then goes on from the rewritten row. A descriptor is dropped
with ``REASON_ECC``, is not colored, and leaves the rewritten row as it is. A
commit steps from it (which gives ``D = 0``) and installs, clamps or fills as
usual, an enable and a reset set their full buckets and ``t_last``, a read
returns the rewritten row without a command error, and a scrub writes it. A
commit refused in the pipeline rewrites nothing.

While any of the five configuration rows of an enabled group (its four member
rows and its envelope row) cannot be corrected, as an op of the group reads
them:

- A descriptor on a member is dropped with ``REASON_ECC``, is not colored and
  leaves the envelope state alone, with no time step. A lost state row is
  still rewritten first. The meter handles the member's own row as under
  Uncorrectable meter rows.
- A ``TBL_METER_CFG`` commit on a member makes the time step with ``D``
  forced to zero (``t_last`` follows the rules), leaves every bucket as it
  is, installs its row, and clamps or fills the two buckets of its member.
- A commit of ``TBL_ENV_CFG`` that keeps the group enabled is refused when a
  member row is lost. When only the envelope row is lost, it makes the same
  zero step, leaves every bucket as it is and installs the row, and with the
  refill flag sets every bucket full.
- A disable and a reset act as usual.

The drops end with the first op that finds no row of its group lost. A lost
envelope row of a group that is not enabled changes nothing for its meters,
because the enable bits are not kept in the row. A host read of a lost
envelope row returns the stored data bits uncorrected, with the enable bit and
without a command error.

``ECC_INJECT`` applies to the envelope row that an accepted commit of
``TBL_ENV_CFG`` writes and to the state row that ``CMD_RESET`` writes. The
state row written by any other op, commits included, gets a good code. A
``TBL_METER_CFG`` commit on a member injects into the member's own two rows
only, as under ECC.

A scrub op with index ``e`` below ``ENVELOPES`` also reads the envelope and
state rows of envelope ``e``, and writes a corrected row back itself. A scrub
write-back renews the code and is never an update. A lost configuration row
is only reported, until a commit rewrites it.

Asynchronous traffic shaping
----------------------------

The block runs the ATS scheduler state machine of IEEE 802.1Qcr (clause
8.6.11) for every scheduler instance and gives every frame that it passes an
eligibility time. The egress queues outside the block hold the frame until
the ATS time on ``o_ats_time`` reaches that time. ATS transmission selection
and the queues are not part of the block.

Schedulers and groups
~~~~~~~~~~~~~~~~~~~~~

A filter row with ``ats_valid`` set names scheduler ``ats_id``, so several
filters can share a scheduler. There are ``ATS_SCHEDS`` schedulers, each with
a configuration (``TBL_ATS_CFG``, ``ats_cfg_t``), a state (``TBL_ATS_ST``,
``ats_state_t``) and two counters. Each scheduler names one of
``ATS_GROUPS`` scheduler groups, which have a configuration
(``TBL_ATS_GRP_CFG``, ``ats_group_cfg_t``) and a state
(``TBL_ATS_GRP_ST``, ``ats_group_state_t``).

.. list-table:: ``ats_cfg_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``enable``
     - 1
     - The scheduler is in use
   * - ``group_id``
     - 8
     - Scheduler group
   * - ``byte_time``
     - 43
     - ``P``, the time of one octet at ``CommittedInformationRate``, in
       units of 2^-20 ns
   * - ``cbs``
     - 25
     - ``CommittedBurstSize`` in octets

.. list-table:: State and group rows
   :header-rows: 1

   * - Row
     - Field
     - Width
     - Meaning
   * - ``ats_state_t``
     - ``bucket_empty``
     - 72
     - ``BucketEmptyTime``
   * - ``ats_group_cfg_t``
     - ``max_residence``
     - 32
     - ``MaxResidenceTime`` in ns
   * - ``ats_group_state_t``
     - ``group_elig``
     - 72
     - ``GroupEligibilityTime``

Times and rates
~~~~~~~~~~~~~~~

ATS times are integers in units of 2^-20 ns, kept modulo 2^72. Two times
``X`` and ``Y`` are compared through ``X - Y`` modulo 2^72 taken as a signed
72-bit number. Every stored time stays within 2^69 units of the time of any op
that compares it, so the comparison is exact.

The rate is programmed as the octet time ``P = 8 x 10^9 x 2^20 / CIR``
(``CIR`` in bit/s), rounded up, so the programmed rate never exceeds ``CIR``.
The accepted range is 1 kb/s to 40 Gb/s, that is ``P`` from 209,716 to
8,388,608,000,000. At 40 Gb/s the exact octet time is 209,715.2 units, so the
programmed rate is below ``CIR`` by at most 3.9 x 10^-6 of it, and less at
lower rates. ``cbs`` is 0 to 2^24 octets. A frame of ``n`` octets (the
descriptor's ``length``) lasts ``d = n x P`` and a full bucket ``f = cbs x P``,
so ``d`` is below 2^57 and ``f`` below 2^67 units.

The constant ``D`` is 2^67 units (about 39 hours). It is at least every ``f``
and every ``d`` in the accepted ranges.

ATS time
~~~~~~~~

The ATS time ``A`` is a 72-bit count that a PTP step does not move. In the
first cycle after reset ``A`` is zero, and ``A(k + 1) = A(k) + ATS_INC(k)``,
where ``ATS_INC(k)`` is the value the ``ATS_INC`` register holds in cycle
``k``. The reset value 10,922,667 is the 96 MHz period rounded to the nearest
unit. ``o_ats_time`` shows ``floor(A(k) / 2^20)`` modulo 2^52 in cycle ``k``.
A write of ``ATS_TIME_HI`` loads ``A`` (see Register map). The ATS time of an
op is ``A`` in its dispatch cycle.

The arrival time ``a`` of a descriptor is its ATS time less its age, where the
age is ``T_local - t`` in ns (see Time)::

    a = A(dispatch) - (T_local - t) x 2^20

An out-of-range descriptor takes ``a = A(dispatch)``, and so does every
descriptor dispatched while the step window is open. A strobe on
``i_ptp_step`` in cycle ``n`` opens the window in cycle ``s = n + 1``, and a
load of the ATS time that holds in cycle ``s`` opens it there too. The window
stays open in every cycle ``k >= s`` with ``A(k) - A(s) < 2^33`` (2^13 ns),
and a new strobe or load opens it again. The window is closed after reset. A frame stamped before a small step
still looks in range, but its age is wrong by the step, and the dispatch time
can only make its arrival later.

The step
~~~~~~~~

A descriptor reaches ATS when its filter row has ``ats_valid`` set and it
passed every earlier stage, so its result would be a pass without ATS and
recovery. A frame dropped before ATS leaves the ATS state and counters alone.
A frame whose scheduler has ``enable`` clear passes with
``o_res_elig_valid`` clear and changes nothing.

For a frame of ``n`` octets on scheduler ``s`` in group ``g``, arriving at
``a``, with ``BET`` the scheduler's ``bucket_empty`` and ``GET`` the group's
``group_elig``:

1. ``T = BET + d`` and ``E = max(a, GET, T)``.
2. When ``E - a > max_residence x 2^20``, the frame is dropped with
   ``REASON_RESIDENCE``, the scheduler's residence counter increments,
   ``IRQ_ATS_DISCARD`` is raised and no state changes.
3. Otherwise ``GET`` becomes ``E`` and ``BET`` becomes ``max(T, E - (f -
   d))``, the passed counter increments, and the result carries the
   eligibility time.

The second update is the standard's ``T + max(0, E - BucketFullTime)`` with
``BucketFullTime = BET + f``, written without it. A frame longer than
``cbs`` is passed like any other, and leaves ``BET`` beyond ``E``.

Every op on a scheduler or group runs in dispatch order and sees the effect
of every op dispatched before it, also for frames of one scheduler, or of
different schedulers of one group, in consecutive cycles.

The eligibility time on the result is ``E`` rounded up to the whole
nanosecond, ``ceil(E / 2^20)`` modulo 2^52, so no frame is released early.
``o_res_elig_valid`` is set on a result that passes and was given an
eligibility time. It is clear, and ``o_res_elig_time`` zero, on every other
result. A frame that recovery drops after ATS passed it has taken its tokens
and counts as passed in the ATS counters.

Normalized times
~~~~~~~~~~~~~~~~

For an op with ATS time ``τ`` the floors are ``BET_min = τ - 2^33 - D`` and
``GET_min = τ - 2^33``. No later descriptor arrives before ``τ - 2^33``, so a
stored time raised to its floor gives every later frame the outcome it would
have had. The sweep and a host read of a state row raise a stored time
below its floor to the floor at the op's ATS time, and the read returns the
raised value. What software reads therefore does not depend on when the
sweep came.

The row after initialization and after a host reset is the floor at that op's
time: a full bucket, and a group with no eligibility time. Initialization
writes ``BET = -2^33 - D`` and ``GET = -2^33`` modulo 2^72, the floors at
``A = 0``.

Host commands
~~~~~~~~~~~~~

Every ATS command is a pipeline op and takes effect between the descriptors
dispatched before it and those dispatched after it.

- A write of ``TBL_ATS_CFG`` installs the row for every frame dispatched
  after it and keeps ``BET``, so a rate or burst change applies from the next
  frame on. It is refused with ``CERR_RANGE`` when ``group_id`` is
  ``ATS_GROUPS`` or more, or when ``enable`` is set and ``byte_time`` or
  ``cbs`` is outside its range.
- A write of ``TBL_ATS_GRP_CFG`` installs the row for every frame dispatched
  after it and keeps ``GET``. Every ``max_residence`` is accepted.
- ``CMD_RESET`` on ``TBL_ATS_ST`` or ``TBL_ATS_GRP_ST`` writes the floor at
  the command's ATS time.
- A read of a state row returns the time that the ops dispatched before it
  left, raised to the floor at the read's ATS time, and writes the raised
  time back as a sweep visit does.
- The counters of scheduler ``s`` are ``TBL_ATS_CNT`` indexes ``s x 2``
  (passed) and ``s x 2 + 1`` (residence), with read and read-and-clear.

A filter row with ``ats_valid`` set and ``ats_id`` of ``ATS_SCHEDS`` or more
is refused with ``CERR_RANGE``.

Sweep
~~~~~

The refresh op of sweep row ``r`` also visits scheduler ``r`` and group
``r`` where they exist. A visit raises ``BET`` and ``GET`` to their floors at
the visit's ATS time and changes nothing else. Rows run up to ``max(METERS,
SEQ_FUNCS, ATS_SCHEDS) - 1``, so every scheduler and group is visited at
least every ``max(METERS, SEQ_FUNCS, ATS_SCHEDS) x SWEEP_PERIOD + 32``
cycles. With ``ATS_INC`` below 32 ns this keeps every stored time within the
window of the comparison.

Errors
~~~~~~

A frame that reaches ATS uses its scheduler's configuration row and, when
that row is good and ``enable`` is set, the scheduler's state row and the
group's configuration and state rows. Only these rows are counted for it.

- A configuration row (scheduler or group) that cannot be corrected drops the
  frame with ``REASON_ECC``, until a write replaces the row. The frame changes
  no state or counter, and a lost state row that it used is still rewritten.
  A host read of the row returns the stored data bits uncorrected without a
  command error.
- A state row that cannot be corrected is rewritten by the op that finds it
  with the latest value it could have held: ``τ + 2^53 + D`` for ``BET`` and
  ``τ + 2^53`` for ``GET``, where ``τ`` is that op's ATS time. No later frame
  of the scheduler or group is then released early or out of order. A frame
  that finds a lost state row is dropped with ``REASON_ECC`` and changes no
  other state or counter. Every op that uses the row rewrites it: a frame, a
  sweep visit, a scrub, a host read and a reset, which then writes its floor.
  The error is counted in each case, and a host read returns the rewritten
  value, normalized, without a command error.
- A frame dropped with ``REASON_ECC`` by ATS adds to no ATS counter.
- The two counters of a scheduler are one row. An uncorrectable counter row
  clears both, and ``ECC_LAST`` names it by index ``s x 2``.

A row with a corrected error is written back only by a scrub op, as under Scrubbing.

Sequence recovery
-----------------

The block runs the sequence recovery function of IEEE 802.1CB (clause 7.4.3)
for streams whose copies arrive over disjoint paths, and keeps the first copy
of every sequence number. The port parsers outside the block decode the
sequence number (R-TAG, HSR tag or PRP trailer) and deliver it with the
descriptor in ``seq_valid`` and ``seq_num``. Sequence generation, individual
recovery as a stage of its own, tag insertion and tag removal are not part of
the block.

Functions and tables
~~~~~~~~~~~~~~~~~~~~

There are ``SEQ_FUNCS`` recovery functions. The recovery map
(``TBL_SEQ_MAP``, ``seq_map_t``) has one row per stream handle and names the
function of the stream when ``valid`` is set. Several handles may share one
function, which is how the copies of a stream that are identified as
different handles meet. Each function has a configuration
(``TBL_SEQ_CFG``, ``seq_cfg_t``), a state (``TBL_SEQ_ST``,
``seq_state_t``) and eight counters (``TBL_SEQ_CNT``).

.. list-table:: ``seq_cfg_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``alg``
     - 1
     - 0 vector recovery, 1 match recovery
   * - ``hist_len``
     - 6
     - History length, 2 to 32 (``frerSeqRcvyHistoryLength``)
   * - ``take_no_seq``
     - 1
     - Pass frames without a sequence number (``frerSeqRcvyTakeNoSequence``)
   * - ``reset_ticks``
     - 30
     - Recovery reset timeout in ticks, at least 1,024
   * - ``lat_en``
     - 1
     - Latent error detection on
   * - ``lat_paths``
     - 4
     - Number of paths, 2 to 15 when ``lat_en`` is set
   * - ``lat_diff``
     - 32
     - Latent error difference threshold
   * - ``lat_test_ticks``
     - 30
     - Latent error test period in ticks, at least 1,024 when ``lat_en`` is set
   * - ``lat_reset_ticks``
     - 30
     - Latent error reset period in ticks, at least 1,024 when ``lat_en`` is
       set

.. list-table:: ``seq_state_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``take_any``
     - 1
     - The next frame with a sequence number is accepted whatever its number
   * - ``rec_seq``
     - 16
     - ``RecovSeqNum``, the highest number accepted
   * - ``history``
     - 32
     - ``SequenceHistory``. Bit ``i`` is set when number ``rec_seq - i`` was
       accepted. Bits at and above ``hist_len`` are ignored
   * - ``timer_run``
     - 1
     - The reset timer runs
   * - ``timer_tick``
     - 32
     - Tick of the last frame accepted with a sequence number
   * - ``lat_run``
     - 1
     - Latent error detection is armed
   * - ``lat_flag``
     - 1
     - A latent error was found, until the host clears it
   * - ``lat_acc``
     - 32
     - Latent error difference, signed, saturating at ``±(2^31 - 1)``
   * - ``lat_test_tick``
     - 32
     - Next latent error test point
   * - ``lat_reset_tick``
     - 32
     - Next latent error reset point

The reset state of a function is ``take_any`` set, ``rec_seq`` 65535 and
``history`` zero. Initialization writes every state row with the reset state,
``timer_run``, ``lat_run`` and ``lat_flag`` clear, and every other field zero.
Configuration and map rows start at zero, so no stream uses a function until
the host writes its map row.

Which frames reach recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A descriptor reaches recovery when it has a stream handle, its map row is
valid, and it passed every earlier stage, that is, its result would be a pass
without recovery. A frame with no filter, and so passed unpoliced, reaches
recovery as well. A frame dropped before recovery keeps its reason and leaves
the state and the counters of the function alone. The filter, gate and meter
see a frame that recovery later drops exactly as a passed frame, so it is
counted as passing in the filter counters, charges its meter and is counted
in its color.

Ticks
~~~~~

The reset timer and the latent error periods run on a free-running tick
count, not on PTP time, so a PTP step leaves every function alone. The
``SEQ_TICK`` register holds the cycles per tick less one. In the first cycle
after reset the prescaler and the 32-bit tick count are zero. In every cycle
the prescaler is compared with ``SEQ_TICK``: when it is at least that value,
the prescaler returns to zero and the tick count increments in the next cycle,
and otherwise the prescaler increments. With a constant ``SEQ_TICK`` of ``P``
the tick count in cycle ``k`` after reset is therefore ``floor(k / (P + 1))``.
The default of 95 gives 1 us at 96 MHz. A value below 95 is taken as 95,
and the register then reads 95.
The tick count wraps at 2^32 and can be read in ``SEQ_TICK_COUNT``.

An op's tick ``T`` is the tick count in its dispatch cycle. Ticks are
compared modulo 2^32: ``T`` is at or after a point ``X`` when ``T - X``,
taken as a signed 32-bit number, is zero or positive.

The step of an op
~~~~~~~~~~~~~~~~~

Every op on a function runs one step on its state, in dispatch order, and
sees the effect of every op dispatched before it. A frame that reaches
recovery, and a sweep visit, take these steps in turn.

1. Latent error (only while ``lat_run`` is set). When ``T`` is at or after
   ``lat_test_tick``, the test runs: if ``|lat_acc| > lat_diff``, ``lat_flag``
   is set, and ``IRQ_LATENT`` is raised when it was clear.
   ``lat_test_tick`` then advances by ``lat_test_ticks``. When ``T`` is at or
   after ``lat_reset_tick``, ``lat_acc`` becomes zero, ``lat_reset_tick``
   advances by ``lat_reset_ticks`` and the latent error resets counter
   increments. When both points are due the test runs first. Both run on
   ``lat_acc`` as it stood before the op's own update.
2. Reset timer. When ``timer_run`` is set and ``T - timer_tick`` (modulo
   2^32) is at least ``reset_ticks``, the function returns to the reset state,
   ``timer_run`` clears and the resets counter increments.
3. The frame is judged (a sweep visit stops after step 2).

Because of steps 1 and 2, the frame on which a test, a reset point or a
timeout falls sees its outcome exactly at its tick, whether or not a sweep
visit came before it.

A frame without a sequence number (``seq_valid`` clear) increments the tagless
counter. With ``take_no_seq`` set it passes, with ``recovered`` clear, and
otherwise it is dropped with ``REASON_TAGLESS``. It changes no other state.

A frame with a sequence number ``s`` is judged by the function's algorithm.
``delta`` is ``s - rec_seq`` modulo 2^16, taken as a signed 16-bit number.
When the frame is accepted it passes with ``recovered`` set, the passed
counter increments, ``timer_run`` is set, ``timer_tick`` becomes ``T``, and
``lat_acc`` grows by ``lat_paths - 1`` when ``lat_run`` is set.

Vector recovery (``alg`` 0), with ``H = hist_len``:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - State and counters
   * - ``take_any`` set
     - accepted
     - ``take_any`` clears, ``rec_seq = s``, bits 0 to ``H - 1`` of the
       history set
   * - ``delta >= H`` or ``delta <= -H``
     - dropped, ``REASON_ROGUE``
     - rogue counter
   * - ``-H < delta <= 0``, history bit ``-delta`` clear
     - accepted
     - history bit ``-delta`` set, out-of-order counter
   * - ``-H < delta <= 0``, history bit ``-delta`` set
     - dropped, ``REASON_DUPLICATE``
     - discarded counter, ``lat_acc`` less one when ``lat_run`` is set
   * - ``0 < delta < H``
     - accepted
     - the lost counter grows by the number of clear bits among history bits
       ``H - delta`` to ``H - 1``, the history shifts up by ``delta`` and
       bit 0 is set, ``rec_seq = s``, out-of-order counter when
       ``delta != 1``

Every history write clears the bits at and above the ``hist_len`` in force,
and a step reads only the bits below it. A change of ``hist_len`` in
mid-stream therefore applies from the next op. Bits above a shorter length
keep their values until the next history write, so a state read can show
them, and a length raised again before that write uses them.

After a reset the first accepted number sets the whole history, so numbers
before it count as already seen. A late copy of one of them is dropped as a
duplicate, and no loss is counted for them.

Match recovery (``alg`` 1) keeps no history:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - State and counters
   * - ``take_any`` set
     - accepted
     - ``take_any`` clears, ``rec_seq = s``
   * - ``delta == 0``
     - dropped, ``REASON_DUPLICATE``
     - discarded counter, ``lat_acc`` less one when ``lat_run`` is set
   * - ``delta != 0``
     - accepted
     - ``rec_seq = s``, out-of-order counter when ``delta != 1``

A rogue, duplicate or tagless frame neither starts nor stops the reset timer.
The timer runs from an accepted frame and stops when it fires, so a function
that stays silent counts exactly one reset.

Host commands
~~~~~~~~~~~~~

Every recovery command is a pipeline op and takes effect between the
descriptors dispatched before it and those dispatched after it.

- A map write installs the row for every descriptor dispatched after it.
- A configuration write installs the row for every op dispatched after it.
  It also arms the latent error detection at its own tick ``T``:
  ``lat_run`` becomes ``lat_en``, ``lat_acc`` zero, ``lat_test_tick`` becomes
  ``T + lat_test_ticks`` and ``lat_reset_tick`` becomes ``T +
  lat_reset_ticks``. The recovery state, the timer and ``lat_flag`` are kept.
- ``CMD_RESET`` on ``TBL_SEQ_ST`` returns the function to the reset state.
  It leaves the timer, the latent error fields and the counters as they are,
  so a timeout that was running still fires at its tick.
- ``CMD_CLEAR`` on ``TBL_SEQ_ST`` clears ``lat_flag``.
- A read of the state returns the row as the ops dispatched before it left
  it. A read applies no pending test, reset point or timeout.

Sweep and bounds
~~~~~~~~~~~~~~~~

The sweep visits the functions together with the meters: the refresh op of
row ``r`` also visits function ``r``. Every function is visited at least
every ``max(METERS, SEQ_FUNCS, ATS_SCHEDS) x SWEEP_PERIOD + 32`` cycles (65,568 cycles,
683 us, at the default sizes). An idle function's timeout and latent error
work therefore take effect, and its resets count appears, within that bound
after they fall due. Timeouts and periods are at least 1,024 ticks and a tick
is at least 96 cycles, so every point is served before the next one of the
same kind falls due, and no stored tick is ever more than 2^30 ticks from
the op that compares it. A sweep visit to a function whose configuration row
is uncorrectable does nothing.

Errors
~~~~~~

- A map row that cannot be corrected is counted when a descriptor with that
  handle reads it. Such a descriptor is dropped with ``REASON_ECC`` when it
  passed every earlier stage, and otherwise keeps its reason.
- The configuration and state rows are read by the ops that reach the step: a
  frame that reaches recovery, a sweep visit, a recovery command on the
  configuration or state, and a scrub. Their errors are counted then. A
  configuration write reads only the state row, because it replaces the
  configuration row.
- A frame whose configuration row cannot be corrected is dropped with
  ``REASON_ECC`` and changes no state or counter of the function, until a
  configuration write replaces the row. A sweep visit changes nothing but a
  lost state row (below), and a host read returns the stored data bits
  uncorrected without a command error.
- A state row that cannot be corrected is rewritten by the op that finds it
  with the reset state, ``timer_run`` and ``lat_flag`` clear, ``timer_tick``
  and ``lat_acc`` zero, and with ``lat_run`` set and both latent error points
  one period after that op's tick when the configuration row is good and has
  ``lat_en`` set. Otherwise ``lat_run`` is clear and both points are zero. The
  op then goes on from that row, so a frame is accepted as the first after a
  reset, and a read returns the rewritten row. Every op that reaches the step
  rewrites a lost state row, also one whose configuration row is lost.
- A frame dropped with ``REASON_ECC`` by recovery adds to none of the recovery
  counters.
- The eight counters of a function are one row. An uncorrectable counter row
  clears all eight, and ``ECC_LAST`` names it by index ``f x 8``.

Results
~~~~~~~

``o_res_recovered`` is set for a frame that passed and was accepted by a
recovery function with a sequence number, so the egress knows to remove the
tag. It is clear for every other result, including a tagless frame passed by
``take_no_seq`` and a frame with no recovery function.

Statistics
----------

Every filter has six 48-bit counters, every meter three, every recovery
function eight and every ATS scheduler two, updated for every descriptor result and, for the recovery
resets, for every sweep visit.

.. list-table::
   :header-rows: 1

   * - Counter
     - Index
     - Increments for a descriptor with a valid filter that
   * - matching
     - ``f x 8 + 0``
     - reached the filter
   * - passing
     - ``f x 8 + 1``
     - passed the filter stage and passed the gate
   * - not passing
     - ``f x 8 + 2``
     - passed the filter stage and was dropped by the gate
   * - passing SDU
     - ``f x 8 + 3``
     - passed the SDU check and was not blocked
   * - not passing SDU
     - ``f x 8 + 4``
     - failed the SDU check or was blocked
   * - red
     - ``f x 8 + 5``
     - was colored red

A meter's green, yellow and red counters (index ``m x 4 + color``) count the
frames colored so. A frame on a member of an enabled envelope counts in its
own meter's counters with the color that the envelope gave it, and a frame
that the envelope does not color counts in none of them. An ATS scheduler's passed counter (index ``s x 2``) counts
the frames given an eligibility time and its residence counter (``s x 2 +
1``) the frames dropped with ``REASON_RESIDENCE``. A frame dropped with ``REASON_ECC`` by an earlier stage counts only as
matching when its filter is known. A frame dropped by ATS or sequence
recovery, also with ``REASON_ECC`` for one of their own rows, is counted in
the filter and meter counters as a passed frame. Counters wrap at
2^48. ``CMD_READ_CLEAR``
returns a counter and clears it in one step: every increment lands either in
the value read or after the clear.

.. list-table:: Recovery counters of function ``f``
   :header-rows: 1

   * - Counter
     - Index
     - Grows by
   * - passed
     - ``f x 8 + 0``
     - one for every frame accepted with a sequence number
   * - discarded
     - ``f x 8 + 1``
     - one for every duplicate
   * - out-of-order
     - ``f x 8 + 2``
     - one for every frame accepted out of order
   * - rogue
     - ``f x 8 + 3``
     - one for every rogue frame
   * - lost
     - ``f x 8 + 4``
     - the clear history bits that a frame shifts out of the history
   * - tagless
     - ``f x 8 + 5``
     - one for every frame without a sequence number
   * - resets
     - ``f x 8 + 6``
     - one for every timeout of the reset timer
   * - latent error resets
     - ``f x 8 + 7``
     - one for every latent error reset point served

One op updates all counters of a function together, so a frame that adds to
several of them (passed and out-of-order, or a timeout reset and passed) is
never seen half counted by a read-and-clear.

Host interface
--------------

The AXI4-Lite slave has a 16-bit byte address and 32-bit data. Write address
and data may arrive in any order. Address bits [1:0] are ignored, and byte
strobes apply to writable registers. An access to an unmapped address returns
``SLVERR`` (reads return zero). A write to a read-only register is ignored and
returns ``OKAY``. Each of the five channels passes a register slice at the
port that takes one transfer per cycle. The ready outputs are low in every
cycle of internal reset and rise in the first cycle after it, so an access
offered in that cycle is accepted in it. With the host ready for responses,
the slave takes at least one write and one read every two cycles, also during
initialization, a write takes effect two cycles before its ``BVALID`` rises,
and a read samples its register two cycles before ``RVALID`` rises. A response
that the host holds can delay the responses after it, and then the later
accesses too.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x484D5046``
     - Block identifier
   * - ``0x0004``
     - ``STATUS``
     - RO
     - 0
     - [0] init done, [1] command busy
   * - ``0x0008``
     - ``INT_STATUS``
     - W1C
     - 0
     - [13:0] interrupt causes
   * - ``0x000C``
     - ``INT_ENABLE``
     - RW
     - 0
     - [13:0] cause enables
   * - ``0x0010``
     - ``CMD``
     - RW
     - 0
     - [3:0] op, [12:8] table. A write starts the command
   * - ``0x0014``
     - ``CMD_INDEX``
     - RW
     - 0
     - [15:0] row index
   * - ``0x0018``
     - ``CMD_STATUS``
     - RO
     - 0
     - [0] busy, [6:4] error of the last command
   * - ``0x001C``
     - ``ECC_INJECT``
     - RW
     - 0
     - [1:0] code bits flipped on every table write while set
   * - ``0x0020``
     - ``MALFORMED_COUNT``
     - RO
     - 0
     - Malformed descriptors, wraps
   * - ``0x0024``
     - ``RANGE_COUNT``
     - RO
     - 0
     - Out-of-range descriptors, wraps
   * - ``0x0028``
     - ``MULTI_HIT_COUNT``
     - RO
     - 0
     - Multi-hit lookups, wraps
   * - ``0x002C``
     - ``ECC_CORR_COUNT``
     - RO
     - 0
     - Corrected errors, wraps
   * - ``0x0030``
     - ``ECC_UNCORR_COUNT``
     - RO
     - 0
     - Uncorrectable errors, wraps
   * - ``0x0034``
     - ``ECC_LAST``
     - RO
     - 0
     - [31] uncorrectable, [30] correctable, [20:16] table, [15:0] index of
       the last error, as the row's command index (for example ``handle x 8
       + pcp`` for a filter-index entry, ``gate x GATE_LIST_LEN + entry`` for
       a list entry)
   * - ``0x0038``
     - ``SEQ_TICK``
     - RW
     - 95
     - [15:0] cycles per recovery tick less one, at least 95
   * - ``0x003C``
     - ``SEQ_TICK_COUNT``
     - RO
     - 0
     - Recovery tick count
   * - ``0x0080``
     - ``ATS_INC``
     - RW
     - 10,922,667
     - ATS time increment per cycle in units of 2^-20 ns, 1,048,576 to
       33,554,431
   * - ``0x0084``
     - ``ATS_TIME_LO``
     - RW
     - 0
     - ATS time bits [31:0]
   * - ``0x0088``
     - ``ATS_TIME_MID``
     - RW
     - 0
     - ATS time bits [63:32]
   * - ``0x008C``
     - ``ATS_TIME_HI``
     - RW
     - 0
     - [7:0] ATS time bits [71:64]. A write loads the ATS time
   * - ``0x0040 + 4k``
     - ``DATA[k]``
     - RW
     - 0
     - Command data, ``k`` = 0 to 15, bits ``32k+31:32k`` of the row
   * - ``0x0100 + 4p``
     - ``PORT_CFG[p]``
     - RW
     - 0
     - ``port_cfg_t`` of port ``p`` = 0 to 11: [26:25] other, [24:23] IPv4,
       [22:21] IPv6 function, [20:13] IP field mask, [12] default valid,
       [11:0] default handle

Interrupt causes, by ``INT_STATUS`` bit: 0 malformed, 1 out of range,
2 multi-hit, 3 corrected ECC error, 4 uncorrectable ECC error, 5 command done,
6 command error, 7 stream blocked, 8 gate latch, 9 mark-all-red, 10 gate
config change, 11 PTP step, 12 latent error, 13 ATS residence discard. A write of ``ATS_INC`` below 1,048,576 is taken as 1,048,576 and one above
33,554,431 as 33,554,431, and the register then reads that value. A read of
``ATS_TIME_LO`` returns bits [31:0] of ``A`` in the cycle the read samples it
and keeps the upper 40 bits, which reads of ``ATS_TIME_MID`` and
``ATS_TIME_HI`` then return. Writes of ``ATS_TIME_LO`` and ``ATS_TIME_MID``
are held, and a write of ``ATS_TIME_HI`` loads the 72 bits from the held words
and its own, so ``A`` holds them in the cycle after the write takes effect.
A write of ``ATS_INC`` or ``ATS_TIME_HI`` waits in every cycle ``k`` in
which a write of ``ATS_TIME_HI`` took effect in cycles ``k - L + 6`` to
``k - 2``, or three writes that changed the value of ``ATS_INC`` took effect
in cycles ``k - L + 6`` to ``k - 3``, where ``L`` is the latency. The last
cycle of a reset counts as such a write of ``ATS_INC``. A waiting write
takes effect in the first cycle without either.
Stored ATS times are not moved by a load, so software loads the ATS time
before it enables a scheduler, or resets every scheduler and group in use
after the load. ``o_irq`` is high while any bit of
``INT_STATUS & INT_ENABLE`` is set, from the cycle in which the bit shows in
``INT_STATUS``. A cause raised in the cycle of a
write-1-to-clear of the same bit stays set.

Table commands
~~~~~~~~~~~~~~

A table row is exchanged through ``DATA``: the row's struct is right aligned at
bit 0 of the 512-bit data, and bits above it are zero on reads and ignored on
writes. The host writes ``CMD_INDEX`` and the data, then ``CMD``. One command
runs at a time.

- A write of ``CMD`` starts a command whatever its byte strobes, and takes
  ``ECC_INJECT`` as it is at that write.
- While a command runs, AXI writes and reads of ``CMD``, ``CMD_INDEX`` and
  ``DATA`` are held (no response) until it completes. Other registers stay
  accessible on a channel that no held access blocks, because later transfers
  on a channel wait behind a held one as AXI ordering requires. The command
  therefore always uses the data written before it, and a read after it returns
  its result. The order between a held read and a held write is free, so
  software reads a command's result before it writes the next command.
- The static errors are checked in the order table, op, index (not for a
  lookup), range, and such a command completes without reaching the units.
  Counter indexes 6 and 7 of a filter and 3 of a meter are beyond the table.
- Commands wait for initialization to end.
- The op of a pipeline command dispatched in cycle ``d`` is followed on
  ``o_disp_op_valid`` by the op of the next pipeline command in cycle
  ``d + L + 2`` or later. A pipeline command written earlier waits, with
  ``CMD_STATUS`` busy and its registers held as above. Direct gate commands
  do not wait.
- On completion ``CMD_STATUS`` holds the error, and ``IRQ_CMD_DONE`` (and
  ``IRQ_CMD_ERR`` on an error) is raised. A read, read-and-clear or lookup
  without error loads ``DATA`` with its result. Other commands leave ``DATA``
  unchanged. ``CMD_STATUS`` keeps the previous error while a command runs.
- A command on a pipeline table is ordered with descriptors: every descriptor
  dispatched after it sees its effect and none dispatched before it does.

.. list-table::
   :header-rows: 1

   * - Table
     - Code
     - Index
     - Row
     - Ops
   * - ``TBL_SID_WAY``
     - 0
     - ``way x SID_ROWS + row``
     - ``sid_way_row_t``
     - read, write, lookup
   * - ``TBL_SID_CAM``
     - 1
     - entry, 0 to 31
     - ``sid_cam_row_t``
     - read, write
   * - ``TBL_FILTER_IDX``
     - 2
     - ``handle x 8 + pcp``
     - ``filter_idx_t``
     - read, write
   * - ``TBL_FILTER``
     - 3
     - filter
     - ``filter_cfg_t``, blocked latch in the bit above it on reads
     - read, write, clear (latch)
   * - ``TBL_METER_CFG``
     - 4
     - meter
     - ``meter_cfg_t``
     - read, commit
   * - ``TBL_METER_ST``
     - 5
     - meter
     - ``meter_state_t``, mark-all-red latch in the bit above it on reads
     - read, clear (latch)
   * - ``TBL_GATE_ADMIN``
     - 6
     - ``gate x GATE_LIST_LEN + entry``
     - ``gate_entry_t``
     - read, write
   * - ``TBL_GATE_OPER``
     - 7
     - ``gate x GATE_LIST_LEN + entry``
     - ``gate_entry_t``
     - read
   * - ``TBL_GATE_CFG``
     - 8
     - gate
     - ``gate_cfg_t`` (admin)
     - read, write, change, cancel
   * - ``TBL_GATE_ST``
     - 9
     - gate
     - ``gate_status_t``, with ``change_known`` and ``change_time`` zero while
       no change is pending
     - read, clear (both latches)
   * - ``TBL_FILTER_CNT``
     - 10
     - ``filter x 8 + counter``
     - 48-bit count
     - read, read-and-clear
   * - ``TBL_METER_CNT``
     - 11
     - ``meter x 4 + color``
     - 48-bit count
     - read, read-and-clear
   * - ``TBL_GATE_WIN``
     - 12
     - gate
     - window of recent gate boundaries
     - none, seen in ``ECC_LAST`` only
   * - ``TBL_GATE_CNT``
     - 13
     - gate
     - octet counts of the recent entry runs
     - none, seen in ``ECC_LAST`` only
   * - ``TBL_GATE_ENG``
     - 14
     - gate
     - gate engine state
     - none, seen in ``ECC_LAST`` only
   * - ``TBL_SEQ_MAP``
     - 15
     - stream handle
     - ``seq_map_t``
     - read, write
   * - ``TBL_SEQ_CFG``
     - 16
     - function
     - ``seq_cfg_t``
     - read, write
   * - ``TBL_SEQ_ST``
     - 17
     - function
     - ``seq_state_t``
     - read, clear (latent error flag), reset
   * - ``TBL_SEQ_CNT``
     - 18
     - ``function x 8 + counter``
     - 48-bit count
     - read, read-and-clear
   * - ``TBL_ATS_CFG``
     - 19
     - scheduler
     - ``ats_cfg_t``
     - read, write
   * - ``TBL_ATS_ST``
     - 20
     - scheduler
     - ``ats_state_t``
     - read, reset
   * - ``TBL_ATS_GRP_CFG``
     - 21
     - group
     - ``ats_group_cfg_t``
     - read, write
   * - ``TBL_ATS_GRP_ST``
     - 22
     - group
     - ``ats_group_state_t``
     - read, reset
   * - ``TBL_ATS_CNT``
     - 23
     - ``scheduler x 2 + counter``
     - 48-bit count
     - read, read-and-clear
   * - ``TBL_ENV_CFG``
     - 24
     - envelope
     - ``env_cfg_t``, enable bit in the bit above it
     - read, commit
   * - ``TBL_ENV_ST``
     - 25
     - ``envelope x 2 + part``
     - buckets (part 0) or ``t_last`` (part 1), see Envelope commands
     - read, reset

A command on tables 12 to 14 or above 25 is refused with ``CERR_TABLE``.

Op codes: 1 read, 2 write, 3 commit, 4 clear, 5 read-and-clear, 6 change,
7 cancel, 8 lookup, 9 reset.

A lookup takes a descriptor in the data and returns ``sid_lookup_t``. The data
holds ``desc_t`` without its ``port`` field (the low 512 bits of the struct),
and ``CMD_INDEX[3:0]`` gives the port. A port number of 12 to 15 names no
port, and the lookup then misses. The result is that of identifying the
descriptor on that port exactly as a frame would be, except that a miss
returns no handle rather than the default, with the location of the first match (``way x SID_ROWS + row``,
the even way for a pair, or the CAM entry with ``in_cam`` set).

Gate list, configuration and status commands other than clear are served by
the gate directly and are not ordered with descriptors. Every other command is
a pipeline op.

.. list-table:: Command errors
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 1
     - ``CERR_TABLE``
     - Unknown table
   * - 2
     - ``CERR_INDEX``
     - Index beyond the table
   * - 3
     - ``CERR_OP``
     - Op not allowed on the table
   * - 4
     - ``CERR_RANGE``
     - A commit beyond the meter ranges, a gate entry interval below 2,000 ns,
       a cycle time below 16,000 ns, a list length of 0 or above
       ``GATE_LIST_LEN``, a filter-index or filter row that names a filter,
       gate or meter beyond the configured sizes, a recovery map row that
       has ``valid`` set and names a function beyond ``SEQ_FUNCS``, a recovery
       configuration outside the ranges of ``seq_cfg_t``, an ATS
       configuration outside the ranges under Asynchronous traffic shaping,
       or an envelope or member commit outside the rules under Envelopes,
       Ranges
   * - 5
     - ``CERR_PENDING``
     - A gate admin write while its change is pending or being copied
   * - 6
     - ``CERR_TOO_LATE``
     - A cancel after the change was taken into the schedule, or a cancel with
       no change pending

A refused command changes nothing.

ECC
---

Every RAM row carries a SECDED code. A single-bit error is corrected on the
fly, counted in ``ECC_CORR_COUNT``, logged in ``ECC_LAST`` and raises
``IRQ_ECC_CORR``. A double-bit error is counted in ``ECC_UNCORR_COUNT``, logged
and raises ``IRQ_ECC_UNCORR``. A frame that read such a row is dropped with
``REASON_ECC``. Every row found in error is counted, also when one op reads
several bad rows (the four SID ways) or several tables report in the same
cycle. ``ECC_LAST`` then logs one of the rows of that cycle, and which one is
free. A counter row that cannot be corrected is cleared, and meter, gate,
recovery and ATS rows are handled as described below and under Sequence
recovery and Asynchronous traffic shaping. Other rows keep their contents until the
host rewrites them. ``ECC_INJECT`` flips the given low code bits on every table
write while it is set, so one bit gives a correctable and two bits an
uncorrectable error. Among the recovery, ATS and envelope tables it applies to
the row that a command writes: the map and configuration rows on a write or
commit, the state row on a reset or clear, and the counter row on a
read-and-clear. The state row that a configuration write or commit updates is
written with a good code.

A row is counted each time an op reads it from its RAM. Host reads and
clears of ``TBL_METER_ST`` also read the meter's configuration row and count
its error. An op that takes the
row from an older op in flight on the same row (the meter state, the
recovery state, the ATS and envelope state rows, the counters, a gate's
octet count) does not read the RAM and counts nothing. The meter, recovery,
ATS and envelope state rows are the exception: where
the older op wrote its row with ``ECC_INJECT`` bits, the op that takes the
row counts and handles it exactly as a read of that row from the RAM would,
so an injected error is found whatever the spacing of the ops. A meter
configuration row or envelope row is forwarded only from a commit, so an op
that reads a bad configuration row before the scrub's corrected write-back
lands counts it again.

The gate's own RAMs report with the gate as the index: the window as
``TBL_GATE_WIN``, the octet counts as ``TBL_GATE_CNT`` and the engine state as
``TBL_GATE_ENG``. These RAMs take no ``ECC_INJECT``.

Uncorrectable meter rows
~~~~~~~~~~~~~~~~~~~~~~~~

A meter state row that cannot be corrected is rewritten by the op that finds
it, with empty buckets and ``t_last = T_local + 2^10``, where ``T_local`` is
the local time at that op's dispatch. This holds for every kind of op (a
descriptor in range or not, a refresh, a commit, a scrub, and host reads and
clears of the state). No in-range descriptor dispatched up to then can carry a
later time, so the restart never refills time that an earlier op has already
metered. The op then goes on from the restarted state: a commit clamps or
fills the buckets, a clear clears the latch, and a descriptor is dropped.

A meter whose configuration row cannot be corrected keeps its state until a
commit rewrites that row:

- A descriptor is dropped with ``REASON_ECC`` and is not colored.
- A refresh, a scrub, and host reads and clears of the state leave the buckets
  and ``t_last`` unchanged. A clear still clears the latch.
- A host read of the configuration returns the stored data bits uncorrected,
  without a command error.
- A commit reports the old row like any other reader, makes the time step with
  zero elapsed time, installs the new configuration and clamps the buckets to
  its limits, or fills them when ``COMMIT_REFILL_BIT`` is set. The time before
  the commit is therefore never refilled, at the old rate or the new one.

When both rows of a meter are lost, the state row is restarted first and the
rules for the configuration row then apply to the restarted state.

Uncorrectable gate rows
~~~~~~~~~~~~~~~~~~~~~~~

Every uncorrectable error in a gate RAM or a gate configuration half is
reported once, and the gate returns to a defined schedule without host
action, except for a bad configuration half, which the host rewrites.

.. list-table::
   :header-rows: 1

   * - Row
     - Reported
     - Recovery
     - Frames of the gate
   * - Engine state
     - at the engine visit that reads it
     - restart of the gate at that visit
     - decided as after the restart
   * - Window (any slot of the gate's row)
     - by the first frame or scrub op that finds it, and not again until the
       restart has rewritten the row
     - restart of the gate at its next engine visit
     - dropped with ``REASON_ECC`` until the restart rewrites the row, then
       decided as after the restart
   * - Octet count
     - by the frame that uses it or the scrub op that reads it. A frame
       dropped for its window or configuration does not use its count
     - rewritten with zero by that frame or scrub op
     - decided normally, the count of that run restarts at zero
   * - Configuration half (admin or operational)
     - at the first engine visit that finds it, and not again until the half
       is rewritten
     - the host rewrites it (see below)
     - dropped with ``REASON_ECC`` while either half of the gate is bad

A restart re-synchronizes the gate exactly as a PTP step does (see PTP step),
with the restart reference time in place of the step reference time. The
restart reference time is the local time in the visit that restarts the gate
plus 2^18 ns. The gate holds its admin gate state and IPV until the first
cycle boundary of its operational schedule at or after that time, and then
runs its list from entry 0. A pending change that was not yet taken into the
schedule has its ``ConfigChangeTime`` recomputed from ``AdminBaseTime`` with
the restart reference time. A change already taken keeps its
``ConfigChangeTime`` and completes when the local time reaches it. When the
engine state row itself was lost, a taken change completes at the restart
visit instead, because its time was held in that row, and a copy-back that
was running starts again from entry 0.

The restart visit rewrites every window slot, every octet count of the gate
starts from zero, and frames are decided from then on as after a PTP step,
with the restart in place of the step. A window row found bad is therefore
rewritten within ``max(GATES, 16) + 24`` cycles (1.6 us by default) after the
frame or scrub op that found it reached the gate. A PTP step that comes before
the rewrite re-synchronizes the gate once more, with the step reference time,
and its re-sync visit rewrites the row one round later.

A configuration half that cannot be corrected is handled as follows.

- The admin half is rewritten by a ``TBL_GATE_CFG`` write. While it is bad,
  ``CMD_CHANGE`` is refused with ``CERR_RANGE``.
- The operational half is rewritten when a config change completes. While
  it is bad, the gate is scheduled as a gate without an operational
  configuration, so a pending change completes at its ``ConfigChangeTime``.
- A change that completes while the admin half is bad writes the
  operational half with an uncorrectable code. That half then counts as bad
  without a second report, until a change made from a good admin half
  completes.
- Frames are dropped from at most one engine round after the error until the
  engine round in which the half is rewritten. Reads of a bad half return the
  decoder's data.

Scrubbing
~~~~~~~~~

After initialization the scrubber visits every row of every table, so that a
single-bit error is corrected before a second one can join it. It issues one
scrub op every ``SCRUB_PERIOD`` cycles (a top-level parameter, default 256)
through its calendar slot, walking the row index from 0 to the depth of the
largest pipeline table and wrapping. A scrub op reads that row in every
pipeline table that has it (the SID ways, the filter-index and filter tables,
the meter configuration and state, the recovery map, configuration and state,
the ATS scheduler and group configuration and state, the envelope
configuration and state, and the counters). Every error it finds is counted, logged and raises its interrupt cause like an error found by a frame.
Every row of every pipeline table is read once in every pass of the row
index, which takes ``SCRUB_PERIOD`` cycles per row of the deepest pipeline
table (10.9 ms by default), whatever the other rows hold. A scrub op waits
for the scrubber's own calendar slot when every other slot is taken, and a
tick that comes while one still waits is dropped. Under full load these ops
therefore come at most once per 32 cycles, so a pass takes
``max(SCRUB_PERIOD, 32)`` cycles per row.

Only a scrub op writes a corrected row back. A row that another op corrects
keeps its error until the scrub op reaches it or an op rewrites the row, and
every read before then counts it again. The meter rows, the envelope rows
and the counters are written back by the scrub op itself. The one-port tables (the SID
ways, the filter-index table and the filter table) hold the corrected row and
write it back in the first cycle in which no op reads or writes that table,
or for the SID that way. A cycle without an op, with a meter refresh or with
a scrub op beyond the depth of the table is such a cycle. Each of these
tables holds one corrected row. A row corrected while another is still held
replaces it, and the replaced row keeps its error until a later pass corrects
it. A held row is otherwise written back within ``SWEEP_PERIOD + 48`` cycles.
A row with a bit that fails for good is therefore reported and rewritten on
every pass, and it keeps no other row from being read, nor any row read
after it from being corrected.

The recovery map and configuration tables and the two ATS configuration
tables hold and replace a corrected row
in the same way, and write it back in the first cycle in which no op reads or
writes that table. A sweep visit reads the configuration table, so for that
table only idle cycles and ops that use no recovery function serve, and no
bound is given when every cycle carries an op that uses it. The recovery
and ATS state rows are written back corrected by the scrub op itself.

The scrubber never changes a row's contents otherwise: a host write to the row
between the scrub read and its write-back cancels the write-back, and a row
that a later op updates keeps that op's value. The CAM and the latches are
flops without a code.

The gate scrubs its own RAMs in cycles that their owners leave free, with the
same reports and write-back. Each RAM is visited at worst as follows.

.. list-table::
   :header-rows: 1

   * - RAM
     - Scrubbed by
     - Every row or slot visited at least once every
   * - Window, octet counts
     - every scrub op, which reads one slot of one gate in both RAMs. The
       n-th scrub op after reset reads gate ``n mod GATES``, slot
       ``(n / GATES) mod 10``
     - ``SCRUB_PERIOD x GATES x 10`` cycles (3.4 ms by default)
   * - Engine state
     - every engine visit of the gate, which rewrites the row
     - ``max(GATES, 16)`` cycles
   * - Configuration
     - every engine visit of the gate, which writes a corrected half back
     - ``max(GATES, 16)`` cycles
   * - List banks
     - a walk over both banks in bank cycles that the engine and the host
       leave free
     - No bound. A pass takes at least ``2 x GATES x GATE_LIST_LEN x 4``
       cycles (0.68 ms by default), and longer under engine and host load.

A corrected slot or row is written back in the first cycle in which its owner
does not write that RAM. The owner's value always wins: an engine append to a
window slot, a frame's write of an octet count, an engine copy-back or a host
write of a list entry made after the scrub read cancels the write-back, and a
later one overwrites it. A configuration half whose visit writes that row
itself is written back at the next visit. Each of the window and octet count
RAMs holds one corrected slot at a time, and a slot corrected while another
is held replaces it, as in a pipeline table. An uncorrectable octet count
found by a scrub op is written back as zero in the same way, so one that is
replaced before its write-back is reported again on a later pass.

Reset and initialization
------------------------

Reset clears all control state and empties the pipeline. Ops in flight produce
no result and host commands in flight are lost. After reset the block writes
every table row to its empty value with a valid code: invalid SID, CAM and
filter-index entries, zero filter, meter and gate rows, empty buckets with
``t_last`` zero, zero recovery map and configuration rows, recovery state
rows in the reset state with the timer and latent error detection off, zero
ATS configuration rows, ATS state rows at their floors for ``A = 0``, zero
envelope rows, envelope state rows with empty buckets and ``t_last`` zero,
zero counters and clear latches. Every envelope enable bit is clear, the jump
sum ``J`` is zero and the envelope step window is closed from the first cycle
after reset. The recovery tick count starts at zero in the
first cycle after reset. ``STATUS`` bit 0 is set when
this ends, after at most 8,192 cycles for the default sizes. The ports hold
ready low and table commands wait until then. The sweep and the scrubber start
after it.

Let ``S`` be the first cycle after reset in which ``STATUS`` bit 0 holds 1. A
read samples its register two cycles before its ``RVALID`` rises (Host
interface), so a read of ``STATUS`` whose ``RVALID`` rises in cycle ``S + 2``
or later returns bit 0 set, and one whose ``RVALID`` rises in cycle ``S + 1``
or earlier returns it clear. ``o_desc_ready`` is low on every port in every
cycle up to ``S + 1`` and rises on every port in cycle ``S + 2``, the cycle in
which ``RVALID`` of the first read that can return bit 0 set rises. A
descriptor offered earlier is taken in cycle ``S + 2``. For the default sizes
``S`` is 8,192 cycles after the first cycle after reset, and ready rises 8,194
cycles after it.

Where requests meet
-------------------

- Host command and descriptors on one row: ordered by dispatch.
- Two descriptors on one meter, filter counter, gate octet count, latch or
  recovery function in consecutive cycles: each sees the effect of the one
  before. The mark-all-red latch of an envelope member is the exception
  (below).
- A frame and a host reset, a counter read-and-clear, a configuration write
  or a map write on its recovery function: ordered by dispatch. A frame
  dispatched before the command is judged on the old state or row, one
  dispatched after it on the new one, and a read-and-clear returns every
  increment of the frames dispatched before it and none of those after it.
- Two frames on one ATS scheduler, or on two schedulers of one group, in
  consecutive cycles: the later one sees the state the earlier one left.
- A frame and an ATS configuration write, reset or counter read-and-clear on
  its scheduler or group: ordered by dispatch. A frame dispatched before the
  command uses the old row, one dispatched after it the new one.
- A frame and a sweep visit or scrub on one ATS row: ordered by dispatch, with
  the same outcome either way, because a raise to the floor changes no later
  outcome.
- A frame and a sweep visit on one recovery function: ordered by dispatch.
  Pending tests, reset points and timeouts are served by whichever comes
  first, with the same outcome.
- A gate admin write and the engine's copy-back: the write is refused.
- A cancel and the engine taking ``ConfigChangeTime`` into the schedule:
  decided in one cycle, so either the cancel succeeds or it is refused with
  ``CERR_TOO_LATE``.
- A ``INT_STATUS`` clear and a new cause on the same bit: the cause wins.
- Direct gate commands and the gate engine: the engine has priority, and the
  command completes within ``GATES + 16`` cycles.
- A scrub write-back and the owner's write of the same gate RAM slot or row:
  the owner's value wins (see Scrubbing).
- A gate restart and the frames of that gate: a frame decided before the
  window rewrite sees the old window (and is dropped with ``REASON_ECC`` when
  it read the bad row), and a frame decided after it sees the rewritten one.
- Two ops on one envelope in consecutive cycles, on one member or on
  different members of the group: each sees the state, the rows and the
  enable bit that the one before left, its charge included.
- A ``TBL_METER_CFG`` commit on a member, or a commit of the envelope row,
  with frames of the group in flight: ordered by dispatch. A frame dispatched
  before the commit is updated and colored with the old rows, and a frame
  dispatched in the next cycle or later with the new ones, after the commit's
  own update and its clamp or fill.
- An enable or disable with frames of the group in flight: ordered by
  dispatch. A frame dispatched before an enable is metered on its own meter
  row, and one dispatched after it by the envelope, from the full buckets that
  the enable set. A frame dispatched before a disable is metered by the
  envelope, and one dispatched after it on its own row.
- A ``CMD_RESET`` on ``TBL_ENV_ST`` beside frames of the group: ordered by
  dispatch. Frames dispatched before the reset update and charge the old
  state, and frames dispatched after it start from full buckets at the
  reset's ``tE``.
- A frame and a sweep refresh of a member, or a scrub of its envelope rows:
  the refresh changes only the member's own row and the scrub no contents, so
  no envelope outcome depends on where they fall.
- A red frame and later ops on the same meter (mark-all-red reach). Let
  ``disp(X)`` be the dispatch cycle of op X.

  - A frame A colored red by its buckets, whose meter row has
    ``mark_red_en`` set, sets the latch in cycle ``disp(A) + decide(A)``,
    with ``decide(A) = 28 + k`` when the envelope metered A as member ``k``
    and 24 otherwise.
  - An op B tests the latch in cycle ``disp(B) + test(B)``, with
    ``test(B) = 24 + k`` for a descriptor on member ``k`` of a group that is
    enabled for it and 24 for every other op. A host read of
    ``TBL_METER_ST`` returns the latch as it tests it.
  - B finds the latch set when there is such a frame A on its own meter
    with ``disp(A) + decide(A) < disp(B) + test(B)`` and no clear of that
    latch was dispatched after A and before B. A frame that finds it set is red and
    charges nothing.

  Within an enabled group a red frame therefore reaches the frames of its
  meter dispatched 5 or more cycles after it, across a disable 5 + ``k``
  cycles (at most 8), and outside envelopes the next cycle as before. Frames
  in between are colored on their buckets. A clear C acts in cycle
  ``disp(C) + 24 + k`` on member ``k`` of a group that is enabled when C
  reaches the meter, and in cycle ``disp(C) + 24`` on every other meter, so
  that an op dispatched before C tests the latch before C acts and one
  dispatched after it tests it after. The set of a frame A dispatched before C
  is dropped when C acts in or before the cycle of that set. The latch holds
  every set that is not dropped until the next clear acts, and
  ``IRQ_MARK_RED`` is raised by a set that finds it clear. Only one command
  runs at a time, so no enable or disable of the group lies between C and an
  op that tests the latch within these cycles.

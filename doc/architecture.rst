Memmingen-CICQ architecture
===========================

Memmingen-CICQ is a 32 x 32 buffered crossbar. Every input port (a row) owns
one crosspoint buffer in every output column, so an input never waits for
another input and an output never waits for the switch core. A packet is
written once into every crosspoint of its destination mask and read out of
each of them on that column's own schedule. Space is granted to the fabric
adapters by credits, so a crosspoint never overflows under a correct adapter.
The mechanism follows *Design of a 32x32 Variable-Packet-Size Buffered
Crossbar Switch Chip* (the crosspoint buffers, the output schedulers and the
credit schedulers), with our own packet sizes, port rate and process.

The ports, packet rules, credit protocol and registers are specified in
``interface.rst``. This page describes how the RTL is built.

Sizes and clocks
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Core clock
     - 450 MHz, all switching logic, APB and the interrupt
   * - Link clock
     - 390.625 MHz, every ingress, egress and credit port
   * - Word
     - 256 bits, stored as 288 bits with SECDED per 64-bit lane
   * - Packet
     - 32 to 320 bytes, 1 to 10 words, never segmented
   * - Crosspoint
     - 128 words, 1,024 of them at 32 ports
   * - Classes
     - 1, 2 or 4 per row, each with its own circular region
   * - Credit count
     - 8 bits, cumulative, per row, column and class

The port count is set once per build by the define ``MCQ_NUM_PORTS`` (32 by
default, 4 for place and route and for the proofs, given as
``+define+MCQ_NUM_PORTS=4`` or its tool equivalent), and every build uses the
same files. ``mcq_top``, ``mcq_column``, ``mcq_port`` and ``mcq_xpoint`` take
no parameter at all, so hierarchical synthesis builds each of them once, and
the simulator compiles each column and port slice once and links it per
instance. Inner units such as ``mcq_osched`` and ``mcq_cfg`` take their size
as a ``NUM_PORTS`` parameter from the unit above them. Every width, field and
offset is a macro in ``rtl/include/mcq_defs.vh``.

Units
-----

.. code-block:: text

   s_axis[r] -> mcq_ingress[r] --row bus--> mcq_xpoint[r][0..N-1]
   mcq_xpoint[r][0..N-1] --departures--> mcq_credit[r] -> m_credit[r]
   mcq_xpoint[0..N-1][c] --push, progress--> mcq_osched[c]
   mcq_osched[c] --commands--> mcq_xpoint[0..N-1][c]
   mcq_xpoint[0..N-1][c] --read data--> mcq_colread[c] -> m_axis[c]
   mcq_cfg (APB, irq) fans settings out, mcq_reset makes the domain resets

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Unit
     - Count
     - Job
   * - ``mcq_ingress``
     - N
     - 16-word link-to-core FIFO, framing and gap detection, header checks,
       SECDED encode, arrival stamp, row broadcast
   * - ``mcq_xpoint``
     - N x N
     - Data and descriptor RAMs, class regions, packet writes, descriptor
       pushes, cut-through progress, read and discard commands, departures
   * - ``mcq_osched``
     - N
     - Descriptor windows, two-stage arbiter with lookahead, command issue,
       egress credit
   * - ``mcq_colread``
     - N
     - Three-stage read tree, SECDED decode, poison marking, 16-word
       core-to-link egress FIFO, egress port
   * - ``mcq_credit``
     - N
     - Cumulative counts, changed-first pick, refresh sweep, word packing
       with CRC, 8-entry core-to-link FIFO, sideband port
   * - ``mcq_cfg``
     - 1
     - APB4 slave, shadow registers and commits, interrupt
   * - ``mcq_column``
     - N
     - The physical unit: one column of crosspoints with its scheduler and
       reader
   * - ``mcq_port``
     - N
     - The port slice: one row's ingress and credit unit
   * - ``mcq_top``
     - 1
     - Instance array, clock-domain boundary, ``mcq_reset``

Containment (row drain, input disable, output drain, head-of-line timeout)
and statistics are specified and not built yet.

Common wrappers sit in ``rtl/common``: the 1R1W RAM, the two-flop
synchronizer, the async FIFO with Gray pointers, the SECDED (72,64) encoder
and decoder, the round-robin arbiter, the header CRC and a register pipeline.
No other module instantiates a memory or a synchronizer.

Buses
-----

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - Bus
     - From, to
     - Contents
   * - Row bus
     - Ingress to every crosspoint of the row
     - Encoded word (288 bits), write mask, first, last, class, declared
       words and 4-byte units, discard mark, error (last word), arrival
       stamp (first word). Four register stages, never stalls
   * - Push
     - Crosspoint to scheduler
     - One descriptor per cycle: class, tag, words, units, mark, complete
   * - Progress
     - Crosspoint to scheduler
     - Registered every cycle: tag and words written of the open packet,
       tag and final words of the last completed packet
   * - Command
     - Scheduler to the column
     - One-hot row select, read or discard, class, first, last, words to
       free. One command per core cycle
   * - Read data
     - Crosspoints to the reader
     - 320-bit RAM word of the selected crosspoint, zero from all others,
       two cycles after the command
   * - Departures
     - Crosspoints to the row's credit unit
     - One pulse with the class per freed packet, four register stages

Containment and statistics buses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mcq_contain`` and ``mcq_stats`` sit beside ``mcq_cfg`` in ``mcq_top``. The
signals below pass between them and the slices. Per-row and per-column
vectors carry bit ``r`` or ``c`` for row ``r`` or column ``c``.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Signal
     - From, to
     - Meaning
   * - ``ctl_row_hold``
     - Contain to ingress
     - Hold ``s_axis_tready`` low, the row is drained and held
   * - ``ingress_idle``
     - Ingress to contain
     - Ingress FIFO empty, no packet open, row bus stages empty
   * - ``dep_idle``
     - Port slice to contain
     - No departure pulse in the row's departure stages
   * - ``column_empty``
     - Column to contain
     - One bit per row, registered: every crosspoint class of the row in
       this column is empty
   * - ``ctl_row_apply``
     - Contain to columns and cfg
     - One-cycle pulse per row: load the committed row settings. The
       crosspoints of the row re-base their class pointers in the same cycle
   * - ``ctl_row_discard``
     - Contain to columns
     - Rows in a drain with discard. The scheduler discards their complete
       head packets, and a stopped crosspoint of the row is cleared
   * - ``ctl_hol_tick``
     - Contain to columns
     - One-cycle pulse every 1,024 core cycles
   * - ``tmo_valid``, ``tmo_class``, ``tmo_tag``
     - Crosspoint to scheduler
     - Head-of-line timeout request for the head packet of a class
   * - ``inject_*``
     - Stats to columns
     - Armed ``ECC_INJECT`` setting decoded per column, and the done pulse
       back
   * - ``evt_*``
     - Ingress, columns to stats
     - Event pulses with class, length or reason, one wire set per row or
       column so that no event is merged away

Pipelines
---------

Ingress
~~~~~~~

The link side writes every accepted word into the async FIFO and tracks packet
framing. On a gap or a reset it pushes a truncate marker, and it discards the
rest of a broken packet up to ``tlast``. The core side reads one entry per
core cycle. On a first word it checks the header CRC and fields, and on every
word it counts beats against the declared length. It encodes the word, adds
the stamp and drives the row bus. A truncate marker becomes one filler word.

Crosspoint
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Storage
     - Size
     - Mapping on ASAP7
   * - Data RAM
     - 128 x 320: code, stamp, error flag, side parity
     - Five 128 x 64 fakeregfile macros (1R1W)
   * - Descriptor RAM
     - 128 x 21: units, error, mark, tag, SECDED check
     - One 128 x 64 fakeregfile macro, 21 bits used
   * - Registers
     - Per class: write, read, descriptor write and push indexes, used
       words, complete-unpushed count, window credit. One open-packet record
     - Flops

Each class owns a circular region of the data RAM, given per row by base and
size. The descriptor RAM is split by the same regions and works as one
circular FIFO of descriptors per class, indexed by packet (entry base plus
index, index modulo size). A class of S words holds at most S packets, so S
entries always suffice. Descriptors are indexed per packet rather than stored
at the first-word address, so that the push index can advance when a push is
selected. The address of the next descriptor is then known without reading
the current one, and pushes of one class run one per cycle. The crosspoint
never reads a descriptor in the cycle it is written, and never reads and
writes one data address in one cycle.

A row writes one packet at a time, so a crosspoint has at most one open
packet. A first word whose declared words exceed the free words of its class
is refused as a credit violation. The descriptor is written with the last
word. Pushes go to the scheduler in arrival order per class, one per cycle,
class 0 first, while the class has window credit. A complete packet is
pushed once its descriptor is read. In a cut-through column the oldest
unpushed packet is pushed while it is still open, once its written words
reach the threshold. Every packet carries a 4-bit tag (its sequence number in
the crosspoint), and the progress export names packets by tag, so a stale
copy is always safe and a truncated packet ends at its final length.

A read command reads the class read pointer. The command for a last word, or
a discard, frees the packet, returns one window credit and sends one
departure pulse. Frees of one class happen in arrival order without
exception. A double-bit descriptor error stops further pushes only, and
commands for packets already pushed are still served.

Output scheduler
~~~~~~~~~~~~~~~~

The scheduler keeps a window of 8 pushed descriptors for every crosspoint and
class of its column. Stage one picks a crosspoint per class by round robin
over the eligible window heads and moves the head into a per-class next
register. Stage two picks the class: class 0 strictly first, then classes 1
to 3 by byte-deficit round robin. The final choice is made in the cycle of
the current packet's last word command, and the next packet's first command
follows in the next cycle, so packets leave back to back.

A read command is issued only with an egress credit (16, one per egress FIFO
entry) and, for an open packet, only when the progress export shows the word
written, so a cut-through read never passes the write pointer. A marked
packet becomes one discard command, which takes no egress credit.

The scheduler follows an open packet by its tag. The crosspoint delays the
export by two cycles so that it lines up with the push path, and the done tag
resets to all ones so that it never matches the first packet after a reset
(tag 0). Every place that holds an unfinished packet (a window entry, a next
register, the current packet and a push arriving in that cycle) compares its
tag with the done export every cycle. Otherwise a packet pushed early whose
completion is exported while its push is still in flight would never be seen
complete.

A head-of-line timeout request carries the head's tag. The scheduler honours
it only when its window head of that crosspoint and class has that tag and no
packet of that crosspoint and class sits in a next register, the current
packet or the command of the previous cycle. The tag counts the packets of all
classes, so two packets of one class can share a tag, and the tag alone would
let a request for a chosen packet discard the packet behind it. The timeout
is not built yet.

The window depth covers the push loop: a pop in the scheduler, the window
credit down the column, the descriptor read and the push back up take about
5 or 6 core cycles. With 8 entries one crosspoint and class can send one-word
packets back to back at one per core cycle.

Column read and egress
~~~~~~~~~~~~~~~~~~~~~~

The selected crosspoint drives its read data into a three-stage OR tree
(32 to 8 to 2 to 1), with the command's metadata delayed alongside. One
decode stage corrects single-bit errors and detects double-bit errors per
lane, and a packet's poison is sticky up to its last word. The 16-word egress
FIFO crosses to the link clock. Its link side starts a packet when the first
word is last or two words are present, and words of a cut-through packet
arrive at link rate behind the first with at most one link cycle of crossing
jitter, so a started packet never has a gap.

Credit return
~~~~~~~~~~~~~

Departures cross the row through four register stages into the credit unit,
which keeps an 8-bit count per column and class. Each word carries one group
of four counts, picked changed-first with the refresh sweep at least every
other word, packed with mode, epoch and CRC, and sent through an 8-entry
async FIFO. Six entries would carry one word per link cycle across the
pointer synchronizers, and eight leave margin.

Clocking and resets
-------------------

The core and link clocks are asynchronous. Every crossing goes through the
async FIFO or the two-flop synchronizer wrappers. ``mcq_reset`` makes three
synchronous resets from the two reset inputs:

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Reset
     - Domain
     - Resets
   * - ``core_rst``
     - Core
     - All core logic. Asserted only after ``link_core_rst`` is asserted and
       released only after it is released, so the link half of every FIFO
       enters reset first and leaves it first. An egress FIFO would otherwise
       show its link half stale entries once the core half had cleared its
       write pointer
   * - ``link_core_rst``
     - Link
     - The core reset in the link domain: link-side FIFO pointers and
       framing, so a core reset restarts every port at a packet boundary
   * - ``link_rst``
     - Link
     - Link-side framing and handshakes only, never FIFO pointers

Every port holds ``tready`` or ``tvalid`` low while ``link_rst`` or
``link_core_rst`` is asserted. ``mcq_top`` also gates both halves of every
port handshake with the two reset pins, so no word moves in the cycles before
the synchronized resets arrive, and the logic inside never takes a word as
moved that the port did not show.

Budgets
-------

Unloaded cut-through latency, first word in to first word out:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Segment
     - Core cycles
   * - Ingress FIFO crossing
     - 3
   * - Header check, ECC encode
     - 1
   * - Row bus
     - 4
   * - Crosspoint write
     - 1
   * - Push or progress export to the scheduler
     - 2
   * - Arbiter
     - 2
   * - Command up the column, RAM read
     - 2
   * - Read tree
     - 3
   * - ECC decode
     - 1
   * - Egress crossing, two-word start, port register
     - 5
   * - Total (target 30)
     - 24

Clock phase adds up to about 3 cycles in the worst case. Under load, class 0
waits at most for one 10-word packet, one word that the late choice had
already committed, and the words already in the egress path (at most 15 at
one per link cycle), about 47 core cycles against the target of 52. A deeper
egress FIFO would break this bound, and so would a push channel that makes
class 0 wait behind other classes.

Switch share of the credit round trip (free to sideband word, plus ingress
port to crosspoint write):

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Segment
     - Link cycles
   * - Ingress port to crosspoint write
     - 8
   * - Departure pulse across the row to the credit unit
     - 4
   * - Count, pick and pack
     - 2
   * - Credit FIFO queue and crossing
     - 7
   * - Sideband port register
     - 1
   * - Total (budget 24)
     - 22

A flow of 10-word packets needs 12 packets outstanding over the 96-cycle
round trip, and 120 words cover 96 plus 9 plus the free delay, so a
crosspoint of 128 words sustains the permutation target in one-class mode.

Protocol models
---------------

Two Murphi models in ``model/`` check the credit protocol and the column
pipeline that reads and writes it (``make model``, about five minutes).

``credit_protocol.m`` has one adapter, one crosspoint with two classes of
3 words, packets of 1 or 2 words, 2-bit cumulative counts (3 outstanding
packets against 4 count values), a sideband with one word in flight that can
be lost or corrupted, and up to two row drains. Departures, discards,
truncation, header drops, credit violations and the adapter's sends
interleave freely. It checks that the adapter never overfills a region,
never frees space that is not free, agrees with the crosspoint when quiet,
never sees counts alias, and never deadlocks. The check code is taken as
perfect, so a corrupted word is a dropped word.

``column_pipeline.m`` runs cycle by cycle with two crosspoints (or one with
two classes), windows of 2, packets of 1 or 2 words in cut-through at
threshold 1, the push with window credits, tags and the registered export,
the scheduler's windows, next registers and current packet, egress credits,
and timeout requests. It checks that no read passes the write pointer, no
packet is both read and discarded, frees stay in order, an open packet is
never discarded, and the column never deadlocks.

The models found three rules that the RTL or this specification now follows:
the held-packet condition on a timeout request above, the done tag reset to
all ones, and the done-export compare on every unfinished packet including a
push in flight. They also found that with a one-bit epoch a second row drain
must wait until the adapter has taken its base count in the current epoch, or
a stale word from two drains earlier is accepted. The drain is not built, and
this rule is part of its specification.

The models leave out the credit unit's group choice and sweep (one group at
this size), four classes and multicast, byte-deficit arbitration, output
disable (the same path as a marked discard), store-and-forward columns,
descriptor ECC, the read tree and egress timing, truncation inside a packet
of more than two words, and two rows with two classes each. The last two did
not finish within five minutes.

Synthesis and timing
--------------------

``make synth`` synthesizes the 32-port design with the Yosys of the OpenROAD
flow scripts (``read_slang`` front end, ASAP7 RVT cells) and times it with
OpenSTA at the slow and fast corners. It runs outside CI. The flow
configuration is ``syn/config.mk`` and the constraints are
``syn/constraint.sdc``, and place and route is meant to use the same two
files. The measured figures are in the README.

Every unit below is synthesized once, with all other units as black boxes,
and the netlists are linked by instance name:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Unit
     - Instances
     - Contains
   * - ``mcq_top``
     - 1
     - ``mcq_column``, ``mcq_port``, ``mcq_cfg`` and the reset logic
   * - ``mcq_column``
     - 32
     - ``mcq_xpoint``, ``mcq_osched``, ``mcq_colread``
   * - ``mcq_port``
     - 32
     - ``mcq_ingress``, ``mcq_credit``
   * - ``mcq_xpoint``
     - 1,024
     - Its two RAMs as macros
   * - ``mcq_osched``, ``mcq_colread``, ``mcq_ingress``, ``mcq_credit``
     - 32 each
     - No other unit
   * - ``mcq_cfg``
     - 1
     - No other unit

``mcq_contain`` and ``mcq_stats`` join the list when their RTL exists.

Each unit is timed alone, with the netlists of the units it contains. The
column and the port also write a timing model of their ports at each corner,
and the top is timed with these models. A column netlist takes about 1 GB in
OpenSTA, so the top would not fit in memory with 32 of them.

RAM macros
~~~~~~~~~~

The flow defines ``MCQ_RAM_MACROS``. The RAM wrapper then builds each
crosspoint RAM from ASAP7 ``fakeregfile_128x64`` macros (1R1W, separate read
and write clocks, bit write mask): five for the data RAM and one for the
descriptor RAM. The descriptor RAM (2,688 bits) is below the flow's limit of
4,096 bits for flop arrays, but as flops the 1,024 of them would take
2.75 Mbit. Both macro clocks take the core clock, the write mask is tied
high, and the spare bits of the last slice are written with zeros.

Simulation leaves the define unset and uses the behavioral array, which the
RAM checker reads. ``rtl/common/fakeregfile_128x64.v`` is a model of the
macro with the name and pins of the PDK cell, so that a netlist simulates
against it. The platform's own Verilog model has other pins than its Liberty
view and cannot be used. The model writes the masked bits and holds its
output between reads. Its result for a read of the row being written in the
same cycle (the old contents) is not stated by the Liberty view, and the
crosspoint never makes such an access. The 4-port build for place and route
has 16 crosspoints and 96 macros.

Constraints
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Value
   * - Core clock (``core_clk``, or ``clk`` on units with one clock)
     - 450 MHz (2,222.2 ps)
   * - Link clock (``link_clk``)
     - 390.625 MHz (2,560 ps)
   * - Ports on the link clock
     - ``s_axis_*``, ``m_axis_*``, ``m_credit_*``, ``link_rst``,
       ``link_rst_n``
   * - Maximum input and output delay
     - 20% of the period of the port's clock
   * - Minimum input and output delay
     - 5% of the period of the port's clock
   * - Paths between the two clocks
     - At most 2,222.2 ps of data path, no hold check
   * - Slow corner
     - SS, 0.63 V, 100 C
   * - Fast corner
     - FF, 0.77 V, 25 C

Every path between the clocks ends in a two-flop synchronizer, or is async
FIFO data that is held until its Gray pointer has been synchronized. The
constraints therefore replace the cycle checks on these paths with one core
period of data path delay, which keeps the skew between the bits of a pointer
below one destination cycle.

Before placement the clocks are ideal, wires have no load and the reset nets
are left out of timing, because each reset is a single unbuffered net to
thousands of flops. The slack figures are therefore optimistic and show the
margin that placement can use. The macro Liberty file has a single typical
corner, and it is used at both corners.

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
*Memmingen-CICQ interface*. This page describes how the RTL is built.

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
default, 4 for place and route, 2 or 4 in the proofs, given as
``+define+MCQ_NUM_PORTS=4`` or its tool equivalent), and every build uses the
same files. ``mcq_top``, ``mcq_column``, ``mcq_port`` and ``mcq_xpoint`` take
no parameter at all, so hierarchical synthesis builds each of them once, and
the simulator compiles each column and port slice once and links it per
instance. Inner units such as ``mcq_osched`` and ``mcq_cfg`` take their size
as a ``NUM_PORTS`` parameter from the unit above them. The shared widths,
fields and register offsets are macros in ``rtl/include/mcq_defs.vh``. A few
constants that belong to one module, such as the ``PARAM`` field positions in
``mcq_cfg`` and the 1,024-cycle stuck-egress count in ``mcq_osched_cmd``, are
local parameters of that module.

Units
-----

.. code-block:: text

   s_axis[r] -> mcq_ingress[r] --row bus--> mcq_xpoint[r][0..N-1]
   mcq_xpoint[r][0..N-1] --departures--> mcq_credit[r] -> m_credit[r]
   mcq_xpoint[0..N-1][c] --push, progress--> mcq_osched[c]
   mcq_osched[c] --commands--> mcq_xpoint[0..N-1][c]
   mcq_xpoint[0..N-1][c] --read data--> mcq_colread[c] -> m_axis[c]
   mcq_cfg (APB) fans settings out, mcq_reset makes the domain resets
   mcq_ingress[r], mcq_column[c] --events--> mcq_stats (counters, irq)

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Unit
     - Count
     - Job
   * - ``mcq_ingress``
     - N
     - 16-word link-to-core FIFO, framing and gap detection, header checks
       with the plane check, SECDED encode, arrival stamp, row broadcast
   * - ``mcq_xpoint``
     - N x N
     - Data and descriptor RAMs, class regions, packet writes, descriptor
       pushes, cut-through progress, read and discard commands, departures
   * - ``mcq_osched``
     - N
     - Descriptor windows, two-stage arbiter with lookahead, side discards,
       command issue, egress credit
   * - ``mcq_colread``
     - N
     - Three-stage read tree, SECDED decode, poison marking, source and
       residence stamps, 16-word core-to-link egress FIFO, egress port
   * - ``mcq_credit``
     - N
     - Cumulative counts, changed-first pick, refresh sweep, word packing,
       8-entry core-to-link FIFO, CRC on the link side, sideband port
   * - ``mcq_cfg``
     - 1
     - APB4 slave, shadow registers and commits, forwarding of the
       statistics space
   * - ``mcq_stats``
     - 1
     - Statistics counters, interrupt status and ``irq``, ``ECC_INJECT``
   * - ``mcq_column``
     - N
     - The physical unit: one column of crosspoints with its scheduler and
       reader
   * - ``mcq_port``
     - N
     - The port slice: one row's ingress and credit unit
   * - ``mcq_contain``
     - 1
     - One drain controller per row, row-empty detection, ingress hold,
       apply request, head-of-line tick
   * - ``mcq_top``
     - 1
     - Instance array, clock-domain boundary, ``mcq_reset``, the lane links
       of input gangs and the command links of output gangs

Common wrappers sit in ``rtl/common``: the 1R1W RAM, the two-flop
synchronizer, the async FIFO with Gray pointers, the SECDED (72,64) encoder
and decoder, the round-robin arbiter, the header CRC and a register pipeline.
No other module instantiates a memory or a synchronizer.

Four units are split into modules in their own folder:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Modules
   * - ``mcq_ingress``
     - ``mcq_ingress_link`` (link-side framing, gap detection, drain hold
       and ``tready``), ``mcq_ingress_core`` (header checks, beat count,
       time count and arrival stamp, encode, row bus) and
       ``mcq_ingress_gang`` (head register and lock-step pop of a lane of an
       input gang)
   * - ``mcq_xpoint``
     - ``mcq_xpoint_class`` (pointers and counts of one class),
       ``mcq_xpoint_push`` (descriptor read and push), ``mcq_xpoint_age``
       (pushed tags and head age of one class) and ``mcq_xpoint_guard``
       (residence age guard of one class)
   * - ``mcq_osched``
     - The seven modules listed under *Output scheduler*
   * - ``mcq_stats``
     - ``mcq_stats_port`` (counters of one port) and ``mcq_stats_sum``
       (pipelined sums of event counts)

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
     - Encoded word (288 bits), write mask of the word, first, last, beat
       first, beat last, beats, class, declared words and 4-byte units,
       discard mark, error (last word), 24-bit arrival stamp and stamped
       flag (first word). Four register stages, never stalls
   * - Push
     - Crosspoint to scheduler
     - One descriptor per cycle: class, tag, words, units, mark, errored,
       complete
   * - Progress
     - Crosspoint to scheduler
     - Registered every cycle: tag and words written of the open packet,
       tag and final words of the last completed packet
   * - Command
     - Scheduler to the column
     - One-hot row select, one-hot free select, read or discard, class,
       first, last, words to free. One command per core cycle
   * - Read data
     - Crosspoints to the reader
     - 320-bit RAM word of the selected crosspoint, with the aged side bit
       set on an old first word, zero from all others, two cycles after the
       command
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
   * - ``ctl_drain_go``, ``ctl_drain_row``, ``ctl_drain_discard``,
       ``ctl_drain_resume``
     - Cfg to contain
     - A ``DRAIN_CTRL`` write with go, in the cycle of the write
   * - ``ctl_row_hold``
     - Contain to ingress
     - Hold ``s_axis_tready`` low at the next packet boundary. Set while
       the drain confirms an empty row and while the row is held
   * - ``m_ingress_idle``
     - Ingress to contain
     - Registered: ingress FIFO empty, no packet open or being dropped,
       check stage and row bus stages empty
   * - ``m_dep_idle``
     - Port slice to contain
     - Registered: no departure pulse at the credit unit input or in its
       departure stages
   * - ``m_row_empty``
     - Column to contain
     - One bit per row, registered: every crosspoint class of the row in
       this column is empty
   * - ``ctl_row_apply``
     - Contain to cfg
     - One-cycle pulse per row when the confirm window ends: end the drain
       unless a drain command for the row is written in the same cycle
   * - ``cfg_row_apply``
     - Cfg to columns
     - One-cycle pulse per row in the first cycle that shows the settings,
       epoch and status bit of a drain end. The crosspoints of the row
       re-base their class pointers on it
   * - ``ctl_row_discard``
     - Contain to columns
     - Rows in a drain with discard. The scheduler discards their complete
       head packets, and a stopped crosspoint of the row is cleared
   * - ``ctl_hol_tick``
     - Contain to columns
     - One-cycle pulse every 1,024 core cycles. Each column registers it once
       before its crosspoints
   * - ``tmo_valid``, ``tmo_tag``
     - Crosspoint to scheduler
     - Head-of-line timeout request for the head packet of each class, one
       valid bit and one tag per class
   * - ``inject_*``
     - Stats to columns
     - Armed ``ECC_INJECT`` setting decoded per column, and the done pulse
       back. Each column registers the setting once before its crosspoints
   * - ``evt_*``
     - Ingress, columns to stats
     - Event pulses with class, length or reason, one wire set per row or
       column so that no event is merged away

Pipelines
---------

Row drain
~~~~~~~~~

``mcq_contain`` runs one small state machine per row: idle, draining,
confirming and held. A go moves an idle row to draining. Every core cycle
the row-empty term is formed from the row's ``m_ingress_idle`` and
``m_dep_idle`` and the row's bit of every column's ``m_row_empty``. The
column bits are reduced in two register stages (groups of eight, then the
groups), so the AND over 32 columns is never a single deep cone, and the
idle flags are delayed to line up with them.

When the term is first seen true, the row goes to confirming and
``ctl_row_hold`` is raised. The hold crosses to the link clock through a
two-flop synchronizer, and the link side applies it only between packets,
so a packet that has started is never cut. The term must then stay true for
32 consecutive core cycles. If it drops, the hold is released and the row
goes back to draining. After the window the row goes to held and
``ctl_row_apply`` pulses.

``mcq_cfg`` ends the drain in one registered step that also sees the APB
write of that cycle. It loads the pending commit, or a commit written in
that cycle, toggles the epoch, and sets the ``DRAIN_STATUS`` bit, so all
three show together one cycle later with ``evt_drain_done``. The settings,
the epoch and ``cfg_row_apply`` reach the columns and the port one cycle
after that, from the registers described in *Settings* of *Port ganging*. A
go or resume for the row written in the cycle of ``ctl_row_apply`` cancels
the end in both units, because ``mcq_contain`` leaves the held state on the
same command. The status bit lives in ``mcq_cfg`` and clears on any go or
resume for the row.

A row seen empty is really empty for the following reasons. Every place
that holds a word or a count of the row is covered by one sampled term: the
link-side FIFO entries once their write pointer has crossed (``rd_empty``),
the core-side pop and check stages and the four row bus stages
(``m_ingress_idle``), the crosspoint words and any open packet
(``m_row_empty``), and the departure pulses on their way to the credit unit
(``m_dep_idle``). A crosspoint frees its words in the cycle after the free
command and sends the departure pulse in the cycle of the command, so a
departure is already in the credit unit's stages when the crosspoint turns
empty. The only place not sampled is a word accepted at the port whose
write pointer has not yet crossed, and that window is closed by the hold.
Words can still be accepted for about three link cycles after the hold is
raised. Any word accepted before the hold took effect, whether just before
or just after the empty sample, shows up in ``m_ingress_idle`` within about
twelve core cycles of the hold, and the 32-cycle window covers this more than
twice. The checker ``mcq_contain_check`` asserts that every raw term was
empty for the full window before each apply, and that ``evt_drain_done``
rises only while every term is empty and the row is held.

Ingress
~~~~~~~

The link side writes every accepted word into the async FIFO and tracks packet
framing. On a gap or a reset it pushes a truncate marker, and it discards the
rest of a broken packet up to ``tlast``. A reset pushes a marker in each of
its later link cycles in which the FIFO has room, and one more once it ends,
so the number of markers depends on the reset's length and the FIFO's fill.
The first marker of each reset has data bit 0 set. The link side counts the
resets whose first marker still waits for room (up to three), and it accepts
no word while any is owed. The core side reads one entry per core cycle. On a
first word it checks the header CRC and fields, and on every word it counts
beats against the declared length. It encodes the word, adds the stamp and
drives the row bus. A truncate marker becomes one filler word.

The input enable is sampled in the check stage. A first word of a disabled
input starts a dropped packet, and the next word of a packet that is open
when the input is disabled is replaced by a filler word, after which the
rest of the packet is dropped. A registered idle flag (FIFO empty, pop and
check stages empty, no packet open or being dropped, and a shift register
that mirrors the four row bus stages) feeds the row drain. The drain hold
reaches the link side through a two-flop synchronizer and lowers ``tready``
only while no packet is open on the link, so a hold never makes a gap.

Crosspoint
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Storage
     - Size
     - Mapping on ASAP7
   * - Data RAM
     - 128 x 320: code, stamp, error flag, stamped flag, side parity
     - Five 128 x 64 fakeregfile macros (1R1W)
   * - Descriptor RAM
     - 128 x 21: units, error, mark, tag, SECDED check
     - One 128 x 64 fakeregfile macro, 21 bits used
   * - Registers
     - Per class: write, read, descriptor write and push indexes, used
       words, complete-unpushed count, window credit, head age, the tags of
       up to 8 pushed packets, the three counts of the age guard. One
       open-packet record, the mark limit and the mark flag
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

A row apply (``s_apply``) loads every class pointer with the new base and
zeroes the used words, the unpushed count and the head age, and returns the
window credit to 8. The apply comes only while the crosspoint is empty, and
the checker asserts that. The same clear empties a stopped crosspoint in a
drain with discard (``s_drain_discard``), once its pushed-tag queues are
empty and no packet is open or arriving. No departure is sent for the
packets dropped there. ``m_empty`` is high when no class holds a word, no
packet is open and no read word is on its way to the reader.

Each class keeps the tags of its pushed packets in a queue of 8, filled by
the registered push and emptied by the ending command, so that the front is
the tag of the head packet. The head age counts ``s_hol_tick`` pulses while
the class holds a complete packet and no command has arrived for the head.
The class holds a complete packet when its used words exceed the words of
its open packet, because the open packet is always the youngest and an open
packet being read holds no more than its own words. The age returns to zero
when a command for the head arrives and stays there until the head leaves.
Once the age reaches a nonzero ``cfg_hol_timeout`` and the head has been
pushed, the class requests a timeout. Each column registers the limit from
``mcq_cfg`` and the tick from ``mcq_contain`` once before its crosspoints,
so that no single register drives all 1,024 crosspoints and the compare
starts from a register in the column. Each class compares its next age with
the column's copy and registers the result, so the request into the
scheduler's class pick leaves a register. The request rises and falls in the
same cycles as a compare of the current age would give, and a new limit
takes effect one cycle later. Each class drives its own bit of
``m_tmo_valid`` and its front tag in ``m_tmo_tag``, so a request that stands
for a chosen packet never hides the request of another class. A request
stands until a command for the head arrives. Ticks come every 1,024 cycles, so a head complete for
more than T x 1,024 cycles has seen T ticks and one that has seen T ticks
has waited at least (T - 1) x 1,024 cycles.

While ``s_inject_arm`` is high, the first data word (targets 0 and 1) or
descriptor (target 2) written is stored with the bits of *Error injection*
flipped, and ``m_inject_done`` pulses in the next cycle. One write is
corrupted per arming, so the arm may fall a few cycles after the done pulse.
The one-bit ``s_inject_generation`` toggles on every arming write. A change of
generation while the arm is high counts as a new arming and allows one more
corruption, so a rewrite that lands before the arm falls is not lost. The row
bus copy and every other crosspoint of the row keep the clean word.

Output scheduler
~~~~~~~~~~~~~~~~

The scheduler keeps a window of 8 pushed descriptors for every crosspoint and
class of its column. Stage one picks a crosspoint per class by round robin
over the eligible window heads and moves the head into a per-class next
register. Stage two picks the class: class 0 strictly first, then classes 1
to 3 by byte-deficit round robin. The final choice is made in the cycle of
the current packet's last word command, and the next packet's first command
follows in the next cycle, so packets leave back to back.

Each of classes 1 to 3 keeps a signed deficit in 4-byte units. A class keeps
its turn while its deficit is positive, and each packet it sends is charged in
full, so the deficit can fall below zero by up to one packet. The debt is
carried into the next round. When no ready class has a positive deficit, a
refill and the pick happen in the same cycle. The refill adds 1, 2, 4 and up
to 128 rounds of quanta to every class that is not in credit, taking the
fewest rounds that bring at least one ready class into credit, and the pick
is the next such class after the one served last. Every class receives the
same number of rounds, so the byte shares follow the quanta for any quantum
from 1 to 255, and a quantum below the packet size costs no idle cycle. A
class that is still in credit at a refill keeps its deficit while it has a
packet in its next register, in its windows or being pushed, and loses it
once it has emptied. The class pick reads the deficits before that loss. A
ready class always has a packet waiting, so the pick is the same, and the
push inputs stay out of its timing path.

A read command is issued only with an egress credit (16, one per egress FIFO
entry) and, for an open packet, only when the progress export shows the word
written, so a cut-through read never passes the write pointer. A marked
packet becomes one discard command, which takes no egress credit.

A packet is discarded instead of read when it is marked, when the output is
disabled, or when its row is in a drain with discard. The last two apply to
complete packets only. An incomplete packet of a drained output or row waits
in its next register, is not offered to the class pick, and is discarded once
its close arrives. The output enable is sampled whenever no packet is in
progress, so the packet in progress always finishes first.

A command slot is idle when no read, start or filler entry uses it, which
includes every cycle in which the packet in progress or the chosen candidate
waits for egress credit. In such a slot the scheduler discards, in this
order, a next register that holds a packet to be discarded, or a window head
that is complete and marked, drained or timed out. A window head is taken
this way only while its class's next register is full and waiting, because a
class whose next register is free loads its heads through stage one. A next
register is skipped while the packet in progress belongs to the same
crosspoint and class, and a window head is skipped while a packet of its
crosspoint and class sits in a next register, the current packet or a
command of the last two cycles. The crosspoint frees the packets of a class
in order, so a discard must never pass an older packet of the same
crosspoint and class.

Window heads are picked for a side discard one cycle ahead. A round robin
over every crosspoint and class picks among the heads that pass these rules
and were complete before the cycle (a close exported in that cycle is left
to the next one), and the pick is registered with its select, class, words
and flags. In the next cycle the pick is checked again against the reasons
and rules of that cycle, and it fires in an idle slot that no next register
discard takes. A pick that still applies but finds no slot is kept. Otherwise
the register takes the new pick, which leaves out the head picked last, and
the round-robin pointer moves past a head only when it fires. A side discard
never fires in a cycle with a start or a next register discard, so its
class's next register is full and stage one takes no head of that class in
that cycle. The rules therefore test for a full next register rather than
for a fill, which keeps the command decision out of the pick. Next register
discards are decided in the slot itself, because there are only four of
them and their lookups are short.

Each discard carries the first reason that applies: marked, errored,
disabled, drain, timeout. The crosspoint pushes one mark for a header mark
and for an errored packet, and an errored flag beside it
(``m_push_errored``) tells the two apart, so an errored discard is reported
under its own reason.

When the output is disabled and the packet in progress has had no egress
credit for 1,024 core cycles, the scheduler sends the rest of its words
without credit and flags them to be dropped. The last of them carries the
discard event. Once one credit returns, a filler entry with no crosspoint
read follows through the read pipeline and ends the packet at the port.

The scheduler follows an open packet by its tag. The crosspoint delays the
export by two cycles so that it lines up with the push path, and the done tag
resets to all ones so that it never matches the first packet after a reset
(tag 0). Each row has one tracker (``mcq_osched_tracker``), because a row has
at most one unfinished packet. The tracker holds the tag of the last early
push and compares it with the done export every cycle, and a push arriving in
that cycle compares its own tag as well and is stored complete on a match.
The close from the tracker completes whichever window entry, next register or
current packet of that row is still unfinished. Otherwise a packet pushed
early whose completion is exported while its push is still in flight would
never be seen complete.

A head-of-line timeout request carries the head's tag. The scheduler honours
it in two places. The first is the window head of that crosspoint and class
when it has that tag and no packet of that crosspoint and class sits in a
next register. The second is a complete packet in a next register with that
tag, unless it is the class pick's candidate while no packet is in progress.
In both places the request is refused while a packet of that crosspoint and
class is in progress or in a command of the last two cycles, because the
crosspoint sees a command two cycles after it is decided and its request
names the old head until then. The tag counts the packets of all classes, so
two packets of one class can share a tag, and the tag alone would let a
request for a chosen packet discard the packet behind it. A timed-out packet
is discarded in an idle command slot, from a next register in the first
one and from a window head in the first one after its pick.

A candidate behind a packet in progress is not protected. That packet can
wait for egress credit without bound (``m_axis_tready`` held low), and the
timed-out heads of every class must still leave. A candidate with no packet
in progress is protected even while it waits for credit, so a stalled port
holds back at most one packet per column from the timeout.

The wait for an idle slot is bounded by the egress credit. Reads are limited
to the 16 credits held plus one per link cycle, and the link rate is 19/144
below the core rate, so in any N core cycles at least N x 19/144 - 17 slots
carry no read (the extra credit covers the jitter of the credit crossing).
That is one free slot within 137 core cycles and one more for about every
7.6 core cycles after that. The timeout discard limit in the interface
specification (192 core cycles plus 16 per other discard) adds the request,
command and counter delays to this and leaves room for one slot per discard
that passes while the next request is still being registered or is held
back by the order rules.

The window depth covers the push loop: the ending command down the column,
the window credit that it returns in the crosspoint, the descriptor read and
the push back up take about 5 or 6 core cycles. A pop from the window returns
no credit, because the crosspoint counts a packet against the window until its
last word is read or it is discarded. With 8 entries one crosspoint and class
can send one-word packets back to back at one per core cycle.

The scheduler is built from the following modules in ``rtl/osched``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mcq_osched``
     - Rows of trackers and windows, and the connections of the modules below
   * - ``mcq_osched_tracker``
     - Open-packet tracker of one row
   * - ``mcq_osched_window``
     - Descriptor window of one crosspoint and class
   * - ``mcq_osched_next``
     - Stage one and the next registers of every class, with their lookups
       of the held packet's row
   * - ``mcq_osched_class``
     - Class pick with the byte deficits
   * - ``mcq_osched_side``
     - Next register discards and the registered window-head pick
   * - ``mcq_osched_cmd``
     - Candidate, packet in progress, egress credit, stuck egress and the
       command register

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

The link-side framing gives ``link_rst`` priority over ``link_core_rst``. A
core reset alone loads a filler into the port register when the port is
inside a packet. While both are asserted the port register is dropped,
filler included, and the framing waits for a first word. The link reset
wins because at power-up, with both resets asserted, a filler would be
decided from unreset state. The column reader's checker asserts that both
resets leave the port register empty.

Words flagged by the stuck-egress rule are read and decoded but not written
to the FIFO. The filler entry has zero data with last and error set. The
column reader reports one output event per packet whose last word enters the
FIFO, with the class, the header length from ``tdata[47:32]`` of the first
word and the poison flag. A filler entry reports none. For each first word it
also reports the saturated residence (see *Residence stamping*) and whether
the switch marked the packet (see *Congestion marking*).

Credit return
~~~~~~~~~~~~~

Departures cross the row through four register stages into the credit unit,
which keeps an 8-bit count per column and class. Each word carries one group
of four counts, picked changed-first with the refresh sweep at least every
other word, packed with mode and epoch, and sent through an 8-entry async
FIFO of 48-bit entries. The link side adds the CRC as it loads the sideband
port register, which keeps the CRC tree out of the core-side build path. Six
entries would carry one word per link cycle across the pointer synchronizers,
and eight leave margin.

The counts are never cleared by a mode change. The unit registers the row's
mode and epoch from ``mcq_cfg``, and both change together, so every word
carries a matching pair. The epoch toggles at every drain end, so a word
built before the end is never taken as a base after it. A pick made in the
old layout that names a group past the last group of the new mode is
dropped, and no word is built from it.

Statistics and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~

``mcq_stats`` registers every event input once and then counts it. Counters
that take one event per port and cycle (packets, bytes, drops by reason,
data ECC, ``OUT_POISONED``) add in the next cycle. The ingress and egress
packet counts of the four classes of a port share one 32-bit incrementer and
one 48-bit adder per direction, because a port reports at most one packet
per direction in a cycle.

Events that several crosspoints report in one cycle are summed first, in two
register stages of groups of eight: a row's credit violations over all
columns (``IN_CREDIT_VIOL``), a column's descriptor events over all rows
(``ECC_DESC_CORR``, ``ECC_DESC_UNCORR``), and for the switch-wide counters
the row and column sums again (at most 1,056 events a cycle into
``ECC_CORR``). Each stage holds a short adder tree, and the add into a
counter has a register in front of it, so no cycle holds a popcount and a
32-bit carry chain together. An increment reaches its counter at most six
cycles after the event, and the order in which the increments of different
sources land does not matter to a count.

``OUT_CONGESTED`` counts ``s_evt_congested``, one pulse per marked packet
and column, as the other one-event counters do. Only the lane 0 column of an
output gang decides and pulses, so the count lands at the leader's index
with no gang logic in ``mcq_stats``.

The counters are flops. A port can advance up to 19 counters in one
cycle, and a RAM with a read-modify-write pipeline would need one bank per
counter and a bypass between a read and an update of the same word. The
unit holds 1,232 counter bits per port (39,424 at 32 ports), 128 bits of
switch-wide counters and the 16-bit byte latch.

``mcq_cfg`` forwards an access to ``INT_STATUS``, ``INT_ENABLE``,
``INT_SET``, ``ECC_INJECT``, 0x800 to 0x80F and the per-port space, in the
cycle it would otherwise capture it, as a one-cycle request. ``mcq_stats``
registers the request, selects the word within every port in the next
cycle, merges the ports and returns the acknowledge with data and error one
cycle later. ``s_apb_pready`` follows the acknowledge, so a forwarded access
has two wait states. Writes act in the cycle after the request. A read of
``MAX_RES`` clears it in the cycle its word is selected, and a residence
reported in that cycle starts the new maximum. A read of a low byte-counter
word latches the high bits taken in the same cycle.

``INT_STATUS`` is set from the registered events one cycle after they
arrive, and a clearing write keeps any cause raised in its own cycle.
``irq`` is a register of the enabled status. ``ECC_INJECT`` decodes its
column into one registered arm bit per column. Row, target, lane, double and
a generation bit go to every column, and the OR of the columns' done pulses
clears the arm bit in the next cycle.

The generation bit toggles on every write that leaves the arm bit set, and a
crosspoint takes a change of generation as a new arming. This lets a rewrite
re-arm a crosspoint whose column stays armed. Each column registers the
arm bits, decoded per row, and the other settings together before its
crosspoints, so that no single register of ``mcq_stats`` drives all 1,024
crosspoints. The crosspoints therefore see a write two cycles after it, and
a crosspoint reports a corruption one cycle after it is made. A done pulse
in either of the two cycles after a write comes from a corruption under the
earlier setting, and ``mcq_stats`` ignores it. A done pulse of the new
setting arrives three cycles after the write at the earliest. If a register
stage is ever added on the arm path or the done path, that window must grow
by the same number of cycles. The forwarded write completes two cycles after
it is applied, so a word that the old setting corrupts is written before
the access completes.

A core reset clears ``mcq_stats`` together with any forwarded access in
flight. ``mcq_cfg`` notes a forwarded access whose access phase spans the
reset, and it completes that access in the second cycle of its own reset,
while the reset is still asserted, without sending it again. The access is
lost, so a read returns zero and a write has no effect. A setup phase seen
during the reset starts a new transfer, which is held and then served
normally.

Clocking and resets
-------------------

The core and link clocks are asynchronous. Every crossing goes through the
async FIFO or the two-flop synchronizer wrappers. ``mcq_reset`` makes three
synchronous resets from the two reset inputs, and a core copy of the link
reset:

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
   * - ``core_link_rst``
     - Core
     - Nothing. It is ``link_rst_n`` through its own two-flop synchronizer
       in the core clock, and holds a gang switch off (*Switching a group*)

Every ingress and credit port holds ``tready`` or ``tvalid`` low while
``link_rst`` or ``link_core_rst`` is asserted. An egress port does the same
while ``link_rst`` is asserted. Under ``link_core_rst`` alone, an egress port
that was inside a packet holds the filler word that ends it. ``mcq_top``
gates both halves of every port handshake with ``link_port_hold``, a link
register of ``mcq_reset`` that is high in exactly the cycles in which
``link_rst`` or ``link_core_rst`` is, so the logic inside never takes a word
as moved that the port did not show. The filler therefore leaves once
``link_core_rst`` has fallen, in the last core cycles of ``core_rst``.

The reset pins reach nothing but the first flops of their synchronizers. A
pin used as a data term would reach the pointer and entry enables of the
async FIFOs, and a pin falling between two edges could then advance some
pointer bits and not others. ``make elab`` checks the whole 4-port build for
any other flop in the combinational fan-out of either pin.

Port ganging
------------

A gang is built from the ports' own units. The four ingress units of an input
gang work in lock step, the leader column's scheduler of an output gang
drives all four columns, and every crosspoint takes a role from the state of
its row's and its column's group. ``mcq_cfg`` holds the state, and nothing of
a port outside an active gang changes.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Signal
     - From, to
     - Meaning
   * - ``cfg_gang_active``
     - Cfg to every unit
     - Registered, one bit per group: the group is ganged. Ports and columns
       read a copy of it held in ``mcq_top``
   * - ``cfg_gang_next``
     - Cfg to top
     - The value ``cfg_gang_active`` takes in the next cycle, which loads the
       copies
   * - ``cfg_gang_block``
     - Cfg to ingress
     - One bit per group: a gang change is pending
   * - ``m_gang_ack``
     - Ingress to contain
     - One bit per row, registered: the header checks use the current
       ``cfg_gang_block``
   * - ``ctl_gang_switch``
     - Contain to cfg
     - One-cycle pulse per group: switch the group now
   * - ``m_gang_*``, ``s_gang_*``
     - Ingress to the ingress units of its own group, through ``mcq_top``
     - Registered at the source. The leader sends the pop and the header
       result, and every lane sends its FIFO state and lane errors
   * - ``row_beat_first``, ``row_beat_last``, ``row_beats``
     - Row bus
     - The word is in beat 0, the word is in the last beat (or is the last
       word of a port packet that writes pads), and S
   * - ``cmd_free_sel``
     - Command bus
     - Rows whose crosspoint frees its oldest packet of ``cmd_class`` with
       this command
   * - ``cmd_lane_pad``
     - Leader column to member columns
     - Four bits: lanes whose word of this beat is a pad
   * - ``eg_credit_return``
     - Member column reader to leader scheduler
     - Egress credit of the member lane

Settings
~~~~~~~~

While a group is ganged, ``mcq_cfg`` drives the row settings
(``cfg_row_mode``, base, size and epoch) and the column settings
(``cfg_col_ct_enable``, threshold, quanta, ``cfg_col_mark_enable`` and
``cfg_col_mark_threshold``) of every member from the leader's, and
``cfg_in_enable`` and ``cfg_out_enable`` of the members from the leader's
bit. The members' own registers are left as they are, so a split
returns the members to them. ``DRAIN_STATUS``, ``ROW_EPOCH`` and
``ROW_PENDING`` read the leader's bit at the members' positions, and a
``DRAIN_CTRL`` go naming a member is refused like a row out of range.

The selected settings, enables, epochs and ``cfg_row_apply`` leave
``mcq_cfg`` from one register per port, loaded from the selection, because
each of them drives all 32 columns and, for the row settings, every
crosspoint of the row. They reach the columns and ports one cycle after the
registers they are selected from, all on one edge, so the apply pulse of a
drain end or a gang switch still meets the settings that it applies.

A member row's own drain logic is idle while the group is ganged, so a row
commit naming a member stays pending. The switch that splits the group is
the member's apply point. ``mcq_cfg`` loads the staged shadow of every
member with a pending commit, or with a commit written in that cycle, in
the cycle of the split, and leaves the epoch. The apply pulse of the switch
re-bases the member's crosspoints onto its new regions one cycle later.

Crosspoint roles
~~~~~~~~~~~~~~~~

Crosspoint (r, c) takes its role from ``cfg_gang_active``.

.. list-table::
   :header-rows: 1
   :widths: 18 38 44

   * - Role
     - Condition
     - Effect
   * - Row ganged
     - r is in an active group, as lane ``r mod 4``
     - Words arrive as slices of S words
   * - Column ganged
     - c is in an active group
     - Reads and frees follow the leader column's commands
   * - Slice mode
     - Row or column ganged
     - Counts with the beat flags and S instead of the word flags and W
   * - Leader
     - Row not ganged or ``r mod 4 = 0``, and column not ganged or
       ``c mod 4 = 0``
     - Pushes descriptors, exports progress, runs the head age and reports
       credit violations

Every crosspoint of a set writes, frees and sends departures for its own
slice, but only the leader reads descriptors and talks to the scheduler. The
leader of an input gang's set in a port column exports its progress as the
packet words available, ``min(W, 4 x slice words written)``, and pushes W
words, so the port's scheduler counts words as usual. A leader in a gang
column pushes S words, so that scheduler counts beats. A member refuses a
packet that does not fit exactly when its leader does, because the slices are
copies, and only the leader reports it.

Ingress
~~~~~~~

The four ingress units of an input gang pop their FIFOs in lock step, one
beat per core cycle, once every lane holds its word of the beat or owes a
filler, and drive the beat onto the four row buses in the same core cycle.
The leader checks the header and broadcasts its result, and the result sets
the write masks of all four lanes. Each lane reports its own errors (``tuser``,
length, filler), and their OR is the error flag of every slice. Because every
slice word of a beat is written in the same cycle, the leader's progress and
completion stand for the whole set.

A lane realigns after a link reset on the first marker of the reset, and it
drops every other reset marker as it leaves the FIFO. A lane whose FIFO was
full for part of the reset holds fewer markers than the others, but every lane
holds exactly one first marker per reset, so the lanes still meet at the same
reset.

The row bus gains the beat flags ``row_beat_first`` and ``row_beat_last`` and
the beat count ``row_beats``, and its write mask is now given per word. A
port row writing to output gang m sets bit ``4m + (k mod 4)`` for word k, and
its last word also sets the pad columns ``4m + ((W - 1) mod 4) + 1`` to
``4m + 3``, so the pads of the last beat are written with the last word and
the set is complete when the leader sees it. A gang lane row sets port
column c and column ``4m + j`` for each gang output m.

Each ingress takes ``cfg_gang_block`` into its header checks only at a packet
boundary of its check stage, together with the plane setting (see *Plane
spraying*). ``m_gang_ack`` is high once the checks use the
current vector, and it falls while the vector changes until the new one has
been taken.

Commands and egress
~~~~~~~~~~~~~~~~~~~

``cmd_free_sel`` names the rows whose crosspoint frees a packet with the
command. For a port row it equals ``cmd_sel`` on a last-word command or a
discard. A port column reads word k of an input gang's packet from row
``4g + (k mod 4)`` and skips the pads. Its last command reads row
``4g + ((W - 1) mod 4)`` and frees rows ``4g`` to ``4g + 3``. A crosspoint in
slice mode frees S words, which it computes from ``cmd_words`` or takes from
its own record.

An output gang is scheduled by its leader column 4m, and the schedulers of
the member columns are idle. ``mcq_top`` carries the leader's command register
outputs (select, free select, operation, class, first, last, words,
``cmd_lane_pad`` and a flag for a ganged row) to columns ``4m + 1`` to
``4m + 3``, straight from the register. A member column uses them in place of
its own scheduler's commands and read metadata, with the row mapped from the
input gang's leader row ``4g`` to ``4g + j``. A port row keeps its index. Each
command is a beat, and the four column readers put their words of the beat
into their egress FIFOs in the same core cycle.

The member readers return their egress credits (``eg_credit_return``) to the
leader's scheduler, which keeps one credit count per lane and starts a packet
only when every lane holds credit for the packet's S beats. A lane starts on
two of its words, so a packet that started with less would let a held lane
stall the others inside their packets, which is a gap. A started packet
therefore never waits for credit, and the stuck-egress count never runs in a
gang. The leader's egress is idle for a gang switch (``m_egress_idle``) once
every count is full. The four readers exchange their lanes'
packet poison, and the last word of every lane carries the OR. The exchange
costs at most one core cycle. A pad leaves with zero data. Only the leader's
reader reports ``evt_packet_out`` and the residence time, and the members
report their data ECC events alone.

Switching a group
~~~~~~~~~~~~~~~~~

A ``GLOBAL_COMMIT`` makes every group whose ``GANG`` bit differs from its
state pending, and ``mcq_cfg`` raises its bit of ``cfg_gang_block``. Each
ingress takes the vector at its next packet boundary and acknowledges it on
``m_gang_ack``. ``mcq_contain`` switches group g once every row acknowledges,
the group's four rows meet the row-empty term of a drain and every crosspoint
of its four columns is empty, and the core copy of the link reset is low,
all for 32 consecutive core cycles, and no row of the group is in a drain.
The window covers the words of a packet whose header was checked just before
its row took the block, which can still be on the row bus when the columns
first look empty. ``mcq_reset`` takes the core copy of the link reset
(``core_link_rst``) from the pin through its own two-flop synchronizer, not
from the link-side reset register, so it rises at least two link cycles
before the first reset marker can reach a lane's FIFO output. Each lane's
FIFO pointer synchronizer can resolve the marker's write a core cycle apart
from the others', and without the term a switch between two lanes' markers
would leave one lane to take its marker in port mode and another in gang
mode, out of step until a core reset. With it, every marker of a reset
meets the four lanes in one mode: a switch before the copy rises comes
before any marker, and the 32 cycles after the copy falls cover the markers
that the reset's last link cycles write. ``ctl_gang_switch`` then pulses
for the group. ``mcq_cfg`` flips the state bit, clears the pending bit and,
one cycle later, pulses ``cfg_row_apply`` for the four rows, so their
crosspoints re-base onto the leader's regions or, on a split, their own.
``cfg_gang_active`` carries the new state from the next cycle.

A drain of a gang's leader runs ``mcq_contain``'s row state machine over the
AND of the four rows' empty terms, holds all four ports, and pulses the apply
for all four rows, so the leader's settings and epoch reach every lane in one
step.

Each bit of ``ctl_row_discard`` reaches all 32 columns and each bit of
``ctl_row_hold`` crosses to the link clock, so these outputs and
``ctl_row_apply`` leave registers with no logic after them. Each register
is loaded from the next-state terms of the row, or of its leader for a
member row, so the outputs keep the cycle they would have if they were
decoded from the state. The member select is taken from
``cfg_gang_active`` one cycle early. This is exact because the state bit
changes only in the cycle after ``ctl_gang_switch``, and the switch needs
every row of the group idle with no command in its cycle, so both selects give
all-zero outputs in that cycle.

Every port and column reads the gang state, so ``mcq_top`` keeps a copy of it
for each port and its column instead of loading the register in ``mcq_cfg``
with every pin. Each copy is loaded from ``cfg_gang_next``, the next value of
the state, and is reset with it, so it equals ``cfg_gang_active`` in every
cycle. ``mcq_cfg`` and ``mcq_contain`` read the state itself. The top-level
checker asserts that the copies and the state agree.

Latency
~~~~~~~

The cut-through latency of a gang is counted from the link cycle in which the
last word of its first beat is accepted, so the lane skew does not count. A
gang adds four cross-lane steps to the port path. Each is placed inside an
existing stage, because four more cycles on top of the port's worst case
with clock phase would pass the 30-cycle target.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Added step
     - Core cycles
   * - Lock-step pop on the four FIFO states
     - 0 to 1
   * - Leader's header result to the members' write masks
     - 0 to 1
   * - Leader scheduler's beat to the member columns
     - 0 to 1
   * - Error combine across the four column readers
     - 0 to 1
   * - Port path with clock phase
     - 27

Plane spraying
--------------

The spraying and the reorder of a multi-plane fabric run in the adapters, so
the switch adds only a plane check at ingress, a source stamp at egress and
one counter per input. Each of them reads a global setting that
``GLOBAL_COMMIT`` applies with ``HOL_TIMEOUT`` and ``GANG``.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Signal
     - From, to
     - Meaning
   * - ``cfg_plane_id``, ``cfg_plane_check``
     - Cfg to ingress
     - Registered active values of ``PLANE_ID[1:0]`` and bit 8
   * - ``cfg_stamp_source``
     - Cfg to columns
     - Registered active value of ``STAMP_CTRL`` bit 0
   * - ``m_evt_plane``
     - Ingress to stats
     - One-cycle pulse per row in the cycle of ``m_evt_protocol`` for a
       header dropped for its plane with a good CRC. Only the leader of an
       input gang pulses

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Work for plane spraying
   * - ``mcq_cfg``
     - Holds the shadow and active values of ``PLANE_ID`` and
       ``STAMP_CTRL`` and loads the active values on the global commit in
       the same step as ``HOL_TIMEOUT``
   * - ``mcq_ingress``
     - Takes the plane number and check enable at a packet boundary of its
       check stage, with the same take signal as ``cfg_gang_block``, so a
       packet is checked under one setting. The check stage compares the
       2-bit plane field with the number and adds the mismatch to the rule 2
       terms while the check is on. ``m_evt_plane`` pulses for a rule 2
       drop with a mismatch and a good CRC, never under rule 1
   * - ``mcq_stats``
     - Counts ``s_evt_plane`` into ``IN_PLANE`` of each row, and the
       ``PROTOCOL`` cause is set by the ``m_evt_protocol`` pulse of the same
       packet
   * - ``mcq_colread``
     - Keeps a registered copy of ``cfg_stamp_source``, samples it with
       the read command of a first word, and carries that bit and the read
       row beside the read tree. In the stage that builds the egress entry
       from the corrected word, a first word of a stamped packet takes the
       row in bits ``[84:80]``. A member column of an output gang never
       stamps

The cost in logic is small. Each ingress adds three setting flops and a
2-bit compare in its check stage. Each column reader adds one enable flop,
the 5-bit row and the stamp bit through its five metadata stages (30 flops at
32 ports), and a 5-bit multiplexer in front of the egress entry register.
``mcq_stats`` adds 32 counter bits per port, and ``mcq_cfg`` eight register
bits. No cycle is added to the cut-through path, because the compare and the
multiplexer sit inside existing stages.

Residence stamping
------------------

Residence stamping keeps the two points at which the switch already timed
``MAX_RES``: the arrival stamp that the ingress puts on every first word,
and the read command of that word at the column. The stamp is widened to 24
bits, a side flag records the ingress decision, and each crosspoint guards
against a difference that has wrapped. The column reader writes the
saturated residence into the header word in the stage that already writes
the source field, so no cycle is added to the cut-through path.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Signal
     - From, to
     - Meaning
   * - ``cfg_stamp_residence``
     - Cfg to ingress, through the top and the port
     - Registered active value of ``STAMP_CTRL`` bit 1, loaded by the
       ``GLOBAL_COMMIT`` write, with no further register on the way
   * - ``m_row_stamp``, ``m_row_stamped``
     - Row bus
     - 24-bit arrival stamp and the ingress decision, with the first word
   * - ``m_age_tick``
     - Column reader to its column
     - One-cycle pulse in the cycle after each toggle of bit 22 of the
       reader's time base
   * - ``s_age_tick``
     - Column to its crosspoints
     - ``m_age_tick`` registered once in the column, so it reaches every
       crosspoint of the column in the same cycle, 2 core cycles after the
       toggle
   * - Side bit 27 (aged)
     - Crosspoint read data to the reader
     - The first word read belongs to a packet held at the tick before
       last. Set only by the crosspoint that holds word 0 of the packet
   * - ``m_evt_res_time``
     - Column reader to stats
     - Saturated 16-bit residence of every first word read

Time base
~~~~~~~~~

Every ingress and every column reader keeps a 24-bit core-cycle counter,
cleared by the core reset and advanced in every cycle, so all of them hold
the same value.

The ingress decides stamping in its check stage, under a setting that it
takes with the gang block vector and the plane setting. A port row takes
the setting in every cycle in which its check stage leaves no packet open,
so a header is decided under the setting of the cycle that pops it from the
FIFO. A gang lane judges a header when it enters the lane's head register.
It takes the setting in that cycle if no gang packet is open, and otherwise
still holds the one it took in the cycle that popped the open packet's
first beat. Only the leader's decision counts, and every lane copies it
with the leader's other header results at the first beat. Because the
setting register loads at the ``GLOBAL_COMMIT`` write and drives every
ingress directly, the cycle after the write's completing edge already has
the new setting.

The row bus carries the counter value of the check stage and the decision
with the first word. The check stage comes one cycle after the pop (for an
input gang, after the lock-step pop of the first beat), and the crosspoint
writes the first word five cycles after the stamp, at the end of the row
bus. The column reader's residence is its own counter at the tree output,
less the stamp, less the 5 cycles from the read command to the tree output
(2 for the crosspoint's RAM read and 3 for the tree). That is the counter
value of the cycle in which the read command reaches the crosspoint, less
the stamp, which counts the core cycles after the pop cycle and before the
read command's cycle, the residence that the interface specification
defines. The header word is written into the egress FIFO 7 cycles after its
read command, as before.

Side bits
~~~~~~~~~

The 32 side bits above the 288 code bits of a crosspoint word are laid out
as follows. The parity covers the stamp and the stamped flag, so a flipped
bit of either makes the word uncorrectable rather than silently changing a
residence.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Side bits
     - Contents
   * - ``[23:0]``
     - Arrival stamp, on first words only, zero on every other word
   * - ``[24]``
     - Packet error flag, on last words
   * - ``[25]``
     - Stamped: the ingress decided to stamp the packet, on first words
       only
   * - ``[26]``
     - Even parity, so the XOR of bits ``[26:0]`` is zero on every stored
       word
   * - ``[27]``
     - Aged. Written as zero and never stored. Only the crosspoint that
       holds word 0 of a packet sets it, on its read data of the first word,
       from a flop loaded in step with the RAM read, so the bit adds no
       logic to the read path. Outside the parity
   * - ``[28]``
     - Congested. Written as zero and never stored, and set like the aged
       bit when the crosspoint marks the packet (see *Congestion marking*).
       Outside the parity
   * - ``[31:29]``
     - Zero

Age guard
~~~~~~~~~

A difference of 24 bits wraps after 2^24 core cycles (about 37 ms). An
egress held inside a packet that long leaves the packets behind it waiting
with no timeout, and without a guard one of them would read a small
residence when the hold ends. Each column therefore pulses ``s_age_tick``
once per toggle of bit 22 of its time base, every 2^22 core cycles (about
9.3 ms), and the tick reaches every crosspoint of the column 2 core cycles
after the toggle.

The guard of each class (``mcq_xpoint_guard``) keeps three counts of
packets: those held now, those held at the last tick and those held at the
tick before it. A packet enters the first count in the cycle after its
first word is accepted. A tick loads the second count from the first and
the third from the second, each less a packet freed in the tick's cycle.
Every free of the class takes one from each count that is not zero, one
cycle after the scheduler's free command reaches the crosspoint with the
read of the packet's last word or with its discard. A row apply, which
comes only while the crosspoint is empty, and the clear of a stopped
crosspoint, which drops every packet it holds, zero all three counts.

A tick thus counts a packet whose first word was accepted before the tick
and whose free command reaches the crosspoint at or after the tick. When
the read command of a packet's first word finds the third count of its
class above zero, the crosspoint sets the aged bit on the read data. A
first word is therefore read as aged when its read command reaches the
crosspoint at or after the second tick that followed the accept of the
first word.

The guard needs no search of the RAM, because a class frees its packets in
arrival order without exception. The packets held at a tick are therefore
always the oldest ones of their class, and a count says exactly which they
are. The packet whose first word is read is the oldest one not yet freed,
so it is one of them exactly when the count is not zero. Discards, drains
with discard and stuck-egress frees all keep that order. The members of a
set keep counts of their own slices, which nothing reads.

A packet read with the aged bit was accepted before the tick before last,
so it has waited more than one tick period, 2^22 core cycles, far above
65,535. A packet read without it was read less than two tick periods after
its first word was accepted, five cycles after its stamp. Its residence is
therefore below 2^23 plus a few core cycles, well below 2^24, so its 24-bit
difference is exact and the compare against 65,536 decides its saturation.

Column reader
~~~~~~~~~~~~~

The column reader forms the 24-bit difference beside the ECC decode of the
tree output. The residence is 0xFFFF when the aged bit is set or the
difference is 65,536 or more, and the low 16 bits of the difference
otherwise. In the stage that builds the egress entry from the corrected
word, a first word whose stamped side bit is set takes this value in bits
``[103:88]``, with the source field when that is stamped too. A member
column of an output gang never writes it, because only lane 0 reads a header
word. The value goes to ``MAX_RES`` for every first word read, stamped or
not, and ``mcq_stats`` keeps the largest, so the register saturates as its
inputs do.

The stamped flag carries the ingress decision to every output. Every copy
of a multicast packet therefore follows one decision, and a commit that
lands while a packet waits changes nothing for it, so a packet that was not
stamped keeps the bits that its adapter sent and no output writes a time
over them.

Congestion marking
------------------

Congestion marking decides at the point where the residence is taken. The
crosspoint that holds word 0 of a packet compares the words of the packet's
class with the class's threshold as the read command of that word arrives,
and sends the result to the column reader on side bit 28 of the read data.
The column reader ORs it into the mark bit of the header in the stage that
writes the residence, so no cycle is added to the read path.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Signal
     - From, to
     - Meaning
   * - ``cfg_col_mark_enable``, ``cfg_col_mark_threshold``
     - Cfg to each column, through the top
     - Applied ``COL_MARK`` of the column, the leader's for a member of an
       output gang. Five threshold bits per class, class ``k`` at
       ``[5k +: 5]``
   * - ``cfg_mark_enable``, ``cfg_mark_threshold``
     - Column to its crosspoints
     - The same settings registered once in the column
   * - Side bit 28 (congested)
     - Crosspoint read data to the reader
     - The first word read belongs to a packet that this crosspoint marked
   * - ``m_evt_congested``
     - Column reader to stats
     - One pulse per header word that the switch marked, in the cycle of
       ``m_evt_res_valid``

Decision pipeline
~~~~~~~~~~~~~~~~~

The decision takes two crosspoint cycles, counted from cycle X in which the
command is on the column's command bus. X is the cycle that the interface
specification calls the arrival of the read command at the crosspoint, the
same one from which the residence is counted.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - Every cycle
     - Each class's limit ``ceil(T Z / 16)`` is built from its threshold T
       and region size Z by five shifted adds and a rounding add, and
       registered (9 bits a class). A disabled column loads all ones, which
       no count reaches. The settings change only at a commit or a row
       apply, so the limits are ready long before any command needs them
   * - X
     - The crosspoint registers whether a word was written in this cycle and
       its class
   * - X + 1
     - The command is applied and the RAM is read. The registered command
       class selects its count and its limit, the count is compared with the
       limit, plus one word when a word of that class was written in X,
       gated by the first flag of the command and the crosspoint's leader
       role, and the result is registered as the mark flag
   * - X + 2
     - The read data leaves with side bit 28 from the mark flag
   * - X + 5
     - The read tree delivers the word, and the reader ORs the bit into
       ``tdata[85]`` after ECC correction, for a first word of a port column
       or of lane 0 of an output gang only
   * - X + 6
     - The egress entry is written, with ``m_evt_congested``

The count that the compare sees in X + 1 already has the free of the
previous command (applied in X) removed, which the rule requires, but it
also holds a word of the class written in X, which the rule leaves out. The
compare therefore needs one word more when such a write happened, so it
gives exactly 16 H >= T Z with H as of cycle X.

The first build selected T and Z by the command's class in X and multiplied
them in the same cycle. ``make synth`` at 32 ports timed that path at -374 ps
in the column, because the command class of a gang member comes from the
leader column through a multiplexer that drives all 32 crosspoints. Keeping
a limit per class takes the command's class off the multiply, so it only
selects a register in X + 1 from the crosspoint's own command register.
Each crosspoint adds 40 flops (four 9-bit limits, the written flag and class
of X, and the mark flag), 40,960 at 32 ports.

Settings
~~~~~~~~

A ``COL_COMMIT`` write that completes in cycle W loads the register block's
column registers at the end of W, and its per-port output registers show the
new values from W + 2. The column's copy shows them from W + 3, and the
crosspoint takes them in the command's cycle X. A read command that arrives
in W + 3 or later is therefore judged under the new settings, and one that
arrives in W + 2 or earlier under the old ones, inside the window of the
interface specification (new from W + 5, old up to W). Z comes from the
row's applied region, which changes only while the crosspoint is empty.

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

Progress bound
~~~~~~~~~~~~~~

A head packet starts when the scheduler issues its first read or discard
command. While the output is enabled and ``m_axis_tready`` stays high, a
complete class 0 packet at the head of its crosspoint starts within

.. math::

   B_0 = 8 + (N + 1)\,(\lceil W R \rceil + 2) + \lceil E R \rceil

core cycles after its last word is written. N is the port count, W the
largest packet in words (10), R the core to link clock ratio rounded up to
5/4, and E the egress words queued when the wait began. E is 16, because
the core fills the egress FIFO faster than the link drains it, and it is 0
only when the link runs at the core rate with ``tready`` high since reset,
as in the proofs. The 8 cycles cover the descriptor
read after the last word, the push register, the window, both arbiter
stages and the command register, 5 cycles unloaded, with margin. Ahead of
the head are at most the packet in progress, the class 0 candidate in the
next register and one packet of every other row through the round robin of
stage one, N + 1 packets in all. Each takes at most W words at the link rate, which the egress
credit enforces, plus two cycles for a discard slot or an arbitration bubble.
At 32 ports the bound is 523 core cycles and at 4 ports 103. The class 0
target of 52 cycles concerns load from classes 1 to 3 only, where the round
robin term drops to the one packet in progress.

A head of class 1 to 3 has the same bound while class 0 carries no traffic
and only its own class is loaded. With several of classes 1 to 3 loaded,
each other class j can hold the output for one byte-deficit turn between two
packets of the head's class, and the head can need N turns of its own class.
A turn of class j starts with at most 128 rounds of its quantum ``q_j`` (in
4-byte units) and overshoots by less than one packet, so it sends at most
16 q_j + W packets of at least one word. With T_j = (16 q_j + W)(⌈W R⌉ + 2)
core cycles per turn, the head of class k starts within

.. math::

   B_k = 8 + N\,(\lceil W R \rceil + 2 + \textstyle\sum_{j \ne k} T_j) + \lceil E R \rceil

core cycles while class 0 is idle. With every quantum at 8 (one word per
round) at 4 ports this is about 16,600 cycles. This bound with several
loaded classes is not proved and not checked in simulation.

The progress proofs run at N = 4 with packets of at most 3 words and the
link clock at the core rate with ``tready`` high from reset (R = 1, E = 0),
where the bound is 8 + 5 x 5 = 33 core cycles.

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

Three Murphi models in ``model/`` check the credit protocol, the credit
protocol with thresholds shared between classes, and the column pipeline
that reads and writes it. ``make model`` runs them with rumur outside CI. Each run is limited to five minutes of CPU time, because its wall time
depends on the load of the machine.

``credit_protocol.m`` has one adapter, one crosspoint with two classes of
3 words, packets of 1 or 2 words, 2-bit cumulative counts (3 outstanding
packets against 4 count values), a sideband with one word in flight that can
be lost or corrupted, and up to two row drains. Departures, discards,
truncation, header drops, credit violations and the adapter's sends
interleave freely. Every drain end toggles the epoch, with or without a mode
change, and resets the adapter to the new mode and epoch. It checks that the
adapter never overfills a region, never frees space that is not free, agrees
with the crosspoint when quiet, never sees counts alias, and never
deadlocks. The check code is taken as perfect, so a corrupted word is a
dropped word.

``column_pipeline.m`` runs cycle by cycle. Each crosspoint has class regions
of 2 words, packets of 1 or 2 words in cut-through at threshold 1, the push
with window credits, 2-bit tags and the registered progress export. The
scheduler has windows of 2, a next register per class, the class pick with
class 0 first, the packet in progress, 2 egress credits, and the side discards
of marked and timed-out packets from next registers and, through the
registered pick, from window heads, with the exclusions given in *Output
scheduler*. A head of row 0 can expire in any cycle in which it is complete
and no command has reached it, and its request then stands while it is pushed
and not commanded. The model checks that no read passes the write pointer, no
packet is both read and discarded, every discard is of a marked or expired
packet, frees stay in order, an open packet is never discarded, and the column
never deadlocks. It runs in two configurations: one crosspoint with two
classes, and two crosspoints that share class 1, where row 1 sends clean
packets and raises no timeout. A window head is discarded only while its
class's next register holds a packet of another crosspoint, so window-head
discards are checked in the second configuration only.

.. list-table::
   :header-rows: 1
   :widths: 34 14 12 12 28

   * - Run
     - States
     - CPU time
     - Wall time
     - Result
   * - ``credit_protocol``
     - 2,867,696
     - 125 s
     - 90 s
     - No violation
   * - ``shared_threshold``, four share settings
     - 4,982,735
     - 163 s
     - 110 s
     - No violation
   * - ``column_pipeline``, one crosspoint with two classes
     - 414,119
     - 162 s
     - 124 s
     - No violation
   * - ``column_pipeline_rows``, two crosspoints sharing class 1
     - 231,986
     - 93 s
     - 72 s
     - No violation

The figures are from one full ``make model`` run on commit 10fb22b, with two
threads per run on a shared 8-core machine with a load average of about 8.
Earlier runs under a load of about 30 took up to 201 s of CPU time, so every
run stays inside the limit with some margin.

Writing the pipeline model needed four decisions:

* The crosspoint applies a command one cycle after the scheduler decides
  it, one cycle earlier than the design, and its timeout request is
  registered from its state at the start of the cycle. A request therefore
  names the old head for two cycles after the decision, as in the design.
  The push and the progress export take one cycle each, so they stay aligned
  as in the design.
* A command slot is idle whenever no read and no start uses it, as the
  head-of-line timeout rule of the interface states. This includes the slots
  named in *Output scheduler*, in which a packet waits for egress credit.
* The window-head pick takes the first head that passes, in a fixed order,
  instead of a round robin. The order decides which head leaves first, not
  whether a rule holds, and a pointer would add state.
* Both classes of a crosspoint can have a request standing at once, because
  each class exports its own.

The models found no violation of the rules as they now stand. With the
exclusion of commands of the last two cycles removed from the next register
discard, the pipeline model (run before the window-head pick was registered)
fails in 16 cycles: a timed-out class 1 packet is discarded from its next
register, the next class 1 packet is loaded behind it with the same tag (tags
count the packets of both classes), and the request, which still names the
first packet, discards the second. No other exclusion was removed and
checked this way.

The model also showed that a window-head pick can name a head that is no
longer in its window. The pick tests for a full next register at the start
of the cycle, and a start in that same cycle empties the next register, so
stage one moves the picked head into it. In the next cycle the pick finds a
packet of its crosspoint and class in the next register and is refused, as
the rules state. The model first asserted that a standing pick always finds
its head, and that assertion failed in 6 cycles, so the model now checks the
pick against the rules alone and lets the crosspoint check the tag it keeps.

Earlier runs found three rules that the RTL and this specification follow:
the held-packet condition on a timeout request, the done tag reset to all
ones, and the done-export compare on every unfinished packet including a
push in flight. They also found that with a one-bit epoch a second row drain
must wait until the adapter has taken its base count in the current epoch,
or a stale word from two drains earlier is accepted. This rule is part of
the drain's specification.

The models leave out the credit unit's group choice and sweep (one group at
this size), four classes and multicast, byte-deficit arbitration, output
disable and the row drain with discard (they take the side-discard path of a
marked packet), store-and-forward columns, descriptor ECC, the read tree and
egress timing, the round robin of the window-head pick, and time itself, so
the timeout discard limit of the interface is not checked. The credit model
ends every drain with an adapter reset, so a drain cancelled by a resume and a
go to a held row are not in it. The progress check lets egress credit return,
so it does not show that timed-out packets leave while egress stays held. Two
rows with two classes each and truncation inside a packet of more than two
words did not finish within five minutes of wall time when they were last
tried, and they were not tried again under the CPU-time limit.

Shared class thresholds
~~~~~~~~~~~~~~~~~~~~~~~

``shared_threshold.m`` checks thresholds shared between the classes of a
row, a later feature, before its RTL is written. With sharing, each class
keeps its region size as a reserve R_c and can borrow from the pool S, the
words of the crosspoint above the sum of the reserves. The occupancy used_c
of a class is the declared words of its packets in the crosspoint, charged
at the first word and freed when the packet leaves, so a truncated packet
holds its declared words until it leaves. Class c borrows
b_c = max(0, used_c - R_c) words, and U is the sum of b_c over the classes.
A 3-bit code k per class gives alpha = 2^(k - 3), and code 0 allows no
borrowing. A packet of L words of class c is accepted when
b_c' = max(0, used_c + L - R_c) is at most alpha (S - U) and
U - b_c + b_c' is at most S, with U taken before the packet. The adapter
applies this rule on its own view of occupancy in place of the region fit.
The crosspoint checks it on its own occupancy at the first word and refuses
a packet that fails it as a credit violation. With every code at zero the
rule is the region fit.

Both sides compare 4 b_c' with alpha4 (S - U), where alpha4 is alpha in
quarters, 2^(k - 1) for codes 1 to 7 and 0 for code 0. The compare is exact
down to alpha of 1/4 and needs shifts only.

The model scales the crosspoint from 128 words to 8. Each class has a
reserve of 2 words, one maximum packet, which is also the smallest reserve
at full size. The pool is then 4 words and a class can hold up to 6 packets. Packets are 1 or 2 words and
counts are 3 bits. The sideband, the two row drains with the epoch rule,
header drops and an adapter out of step are as in ``credit_protocol.m``,
with both classes used throughout. Alpha is a ratio of words, so the codes
keep their values. On a pool of 4 words a class alone borrows at most 1, 2,
3 and 4 words at codes 1 to 4, and codes 5 to 7 all let it fill the pool.
The model therefore starts in one of four settings of the two codes: 2 and 5
(alpha 1/2 and 4), 3 and 3 (alpha 1), 1 and 4 (alpha 1/4 and 2), and 0 and 7
(no borrowing and 16). Every drain end applies any of the four with the
adapter reset. Each class leaves in arrival order, and sends, departures,
header drops, sideband losses and drains interleave freely.

The model checks that:

* an adapter that follows the rule is never refused;
* the crosspoint never holds more than 8 words, and its classes never borrow
  more than the pool;
* the adapter's view is the crosspoint's plus the departures it has not yet
  heard of, so it is never below the crosspoint's, and every departure
  advances its count once and is taken once;
* counts never alias;
* a class never borrows more than alpha (S + 2) / (1 + alpha) words, where
  2 is the maximum packet;
* a packet that fits what is left of its class's reserve is always accepted,
  so no class is locked out by the other;
* a class at code 0 is accepted exactly when its packet fits its reserve,
  whatever the code of the other class;
* every charge returns, and the row never deadlocks.

Its covers, each of which fails the run if it is never reached, show that
codes 1, 2 and 3 each borrow up to that bound, that one class fills the pool,
that both classes borrow with the pool full, that alpha refuses an adapter in
step while pool words are free, and that the crosspoint refuses a packet.

The model found no violation. A packet that passes on the adapter's view
passes at the crosspoint, because the rule passes more easily as the
occupancy of either class falls. With the pool bound (U - b_c + b_c' at
most S) removed, the run fails in 6 steps. At codes 0 and 7, class 1 sends
five packets of 1 word and then one of 2 words, which the alpha compare
passes (5 words against 16 x 1), and class 1 then borrows 5 words, one of
them from the reserve of class 0. The alpha compare implies the pool bound
at codes up to 3 but not at codes 4 to 7, where alpha is above 1, so both
compares are needed. With the crosspoint taking class 1 as one word fuller
than it is, an adapter in step is refused in 4 steps.

Writing the model needed three decisions:

* Every count is held relative to the credit unit's own count, which stays
  at zero, and a departure steps back the adapter's last count and the count
  of the word in flight instead. The differences that the adapter takes are
  unchanged, and up to 64 shifted copies of each state become one. With
  absolute counts, one setting with one drain had explored 16 million states
  after 276 s of CPU time and was still growing.
* The crosspoint keeps only the declared words of each packet. A packet
  closed by its last word, by a link error or by a filler word leaves the
  same state, so one rule closes it. Written words never exceed declared
  words, so the size check also bounds the words taken from storage.
* The adapter keeps the declared words that it holds per crosspoint and
  class, from its FIFO of word counts, rather than free words, because the
  limit of a class moves with the other class. It takes new codes only with
  its reset after the drain that applies them, as it takes new regions.

The model leaves out one-class and four-class rows and mode changes, unequal
reserves, multicast and input gangs (it has one crosspoint), and congestion
marking against the admission limit. It counts words but does not place
them, so the storage that lets classes leave shared words out of order, and
its lists of free and used words, are not in it. Packets arrive and leave one at a time, so a first-word check that
misses a packet accepted in the cycle before is not caught, and the
throughput and share targets are not checked.

Synthesis and timing
--------------------

``make synth`` synthesizes the 32-port design with the Yosys of the OpenROAD
flow scripts (``read_slang`` front end, ASAP7 RVT cells) and times it with
OpenSTA at the slow and fast corners. It runs outside CI. The flow
configuration is ``syn/config.mk`` and the constraints are
``syn/constraint.sdc``, and place and route uses the same two files. The
measured figures are in the README.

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
     - ``mcq_column``, ``mcq_port``, ``mcq_cfg``, ``mcq_contain``,
       ``mcq_stats`` and the reset logic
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
   * - ``mcq_cfg``, ``mcq_contain``, ``mcq_stats``
     - 1 each
     - No other unit

Each unit is timed alone, with the netlists of the units it contains. The
column and the port also write a timing model of their ports at each corner,
and the top is timed with these models and the netlists of ``mcq_cfg``,
``mcq_contain`` and ``mcq_stats``. A column netlist takes about 1 GB in
OpenSTA, so the top would not fit in memory with 32 of them. A unit is
synthesized again only when the files of its own folder, of the units it
contains, of ``rtl/common`` or the include file change.

``syn/summary.py`` then prints the cells, flops, area and worst slacks of every
unit, and ``make synth`` fails after the table on any of the following:

* a negative worst slack or a failing endpoint at either corner, in setup or
  hold, on either clock or across the clocks;
* a missing or unreadable summary of a unit, or a missing setup or hold
  figure at either corner for a clock that the unit has a port of
  (``core_clk`` or ``clk``, and ``link_clk``, taken from its netlist);
* less than 222 ps of core setup slack at the slow corner (a tenth of the
  core period) in any unit or the top.

The table also lists every unit below 256 ps of link setup slack or 222 ps of
crossing slack, with its worst path, but these margins do not fail the run.

RAM macros
~~~~~~~~~~

The flow defines ``MCQ_RAM_MACROS``. The RAM wrapper then builds each
crosspoint RAM from ASAP7 ``fakeregfile_128x64`` macros (1R1W, separate read
and write clocks, bit write mask): five for the data RAM and one for the
descriptor RAM. The descriptor RAM (2,688 bits) is below the flow's limit of
4,096 bits for flop arrays, but as flops the 1,024 of them would take
2.75 Mbit. Both macro clocks take the core clock, the write mask is tied
high, and the spare bits of the last slice are written with zeros.

Simulation normally leaves the define unset and uses the behavioral array.
``rtl/common/fakeregfile_128x64.v`` is a model of the macro with the name and
pins of the PDK cell, so that a netlist simulates against it. The platform's
own Verilog model has other pins than its Liberty view and cannot be used.
The model writes the masked bits and holds its output between reads. Its
result for a read of the row being written in the same cycle (the old
contents, as the wrapper defines it) is not stated by the Liberty view, and
the crosspoint never makes such an access. The 4-port build for place and
route has 16 crosspoints and 96 macros.

The macro path is simulated with the model in three places, each built with
the define:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Bench
     - What it checks
   * - ``make -C dv/unit ram_data_macros ram_desc_macros``
     - The wrapper at 320 and 21 bits against a Python model of a 1R1W RAM:
       random writes and reads, a read of the row written in the same cycle,
       the slice order, and the 43 spare bits of the descriptor slice, which
       must hold zeros and never reach the read data. ``ram_data`` and
       ``ram_desc`` run the same tests on the behavioral array.
   * - ``make -C dv/unit xpoint_macros``
     - The crosspoint tests of ``xpoint`` with their model, reading and
       corrupting the RAM rows through the macro models.
   * - ``test_smoke:4m`` in ``make test``
     - The 4-port smoke test, built by ``dv/env/run.py`` with the define.

In the behavioral build the RAM checker is bound to the wrapper and reads its
array. In the macro build it is bound to every macro model instead, with the
read clock as its clock, because the rows are kept inside the models.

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
       ``link_core_rst``, ``link_rst_n``
   * - Reset pins ``core_rst_n`` and ``link_rst_n``
     - Port delays on their own clock, and no path from them timed, because
       they reach only their synchronizers
   * - Maximum input and output delay
     - 20% of the period of the port's clock
   * - Minimum input and output delay
     - 5% of the period of the port's clock
   * - Paths between the two clocks
     - At most 2,222.2 ps of data path, no hold check
   * - Slow corner
     - SS, 0.63 V, 100 C
   * - Fast corner
     - FF, 0.77 V, 0 C (the characterization of the cell Liberty files)
   * - RAM macro view at both corners
     - TT, 0.7 V, 25 C (the only view in the PDK)

Every path between the clocks ends in a two-flop synchronizer, or is async
FIFO data that is held until its Gray pointer has been synchronized. The
constraints therefore replace the cycle checks on these paths with one core
period of data path delay, which keeps the skew between the bits of a pointer
below one destination cycle.

Every port other than a clock is given both delays, the top's APB and
interrupt ports included. ``syn/sta.tcl`` writes the constraints back out of
OpenSTA and stops the run when any port lacks a minimum or a maximum delay on
either edge.

``syn/sta.tcl`` also stops the run of a unit with both clocks when one of its
inputs reaches a flop of the other clock, or one of its outputs is driven
from one. Such a path falls under the bound of the crossings, so the check
searches that path group from every input and to every output, before the
reset nets are left out. The only endpoint allowed is the first flop of a
two-flop synchronizer (``meta_reg`` in ``mcq_sync2``), which ``ctl_hold``
reaches in the link half of the ingress. The paths of ``core_rst_n`` and
``link_rst_n`` are cut by the constraints and not searched, and ``make elab``
checks instead that they reach only their synchronizers.

Before placement the clocks are ideal, wires have no load and the reset nets
are left out of timing, because each reset is a single unbuffered net to
thousands of flops. The slack figures are therefore optimistic and show the
margin that placement can use.

The PDK has one Liberty view of ``fakeregfile_128x64``, for the typical corner
(operating conditions ``tt_1.0_25.0``: process 1, 0.7 V, 25 C), and the flow
uses it at both the slow and the fast corner. Its delays do not depend on
slew or load (218 ps from the read clock to the data, 50 ps of setup and
hold), so the macro paths are timed alike at both corners.

Place and route
~~~~~~~~~~~~~~~

``make pnr`` lays out the 4-port build with the OpenROAD flow scripts, from
the same ``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis. It runs
outside CI. After synthesis the 4-port design has about 423,000 cells and 96
macros, ten times the 40,000 cells that the project lays out as one block, so
every leaf unit is laid out on its own: ``mcq_xpoint`` with its six macros,
``mcq_osched``, ``mcq_colread``, ``mcq_ingress``, ``mcq_credit``,
``mcq_cfg``, ``mcq_contain`` and ``mcq_stats``. ``DESIGN_NAME`` selects the
unit and its settings. The column, the port and the top only join units, and
are not laid out. The common wrappers (RAM, FIFO, synchronizers) are part of
every unit that uses them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Value
   * - Core utilization
     - 40% for ``mcq_xpoint``, whose macros take two thirds of its area, 35%
       for ``mcq_colread``, 40% for ``mcq_ingress`` and 50% for the other
       units
   * - Placement density
     - The flow's lower bound plus 0.10
   * - Macro halo
     - 2 um on each side
   * - Macro placement
     - The six macros of ``mcq_xpoint`` placed by
       ``syn/pnr_macros_xpoint.tcl`` in three columns, each pin edge facing a
       channel of standard cells
   * - Corners
     - ``WC`` (slow, sign-off for setup) and ``BC`` (fast, sign-off for hold)
   * - Hold repair margin
     - 20 ps at both corners
   * - Resizer buffer limit
     - 40% of the instances for ``mcq_xpoint``, the flow's 20% elsewhere

The read tree of ``mcq_colread`` and the row broadcast of ``mcq_ingress`` are
wide multiplexers and register banks whose pins crowd M2, and detailed route
did not converge for them at 50%, so they are laid out at lower utilization.
All 210 signal pins of a macro sit on one edge, and the flow's macro placer
put the six in a row with 4 um between the pins of one and the back of the
next, where detailed route left about 2,000 violations. The script places
them by hand instead.

The hold margin leaves room for the routed parasitics, which the repair
before routing only estimates. The crosspoint needs the larger buffer limit
because every macro input has a 50 ps hold time. At the fast corner each of
its several hundred write data and address pins, driven straight from a
flop, takes a few hold buffers, and the repair stops at the flow's limit
with hold still failing. ``syn/pnr_repair.tcl`` raises the limit in the clock
tree and global route steps of this unit only.

The constraints add no exception to those of synthesis. The paths between the
clocks keep their maximum delay of one core period and have no hold check,
for the reason given above. Unlike the timing after synthesis, the reset nets
are timed, because placement has buffered them.

The flow's final report gives the worst slack over both corners together, so
``syn/pnr_sta.tcl`` reads the routed database and its extracted parasitics
again and reports the worst setup and hold slack at each corner. It also
counts the signal nets that have no wire. ``syn/pnr_summary.py`` then reads
these figures, the cell count, area and utilization of the final report log,
and the router's violation count, and prints one row per unit. It fails on a
negative slack, a router violation, an unrouted net, and on any report or
figure that is missing. ``NUM_CORES`` sets the threads of the flow and
defaults to the number of processors. Every output is written below
``build/pnr``.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gate`` reads the unit netlists of ``make synth`` at 4 ports together,
with the ASAP7 RVT cell models of the flow scripts and the macro model, and
simulates them in Icarus Verilog through cocotb. The harness
``dv/tb/mcq_gate_tb.v`` has the signal names of the RTL harness, without its
concurrent assertions, which Icarus does not run. Three tests run in one
simulation:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Check
   * - ``test_gate_reset``
     - From time zero, with no initial values, both resets are held for 16
       link cycles and released. For 200 link cycles after the release,
       ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``,
       ``m_credit_tvalid``, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq``
       must all be known.
   * - ``test_smoke``
     - The top-level smoke test, with the packets checked against the
       reference model
   * - ``test_gang_smoke``
     - The four ports are ganged by the gang commit procedure, and 36
       packets of 32 bytes, 320 bytes and random sizes in four classes go
       from the gang to itself with the lanes skewed by up to 4 link
       cycles. The packets and the statistics are checked against the
       reference model

Memmingen-CICQ interface
========================

Memmingen-CICQ is a buffered-crossbar switch with 32 input and 32 output ports
of 100 Gb/s. Every input (a row) owns one crosspoint buffer of 128 words in
every output (a column). A packet is written once into every crosspoint that
its destination mask names, and each output reads it out on its own schedule.
The fabric adapter at each input sends a packet only when it holds credit for
every crosspoint in the mask, and the switch returns that credit on a sideband
stream as cumulative departure counts. The switch never pushes back on a
packet in flight.

This page describes everything you can see at the ports and registers. A
reference model written from it alone must agree with the RTL. Where the two
disagree, this page decides which one is fixed.

Ports
-----

The top level is ``mcq_top``. Its port count ``NUM_PORTS`` is set by the
build define ``MCQ_NUM_PORTS`` (32 by default, 4 for the small build used
for place and route, and 2 or 4 in the proofs). Every width below that
depends on it is given for ``N = NUM_PORTS``.

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``core_clk``
     - in
     - 1
     - Core clock, 450 MHz. Switching logic, APB and ``irq``
   * - ``core_rst_n``
     - in
     - 1
     - Core reset, active low, may be asserted asynchronously
   * - ``link_clk``
     - in
     - 1
     - Link clock, 390.625 MHz, shared by every ingress, egress and credit port
   * - ``link_rst_n``
     - in
     - 1
     - Link reset, active low, may be asserted asynchronously
   * - ``s_axis_tdata``
     - in
     - N x 256
     - Ingress data
   * - ``s_axis_tvalid``
     - in
     - N
     - Ingress valid
   * - ``s_axis_tready``
     - out
     - N
     - Ingress ready
   * - ``s_axis_tlast``
     - in
     - N
     - Last word of a packet
   * - ``s_axis_tuser``
     - in
     - N
     - Link error, marks the packet errored
   * - ``m_axis_tdata``
     - out
     - N x 256
     - Egress data
   * - ``m_axis_tvalid``
     - out
     - N
     - Egress valid
   * - ``m_axis_tready``
     - in
     - N
     - Egress ready
   * - ``m_axis_tlast``
     - out
     - N
     - Last word of a packet
   * - ``m_axis_tuser``
     - out
     - N
     - Packet error, only on the last word
   * - ``m_credit_tdata``
     - out
     - N x 64
     - Credit sideband word
   * - ``m_credit_tvalid``
     - out
     - N
     - Credit valid
   * - ``m_credit_tready``
     - in
     - N
     - Credit ready
   * - ``s_apb_paddr``
     - in
     - 16
     - APB4 address (byte address)
   * - ``s_apb_psel``
     - in
     - 1
     - APB4 select
   * - ``s_apb_penable``
     - in
     - 1
     - APB4 enable
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB4 write
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - APB4 read data
   * - ``s_apb_pready``
     - out
     - 1
     - APB4 ready
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB4 error
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level

Verilog-2005 has no port arrays, so the per-port buses are flattened. Port
``p`` uses bit ``p`` of every one-bit vector, bits ``[p*256 +: 256]`` of
``s_axis_tdata`` and ``m_axis_tdata``, and bits ``[p*64 +: 64]`` of
``m_credit_tdata``. Ingress port ``p`` is row ``p``, egress port ``c`` is
column ``c``, and credit port ``p`` returns the credit of row ``p`` to the
adapter that sends on ingress port ``p``. A gang of four ports keeps these
ports and uses them as its lanes (see *Port ganging*).

The three streams follow the AXI4-Stream handshake. A word moves in a cycle
where ``tvalid`` and ``tready`` are both high, and a source that has asserted
``tvalid`` holds the word until it moves. There is no ``tkeep``. Every word
carries 32 bytes, and the bytes of the last word past the packet length are
carried through unchanged.

Clocks
------

The two clocks are asynchronous to each other. A word of 32 bytes per link
cycle is exactly 100 Gb/s, and the core moves one word per core cycle, a
speedup of about 15% that absorbs arbitration gaps. Every time in this page is
given in link cycles or core cycles, as stated.

Packets
-------

A packet is 32 to 320 bytes long in steps of 4 bytes and takes
``ceil(length / 32)`` words, 1 to 10. The switch never segments a packet and
delivers every word unchanged, the header word included. The exceptions are
the source and residence fields of the header, which the switch writes while
source or residence stamping is on, and the mark bit, which it sets while
marking is on (see *Source stamping*, *Residence stamping* and *Congestion
marking*).

Fabric header
~~~~~~~~~~~~~

The fabric header takes ``tdata[127:0]`` of the first word of every packet,
and the payload starts at bit 128. The table gives what you send in each
field and what the switch delivers in it.

.. list-table::
   :header-rows: 1
   :widths: 13 11 46 30

   * - Bits
     - Field
     - Sent by the adapter
     - Delivered by the switch
   * - ``[31:0]``
     - mask
     - Destination mask, bit ``c`` names output ``c``, and bit ``4m`` names
       output gang ``m`` while group ``m`` is ganged
     - Unchanged
   * - ``[47:32]``
     - length
     - Packet length in bytes, header word included
     - Unchanged
   * - ``[49:48]``
     - class
     - Traffic class, 0 to 3
     - Unchanged
   * - ``[51:50]``
     - plane
     - The plane whose credit the adapter charged for the packet, 0 in a
       fabric of one plane
     - Unchanged
   * - ``[63:52]``
     - sequence
     - The packet's number in its flow for unicast (see *Sending on several
       planes*). Zero for multicast
     - Unchanged
   * - ``[79:64]``
     - crc
     - Header CRC over bits ``[63:0]``
     - Unchanged
   * - ``[84:80]``
     - source
     - Zero
     - While source stamping is on, the row that the header word was read
       from. Otherwise unchanged
   * - ``[85]``
     - mark
     - Zero, or one for a packet that an earlier stage marked as congested
     - One when the switch marks the packet (see *Congestion marking*).
       Otherwise unchanged
   * - ``[87:86]``
     - reserved
     - Zero
     - Unchanged
   * - ``[103:88]``
     - residence
     - Zero
     - For a packet stamped at ingress, its residence in core cycles,
       saturating at 0xFFFF (see *Residence stamping*). Otherwise unchanged
   * - ``[127:104]``
     - reserved
     - Zero
     - Unchanged

The switch checks only the fields named in *Header checks*, all of them in
bits ``[79:0]``. It writes no bit of ``[79:0]`` and never
recomputes the CRC. The plane and the sequence lie under the CRC, so the
switch protects them on the way in and the destination adapter can check
them again on the way out.

The header CRC is CRC-16 with the polynomial x^16 + x^12 + x^5 + 1 (0x1021),
preset to 0xFFFF, with no reflection and no final inversion. The 64 checked
bits are fed one at a time from bit 63 down to bit 0. This is the same as
CRC-16/CCITT-FALSE over the eight bytes of ``tdata[63:0]`` taken most
significant byte first, so a check of the string ``123456789`` gives 0x29B1.

For example, a 320-byte packet of class 1 to output 5 has
``tdata[63:0] = 0x0001_0140_0000_0020`` and a header CRC of 0xF9F5. A 64-byte
packet of class 0 to every output has ``tdata[63:0] = 0x0000_0040_FFFF_FFFF``
and a header CRC of 0xB999. Both have plane 0 and sequence 0. The first
packet with sequence 37 on plane 2 has
``tdata[63:0] = 0x0259_0140_0000_0020`` and a header CRC of 0x0F69.

Ingress
~~~~~~~

You send the words of a packet on consecutive link cycles while
``s_axis_tready`` is high, with ``s_axis_tlast`` on the last word. A link
cycle inside a packet (after the first word and before ``tlast``) in which
``s_axis_tvalid`` is low is a gap, and the switch takes it as a loss of the
input link (see *Link loss*). ``s_axis_tuser`` on any word of a packet marks
the whole packet errored, and the error is carried on its last word.

``s_axis_tready`` is low while either reset is in effect, while a truncate
marker waits to enter the port's 16-word ingress FIFO (for a cycle or two
after a gap or a reset), while the FIFO is full, and while a row drain holds
the port. A drain hold takes effect only between packets, so a packet whose
first word has been accepted is still accepted up to its ``tlast``. The core
reads faster than the link writes, so the FIFO never fills in normal
operation and ``s_axis_tready`` stays high inside a packet.

Header checks
~~~~~~~~~~~~~

The switch checks every header before the packet is written. The first rule
that applies decides the outcome.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - Order
     - Condition
     - Outcome
   * - 1
     - Input disabled (for an input gang, ``IN_ENABLE`` bit ``4g``)
     - Dropped unwritten up to its ``tlast`` and counted in
       ``IN_DISABLED``, with no interrupt. No count advances
   * - 2
     - Header CRC fails, class not below the row's class count, length 0 or
       over 320, mask empty, a mask bit at or above ``NUM_PORTS`` set, a
       mask bit ``4m + 1`` to ``4m + 3`` of an active output gang ``m``
       set, a mask bit of a group with a gang change pending set, or, while
       the plane check is on, a plane other than ``PLANE_ID[1:0]``
     - The packet cannot be charged. It is dropped unwritten up to its
       ``tlast``, counted as a protocol error (``PROTO_ERRORS``, the input's
       ``IN_PROTO``), and the ``PROTOCOL`` interrupt cause is set. No count
       advances
   * - 3
     - Length below 32 or not a multiple of 4, or the mask names a disabled
       output (for an output gang, ``OUT_ENABLE`` bit ``4m``)
     - The packet is written with a discard mark into every crosspoint of its
       mask and discarded at every head in order, so every count in the mask
       advances once. Counted in ``IN_MARKED`` and each column's ``OUT_DISC_MARKED``
   * - 4
     - None of the above
     - Written normally

A packet dropped under rule 2 puts the adapter out of step, because the
adapter charged every crosspoint in the mask it sent. The header CRC exists
for this case. A link error that changes the mask or the class would
otherwise write the packet to crosspoints that the adapter never charged. A
header of another plane was charged by its adapter to that plane, so it
cannot be charged here either. You recover a row from rule 1 or 2 by a row
drain and an adapter reset.

A packet dropped for its plane is also counted in the input's ``IN_PLANE``,
but only when its header CRC checks, because the plane of a header that
fails its CRC cannot be trusted. Such a header is counted in ``IN_PROTO``
alone. Every packet counted in ``IN_PLANE`` is counted in ``IN_PROTO`` too,
also when a second rule 2 condition holds. The plane check is on while the
committed ``PLANE_ID`` has bit 8 set.

For a packet that passes the checks, the word count ``ceil(length / 32)`` and
the count of 4-byte units ``ceil(length / 4)`` come from the header. Packets
marked under rule 3 use the same formula, so a length of 1 to 31 bytes takes
one word.

Length against beats
~~~~~~~~~~~~~~~~~~~~

If ``tlast`` arrives before the declared word count, the packet is closed on
that word with the error flag set. If the packet runs past its declared word
count, it is closed on its declared last word with the error flag set, and
the extra words up to ``tlast`` are discarded. A packet never occupies more
words than it declared, so the adapter's accounting holds. An input gang
follows the lane rules of *Port ganging* instead.

Link loss
~~~~~~~~~

On a gap, the ingress closes the open packet with one filler word (zero data,
last, error flag set), written to the same crosspoints right after the last
word that arrived. Later words up to and including the next
``tlast`` are discarded, because the link layer resumes a broken packet rather
than restarting it. The ``LINK_LOSS`` interrupt cause is set. The packet
still frees its words and advances its counts once.

Egress
~~~~~~

The switch sends each packet whole on ``m_axis``, and packets of different
inputs never interleave. Once ``m_axis_tvalid`` rises on the first word of a
packet, it stays high on every link cycle until the word with
``m_axis_tlast`` has moved. You can stall the port with ``m_axis_tready`` at
any time. To keep this no-gap rule, the egress side starts a packet only when
its first word is at the head of the 16-word egress FIFO and either that word
is the last one or the second word has arrived too.

``m_axis_tuser`` is high only on a last word, and there it means the packet
is errored. A packet is errored when:

- it carried ``s_axis_tuser`` or a length error and was already committed to
  delivery by a cut-through push;
- it was closed by a filler word after link loss;
- one of its words had an uncorrectable ECC error in the crosspoint;
- a core reset ended it (see *Resets*).

A packet that is already complete and errored when it becomes eligible is
discarded at the head and counted in ``OUT_DISC_ERRORED`` instead of being sent. In a
store-and-forward column this applies to every packet with a link error, a
length error or a filler word.

Delivery guarantees
~~~~~~~~~~~~~~~~~~~

The reference model checks these three rules in every test:

- Packets of one input, output and class leave in the order they arrived,
  each exactly once or counted as dropped or discarded.
- Every packet written to a crosspoint advances that crosspoint's count for
  its class exactly once, so adapter free space and crosspoint occupancy
  agree whenever the switch is idle.
- A cut-through read never passes the write pointer, so no word leaves before
  it has been written.

A multicast packet is delivered once at each output of its mask. The order
between classes, and between inputs at one output, is decided by the
scheduler and is not fixed beyond the rules in *Scheduling*.

Losses per output copy
~~~~~~~~~~~~~~~~~~~~~~

A packet that passes the header checks (rule 3 or 4) has one copy for every
output of its mask, and an output gang counts its copy once, at its leader.
Each copy ends in exactly one of the outcomes below, and each outcome is
counted once, at that output.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome of a copy
     - Counted in
   * - Delivered good (no ``m_axis_tuser``)
     - ``OUT_PKTS`` of its class and not ``OUT_POISONED``
   * - Delivered errored (``m_axis_tuser`` on its last word)
     - ``OUT_PKTS`` of its class and ``OUT_POISONED``
   * - Discarded
     - One ``OUT_DISC_`` counter, that of the first reason that applies
       (see *Statistics*). A packet cut under the stuck-egress rule is a
       discarded copy, although its first words leave with a filler word

Once the switch is idle, the copies written into a column therefore equal the
sum of its ``OUT_PKTS`` over the classes plus its ``OUT_DISC_`` counters, and
the copies lost or damaged at that output equal ``OUT_POISONED`` plus the
``OUT_DISC_`` counters. A packet dropped unwritten under rule 1 or 2 has no
copy. It is counted once at its input (``IN_DISABLED``, or ``IN_PROTO`` and
for a plane mismatch ``IN_PLANE`` too) and at no output.

The balance leaves out three cases, which a test must keep apart:

- a copy that its crosspoint refuses for lack of room is counted in
  ``CREDIT_VIOL`` and the input's ``IN_CREDIT_VIOL`` and at no output;
- the packets left in a crosspoint stopped by a descriptor double-bit error
  are counted nowhere when a drain with discard clears it (see *Data
  protection*);
- a packet that a link reset cuts at the egress port is counted as it
  entered the egress FIFO, and a core reset clears every counter.

Data protection
---------------

Every 64-bit lane of a stored word carries an 8-bit SECDED (72,64) check.
The 64 data bits sit at code positions 3, 5, 6, 7, 9 and on, every position
from 3 to 71 that is not a power of two, with data bit 0 at position 3 and
data bit 63 at position 71. Check bit ``i`` (0 to 6) is the XOR of the data
bits whose position has bit ``i`` set, and check bit 7 is the XOR of all 64
data bits and check bits 0 to 6. For example, data 0x0000_0000_0000_0001 has
check 0x83, data 0x0123_4567_89AB_CDEF has check 0x9C and data
0xFFFF_FFFF_FFFF_FFFF has check 0xFF.

On a read, the syndrome is the XOR of the stored and recomputed check bits 0
to 6, and the overall parity covers all 72 bits. A zero syndrome with even
parity is clean. Odd parity with a syndrome of 71 or less is a single-bit
error. A syndrome that names a data position flips that bit, and a syndrome
of zero or a power of two means a check bit flipped. Even parity with a
nonzero syndrome, and odd parity with a syndrome above 71, are
uncorrectable.

A word stored in the crosspoint data RAM is 320 bits wide, as follows. You
inject errors by flipping bits of a stored word in the RAM wrapper's array.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bits
     - Contents
   * - ``[72l+71:72l]``
     - Lane ``l`` (0 to 3): ``{check[7:0], data[64l+63:64l]}``
   * - ``[311:288]``
     - Arrival stamp, first words only (24-bit core-cycle count, see
       *Residence stamping*)
   * - ``[312]``
     - Packet error flag, last words only
   * - ``[313]``
     - Stamped flag, first words only: the ingress decided to stamp the
       packet's residence
   * - ``[314]``
     - XOR of bits ``[313:288]``
   * - ``[319:315]``
     - Zero

A corrected word is delivered corrected and counted in ``ECC_CORR``, and the
``CORRECTED`` cause is set. A word with an uncorrectable lane, or with a side
parity failure, is delivered with its uncorrectable lanes as read and its
other lanes corrected, its packet is marked errored on the last word, it is
counted in ``ECC_UNCORR`` and its column's ``ECC_DATA_UNCORR``, not in
``ECC_CORR``, and the ``DATA_UNCORR`` cause is set. Each
word counts once however many lanes it has in error.

The crosspoint's descriptor RAM holds 21 bits per packet: ``[6:0]`` length in
4-byte units, ``[7]`` error, ``[8]`` discard mark, ``[16:9]`` check and
``[20:17]`` tag. The check is the SECDED check of the 64-bit value whose bits
``[12:0]`` are ``{tag, mark, error, length}`` and whose other bits are zero.
A descriptor is written only for a packet that is complete before the
crosspoint pushes it to the scheduler, and a descriptor error is found only
when the descriptor is read for that push. A packet pushed while still open
in a cut-through column has no descriptor, so it is never checked. A
descriptor injection (target 2 of ``ECC_INJECT``) that is armed while such a
packet is written acts on the next packet that is stored whole. A
single-bit descriptor error is corrected and counted in ``ECC_CORR``. A
syndrome that names one of the zero padding bits cannot come from a single
flipped bit of the entry and is treated as a double-bit error. A double-bit
error sets the ``DESC_UNCORR`` cause, counts in ``ECC_UNCORR`` and
stops further pushes from that crosspoint. Packets already pushed to the
scheduler are still read or discarded normally, so their output keeps running
and no egress packet has a gap. The packets left in that crosspoint stay
there, and their counts do not advance. A core reset or a row drain with
discard clears the crosspoint (see *Row drain*).

Credit sideband
---------------

Each row's credit port sends 64-bit words that carry cumulative departure
counts of that row's crosspoints. A count is kept for every column and class,
is 8 bits wide, starts at zero after a core reset, and advances by one,
modulo 256, each time a packet of that class leaves that crosspoint (its last
word read, or the packet discarded). A crosspoint holds at most 128 packets,
so the counts never alias.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Bits
     - Field
     - Meaning
   * - ``[8k+7:8k]``
     - count k
     - Count k of the group, k = 0 to 3
   * - ``[36:32]``
     - group
     - Group index
   * - ``[38:37]``
     - mode
     - The row's class mode, as in ``ROW_MODE``
   * - ``[39]``
     - epoch
     - The row's epoch, toggled at the end of every row drain
   * - ``[47:40]``
     - reserved
     - Zero
   * - ``[63:48]``
     - crc
     - CRC-16 over bits ``[47:0]``, fed from bit 47 down to bit 0

The CRC is the header CRC definition applied to 48 bits. For example, a word
in four-class mode, epoch 1, group 5, with counts 37, 0, 200 and 1 has
``[47:0] = 0x00C5_01C8_0025`` and is sent as 0x93DA_00C5_01C8_0025.

A group packs four counts, and its layout depends on the mode.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Mode
     - Groups
     - Count k of group g
   * - One class
     - N / 4
     - Column 4g + k, class 0
   * - Two classes
     - N / 2
     - Column 2g + k / 2 (integer division), class k mod 2
   * - Four classes
     - N
     - Column g, class k

At 32 ports a row has 8, 16 or 32 groups. Groups at or above these numbers
are never sent.

Word selection
~~~~~~~~~~~~~~

A group has changed when one of its counts has advanced since the group was
last sent. When the credit FIFO has room, the next word is built from a
changed group, picked in round-robin order among the changed groups. When no
group has changed, the word carries the group at the refresh sweep pointer.
In any case at least every other word is a sweep word, and the sweep pointer
moves to the next group after each sweep word. A word always carries the
counts as they stand when it is built.

While ``m_credit_tready`` is high, a full sweep of G groups therefore takes
at most 2G link cycles. A count in a lost or corrupted word arrives in a
later good word within 2G link cycles at any load (16, 32 or 64 at 32 ports).
In four-class mode a count whose healing word is lost too arrives within 4G
link cycles (128 at 32 ports). This second bound is a known limit, above the
64 link cycles of the first.

What the adapter does
~~~~~~~~~~~~~~~~~~~~~

The adapter keeps, for every crosspoint and class of its row, the region's
free words, a FIFO of the word counts of the packets it has sent and not yet
seen leave, and the last count it accepted (zero after a core reset). For
every word it receives, it does the following, in this order:

1. It recomputes the CRC and drops the word if it differs.
2. It ignores the word if the mode or epoch differs from its own setting for
   the row, or if the group index is not below the number of groups.
3. For each count, it takes the difference from its last count modulo 256.
   It pops that many packets from the FIFO of that crosspoint and class,
   returns their words to free space, and keeps the new count. A difference
   larger than the number of packets outstanding is a protocol fault.

The adapter sends a packet only when the packet's word count fits the free
words of its class in every crosspoint of the mask. It then charges each of
those crosspoints and pushes the word count onto each FIFO. A crosspoint that
receives a packet larger than its free space refuses it (see *Containment*).

Load, line rate and credit round trip
-------------------------------------

Load and line rate are counted in word slots. A packet of L bytes takes
``ceil(L / 32)`` slots, and 100% load fills every link cycle of a port. At a
gang they are counted in beats (see *Port ganging*). An
output's offered load over a window is what an ideal output-queued switch,
with the same port rate, delivers from the same arrivals over the same window.
Throughput is compared with it over 20,000 link cycles after warm-up.

The credit round trip runs from the command that frees a packet in a
crosspoint to the write of the first word of a packet that its count released.
The tests set it to 96 link cycles. The switch's own share (ingress port to
crosspoint write, plus free to the sideband word at the port) has a budget of
24 link cycles, and the adapter models add a credit delay of the other 72.

Multicast to many outputs changes more groups per link cycle than the
sideband can send. Counts then coalesce, the round trip grows, and multicast
flows run below line rate.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Condition
     - Target
   * - Unloaded, cut-through, first word in to first word out, any pair
     - At most 30 core cycles
   * - Class 0, first word in to first word out, at any load of classes 1
       to 3, egress ready, in either column mode, at any threshold
     - At most 52 core cycles
   * - Uniform random unicast at 95% load, 32 to 320 bytes in 4-byte steps,
       four classes, 96-link-cycle round trip
     - Each output at least 99% of offered load
   * - One-to-one permutation at 100% load, one-class mode
     - At least 99% of line rate
   * - One sideband word in 500 dropped or corrupted
     - Every lost count within 64 link cycles

The targets of gangs are given in *Port ganging*.

Scheduling
----------

Each output chooses among the packets at the heads of its column. Class 0 is
served strictly first. Classes 1 to 3 share the rest by byte-deficit round
robin, with a quantum per class in 4-byte units (``COL_QUANTA``). Within a
class, inputs are served round robin. The choice is made before the current
packet's last word is sent, so one-word packets leave back to back. While
every class is backlogged, each of classes 1 to 3 receives a share of the
bytes in proportion to its quantum over a long window. The exact interleaving
is not specified, and a reference model must accept any order that keeps the
delivery guarantees and the class 0 bound. A quantum of 0 is not allowed.

In a cut-through column a packet becomes eligible when its written words
reach the column's threshold (``COL_MODE``), and in a store-and-forward
column when it is complete. A packet's mode is fixed when it becomes
eligible.

Registers
---------

The registers sit on APB4 in the core clock domain. An access to a register
below 0x800, other than the interrupt registers and ``ECC_INJECT``, completes
with no wait state. An access to the interrupt registers, ``ECC_INJECT`` or
the counters (0x800 and up) completes with at most three wait states. An
access made while the core domain is still in reset is held with
``s_apb_pready`` low until the reset has ended, so the first access after a
core reset always reaches the registers. The core domain enters its reset
when the synchronized reset arrives, about three link cycles and three core
cycles after ``core_rst_n`` falls. An access that completes before then is
served normally, and the reset then returns the registers to their reset
values. Writes honour
``s_apb_pstrb`` byte by byte, and a command acts only when the byte that holds
its go bit is written. A byte that is not written counts as zero in a command,
so a commit or drain command whose index byte is not written names index 0,
and a write that leaves the go byte unwritten is no command, so its index is
not checked. Reserved bits read as zero and ignore writes.
``s_apb_pslverr`` is asserted, and a write has no effect, for an unaligned or
unmapped address (a row, column or port register at an index of
``NUM_PORTS`` or more is unmapped), for a commit or ``DRAIN_CTRL`` write with
go set and an index of ``NUM_PORTS`` or more, for a ``DRAIN_CTRL`` write with
go set that names a member of an active gang, and for a column commit that
would apply a quantum of 0 to class 1, 2 or 3. A read with ``s_apb_pslverr``
returns zero.

Register access types are RO (read only), RW (read and write), W1C (write 1
to clear), WO (write only, reads zero) and SH (shadow: read and write, takes
effect only after a commit, and reads back the last value written).

.. list-table::
   :header-rows: 1
   :widths: 14 20 8 18 40

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D43_5101
     - Identification
   * - 0x004
     - ``PARAM``
     - RO
     - 0x0000_8020
     - ``[7:0]`` ports (4 in the small build, reset 0x0000_8004),
       ``[23:8]`` crosspoint words (128)
   * - 0x010
     - ``IN_ENABLE``
     - RW
     - 0xFFFF_FFFF
     - Bit ``p`` enables input ``p``. One bit per port (reset 0x0000_000F
       in the small build). Bit ``4g`` enables input gang ``g``, and the
       bits of its members are ignored
   * - 0x014
     - ``OUT_ENABLE``
     - RW
     - 0xFFFF_FFFF
     - Bit ``c`` enables output ``c``. Reset as ``IN_ENABLE``. Bit ``4m``
       enables output gang ``m``, and the bits of its members are ignored
   * - 0x018
     - ``HOL_TIMEOUT``
     - SH
     - 0
     - ``[15:0]`` head-of-line timeout in ticks of 1,024 core cycles, 0
       disables. Global commit
   * - 0x01C
     - ``GLOBAL_COMMIT``
     - WO
     - 0
     - ``[31]`` go: commit the global shadow registers (``HOL_TIMEOUT``,
       ``GANG``, ``PLANE_ID`` and ``STAMP_CTRL``)
   * - 0x020
     - ``INT_STATUS``
     - W1C
     - 0
     - ``[7:0]`` interrupt causes
   * - 0x024
     - ``INT_ENABLE``
     - RW
     - 0
     - ``[7:0]`` enables, ``irq`` is high while any enabled cause is set
   * - 0x028
     - ``INT_SET``
     - WO
     - 0
     - ``[7:0]`` writing 1 sets the cause
   * - 0x030
     - ``ROW_COMMIT``
     - WO
     - 0
     - ``[4:0]`` row, ``[31]`` go
   * - 0x034
     - ``COL_COMMIT``
     - WO
     - 0
     - ``[4:0]`` column, ``[31]`` go
   * - 0x038
     - ``ROW_PENDING``
     - RO
     - 0
     - Bit ``r``: a row commit waits to be applied. A member of an active
       gang reads the bit of its leader
   * - 0x03C
     - ``COL_PENDING``
     - RO
     - 0
     - Bit ``c``: a column commit waits to be applied. Reads 0, because
       the column takes a commit at once
   * - 0x040
     - ``DRAIN_CTRL``
     - WO
     - 0
     - ``[4:0]`` row, ``[8]`` discard, ``[30]`` resume, ``[31]`` go. A go
       that names a member of an active gang is refused
   * - 0x044
     - ``DRAIN_STATUS``
     - RO
     - 0
     - Bit ``r``: row ``r`` is drained and held. A member of an active
       gang reads the bit of its leader
   * - 0x048
     - ``GLOBAL_PENDING``
     - RO
     - 0
     - ``[0]``: ``HOL_TIMEOUT``, ``PLANE_ID`` or ``STAMP_CTRL`` waits to
       be applied. Reads 0, because they are applied at once. ``[1]``: a
       gang change of some group is pending
   * - 0x04C
     - ``COMMIT_ERROR``
     - W1C
     - 0
     - Bit ``r``: a row ``r`` commit was refused
   * - 0x050
     - ``ECC_INJECT``
     - RW
     - 0
     - Error injection, see *Error injection*
   * - 0x054
     - ``ROW_EPOCH``
     - RO
     - 0
     - Bit ``r``: the current epoch of row ``r``, as carried in its credit
       words. A member of an active gang reads the bit of its leader
   * - 0x058
     - ``GANG``
     - SH
     - 0
     - Bit ``g``: group ``g`` (ports ``4g`` to ``4g + 3``) is to be ganged.
       One bit per group, bits from ``NUM_PORTS / 4`` up reserved. Global
       commit
   * - 0x05C
     - ``GANG_STATUS``
     - RO
     - 0
     - ``[7:0]`` bit ``g``: group ``g`` is ganged now. ``[15:8]`` bit
       ``8 + g``: a gang change of group ``g`` is pending
   * - 0x060
     - ``PLANE_ID``
     - SH
     - 0
     - ``[1:0]`` plane of this switch, 0 to 3. ``[8]`` plane check enable.
       Global commit
   * - 0x064
     - ``STAMP_CTRL``
     - SH
     - 0
     - ``[0]`` source stamping enable, ``[1]`` residence stamping
       enable. Global commit
   * - 0x300 + 4c
     - ``COL_MARK``
     - SH
     - 0
     - ``[8k+4:8k]`` marking threshold of class ``k`` in sixteenths of the
       class's region size, ``[31]`` marking enable of column ``c`` (see
       *Congestion marking*). Column commit
   * - 0x100 + 8r
     - ``ROW_MODE``
     - SH
     - 0
     - ``[1:0]`` class mode of row ``r``: 0 one class, 1 two, 2 four.
       Row commit
   * - 0x104 + 8r
     - ``ROW_REGION``
     - SH
     - 0x0000_0080
     - ``[8k+7:8k]`` region size of class ``k`` in words. Row commit
   * - 0x200 + 8c
     - ``COL_MODE``
     - SH
     - 0x0000_0010
     - ``[0]`` cut-through, ``[7:4]`` threshold in words (in beats for an
       output gang). Column commit
   * - 0x204 + 8c
     - ``COL_QUANTA``
     - SH
     - 0x2828_2828
     - ``[8k+7:8k]`` quantum of class ``k`` in 4-byte units (class 0
       unused). Column commit
   * - 0x800
     - ``ECC_CORR``
     - RO
     - 0
     - Corrected data words and descriptors, whole switch
   * - 0x804
     - ``ECC_UNCORR``
     - RO
     - 0
     - Uncorrectable data words and descriptors, whole switch
   * - 0x808
     - ``CREDIT_VIOL``
     - RO
     - 0
     - Packets refused by a crosspoint for lack of room, one per crosspoint
   * - 0x80C
     - ``PROTO_ERRORS``
     - RO
     - 0
     - Packets dropped under header rule 2
   * - 0x1000 + 256p
     - statistics
     - RO
     - 0
     - Counters of port ``p``, see *Statistics*

Statistics
~~~~~~~~~~

The counters of port ``p`` sit at ``0x1000 + 256p`` plus the offsets below.
Input counters count the packets of ingress port ``p`` (row ``p``), output
counters the packets of egress port ``p`` (column ``p``). A gang counts at
its leader's index (see *Port ganging*). Packet and drop
counters are 32 bits and byte counters 48 bits. Every counter wraps and is
cleared only by a core reset, except ``MAX_RES``, which a read clears. An
event in the cycle of a read is counted after the read and never lost, and
no event is lost when every row and column reports in the same cycle.

You read a byte counter low word first. That read latches bits ``[47:32]``
of the same counter into one holding register, which a read of any high word
returns. The pair is therefore consistent as long as no other byte counter's
low word is read between the two.

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Offset
     - Name
     - Counts
   * - 0x00 + 32k
     - ``IN_PKTS`` (class k)
     - Packets of class ``k`` from input ``p`` that fall under header rule 3
       or 4, whether or not a crosspoint refuses them
   * - 0x04 + 32k
     - ``IN_BYTES_LO`` (class k)
     - Bits ``[31:0]`` of the sum of the header lengths of those packets
   * - 0x08 + 32k
     - ``IN_BYTES_HI`` (class k)
     - ``[15:0]``: the latched bits ``[47:32]``
   * - 0x0C + 32k
     - ``OUT_PKTS`` (class k)
     - Packets of class ``k`` sent on output ``p``, counted when the last
       word enters the egress FIFO, errored ones included
   * - 0x10 + 32k
     - ``OUT_BYTES_LO`` (class k)
     - Bits ``[31:0]`` of the sum of the header lengths of those packets
   * - 0x14 + 32k
     - ``OUT_BYTES_HI`` (class k)
     - ``[15:0]``: the latched bits ``[47:32]``
   * - 0x80
     - ``IN_PROTO``
     - Packets of input ``p`` dropped under header rule 2
   * - 0x84
     - ``IN_DISABLED``
     - Packets of input ``p`` dropped under header rule 1
   * - 0x88
     - ``IN_MARKED``
     - Packets of input ``p`` written with the discard mark (rule 3)
   * - 0x8C
     - ``IN_CREDIT_VIOL``
     - Refusals of packets of input ``p``, one per refusing crosspoint
   * - 0x90
     - ``IN_LINK_LOSS``
     - Packets of input ``p`` closed by a filler word (gap, link reset or
       input disable)
   * - 0x94
     - ``IN_LENGTH``
     - Packets of input ``p`` closed for a length mismatch
   * - 0x98
     - ``OUT_DISC_MARKED``
     - Packets discarded in column ``p`` for their discard mark
   * - 0x9C
     - ``OUT_DISC_ERRORED``
     - Packets discarded in column ``p`` because they were complete and
       errored when they became eligible
   * - 0xA0
     - ``OUT_DISC_TIMEOUT``
     - Head packets discarded in column ``p`` on the head-of-line timeout
   * - 0xA4
     - ``OUT_DISC_DISABLED``
     - Packets discarded in column ``p`` while output ``p`` is disabled,
       including a packet finished without egress credit
   * - 0xA8
     - ``OUT_DISC_DRAIN``
     - Packets discarded in column ``p`` by a row drain with discard
   * - 0xAC
     - ``OUT_POISONED``
     - Packets of output ``p`` whose last word enters the egress FIFO with
       ``m_axis_tuser``, counted as ``OUT_PKTS`` is. A packet that a link
       reset cuts at the port is still counted
   * - 0xB0
     - ``MAX_RES``
     - ``[15:0]`` largest residence on output ``p`` since the last read,
       taken for every packet whose first word the output reads, stamped or
       not, and saturating at 0xFFFF (see *Residence stamping*). The
       arrival is the first word's stamp as read, so a first word with a
       side parity failure can give a wrong residence. Cleared by a read
   * - 0xB4
     - ``ECC_DATA_CORR``
     - Corrected data words read in column ``p``
   * - 0xB8
     - ``ECC_DATA_UNCORR``
     - Uncorrectable data words read in column ``p``
   * - 0xBC
     - ``ECC_DESC_CORR``
     - Corrected descriptors in the crosspoints of column ``p``
   * - 0xC0
     - ``ECC_DESC_UNCORR``
     - Uncorrectable descriptors in the crosspoints of column ``p``
   * - 0xC4
     - ``IN_PLANE``
     - Packets of input ``p`` dropped under header rule 2 for a plane other
       than ``PLANE_ID`` with a good header CRC (see *Header checks*)
   * - 0xC8
     - ``OUT_CONGESTED``
     - Packets of output ``p`` that the switch marked as congested, counted
       once per packet whose first word the output reads, as ``MAX_RES``
       takes its residence (see *Congestion marking*)

Offsets 0x18 and 0x1C of each class block and above 0xC8 are unmapped. A
packet discarded for more than one reason is counted once, under the first
of ``OUT_DISC_MARKED``, ``OUT_DISC_ERRORED``, ``OUT_DISC_DISABLED``,
``OUT_DISC_DRAIN`` and ``OUT_DISC_TIMEOUT`` that applies. A packet whose
words are dropped under the stuck-egress rule is counted in
``OUT_DISC_DISABLED`` and not in ``OUT_PKTS`` or ``OUT_POISONED``, although
its filler word leaves with ``m_axis_tuser``.

Error injection
~~~~~~~~~~~~~~~

``ECC_INJECT`` corrupts the next write into one crosspoint, so that you can
exercise the ECC paths through the ports.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - ``[4:0]``
     - row
     - Row of the crosspoint
   * - ``[12:8]``
     - column
     - Column of the crosspoint
   * - ``[17:16]``
     - target
     - 0 a data lane, 1 the side bits, 2 the descriptor, 3 reserved
   * - ``[21:20]``
     - lane
     - Data lane, 0 to 3, for target 0
   * - ``[24]``
     - double
     - Flip two bits instead of one (targets 0 and 2)
   * - ``[31]``
     - arm
     - Write 1 to arm, 0 to disarm. Reads 1 until the corruption is made

While armed, the next data word written into crosspoint (row, column), or
for target 2 the next descriptor written there, is stored with bits flipped:
stored bit ``72l`` (and ``72l + 1`` for double) for a data lane ``l``,
stored bit 288 (bit 0 of the stamp) for the side bits, and bit 0 (and bit 1)
of the 21-bit descriptor entry. The arm bit then clears. Every write that
leaves the arm bit set arms again, even with the same setting, so one more
write is corrupted under the setting written. A write that arms
with target 3, or with a row or column of ``NUM_PORTS`` or more, is refused
with ``s_apb_pslverr``. The check applies to the value that the write would
leave, so a partial write that keeps the arm bit set is checked too. A
single-bit data error is corrected on read and the packet is delivered
intact. A double-bit data error and a side parity error
deliver the word as stored and mark the packet on its last word. A
double-bit descriptor error stops that crosspoint's pushes (see *Data
protection*).

Interrupt causes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``PROTOCOL``
     - A packet is dropped under header rule 2
   * - 1
     - ``CREDIT_VIOL``
     - A crosspoint refuses a packet for lack of room
   * - 2
     - ``DESC_UNCORR``
     - A descriptor has a double-bit error
   * - 3
     - ``DATA_UNCORR``
     - A data word is uncorrectable
   * - 4
     - ``CORRECTED``
     - A data word or descriptor is corrected
   * - 5
     - ``DRAIN_DONE``
     - A row drain reports the row empty
   * - 6
     - ``TIMEOUT``
     - A head packet is discarded on timeout
   * - 7
     - ``LINK_LOSS``
     - An ingress packet is closed by a filler word

Commit and safe points
~~~~~~~~~~~~~~~~~~~~~~

You write the shadow registers and then commit a row, a column or the global
set. The port enables are not shadowed, and a write to them takes effect at
once. A commit sets the matching pending bit, and the bit clears when the
values are applied. The value applied is the shadow value at that moment, so
wait for the pending bit to clear before you write that set again. A commit
written while one is pending is merged with it. A ``GANG`` commit differs,
because its target is the shadow value at the commit (see *Gang commit*).

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - Settings
     - Commit
     - Applied
   * - ``ROW_MODE``, ``ROW_REGION``
     - Row
     - At the end of the row's next drain, or at the split for a member of
       an active gang (see *Gang commit*)
   * - ``COL_MODE``, ``COL_QUANTA``
     - Column
     - Passed to the column one core cycle after the commit, used from its
       next packet boundary. Packets already eligible keep their mode
   * - ``COL_MARK``
     - Column
     - At the read command of each first word, from the fifth core cycle
       after the commit (see *Congestion marking*)
   * - ``HOL_TIMEOUT``
     - Global
     - In every column one core cycle after the commit, and in the timeout
       requests of its crosspoints one core cycle after that
   * - ``PLANE_ID``
     - Global
     - By each ingress at its next packet boundary, so a packet is judged
       under one setting (see *Requests that meet*)
   * - ``STAMP_CTRL`` bit 0
     - Global
     - By each column at the read command of a header word (see *Requests
       that meet*)
   * - ``STAMP_CTRL`` bit 1
     - Global
     - By each ingress at its next packet boundary, and decided per packet
       at the header check, as ``PLANE_ID`` (see *Requests that meet*)
   * - ``GANG``
     - Global
     - In two steps, once the group is empty (see *Gang commit*)
   * - ``IN_ENABLE``, ``OUT_ENABLE``
     - None
     - Passed to the ports and columns one core cycle after the write. Each
       column acts on its output enable at its next packet boundary. Each
       ingress acts on its input enable at its next word and closes an open
       packet with a filler word (see *Containment*)

A row commit is refused, with its bit set in ``COMMIT_ERROR``, nothing
pending and nothing changed, when any of the following holds:

- the mode is 3;
- the four region sizes add up to more than 128 words;
- a class that the mode uses has less than 10 words, the size of the largest
  packet;
- a class that the mode does not use has a nonzero size.

The region of class ``k`` starts at the sum of the sizes of the classes below
it. After a core reset every row runs in one-class mode with one region of
128 words at base 0. A valid row commit stays pending until the end of the
row's next drain (see *Row drain*). If you rewrite the row's shadow registers
after the commit with values that fail these checks, that drain applies
nothing, clears the pending bit and sets the row's ``COMMIT_ERROR`` bit.

A column commit whose ``COL_QUANTA`` shadow holds 0 for class 1, 2 or 3 is
refused with ``s_apb_pslverr``, and the column keeps its settings. The
quantum of class 0 is not used and can be 0.

A cut-through threshold of 0 or 1 makes a packet eligible on its first word.
A threshold above a packet's word count makes that packet wait until it is
complete.

Containment
-----------

A crosspoint refuses a first word whose declared words exceed the free words
of its class region. None of that packet is written there, its count does not
advance, it is counted in ``CREDIT_VIOL`` and the input's ``IN_CREDIT_VIOL``, and the ``CREDIT_VIOL`` cause is
set. The other crosspoints of a multicast mask take the packet as usual. The
adapter is out of step, and you recover the row by a row drain and an adapter
reset.

An output disable takes effect at the column's next packet boundary. The
packet in progress finishes as egress allows, every complete packet in the
column is then discarded and counted, and new packets to that output are
marked by the header check. Packets that are not yet complete wait and are
discarded once complete.

Egress is taken as stuck when the output is disabled and the packet in
progress has had no egress credit for 1,024 consecutive core cycles since the
output was disabled, which
happens only while ``m_axis_tready`` is held low with the egress FIFO full.
The column then completes the remaining words of that packet without egress
credit and drops them, frees the packet and counts it in
``OUT_DISC_DISABLED``. The words already in the egress FIFO stay there. When
``m_axis_tready`` returns, the egress port sends them and ends the open
packet with a filler word (zero data, ``tlast`` and ``tuser`` high).

An input disable closes an open packet as for link loss. The next word of
that packet to reach the core is replaced by a filler word (zero data, last,
error flag set), the rest of the packet is discarded up to its ``tlast``, and
the ``LINK_LOSS`` cause is set. This can be a word that the port accepted up
to two core cycles (1.74 link cycles) before the ``IN_ENABLE`` write that
disables the input completes, a packet's last word included. Later packets
are dropped unwritten under header rule 1. Re-enabling the input needs a row drain and an adapter reset.

With ``HOL_TIMEOUT`` at T ticks, a head packet that has been complete and
unchosen for more than T x 1,024 core cycles is discarded, counted, and the
``TIMEOUT`` cause is set. A head packet that has waited less than
(T - 1) x 1,024 core cycles is never discarded. A packet counts as chosen
once its first word is read, and also while it is the next packet to start
on its output with no packet of that output in progress. A head packet that
waits behind a packet stalled for egress credit (``m_axis_tready`` low) is
therefore discarded on time, whatever the class of either packet. The
ticks run from the end of the core reset, one every 1,024 core cycles.

The discard takes a command slot of the column that no read or other discard
uses. A read needs egress credit, the column holds 16 credits, and they
return at the link rate, which is 19/144 below the core rate. A column that
reads in every core cycle it can therefore leaves a slot free at least once
in any 137 core cycles. The timeout discard limit L is 192 core cycles plus
16 core cycles for every other discard that the column issues in that time,
and a head complete and unchosen for more than T x 1,024 core cycles is
discarded and counted in ``OUT_DISC_TIMEOUT`` within T x 1,024 + L core
cycles while ``m_axis_tready`` is high. With a timed-out head in every
crosspoint and class of a column and no other discard, the last of them is
discarded within T x 1,024 + 2,224 core cycles (128 heads at 32 ports) or
T x 1,024 + 432 core cycles (16 heads at 4 ports). A low ``m_axis_tready``
only stops reads, so the same limit holds while it stalls.

Row drain
~~~~~~~~~

The row drain is the one quiesce operation, used to repartition a row and to
recover it after a protocol error, a credit violation or an input disable.
You run it as follows:

1. Stop the adapter from sending to the row, and let it finish every packet
   it has already charged.
2. Write the new ``ROW_MODE`` and ``ROW_REGION`` if needed, and commit the
   row.
3. Write ``DRAIN_CTRL`` with the row, go, and discard if you want the row's
   complete packets discarded rather than sent.
4. Wait for the row's bit in ``DRAIN_STATUS`` or the ``DRAIN_DONE`` cause.
5. Read the row's bit in ``ROW_EPOCH``, and reset or reconfigure the adapter
   with the new regions, the new mode and that epoch. It takes the first
   counts it receives with the new mode and epoch as its base. It must send
   to a crosspoint only after it has taken a base for that crosspoint's group
   in the new epoch. While ``m_credit_tready`` is high, a base for every
   group arrives within 2G link cycles after the words already queued in the
   credit FIFO have left.
6. Write ``DRAIN_CTRL`` with the row, go and resume.

During the drain the ingress keeps accepting packets, so every packet the
adapter charged is written and returns its count. The row is reported empty
only in a cycle in which its ingress FIFO is empty, no ingress packet is
open, its row bus holds no word, every crosspoint of the row is empty, and no
departure is on its way to the row's credit unit. The switch then holds
``s_axis_tready`` low at the next packet boundary and checks that the row
stays empty for 32 more core cycles, which covers every word that the port
accepted before the hold took effect. If a word appears, the hold is
released and the drain goes on waiting. Once the row has stayed empty, the
drain ends. In one step the switch applies any pending row commit, toggles
the row's epoch, and sets the status bit and the ``DRAIN_DONE`` cause. The
epoch toggles at the end of every drain, whether or not a commit is applied,
so that no credit word built before the end can be taken as a base after
it. ``ROW_PENDING`` is clear and ``ROW_EPOCH`` shows the new epoch in the
cycle in which the status bit is set. The crosspoints and the credit unit of
the row take the new settings one core cycle later, so every credit word
built from the second core cycle on carries the new mode and epoch. Words
already queued in the row's credit FIFO still carry the old ones. The
ingress stays stopped until you write resume, which clears the status bit.
Other rows run on untouched.

A drain with discard discards the row's complete packets at the heads of
their crosspoints instead of sending them, and clears a crosspoint stopped
by a descriptor double-bit error once its pushed packets have left. Packets
that arrive during such a drain are written and then discarded, so their
counts still advance.

The counts are never reset by a drain. The adapter takes the first count of
each crosspoint and class that it accepts in the new mode and epoch as its
base.

A crosspoint stopped by a descriptor double-bit error (see *Data protection*)
holds packets that can never leave, so a drain without discard never reports
its row empty. You recover the row with a drain with discard. The crosspoint
clears itself in the first cycle in which the drain has discard set, every
packet it pushed to the scheduler has been read or discarded, and no packet
is being written into it. The packets it still holds are dropped without
returning their counts, its class regions restart at their bases, and it
takes and pushes new packets again. The dropped packets are not counted in
any statistic, because the descriptor error was counted once when it was
found. The adapter must be reset after such a drain (step 5), and it takes
its new base from the counts.

Start the next drain of a row only after the adapter has accepted a credit
word of the current epoch. The epoch is one bit, so a word still in flight
from two drains earlier would otherwise carry the current epoch and be taken
as the base.

Port ganging
------------

Four aligned ports, ``4g`` to ``4g + 3``, can be ganged into one 400 Gb/s
port. There are G = ``NUM_PORTS`` / 4 groups (8 at 32 ports, one at 4 ports).
A gang keeps the four ingress, egress and credit ports and uses them as
lanes, and lane ``j`` is port ``4g + j``. Port ``4g`` is the leader, and its
index names the gang in destination masks, enable registers, statistics and
``DRAIN_CTRL``. A group is ganged in both directions, so rows ``4g`` to
``4g + 3`` form input gang ``g`` and columns ``4g`` to ``4g + 3`` form output
gang ``g``. Ports outside an active gang keep every rule and every timing of
this page.

Lanes and beats
~~~~~~~~~~~~~~~

A gang moves a packet of W words in S = ``ceil(W / 4)`` beats, 1 to 3. A beat
is four words, one on each lane. Word ``k`` of the packet travels on lane
``k mod 4`` as word ``k / 4`` (integer division) of that lane, so the header
is the first word of lane 0. Every lane carries exactly S words of every gang
packet, sent as an AXI4-Stream packet of its own that ends with ``tlast``. In
the last beat, a lane that has no word of the packet carries a pad word
instead. For example, a 200-byte packet (7 words) takes two beats. Lane 0
carries words 0 and 4, lane 1 words 1 and 5, lane 2 words 2 and 6, and lane 3
word 3 and a pad. Pads are sent, written, stored, freed and charged like
words. Their content is ignored at ingress and is zero at egress.

Each lane is framed by its own ``tlast``, so gang packet n is the n-th
AXI4-Stream packet on every lane. A gap on a lane is a link cycle inside its
lane packet (after its first word and before its ``tlast``) in which its
``s_axis_tvalid`` is low. The words of one beat may reach the four ingress
lanes up to 4 link cycles apart. The switch takes a beat only once every lane
holds its word of it, so a lane that runs further ahead holds its
``s_axis_tready`` low once its 16-word FIFO is full. The targets below assume
a skew of at most 4 link cycles.

The line rate of a gang is one beat per link cycle. Load and throughput at a
gang are counted in beats, as they are counted in words at a port. A gang
therefore carries 400 Gb/s of packet data only with packets of 4 or 8 words.
Packets of 10 words fill 83% of its word slots, and the random sizes of 32
to 320 bytes in 4-byte steps about 79%.

Masks and header checks
~~~~~~~~~~~~~~~~~~~~~~~

Bit ``4m`` of a mask names output gang ``m`` while group ``m`` is ganged, and
a mask can name ports and gangs together. The header rules of *Header checks*
apply with these changes:

- Rule 1 takes the enable of input gang ``g`` from ``IN_ENABLE`` bit ``4g``.
- Rule 2 also drops a packet whose mask sets bit ``4m + 1``, ``4m + 2`` or
  ``4m + 3`` of an active output gang ``m``, or any bit of a group whose gang
  change is pending (see *Gang commit*).
- Rule 3 takes the enable of output gang ``m`` from ``OUT_ENABLE`` bit
  ``4m``.

The members' own enable bits are ignored while their group is ganged. The
header of an input gang is checked once, at the leader, and the result
applies to every lane. A packet dropped under rule 1 or 2 is dropped on each
lane up to that lane's ``tlast``, and a packet marked under rule 3 is written
with the mark into every crosspoint of every lane.

Lane errors
~~~~~~~~~~~

S is taken from the leader's header. ``s_axis_tuser`` on any word of any
lane, and every event in the table below, make the whole packet errored, and
the error flag is set in all its slices (see *Storage and credit*). A lane
that has delivered its share goes on with its next packet whatever happens on
the other lanes. A filler word has zero data.

.. list-table::
   :header-rows: 1
   :widths: 24 54 22

   * - Event on a lane
     - Action
     - Counted once per packet
   * - ``tlast`` before the lane's S-th word
     - The lane's missing words of the packet become errored filler words.
       The lane discards nothing, and its next word starts its next packet
     - ``IN_LENGTH``
   * - More than S words before ``tlast``
     - The words after the S-th are discarded up to ``tlast``
     - ``IN_LENGTH``
   * - Gap inside the lane packet
     - The lane's missing words become errored filler, and the lane discards
       its later words up to its ``tlast``, because the link layer resumes a
       broken packet
     - ``IN_LINK_LOSS``, ``LINK_LOSS`` cause
   * - Link reset
     - Words already accepted are written. Once every lane's FIFO has
       drained, the open packet is completed with errored filler on every
       lane that is short. Every lane restarts at a packet boundary and
       discards nothing. A packet is open only once its header has been
       accepted on lane 0. The words of a packet whose header had not been
       accepted are dropped at the reset on every lane, so you send it
       again whole. This holds for a reset of at least the minimum width
       of *Resets*, whatever the fill of each lane's FIFO
     - ``IN_LINK_LOSS``, ``LINK_LOSS`` cause
   * - Input disable (``IN_ENABLE`` bit ``4g`` cleared)
     - The open packet is completed with errored filler on every lane that
       is short, and each lane discards its later words of that packet up to
       its ``tlast``. Later packets are dropped under rule 1
     - ``IN_LINK_LOSS``, ``LINK_LOSS`` cause

The counters are those of the leader. A packet with both a length event and
a link loss on its lanes is counted in ``IN_LINK_LOSS`` only. Every slice of
an input gang's packet therefore holds exactly S words, so the adapter's
accounting holds.

Egress of a gang
~~~~~~~~~~~~~~~~

Each lane of an output gang is an AXI4-Stream port of its own and carries S
words of every packet, with ``m_axis_tlast`` on its last word, which may be a
pad. A lane starts a packet when it holds two of its words or all S of them,
then sends with no gap up to its ``tlast``, and moves on its own
``m_axis_tready``. The switch starts a packet only when every lane's 16-word
egress FIFO has room for the lane's whole share, so a lane held off by its
sink holds back the other lanes once its FIFO has less room than the next
packet's share (S words), and a packet that has started never waits for room
inside a lane. While the sink drives the four
``m_axis_tready`` equal, the lanes of a packet start within one link cycle of
each other. ``m_axis_tuser`` is set on the last word of every lane when the
packet is errored on any lane, as *Egress* defines errored.

A packet from an input gang to a port leaves as an ordinary packet of W
words, without pads. A packet from a port to an output gang is always stored
whole before it is sent, because a port supplies a quarter of the gang's
word rate. A packet from an input gang cuts through to a gang or to a port
as the output's ``COL_MODE`` allows. The threshold of a port is counted in
words of the packet, and the threshold of an output gang, taken from its
leader's ``COL_MODE``, in beats.

Storage and credit
~~~~~~~~~~~~~~~~~~

Word ``k`` of a packet, pads included, is written into crosspoint
(row, column). The row is ``4g + (k mod 4)`` for input gang ``g`` and ``r``
for input port ``r``. The column is ``4m + (k mod 4)`` for output gang ``m``
and ``c`` for output port ``c``. For each output, a packet therefore takes a
set of four crosspoints (``4g + j``, ``4m + j``) between two gangs,
(``4g + j``, ``c``) from a gang to a port, or (``r``, ``4m + j``) from a port
to a gang, for ``j`` = 0 to 3. The words of one packet in one crosspoint are
a slice. A slice holds S words when its row or its column is ganged, and W
words only between two ports. The slices of a set are copies of one another
in word count, descriptor, count and free space.

The adapter charges each crosspoint of a set with the slice size, per
crosspoint and class. The credit port of each lane returns the counts of its
own row, and the four counts of a set advance together. The four rows of an
input gang use the leader's ``ROW_MODE`` and ``ROW_REGION``, and the credit
words of every lane carry the leader's mode and epoch. The four columns of an
output gang use the leader's ``COL_MODE``, ``COL_QUANTA`` and ``COL_MARK``.
The members' own row and column settings are ignored while the gang is
active. The credit
round trip of a gang flow is 96 link cycles, as for a port, which is about 96
slice words of the 128 in one-class mode.

Statistics of a gang
~~~~~~~~~~~~~~~~~~~~

A gang counts each of its packets once, at the leader's index. For an input
gang these are the ``IN_`` counters (``IN_BYTES`` with the header length),
and for an output gang ``OUT_PKTS``, ``OUT_BYTES``, ``OUT_POISONED``, every
``OUT_DISC_`` counter, ``MAX_RES`` and ``OUT_CONGESTED``. A set that refuses a packet is counted
once in ``CREDIT_VIOL`` and once in ``IN_CREDIT_VIOL`` of its input, the
leader for an input gang. The members' packet counters do not advance while
the gang is active. ``ECC_DATA_CORR``, ``ECC_DATA_UNCORR``, ``ECC_DESC_CORR``
and ``ECC_DESC_UNCORR`` stay with the physical column, so a member column
counts the words read from its own crosspoints. ``ECC_CORR`` and
``ECC_UNCORR`` count every word as for ports.

Descriptors and ECC in a set
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the leader of a set, the crosspoint that holds word 0, reads
descriptors, because only it pushes packets to the scheduler. A descriptor
error injected into a member crosspoint is stored and never read, so it is
never counted and stops nothing. A double-bit descriptor error in the leader
stops the whole set, and a drain with discard of its row clears the whole
set. A data or side bit error injected into a member crosspoint corrupts that
slice word, and it is corrected, or it marks the packet errored on every lane
as for a port. A pad word in a port column is never read, so an error in it
has no effect.

Containment of a gang
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Operation
     - On a gang
   * - Row drain
     - ``DRAIN_CTRL`` naming the leader drains the four rows together. The
       drain ends when all four are empty, and it applies the leader's
       pending row commit to all four and toggles their shared epoch in one
       step. ``DRAIN_STATUS``, ``ROW_EPOCH`` and ``ROW_PENDING`` show the
       leader's bit at the members' positions. A go naming a member is
       refused with ``s_apb_pslverr`` and affects no row
   * - Drain with discard
     - Discards whole sets of the four rows
   * - Output disable
     - ``OUT_ENABLE`` bit ``4m`` acts at the gang's packet boundary. Whole
       sets are discarded
   * - Head-of-line timeout
     - The head age of the set's leader decides, and the discard removes the
       whole set
   * - Stuck egress
     - Does not arise, because a packet of an output gang starts only with
       room for its whole share on every lane. A disabled output gang
       discards every packet that has not started, whatever its lanes'
       ``m_axis_tready``

A core reset splits every gang, because it clears ``GANG`` and
``GANG_STATUS``.

Gang commit
~~~~~~~~~~~

You gang or split group ``g`` by writing bit ``g`` of ``GANG`` and committing
it with ``GLOBAL_COMMIT``. At the commit, every group whose ``GANG`` bit
differs from its bit in ``GANG_STATUS`` becomes pending, with the shadow bit
as its target, and ``GLOBAL_PENDING`` bit 1 is set. The change then takes
effect in two steps while every other port keeps running:

1. Each ingress applies the pending groups to its header checks at its next
   packet boundary, and from then on drops a header naming a port or gang of
   those groups under rule 2.
2. The group switches once every ingress has applied the change and, for
   32 consecutive core cycles, the group's four rows and four columns have
   been empty, by the row-empty condition of *Row drain* and with every
   crosspoint of the four columns empty, and the link reset has been
   released. The switch sees ``link_rst_n`` through a two-flop synchronizer
   in the core clock, so a group does not switch from 3 core cycles after
   ``link_rst_n`` falls until at least 32 core cycles after it rises. The
   reset markers of a link reset therefore meet the four lanes of a group
   all in the old state or all in the new one. In the cycle of the switch the
   group's state bit flips and its pending bit clears. The crosspoints of the
   four rows restart their class regions at the leader's bases when the gang
   forms and at their own when it splits. This happens one core cycle after
   the switch, together with the row and column settings and enables that
   each lane now uses. From the cycle after the switch every unit works with
   the new gang state.

A commit while a change is pending replaces the target of every group with
the ``GANG`` shadow at that commit. A group whose new target equals its state
stops being pending in the cycle after the commit. A write to ``GANG``
changes no target until it is committed. A group does not switch while one
of its rows is in a drain, from the go until the resume.

Every row and column has its own active settings, which a commit naming it
loads. While a group is ganged, the member rows and columns use the leader's
active settings, and after the split every row and column uses its own. A
commit meets a gang as follows:

- A column commit (``COL_MODE``, ``COL_QUANTA``, ``COL_MARK``) loads the
  named column's own active settings at once, for the leader or a member,
  ganged or not.
- A row commit to the leader while the group is ganged is applied at the
  gang's next drain end, as for a port, and stays the leader row's own
  setting after the split. If the group splits before that drain end, the
  commit stays pending until the leader row's next drain.
- A row commit to a member while the group is ganged is checked at once,
  and a refused one sets the row's ``COMMIT_ERROR`` bit as for any row. A
  valid one is held pending. The switch that splits the group applies the
  pending commit of every member row, in the cycle of the split, because the
  group is empty then. A row commit whose access completes in the cycle of
  the split switch is merged into it, as a commit in the cycle of a drain
  end is merged into that end. A member's shadow rewritten after its commit
  with values that fail the checks is not applied at the split, which clears
  the pending bit and sets the row's ``COMMIT_ERROR`` bit.
- A switch that forms a gang leaves a member row's pending commit pending
  until the split.
- The split does not change the epoch of any row, whether or not it applies
  a commit. After the split each member's ``ROW_EPOCH`` bit reads its own
  epoch again, as it was before the gang formed, and the row's credit words
  carry it with the row's own mode.

``ROW_PENDING`` of a member reads its leader's bit while the group is ganged
and its own bit after the split, when a commit applied at the split shows as
clear. After the split each port's own ``IN_ENABLE`` and ``OUT_ENABLE`` bits
apply again.

You change a group as follows:

1. Stop every adapter from sending packets whose mask names a port or the
   gang of the group, and stop the group's own adapters. Wait until every
   packet they have sent has returned its count.
2. Clear the group's bits in ``IN_ENABLE`` and ``OUT_ENABLE``.
3. Write ``GANG`` and ``GLOBAL_COMMIT``.
4. Wait until the group's pending bit in ``GANG_STATUS`` clears, and check
   its state bit.
5. For a gang, set bit ``4g`` of ``IN_ENABLE`` and ``OUT_ENABLE`` and reset
   the gang's adapter with the leader's mode, regions and ``ROW_EPOCH`` bit,
   as in step 5 of *Row drain*. After a split, set the four ports' bits and
   reset each port's adapter with its own row's settings and epoch.
6. Let the other adapters send to the group again, with masks and charges
   of its new state.

Because the group's inputs were idle when they were disabled and every count
had returned, no drain is needed before they are enabled again.

Targets of gangs
~~~~~~~~~~~~~~~~

Throughput at an output is compared with the ideal output-queued switch with
the same port rates, fed the same arrivals, over 20,000 link cycles after
warm-up, as in *Load, line rate and credit round trip*. Gangs are counted in
beats and ports in words. The cut-through latency of a packet from an input
gang is counted from the link cycle in which the last word of its first beat
is accepted, because no beat can be written earlier, to the first word out on
any lane.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Condition
     - Target
   * - Unloaded, cut-through, gang to gang and gang to port, lanes skewed
       up to 4 link cycles or not
     - At most 30 core cycles
   * - Permutation between gangs at 100% load, 10-word and random sizes,
       one-class mode
     - Every gang output at least 99% of the ideal switch
   * - Four ports at full load into one gang, and one gang at full load into
       four ports
     - Every output at least 99% of the ideal switch
   * - Gangs and ports mixed, uniform random unicast at 95% load, 32 to 320
       bytes in 4-byte steps, four classes, 96-link-cycle round trip
     - Every output at least 99% of the ideal switch

Fabric planes
-------------

A fabric can be built from P = 1, 2 or 4 planes, each a Memmingen-CICQ
switch of the same size. Every adapter has one port on every plane, at the
same index, and spreads its unicast packets over the planes, so that one
flow can reach P times the line rate of a port. The switch keeps no state
across planes. Its own part is the plane check of header rule 2, source
stamping, and the counters that balance losses per output copy. The
spraying and the reorder belong to the adapter and are described below for
whoever builds it. Both settings are off after a core reset, and while they
are off nothing seen at the ports changes.

You set up each plane as follows:

1. Write the plane's number into ``PLANE_ID[1:0]`` and set bit 8 to turn on
   the plane check.
2. Set ``STAMP_CTRL`` bit 0 to turn on source stamping.
3. Write ``GLOBAL_COMMIT`` with go.

Source stamping must be on in every plane when P is 2 or 4, because the
destination reorders by the source field. The plane check can stay off, but
then a packet sent on another plane than the one charged is written like any
other and puts the credit state of both planes out of step.

Source stamping
~~~~~~~~~~~~~~~

While source stamping is on, the switch writes the source field
``tdata[84:80]`` of every header word it delivers with the row that the
column read the word from, zero-extended to 5 bits. For a packet from input
port ``r`` this is ``r``, and for a packet from input gang ``g`` it is the
leader's row ``4g``, whatever the output.

The column decides once per header word, when it issues the word's read
command, under the setting it holds at that moment. It writes the field
after ECC correction, so the field is exact even when the stored lane had an
error, whether corrected or not. For an output gang the header is lane 0's
first word, and only lane 0 writes the field. Each copy of a multicast
packet is stamped by its own column. Stamping changes no other bit of the
header word and no other word of the packet.

Sending on several planes
~~~~~~~~~~~~~~~~~~~~~~~~~

Your adapter keeps the credit state of *What the adapter does* once for every
plane, fed by that plane's credit port, and charges a packet only to the
plane that carries it. Each plane has its own row drains, epochs and
recovery, as a switch of one plane does.

A unicast packet (a mask that names one output or one output gang) can go on
any plane that holds credit for it, and its plane field names that plane.
The adapter model takes the plane with the most free words in the packet's
crosspoint and class and, among equals, the first plane after the one it
used last.

A flow is the unicast traffic of one source, one destination and one class.
You number the packets of every flow with the 12-bit sequence, which starts
at 0 after a core reset, advances by one for every packet of the flow
whichever plane carries it, and wraps from 4,095 to 0. A row drain and the
adapter reset that follows it do not restart the numbering. A crosspoint
holds at most 128 packets, so at most P x 128 packets of a flow are inside
the fabric at once, far fewer than the 4,096 sequence values.

A multicast packet is never sprayed, because its header has room for one
sequence only. A source sends every multicast packet of one class on one
fixed plane with sequence 0, and the destination delivers them in the order
of that plane. The adapter model uses plane (source + class) mod P. The
order between a source's unicast and multicast packets of one class is not
kept.

Receiving from several planes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The destination adapter restores the order of unicast packets per source
and class, from the source field and the sequence. Each plane delivers the
packets of one input, output and class in order, so the reorder only merges
P ordered streams. A packet that arrives ahead of the next expected sequence
waits in the reorder buffer, and the destination compares sequences modulo
4,096.

A packet that a plane discards or drops unwritten never arrives, and the
switch sends no notice of it. It leaves a hole in its flow, which the
destination closes with a reorder timeout. Once the destination has waited
that long for the next expected sequence, it counts the packet lost and goes
on with the next one it holds. A packet that arrives after its hole was
closed is behind the expected sequence and is dropped, so no packet is
delivered twice. The timeout must be longer than the largest difference in
delay between the planes, or late packets are taken as lost. It must also
close a hole before 2,048 later packets of the flow have been sent, or the
comparison modulo 4,096 fails. A flow of one-word packets at P x line rate
sends P packets per link cycle.

A packet delivered with ``m_axis_tuser`` is errored. If its header CRC
checks, the destination takes its class and sequence as good, counts the
packet lost and moves past it at once. If the CRC fails, the packet is
dropped and leaves a hole that the reorder timeout closes.

Targets of planes
~~~~~~~~~~~~~~~~~

The targets are met with every plane on its own core clock, at different
phases and one plane a few percent slower, and each with its own credit
delay, so that packets arrive out of order. Load and throughput are counted
as in *Load, line rate and credit round trip*, over the same windows, and
P x line rate is P times the line rate of a port.

.. list-table::
   :header-rows: 1
   :widths: 56 44

   * - Condition
     - Target
   * - One flow (one source, one destination, one class, random sizes)
       offered at P x line rate, P = 2 at 8 ports and P = 4 at 4 ports
     - At least 99% of P x line rate delivered, in order
   * - Uniform random unicast at 95% of P x line rate, four classes
     - Every destination at least 99% of its offered load, in order
   * - Any run without faults
     - No reorder timeout, every packet once and in order, and some
       packets arriving out of order
   * - One plane's output disabled, or one plane's input link lost, under
       load, in cut-through and in store-and-forward columns
     - Every packet delivered once and in order or counted lost, and the
       losses of each destination balance per output copy against that
       plane's counters (see *Losses per output copy*)

Residence stamping
------------------

While residence stamping is on, the switch writes into the residence field
``tdata[103:88]`` of a packet's header word the number of core cycles that
the packet waited inside the switch before its output began to read it. You
turn it on with ``STAMP_CTRL`` bit 1 and a ``GLOBAL_COMMIT``. It is off after
a core reset, and while it is off nothing seen at the ports changes.

Residence
~~~~~~~~~

The residence R of a packet at an output is the number of core cycles that
lie after its arrival and before the read command of its first word at that
output. A read command in the core cycle right after the arrival would give
an R of zero.

- The arrival is the core cycle in which the first word is taken out of the
  16-word ingress FIFO. For a packet from an input gang it is the core cycle
  in which the first beat is taken out of the four lanes together, which
  waits for the latest lane.
- The read command is issued by the output's scheduler once it has chosen
  the packet, the word has been written and the egress FIFO has room for
  it. Its cycle is the one in which the command reaches the crosspoint.

R therefore contains the wait in the crosspoint and, in a store-and-forward
column, the wait for the last word, but not the time that the word then
spends in the egress FIFO. ``MAX_RES`` takes the same R for every packet
whose first word the output reads, stamped or not.

The field holds R when R is below 65,536 and 0xFFFF otherwise, however long
the packet was held, also for holds of 2^24 core cycles (about 37 ms) and
more. A field of 0xFFFF therefore means 65,535 core cycles or more.
``MAX_RES`` saturates in the same way.

Decision and field
~~~~~~~~~~~~~~~~~~

Each packet is decided once, at the ingress header check, under the setting
that its ingress holds then. The ingress takes the committed setting at its
packet boundaries together with ``PLANE_ID``, so a commit never splits a
packet (see *Requests that meet*), and the leader of an input gang decides
for every lane. A packet decided as stamped has the field written at every
output of its mask, even if stamping is turned off before the packet is
read. A packet decided as not stamped leaves with bits ``[103:88]`` as you
sent them, even if stamping is turned on in the meantime. Stamping changes
no other bit of the header word and no other word of the packet.

The column writes the field after ECC correction, so the field is exact even
when the stored header word had an error there, whether corrected or not.
Each copy of a multicast packet is read by its own output and carries its
own residence. For an output gang the header is lane 0's first word, and R is
taken at the read command of the beat that carries it.

The stored first word keeps the arrival and the decision in its side bits
(see *Data protection*). A first word whose side bits fail their parity is
delivered errored, and both are used as read, so its field can be wrong, or
written or left against the decision, and so can its ``MAX_RES`` value. An
``ECC_INJECT`` of the side bits flips bit 0 of the stored arrival, so a
stamped packet below saturation then reads one more or one less than its
residence.

Port-to-port time
~~~~~~~~~~~~~~~~~

The time from port to port is the residence, plus a fixed offset D, plus the
egress wait E of the first word, plus a crossing term of at most U. With T_c
the core clock period and T_l the link clock period, the terms are these:

- T is the time in link cycles from the link cycle in which the first word is
  accepted at the ingress port to the link cycle in which it moves at the
  egress port. For an input gang the count starts at the link cycle in which
  the last word of the first beat is accepted, on whichever lane is latest.
  For an output gang it ends when the first word of lane 0 moves.
- D is the sum of the rows of the table below that apply to the copy. The
  first three apply to every copy.
- E is the egress wait in link cycles, measured as described below.
- U is 2 T_l.

For every stamped packet whose field F is below 0xFFFF, T x T_l - F x T_c - D
lies between zero and E x T_l + U. For a field of 0xFFFF only the lower
bound applies, with F taken as 65,535.

.. list-table::
   :header-rows: 1
   :widths: 72 28

   * - Part of the path
     - Offset
   * - Ingress FIFO synchronizer and pop, from the first core clock edge
       after the accepting link edge
     - 2 T_c
   * - Read command to the egress FIFO write (RAM read, read tree, ECC
       decode, egress entry)
     - 7 T_c
   * - Egress FIFO synchronizer, start and port register, from the first
       link clock edge after the write
     - 3 T_l
   * - The start waits for a second word, because the first word is not the
       last one on its port or lane (a packet of two or more words at a
       port, or of five or more words at an output gang)
     - T_c
   * - The packet comes from an input gang, whose lanes are popped in lock
       step
     - T_c

With the clocks of the testbench (T_c = 2,222 ps, T_l = 2,560 ps) D is
27,678 ps for a one-word packet between two ports, and U is 5,120 ps.

The crossing term is the time from the accepting link edge to the next core
edge (up to one core cycle) plus the time from the egress FIFO write to the
next link edge (up to one link cycle). A cut-through packet can add one core
cycle to it when its first word is read before its second word is written
and the second word is written two core cycles after the first. That only
happens when the first term is below T_l - T_c, so the sum stays within
2 T_l. These figures hold for the RTL in simulation. In silicon a
synchronizer that resolves late adds up to one cycle of its own clock at
each crossing.

The egress wait E is the time that the first word waits behind earlier words
and for ``m_axis_tready``. When the read command of the first word is
issued, at most 16 earlier words (the other 15 entries of the egress FIFO
and the port register) can still be waiting to leave that port. You measure E at the egress port, or
at lane 0 of an output gang, as follows:

1. Start at the link cycle before the one in which the first word moves,
   and go back one link cycle at a time.
2. Count every cycle in which ``m_axis_tvalid`` is high, whether the word
   shown moved or was held by ``m_axis_tready`` low, and whether it is an
   earlier word or the first word itself.
3. Stop at the first cycle in which ``m_axis_tvalid`` is low, or at the
   cycle in which the 17th earlier word moved, and do not count that cycle.

E is therefore 0 when ``m_axis_tvalid`` was low in the link cycle before the
first word was offered and ``m_axis_tready`` was high when it was offered.
The first packet that a port or lane sends after a core or link reset can
take one link cycle more, so add T_l to its upper bound. The bound does not
apply to a packet closed by a filler word, or to a packet whose first word was
read before a link reset ended and moved at the port after it.

Congestion marking
------------------

While marking is on for an output, the switch sets the mark bit
``tdata[85]`` in the header word of every packet that leaves a crosspoint
holding many words of the packet's class. Because only one input writes a
crosspoint, its occupancy names both the congested output and the input that
sends more than its share to it, and the destination adapter can pass the
mark back to that source. You turn marking on per output with ``COL_MARK``
bit 31 and a ``COL_COMMIT``, and set a threshold per class in the same
register. Marking is off after a core reset, and while it is off nothing seen
at the ports changes.

The switch only ever sets the bit. A packet that you send with bit 85 set
leaves with it set, whether marking is on or not, and is counted in
``OUT_CONGESTED`` only if the switch marks it too. The exception is a header
word with an uncorrectable error that covers bit 85, which leaves errored
with the bit as read.

Marking rule
~~~~~~~~~~~~

The decision is made once per packet and output, in the core cycle in which
the read command of the packet's first word reaches its crosspoint (the
cycle that *Residence* defines). In that cycle the crosspoint takes the
following values:

- H, the words that the packet's class holds in the crosspoint;
- Z, the size of that class's region in words, from the row's applied
  ``ROW_REGION``;
- T, the threshold of the packet's class in the column's ``COL_MARK``.

The packet is marked when the column's marking is on and 16 H is at least
T Z. A threshold of 0 marks every packet, 16 marks a packet only when its
region is full, and a threshold of 17 or more never marks. For example, in a
four-class row with regions of 32 words and a threshold of 8, a packet is
marked when its class holds 16 words or more as its first word is read.

H counts every word written into the class's region in an earlier core cycle,
filler words included, less every word freed in an earlier core cycle. A word
is freed in the core cycle in which its read command reaches the crosspoint, a
discarded packet is freed whole in the cycle of its discard command, and the
words that a row drain clears from a stopped crosspoint leave the count with
the clear. A class leaves its crosspoint in arrival order, so H for a packet Q
is the words of Q that are written so far plus the words written so far of
every later packet of the same input, output and class. Every earlier packet
of that class is gone. A packet refused for lack of room is not written and
never counts. Each copy of a multicast packet is decided in its own
crosspoint.

The decision does not depend on the column's mode. In a cut-through column
a packet whose first word is read before its last word is written counts
only the words written so far.

Write window
~~~~~~~~~~~~

A word is written into the crosspoint 6 core cycles after the core cycle in
which it is taken out of the ingress FIFO (its pop cycle P), so it counts in H
at every read command that reaches the crosspoint in cycle P + 7 or later and
at none before. For the first word of a packet, P is the arrival that
*Residence* defines. For every word, P begins 2 T_c after the first core clock
edge that follows the link edge that accepted the word, as in the first row of
the table in *Port-to-port time*. For a beat of an input gang, P is the cycle
in which the beat is taken out of the four lanes together, which waits for the
latest lane and adds the core cycle of the lock step (the last row of that
table). A synchronizer can resolve one core cycle late, so a test that places
a word against a compare from the port times needs a margin of one core cycle
on each side.

With residence stamping on, the read command of a packet's first word
reaches the crosspoint in core cycle A + F + 1, where A is the packet's
arrival and F its residence field (below 0xFFFF). A word of the same or a
later packet whose pop cycle is A + F - 6 or earlier is therefore counted in
the packet's H, and one whose pop cycle is A + F - 5 or later is not.

Settings and gangs
~~~~~~~~~~~~~~~~~~

``COL_MARK`` is applied with the column's other settings by ``COL_COMMIT``.
The commit write completes in the core cycle of its APB access phase with
``s_apb_pready`` high. A read command that reaches a crosspoint of the column in the fifth core
cycle after the core cycle in which the commit write completes, or later, is
judged under the new enable and thresholds, and one that reaches it in the
cycle in which the write completes, or earlier, under the old ones. In between either can apply. A packet
is judged once, so it is never split between the two.

A gang packet is decided by the crosspoint that holds its word 0, the one of
the leader row for an input gang and of the lane 0 column for an output gang,
so the mark travels in lane 0's header word. There H and Z are counted in
slice words, against the region of the leader's ``ROW_REGION`` for an input
gang. Only that crosspoint decides, because the other slices of the set can
be a word behind it while a packet is written. The four columns of an output gang use the leader's
``COL_MARK``, and the gang counts its marked packets once, at the leader.

``OUT_CONGESTED`` counts each packet that the switch marks once at its
output. A read of the counter shows the packet from the eighth core cycle
after the decision on, and may show it earlier. A marked packet that the stuck-egress
rule then drops (see *Containment*) is still counted.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - Header check and a port enable write
     - A packet whose first word is accepted at the port after the write
       completes sees the new enables. A packet accepted within 32 link
       cycles before the write may see either, and one accepted earlier sees
       the old ones. In each case every count in the mask advances exactly
       once or the packet falls under header rule 1 or 2
   * - Column commit and traffic
     - Applied between two packets of the column, never inside one. Packets
       already eligible keep their mode
   * - ``COL_MARK`` commit and the read of a first word
     - A read command that reaches the crosspoint in the fifth core cycle
       after the commit write completes, or later, uses the new setting, and
       one in the cycle of completion or earlier the old one. In the four
       cycles between, either. Each packet is decided once
   * - Write of a word and the mark decision of its class in one cycle
     - The word is not counted in H. It counts at read commands of later
       cycles
   * - Row commit and traffic
     - Applied only when the row is drained
   * - APB write to a shadow register with its commit pending
     - The write is applied to the shadow. Whether the commit takes it is
       free, so wait for the pending bit to clear
   * - APB read of a counter in the cycle it increments
     - The read returns the value before or after the increment, and the
       increment is never lost
   * - ``INT_STATUS`` clear and a new event of the same cause
     - The cause stays set
   * - ``MAX_RES`` read and a new residence on that output
     - The residence is in the value read or starts the new maximum, never
       lost
   * - ``ECC_INJECT`` write and the corruption of the armed setting
     - The write takes effect, and the arm bit reads as written. A word
       written into the crosspoint before the write completes may still be
       corrupted under the earlier setting. A write that leaves the arm set
       then corrupts exactly one later word under the new setting, and the
       arm bit reads 1 until it does
   * - Write to a counter, ``MAX_RES`` or a read-only register
     - Ignored with no error. ``MAX_RES`` is not cleared and no byte counter
       is latched
   * - Core reset reaching the register block while a forwarded access
       (the interrupt registers, ``ECC_INJECT`` and 0x800 and up) is in its
       wait states
     - The access is lost. A write has no effect, and a read returns zero.
       The access completes with no error in the second core cycle of the
       synchronized reset. The synchronized reset arrives about three link
       cycles and three core cycles after ``core_rst_n`` falls (see
       *Registers*), so an access whose wait states end before then is
       served normally
   * - ``HOL_TIMEOUT`` committed to 0 while a timeout request stands
     - Requests stop in the third core cycle after the ``GLOBAL_COMMIT``
       write completes, because every column takes its own copy of the
       limit one cycle after the register block and every crosspoint
       registers its compare with the copy. A head-of-line discard decided
       in the cycle of the write or in the two cycles after it still
       leaves, so ``OUT_DISC_TIMEOUT`` of a column can advance up to three
       times more. No head-of-line discard is issued later
   * - Head-of-line timeout and a grant of the same packet
     - If the scheduler has chosen the packet, it is sent whole, otherwise it
       is discarded. Never both, and its count advances once. Which happens
       to a packet that crosses the timeout as it is chosen is free
   * - Link loss and a cut-through read of the open packet
     - The filler takes the slot of the missing word. The output sends the
       words written and then the filler with ``tlast`` and ``tuser``, so the
       packet is shorter than declared and has no gap
   * - Link error on the last word after cut-through began
     - The packet is sent with ``m_axis_tuser`` on its last word
   * - Descriptor double-bit error and commands for pushed packets
     - Pushed packets are still read or discarded. Only later pushes stop
   * - Clear of a stopped crosspoint and an arriving packet
     - The clear waits until no packet is being written into the crosspoint.
       A packet written after the clear is kept, and its count advances when
       the drain discards it
   * - Drain and arriving packets
     - Accepted and written. The row is not reported empty while any of its
       words is in flight. A packet offered after the hold has taken effect
       waits at the port until resume
   * - Go to an idle row
     - The status bit is set within 40 core cycles of the write, with any
       pending commit applied
   * - Go written twice to a draining row
     - The drain goes on. The discard bit of the later write replaces the
       earlier one
   * - Go written to a drained and held row
     - The status bit clears at once, the row stays held, and the drain runs
       again. It sets the status bit within 40 core cycles, applying any
       commit made since the last drain
   * - Resume to a row that is not draining
     - No effect
   * - Resume to a row whose drain has not finished
     - The drain is cancelled and the ingress released. A pending commit
       stays pending, the epoch does not change and no ``DRAIN_DONE`` is
       raised. A resume whose access completes in the last cycle before
       ``DRAIN_STATUS`` shows the row drained counts as such a resume
   * - Go to a row in the last cycle before ``DRAIN_STATUS`` shows it
       drained
     - That drain end is cancelled, so nothing is applied and the epoch does
       not change. The confirm window runs again and the drain ends later
   * - Row commit during a drain
     - A commit whose access completes no later than the last cycle before
       ``DRAIN_STATUS`` shows the row drained is applied by that drain, and
       ``ROW_PENDING`` reads clear with the status bit. A later one stays
       pending until the next drain of the row
   * - Refusal at the end of a drain and a ``COMMIT_ERROR`` write of 1 to
       the same bit in that cycle
     - The bit stays set
   * - ``DRAIN_CTRL`` with go and a row of ``NUM_PORTS`` or more
     - ``s_apb_pslverr``, and no row is affected. Only builds below 32 ports
       have such rows
   * - ``DRAIN_CTRL`` with go naming a member of an active gang
     - ``s_apb_pslverr``, and no row is affected. A drain of a row whose
       group has a change pending runs as usual, and the group switches only
       after that row is resumed. A ``DRAIN_CTRL`` write naming a row of a
       pending group holds the group's switch in its setup phase, so the
       command acts on the gang state against which it was checked
   * - Gang commit and a header naming the group
     - A packet whose first word is accepted at the port after the
       ``GLOBAL_COMMIT`` write completes is dropped under header rule 2. A
       packet accepted within 32 link cycles before the write may be dropped
       or written, and one accepted earlier is checked under the old state.
       The group switches only after every packet written under the old
       state has left its rows and columns
   * - Gang commit while a change is pending
     - The new commit sets the target of every group. A group whose target
       now equals its state stops being pending in the next cycle, and each
       ingress stops dropping headers that name it at its next packet
       boundary. A commit in the cycle of a switch is compared with the
       state after the switch
   * - ``GLOBAL_COMMIT`` of ``PLANE_ID`` or ``STAMP_CTRL`` bit 1 and a
       header check
     - A header that reaches the check before the write completes is judged
       and decided under the old settings, one that reaches it within 8 core
       cycles after under either, and every later one under the new. A
       packet whose first word is accepted at its port 8 or more core cycles
       after the write completes is therefore judged and decided under the
       new settings, and a packet with a copy whose first word leaves its
       output before the write completes under the old ones. Each packet is
       judged and decided once, on every lane of an input gang. The
       residence decision holds for every copy, whatever the setting when
       the copy is read, so either every copy of a multicast packet is
       stamped or none is
   * - ``GLOBAL_COMMIT`` of ``PLANE_ID`` or ``STAMP_CTRL`` bit 1 and the
       first beat of an input gang
     - The leader judges and decides for every lane when the header enters
       the check on lane 0, and the other lanes take no part. Lane 0 uses
       the settings in force in that core cycle, unless the gang's previous
       packet is still open then (the header can enter during that packet's
       last beat). It then keeps the settings of the core cycle that popped
       the first beat of the previous packet. Because a gang packet has at
       most three beats, that cycle lies less than two link cycles before
       the header was accepted on lane 0, and less than 8 core cycles before
       the header entered the check. The window of the row above therefore
       holds with the check on lane 0, and a packet whose header is accepted
       on lane 0 8 or more core cycles after the write completes is judged
       and decided under the new settings, even if its first beat waits for
       a late lane. Its arrival is still the core cycle of that first beat
   * - ``GLOBAL_COMMIT`` of ``STAMP_CTRL`` bit 0 and the read of a header
       word
     - A header word whose read command is issued before the write
       completes is stamped under the old setting, one issued within 8 core
       cycles after under either, and every later one under the new. A
       header word that leaves its port before the write completes therefore
       has the old stamping, and a packet whose first word is accepted at
       its input 8 or more core cycles after has the new one. The copies of
       a multicast packet in that window can differ
   * - One ``GLOBAL_COMMIT`` that changes ``STAMP_CTRL`` bits 0 and 1
     - Each bit follows its own rule. Bit 1 is decided at the header check
       and bit 0 at the read command of the header word, so a packet that
       is inside the switch at the commit can be stamped under the new
       setting of one bit and the old setting of the other. A packet whose
       first word is accepted at its input 8 or more core cycles after the
       write completes has both new settings, and one whose header word
       leaves its port before the write completes has both old ones
   * - Row or column commit naming a member of an active gang
     - Accepted, and the gang keeps the leader's settings. A column commit
       loads the member column's own settings at once. A row commit is held
       and applied by the split, with the row's epoch unchanged (see *Gang
       commit*)
   * - Row commit to a member and the switch that splits its group, in one
       cycle
     - The commit is merged into the split and applied with it.
       ``ROW_PENDING`` of the row reads clear from the cycle after the
       switch. A commit one cycle later finds the row split, so it stays
       pending until the row's next drain
   * - Row commit to a member and the switch that forms its gang, in one
       cycle
     - The commit is checked against the row's own shadow, held pending
       through the gang and applied by the split
   * - Row commit to the leader of an active gang and the split
     - The commit is applied only by a drain end, of the gang before the
       split or of the leader row after it, never by the split
   * - Column commit with a quantum of 0 for class 1, 2 or 3
     - ``s_apb_pslverr``, and the column keeps its settings
   * - Go and a read of ``DRAIN_STATUS`` right after it
     - The read shows the row's bit clear
   * - Core reset and link reset together
     - No egress port sends a filler word (see *Core reset*), and each
       starts after the reset with the first word of a packet. The order of
       release is free. Once either reset has taken effect, no port moves a
       word until both are released

Resets
------

Each domain has its own reset input. Both are synchronized inside the switch
and used synchronously, and each pin reaches nothing but its synchronizers, so
it may fall at any phase of either clock. Hold each reset input low for at
least eight cycles of the slower clock, and assert both together at power-up.
The link reset takes effect in the link cycle after the third rising edge of
``link_clk`` that samples its pin low. The core reset takes effect on the link
side in the same way, and on the core side about three core cycles later. A
shorter pulse is outside this specification. It can end before its reset
takes effect and let a port move a word that the reset then cuts, and a core
reset pulse that ends before the core side has taken it can leave the egress
and credit FIFOs out of step, so that words are sent again, until the next
core reset of the minimum width. Until a reset takes effect every port runs
as before, and a word that moves in that time is handled as one that moved
before the reset. Every async FIFO belongs to the core reset, in both of its
halves. From the link cycle in which either reset takes effect until a few
cycles after it is released, ``s_axis_tready``, ``m_axis_tvalid`` and
``m_credit_tvalid`` are low, so no port moves a word while the logic behind
it is in reset. They rise at the earliest in the link cycle after the third
rising edge of ``link_clk`` that samples the pin high. The one exception is the filler word that ends an egress
packet cut by a core reset alone, which can leave after ``core_rst_n`` rises
and before the core side of the reset ends. At power-up these three outputs
are unknown until the resets take effect.
An APB access in the first core cycle after the core reset is released
completes normally, and so does a word in the first link cycle in which
``tready`` or ``tvalid`` is high again.

Core reset
~~~~~~~~~~

A core reset loses every buffered packet and the contents of every FIFO,
restarts every count at zero, returns every register to its reset value and
clears the epochs. It keeps every ingress ``tready`` low and the sideband
silent until it ends. An egress port that was inside a packet (its first word
had moved and its last word had not) ends it with one filler word (zero data,
``tlast`` and ``tuser`` high). The filler is the next word the port sends, so
it replaces a word that was offered and had not moved. Whether it leaves
during the reset or just after it is free. A first word that had not moved is
lost with its packet. If the link reset also takes effect during the core
reset before a port's filler has left, the link reset governs that port and
its filler is not sent, because the link layer outside restarts at a packet
boundary and would take a filler as a stray one-word errored packet. A filler
that left first has already ended the packet the receiver was in. The ingress
framing is cleared, so the first word accepted after the reset starts a
packet. The core-cycle time base of residence stamping restarts at zero with
the reset, which no packet outlives.

The adapters and their link transmit paths must be flushed with a core reset.
Each adapter restarts at a packet boundary with full free space and every
last count at zero. It must ignore every sideband word from the fall of
``core_rst_n`` until the reset is released, because the words that leave
before the reset takes effect still carry the counts from before it.

Link reset
~~~~~~~~~~

A link reset is applied to the link layer outside the switch at the same time,
so every port restarts at a packet boundary. Which packet a port was in is
decided by the words that moved up to the cycle in which the reset takes
effect. The link reset clears the port-side framing and handshakes only, and
holds off the switch of a pending gang change (*Gang commit*). Words already
in an ingress FIFO are kept and written, and an ingress packet left open is
closed as for link loss once its FIFO has drained to it. The first word
accepted after the reset starts a packet. An egress port whose first word of a
packet had moved discards the rest of that packet, up to the next first word.
A first word that was offered and had not moved is offered again after the
reset, and its packet is sent whole. Counts, egress credits and the words in
the credit FIFO survive, and the refresh sweep resends every count.

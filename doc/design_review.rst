Memmingen-CICQ design review
============================

The architecture plan was reviewed by working concrete cases through it:
operations that meet on the same state, full queues, and errors and resets in
mid-operation. Every fault below was shown with its failing case. Rows 1 to 15
changed the plan before the RTL was written. Rows 16 to 21 came from a second
reading of the plan and the requirements, and all six cases held. Rows 26 to
34 came from a review of the containment and statistics additions, and each
fix is now in the specification and the RTL. Row 35 was found by the
exactly-once proof and row 36 by reading the timeout rule against the egress
credit, and both fixes are in the specification and the RTL. Rows 41 to 48
concern port ganging. Rows 46 and 47 were found by top-level tests written
against the specification, and row 48 by reading the ingress. Rows 49 to 53
concern plane spraying, residence stamping and congestion marking.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A multicast packet arrives after one of its outputs is disabled. If
       it were dropped unwritten, the counts of every crosspoint it was
       charged to would never advance, and flows to healthy outputs starve.
     - Credit leak, hang
     - A header that still maps to a region and word count is written with a
       discard mark and discarded at every head with its count. Only headers
       that cannot be charged are dropped unwritten.
     - ``test_header_disabled_output`` (unicast to a disabled output),
       ``test_header_checks`` (a marked multicast packet),
       ``test_multicast_disabled_output`` (multicast to a disabled output)
   * - 2
     - A link reset clears an ingress FIFO write pointer while charged
       packets are still inside, and egress credits held by the scheduler
       never return.
     - Credit leak, corruption
     - Every async FIFO belongs to the core reset in both halves. The link
       reset touches framing and handshakes only, and accepted words are
       written.
     - ``test_link_reset``
   * - 3
     - After a core reset, stale words in the link halves are parsed as a
       header, and stale credit words give the reset adapter wrong counts.
     - Corruption
     - The core reset clears every FIFO in both domains and the ingress
       framing, and the sideband stays silent during it.
     - ``test_core_reset``
   * - 4
     - An output disabled at once stops the scheduler inside a packet that
       egress has started, leaving a gap or a missing ``tlast``.
     - Egress gap, hang
     - The disable takes effect at the column's next packet boundary.
     - ``test_output_disable_live``, ``test_output_disable_stuck``,
       ``test_stuck_output_drain``, egress gap proof (``make formal``)
   * - 5
     - After a credit violation or an input disable, nothing short of a core
       reset brings a row and its adapter back in step.
     - Row outage
     - The row drain is the one quiesce operation, shared with repartition.
     - ``test_repartition_drain``, ``test_input_disable``,
       ``test_recover_protocol``, ``test_recover_credit_violation``
   * - 6
     - An untagged progress value makes the scheduler gate an older
       cut-through packet on a newer packet's progress, so it waits forever
       or reads unwritten words.
     - Hang, corruption
     - Packets carry a tag, and the export gives the open packet's tag and
       words beside the last completed packet's tag and final length.
     - ``xp_cut_through`` (export checked against the model every cycle),
       ``os_cut_through`` (no read before the export shows the word),
       pipeline model (``make model``), cut-through and progress proofs
       (``make formal``)
   * - 7
     - A timeout request that crosses a grant makes the scheduler discard the
       next packet, which never timed out and may still be open.
     - Loss, corruption
     - The request carries the head's tag and is honoured only for a
       matching head that is not chosen. An open packet is never discarded.
     - Pipeline model (``make model``), ``test_hol_timeout`` (heads released
       around their timeout), order and exactly-once proofs (``make formal``)
   * - 8
     - With several descriptors in one RAM row, a read of that row during a
       write to another descriptor gives an undefined result.
     - Corruption
     - Descriptors are now one per entry, indexed per packet. The wrapper
       still defines a read during a write as old data and asserts it, and
       the crosspoint never reads a descriptor in its write cycle.
     - ``mcq_ram_1r1w_check``, bound in every RTL test that contains the
       wrapper, ``test_one_word_burst``
   * - 9
     - One flipped length bit in an unprotected descriptor misframes every
       later packet of the class with no error seen.
     - Silent corruption
     - Descriptors carry SECDED. A single-bit error is corrected and
       counted, a double-bit error raises the interrupt.
     - ``xp_descriptor_ecc``, ``xp_descriptor_padding_syndrome``,
       ``test_ecc_desc_single``, ``test_ecc_desc_double``
   * - 10
     - A 4-entry credit FIFO cannot carry one word per link cycle across its
       pointer synchronizers, so sweeps run slower than planned.
     - Target miss
     - The credit FIFO has 8 entries.
     - ``test_credit_loss_four_classes`` at 32 ports (``make measure``),
       whose limit of 64 link cycles is two sweeps of 32 groups, and
       ``test_sideband_rate``, which checks one word in every link cycle and
       the sweep order under load
   * - 11
     - The credit round trip was not defined and the switch's own share was
       not added up, so 10-word packets in one flow miss 99%.
     - Target miss
     - The round trip runs from free to the next write, 96 link cycles, with
       a switch share budget of 24 and an adapter delay of 72 in the tests.
     - ``test_credit_loop``, ``test_permutation_max``,
       ``test_permutation_random``
   * - 12
     - With load counted in bytes, random 32 to 320 byte packets at 95% fill
       more than 100% of the word slots, so no switch meets the target.
     - Target unmeasurable
     - Load and line rate are counted in word slots.
     - ``test_uniform``, ``test_permutation_max``,
       ``test_permutation_random``
   * - 13
     - An 8-bit check code passes about one corrupted word in 256, so bad
       counts are accepted and the adapter frees space that is not free.
     - Data loss
     - The credit word carries a CRC-16.
     - ``test_credit_loss``
   * - 14
     - Measured against its own arrivals, an output at 95% load can fall
       short of 99% over 20,000 cycles by chance, even in an ideal switch.
     - Target unmeasurable
     - Offered load is what an ideal output-queued switch delivers from the
       same arrivals over the same window.
     - ``test_uniform``
   * - 15
     - With one column per credit word, a full sweep in four-class mode takes
       up to 64 words, and a count whose healing word is lost too takes 128.
     - Target miss at the limit
     - Words carry a group of four counts and the sweep gets at least every
       other word, so loss heals within 16, 32 or 64 link cycles. The
       128-cycle double loss in four-class mode is a known limit.
     - ``test_credit_loss``, ``test_credit_loss_two_classes``,
       ``test_credit_loss_four_classes``
   * - 16
     - A link error in the header moves the mask or class to crosspoints that
       were never charged. Counts advance where they should not, and the
       charged crosspoints never return their space.
     - Credit leak, refused packets
     - A header CRC is checked before the row broadcast. A failed check drops
       the packet unwritten as a protocol error and raises the interrupt.
       Recovery is a row drain and an adapter reset.
     - ``test_header_checks``, ``test_header_crc_corruption``,
       ``test_recover_protocol`` (recovery)
   * - 17
     - An output is disabled while its egress is stuck. The packet in
       progress never finishes, packets behind it never free, and a drain
       of its row never ends.
     - Row hang
     - The scheduler completes the packet's remaining commands without
       egress credit, the reader drops the words, and the packet is freed
       and counted. The egress port ends its open packet with an errored
       filler word when ``tready`` returns.
     - ``test_stuck_output_drain``, ``test_output_disable_stuck``
   * - 18
     - A double-bit descriptor error stops a crosspoint that has a packet
       half sent, so egress sees a gap and the whole output hangs.
     - Output hang, egress gap
     - The error stops only further pushes from that crosspoint. Commands
       for packets already pushed are still served.
     - ``xp_descriptor_ecc`` (pushed packets served, no later push),
       ``test_ecc_desc_double``
   * - 19
     - A repartition applies new regions while packets charged under the old
       ones wait at the port or are still on their way to the crosspoints,
       so they are dropped or written into the wrong region.
     - Packet loss, credit leak
     - The adapter is stopped first and the ingress keeps accepting. The
       drain reports empty only when the ingress FIFO, row bus, every
       crosspoint of the row and the departure path are empty and stay
       empty for a confirm window with the port held, and the ingress
       restarts only on a resume command.
     - ``test_repartition_drain``, ``test_repartition_load``,
       ``test_drain_light_traffic``, ``test_drain_under_arrivals``,
       ``test_drain_idle``, ``test_drain_link_reset``
   * - 20
     - A core reset hits an ingress inside a packet. The reset adapter never
       sends the tail, so the next packet it sends is discarded as that tail
       and its credit is lost.
     - Packet loss, credit leak
     - The core reset clears the ingress framing, and the first word
       accepted after it starts a packet. The adapter and its link transmit
       path are flushed with the core reset.
     - ``test_core_reset``, ``test_core_reset_mid_packet``
   * - 21
     - After a class mode change, old credit words still in flight are read
       in the new packing, and the adapter frees packets that are still
       buffered.
     - Data loss
     - Every credit word carries the row's mode and an epoch bit that
       toggles when new row settings are applied. The adapter ignores words
       that do not match its setting.
     - ``test_credit_word_fields`` (mode and epoch fields),
       ``test_repartition_load``, ``test_drain_idle_commit`` and
       ``test_epoch_back_to_back`` (epoch change)

Rows 22 to 25 were found by the protocol models in ``model/`` before the
crosspoint and scheduler RTL was final.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - A class 1 packet is chosen while its timeout request is in flight.
       Fifteen packets of other classes later, the next class 1 packet has
       the same tag, sits at the window head and is discarded in its place.
     - Loss
     - A request is honoured only when no packet of that crosspoint and
       class is in a next register, the current packet or the previous
       command.
     - Pipeline model (``make model``), ``test_hol_timeout``, order and
       exactly-once proofs (``make formal``)
   * - 23
     - The done tag resets to 0, so the first packet after a reset, pushed
       early in cut-through, is taken as complete with no words.
     - Column hang
     - The done tag resets to all ones.
     - Pipeline model, ``test_ct_first_packet``, progress proof
       (``make formal``). The crosspoint bench does not check the reset value
       of the done tag
   * - 24
     - A packet pushed early completes while its push is still on the bus.
       The done export moves on to the next packet before the scheduler
       holds an entry to match it, and the packet is never seen complete.
     - Column hang
     - The export is delayed to line up with the push path, and every
       unfinished entry, including a push arriving that cycle, compares its
       tag with the done export every cycle.
     - Pipeline model, ``os_cut_through``, ``test_ct_short_after_long``,
       progress proof (``make formal``)
   * - 25
     - Two row drains run back to back while the sideband is held off. A
       credit word from two drains earlier carries the current one-bit epoch
       and is taken as the adapter's base.
     - Credit error
     - The next drain of a row starts only after the adapter has accepted a
       word of the current epoch.
     - Credit model (``make model``), ``test_epoch_back_to_back``

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 26
     - Row 3 is recovered from a credit violation without a commit, so its
       epoch does not toggle. A credit word built before the last departure
       still waits in the credit FIFO or in the adapter's 72-cycle delay when
       the adapter is reset, so the adapter takes a stale count as its base
       and later overfills crosspoint (3,7). With a short delay, a packet
       sent before any word of its group arrives is folded into the base and
       its words never return.
     - Corruption, credit leak
     - The epoch toggles at the end of every drain, with or without a
       commit, and ``ROW_EPOCH`` shows it. You give the adapter the epoch
       read there, and the adapter sends to a crosspoint only after it has
       taken a base for that crosspoint's group in the new epoch.
     - ``test_drain_no_commit`` (credit backpressure),
       ``test_no_commit_long_delay`` and ``test_no_commit_short_delay``
       (sideband held off, credit delays of 72 and 0),
       ``test_epoch_back_to_back``
   * - 27
     - The row apply pulsed one cycle before ``DRAIN_STATUS`` rose. A
       ``ROW_COMMIT`` written in that cycle stayed pending although the
       status showed the row drained, and a resume written in it met a row
       already counted as held, so the commit was applied and the epoch
       toggled. Software then gives the adapter the wrong epoch.
     - Hang (row without credit)
     - The apply, the epoch toggle and the status bit are one registered
       step in ``mcq_cfg`` that also sees the APB writes of that cycle. A
       commit written in the last cycle before the status shows is merged
       into the drain end. A resume written in that cycle cancels the drain,
       and a go restarts the confirm window.
     - ``test_drain_end_race`` (each write swept across the end, one core
       cycle at a time), ``test_resume_meets_drain_end`` (adapter kept in
       step by ``ROW_EPOCH`` alone)
   * - 28
     - Output 9 is held with a packet waiting for egress credit. The class 1
       head of crosspoint (0,9) sits in a next register and requests a
       timeout, but a request was honoured only against the window head, so
       the packet was never discarded and the one behind it never aged. A
       chosen class 0 packet of (0,9) hid the heads of classes 1 to 3 the
       same way.
     - Hang, target miss against the T x 1,024 bound
     - A packet counts as chosen once its first word is read, or while it is
       the next to start with no packet of its output in progress. A
       matching request is honoured against a next register that does not
       hold the chosen candidate, and the crosspoint exports one request per
       class.
     - ``test_hol_timeout_stalled_egress``, ``os_timeout_stalled_egress``,
       ``os_timeout_chosen_class0``
   * - 29
     - Column 3 is committed with ``COL_QUANTA`` of 0x2800_2828. Class 2 at
       output 3 never gains deficit, so its packets never leave.
     - Hang
     - A column commit with a quantum of 0 for class 1, 2 or 3 is refused
       with ``s_apb_pslverr``, and the column keeps its settings.
     - ``test_column_commit_checks``
   * - 30
     - ``ECC_INJECT`` is armed for (2,5), and that crosspoint corrupts a word
       in cycle t. A new arm written in t+1 is cleared by the done pulse of
       the old one, so it reads 0 and corrupts nothing. If the new arm keeps
       column 5, the arm never falls and the test waits forever.
     - Unverifiable
     - Each arming write toggles a generation bit that goes to the
       crosspoints beside the arm, and a crosspoint re-arms when it changes.
       The arm bit ignores a done pulse in the cycle after an arming write,
       which can only come from the earlier setting.
     - ``test_ecc_inject_rewrite``, ``xp_inject_rearm``,
       ``test_inject_rearm``
   * - 31
     - Column 4 runs cut-through at threshold 1, and a double-bit descriptor
       error is injected for (1,4) while a packet is open. The flipped
       descriptor is never read, because a descriptor is read only to push a
       complete packet, so no count, cause or stop follows.
     - Unverifiable
     - The specification states that a descriptor error is found only when
       the descriptor is read for a push.
     - ``xp_inject_desc_cut_through``
   * - 32
     - Egress port 3 has sent 4 words of a 10-word packet when both resets
       are asserted in the same cycle. The core reset rule ends the packet
       with a filler word, which the restarted receiver outside takes as a
       stray one-word errored packet.
     - Unverifiable
     - No egress port sends a filler word when ``link_rst_n`` is asserted
       during the core reset. Either reset clears the egress framing, and
       no port moves a word until both are released.
     - ``test_both_resets``, which runs the release order drawn from its
       seed and then the other one
   * - 33
     - A unicast packet passes the header checks and is refused by its
       crosspoint, but ``IN_PKTS`` was defined by the crosspoint write while
       its event comes from the ingress. A packet ended by the stuck-egress
       filler leaves with ``m_axis_tuser`` and had no event for
       ``OUT_POISONED``.
     - Unverifiable
     - ``IN_PKTS`` counts the packets that pass header rules 3 and 4.
       Packets ended by a filler word are not counted in ``OUT_POISONED``.
     - ``test_credit_violation_stats``, ``test_stuck_output_drain``,
       ``test_filler_not_poisoned``
   * - 34
     - No outcome was given for a write to a read-only address, a go in
       ``DRAIN_CTRL`` for a row of ``NUM_PORTS`` or more, a refusal at a
       drain end that meets a clear of the same ``COMMIT_ERROR`` bit,
       ``HOL_TIMEOUT`` committed to 0 while a request stands, or a forwarded
       access in its wait states at a core reset.
     - Unverifiable
     - *Requests that meet* gives each outcome. The write is ignored with no
       side effect, the go gets ``s_apb_pslverr``, the ``COMMIT_ERROR`` bit
       stays set, no discard is issued after the second cycle that follows
       the commit, and the access is lost and completes with no error.
     - ``test_read_only_writes``, ``test_counter_writes_ignored``,
       ``test_drain_idle_commit``, ``test_drain_end_race``,
       ``xp_timeout_turned_off`` (crosspoint alone),
       ``test_hol_timeout_commit_zero``,
       ``test_core_reset_forwarded_access``
   * - 35
     - A cut-through packet of a drained row or a disabled output is cut
       short by link loss, and its close arrives in the cycle in which the
       scheduler starts to discard it. The discard carried the declared words
       of the early push, so the crosspoint freed words of the next packet.
     - Corruption, credit leak
     - A discard that starts in the cycle of the close takes the final
       length of the close, as a read that starts in that cycle already did.
     - Exactly-once proof of ``make formal``, ``mcq_xpoint_ledger_check``
   * - 36
     - A column that reads a word in every core cycle leaves no idle command
       slot, and a timed-out head waited for one without a stated limit.
     - Unverifiable
     - Reads need egress credit, which returns at the link rate, so a free
       slot comes within 137 core cycles. *Containment* in the interface
       states the limit L of 192 core cycles plus 16 for every other
       discard.
     - ``os_timeout_limit``, ``test_hol_timeout_saturated``
   * - 37
     - The head-of-line tick of ``mcq_contain`` and the injection settings of
       ``mcq_stats`` each left one register and reached every crosspoint of
       the switch, so the top missed the core clock by 4,404 ps before
       placement.
     - Timing miss
     - Each column registers the tick and the injection settings once before
       its crosspoints. The tick reaches the crosspoints one core cycle
       later. ``mcq_stats`` ignores a done pulse in either of the two cycles
       after an ``ECC_INJECT`` write, because the crosspoints see the write
       one cycle later than before.
     - ``make synth``, ``test_ecc_inject_rewrite``, ``test_ecc_data_single``,
       ``test_hol_timeout``
   * - 38
     - A commit or ``DRAIN_CTRL`` write whose go byte is not written, with a
       set go bit and an index of ``NUM_PORTS`` or more on ``s_apb_pwdata``,
       got ``s_apb_pslverr``, and a go whose index byte was not written took
       the index from the unwritten byte.
     - Unverifiable
     - A command reads its go bit and index through the strobes. An unwritten
       byte counts as zero (*Registers* in the interface).
     - ``test_command_strobes``
   * - 39
     - A gap inside a packet that the ingress drops unwritten (a disabled
       input or a header check), or among the extra words of a packet that
       ran past its declared length, counted the packet in ``IN_LINK_LOSS``
       and set the ``LINK_LOSS`` cause, although no filler word closed it.
       An overlong packet was then counted twice.
     - Wrong statistics
     - The ingress reports a link loss only for a packet that is open in its
       crosspoints when the gap comes, or that an input disable closes.
     - ``test_gap_disabled_input``, ``test_gap_protocol_drop``,
       ``test_gap_after_length``
   * - 40
     - A read word with a single-bit error in one lane and an uncorrectable
       error in another was counted both as corrected and as uncorrectable,
       and set both causes.
     - Wrong statistics
     - A word counts as corrected only when no lane is uncorrectable.
     - ``test_mixed_lanes`` and ``test_random_errors`` of the column reader
       bench

Rows 41 to 45 came from a review of port ganging before its RTL was written,
by a reader given only the requirements and the architecture plan.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 41
     - Lanes 1 to 3 carried only the words of a packet that fell on them and
       were matched to packets by the header's length. An early ``tlast`` on
       lane 2 made it take the next packet's word, and from then on lane 2
       delivered words of the packet after, with no error, until a reset. A
       wrong header length, a link reset with skewed lanes or a stalled lane
       did the same.
     - Silent corruption
     - Every lane carries one AXI4-Stream packet of exactly S words per gang
       packet, padded by the adapter, and is framed by its own ``tlast``. A
       lane discards nothing after an early ``tlast`` or a link reset, and
       up to its ``tlast`` after a gap. Missing words become errored filler.
     - ``test_gang_lanes`` (each lane event on each lane in turn, a wrong
       header length, a link reset with skewed lanes, each followed by
       packets checked word for word)
   * - 42
     - A gang is committed while port 0 sends to port 5. Column 5 is empty
       for a moment and the gang applies, and a packet checked a few cycles
       earlier lands in member crosspoint (0,5), which never pushes, so it is
       never read or discarded. A header checked just after the commit is
       dropped although its adapter charged it.
     - Corruption, credit leak
     - The change takes effect in two steps. Each row applies it to its
       header checks at its own packet boundary, and the group switches only
       when every row has done so and its rows and columns have stayed empty.
       Headers naming a pending group are protocol errors, and software moves
       every adapter off the group first.
     - ``test_gang_commit`` (commit and split of one group with every other
       port at full load, a packet naming the group timed on each cycle
       around the switch)
   * - 43
     - Beat-aligned packets with pads cannot carry 400 Gb/s of packet data.
       One-word packets fill a quarter of the lanes, 10-word packets 83% and
       the size mix about 79%, so four ports at full load into one gang fail
       a target counted in words.
     - Target miss
     - Packing packets across lanes was not taken, because the scheduler
       issues one packet per core cycle and packing needs a lane rotator and
       a packer at egress. A gang's line rate is one beat per link cycle, and
       load and throughput at a gang are counted in beats. The interface
       states the data rate of each size.
     - ``test_gang_traffic`` (fan-in, fan-out, permutation and mixed load,
       counted in beats, words reported too)
   * - 44
     - One egress lane of a gang has ``tready`` low for a cycle, and the
       other three lanes drop ``tvalid`` inside their packets. That is a
       gap, and a gang ingress downstream takes it as link loss.
     - Protocol violation, loss downstream
     - Each egress lane is an AXI4-Stream port of its own that starts with
       two of its words or its whole share and then moves on its own
       ``tready`` with no gap. The scheduler keeps an egress credit per lane
       and issues a beat only with a credit on every lane.
     - ``test_gang_egress`` (independent random ``tready`` on the four
       lanes, no gap on any lane, every packet whole)
   * - 45
     - A lane skew of 4 link cycles waits in the lock-step pop, and with the
       two-word start and the cross-lane registers a gang cut-through takes
       about 32.8 core cycles, over the 30 of the port target.
     - Target miss
     - Gang latency is counted from the link cycle in which the last word of
       the first beat is accepted, because no beat can be written earlier.
       Each of the four cross-lane steps is placed inside an existing stage.
     - ``test_gang_latency`` (every gang-to-gang and gang-to-port pair at
       32 ports, unloaded, lanes skewed and not)
   * - 46
     - A ``DRAIN_CTRL`` go naming a row of a group is checked in its setup
       phase, and the group's gang switch lands in that cycle. The row is a
       member by the write, so the go returns no error, drains nothing and
       never raises ``DRAIN_DONE``.
     - Lost command, software waits forever
     - ``mcq_cfg`` holds a switch of the named row's group in the setup
       phase of a ``DRAIN_CTRL`` write, so the command acts on the gang
       state it was checked against. ``mcq_contain`` starts its window
       again, and the drain then stops it.
     - ``test_gang_drain_at_switch`` (every row and command in the two
       cycles that hold the switch), ``a_gang_switch_held``
   * - 47
     - A link reset pulse of one or two link cycles ends before the
       synchronized reset starts, so a port takes a word after the release
       and the reset then cuts it, and a gang packet is lost.
     - Loss on a reset shorter than the synchronizer
     - The specification asks for a reset of at least eight cycles of the
       slower clock (*Resets* in *Memmingen-CICQ interface*). No RTL change
       can remove the case, because the synchronized reset starts only once
       the pin has been sampled.
     - ``test_link_reset_short_pulse``, an expected failure below the
       minimum width, ``test_short_reset_lane_ahead`` and
       ``test_short_reset_resend``, which pass below it, and
       ``test_link_resets_full_lane`` above it
   * - 48
     - A link reset lands within a few core cycles of a gang switch. Two
       lanes' FIFO pointer synchronizers resolve the write of the reset
       marker one core cycle apart, and the switch falls between them, so
       one lane takes its marker in port mode and another in gang mode. The
       lanes stay out of step, and a gang packet can take a word of an
       older lane packet with no error flag, or the row never goes idle.
     - Silent corruption or hang after a reset, recovered only by a core
       reset
     - A group switches only after 32 consecutive core cycles in which a
       core copy of the link reset, synchronized from the pin, is low, so
       every marker of a reset meets the four lanes in one mode
       (*Gang commit* in *Memmingen-CICQ interface*). In simulation the
       four synchronizers are alike and the case cannot be shown at the top
       level.
     - ``test_switch_held_by_link_reset`` (no switch while the reset is
       held), the ``mcq_contain`` bench and ``a_switch_link_reset`` (no
       switch while the reset is seen and for 32 core cycles after, cycle by
       cycle), ``test_link_reset_near_switch`` (traffic after a reset on
       every cycle around a switch). At the ports the reset markers keep a
       group busy for about 9 core cycles after the release, so the switch
       comes more than 32 core cycles after it with or without the hold,
       and only the bench and the assertion check the hold's end

The review also recomputed these and found them holding: the unloaded
cut-through latency (about 27 core cycles with clock phase), the class 0 bound
(about 47 core cycles), 8-bit counts against 128 packets per crosspoint,
four-class regions against the uniform load, the flop count and hierarchical
synthesis at full size, and the absence of any 32-bit add or multiply inside a
one-cycle loop at 450 MHz.

Rows 49 to 53 came from a review of plane spraying, residence stamping and
congestion marking before their RTL was written, by a reader given only the
requirements and the architecture plan. Rows 50 and 51 concern residence
stamping, and row 52 congestion marking.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 49
     - The sequence number lay in header bits ``[95:80]``, outside the header
       CRC. A link bit error turns sequence 37 into 45 on one plane in a
       cut-through column, and the packet leaves with ``tuser``. The
       destination skips 45, then drops or duplicates the good 45 that
       arrives on another plane, and 37 waits for the reorder timeout with no
       counter showing a loss. A double-bit ECC error in word 0 does the
       same.
     - Corruption
     - The plane and a 12-bit sequence sit in bits ``[63:50]``, under the
       CRC, and the switch never writes a bit of ``[79:0]``, so the
       destination can check the CRC again. An errored packet is skipped at
       once only when its header CRC checks, and otherwise is a hole that
       the reorder timeout closes.
     - ``test_planes`` (a sprayed flow with header bit errors injected after
       the CRC is made and with ECC injection into word 0, checked in order
       against the model), ``test_plane_check``
   * - 50
     - Residence was to equal the port-to-port time less a fixed offset.
       Sixteen one-word packets commanded before an egress hold of 100,000
       cycles carry about 20 cycles of residence but take 100,020 cycles
       port to port, and at full load the words ahead in the egress FIFO
       move the offset by 0 to 17 core cycles.
     - Target miss, unverifiable
     - Residence runs from arrival to the first word's read command, as
       ``MAX_RES`` does. The specification states the fixed offset (9 core
       cycles and 3 link cycles, plus one core cycle for a start on two
       words and one for an input gang), the crossing uncertainty (2 link
       cycles) and how a testbench measures the egress wait at the port. The
       test checks a bound: the port-to-port time less the offset less the
       residence lies between zero and the egress wait plus the
       uncertainty.
     - ``test_residence`` (the bound on every stamped copy:
       ``test_unloaded_pairs`` unloaded, ``test_uniform_load`` at 95% load,
       ``test_held_egress`` behind a held egress, ``test_gangs`` at input
       and output gangs with skewed lanes)
   * - 51
     - A 24-bit stamp wraps. An egress held inside a packet for
       2^24 + 5,000 core cycles (37 ms) leaves the packet behind it unable to
       time out, and on release it reads about 5,000 instead of 0xFFFF in
       the header and in ``MAX_RES``.
     - Wrong reported value
     - Each crosspoint counts its packets at every toggle of bit 22 of the
       24-bit time base, with three counts per class (held now, at the last
       tick and at the tick before), because a class frees in arrival order.
       A packet held at the tick before last reads 0xFFFF, and every younger
       packet is under 2^23 cycles plus a few old, so its 24-bit difference
       is exact. ``MAX_RES`` saturates too.
     - ``test_hold_past_wrap`` of the crosspoint and column reader bench
       (a packet held past 2^24 core cycles at the real stamp width, with
       younger packets behind it exact), ``xp_age_guard`` of the crosspoint
       bench, ``test_held_egress`` (a top-level hold that saturates),
       ``a_residence_saturated``
   * - 52
     - A column threshold in words marks nothing on rows whose class region
       is smaller. A threshold of 48 words marks a two-class row's 64-word
       region but never a four-class row's 32-word region, and a repartition
       changes which rows are marked.
     - Feature silently off
     - The threshold is a fraction of the row's region size in sixteenths,
       compared as held words x 16 against the threshold x region size.
     - ``test_marking`` (``test_class_thresholds`` with rows of one, two
       and four classes side by side, ``test_repartition`` across a
       repartition of one row), the crosspoint bench (``xp_mark_one_class``,
       ``xp_mark_two_class``, ``xp_mark_four_class``, ``xp_mark_boundary``),
       ``a_mark_rule``
   * - 53
     - A packet cut by link loss after cut-through began leaves errored and
       is counted nowhere as lost, while in store-and-forward the same
       packet is discarded at the head. Losses cannot equal a plane's
       discard and drop counters, and a test that counts both the ingress
       event and the discard counts the packet twice.
     - Unverifiable
     - Losses balance per output copy. Each copy is delivered good,
       delivered errored (``OUT_POISONED``) or discarded under one reason,
       exactly once, and packets dropped unwritten are counted per input
       (*Losses per output copy* in *Memmingen-CICQ interface*).
     - ``test_planes`` (one plane's output disabled and one plane's input
       link lost, in cut-through and store-and-forward, losses balanced per
       output copy)

Rows 54 to 56 came from a review of the congestion marking RTL against the
specification, by a reader who had no part in either, working cases through
the crosspoint, the column reader, the register block and the gang paths.
No functional fault was found in the RTL. The specification was changed for
rows 54 and 55, and the RTL for row 56.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 54
     - A port row sends to an output gang. The next packet of the class
       writes word 0 into the lane 0 column in one cycle and word 1 into
       the lane 1 column in the next, and a first-word read arrives in
       between. The lane 0 crosspoint counts two held words and the lane 1
       crosspoint one, so the claim that every crosspoint of a set would
       decide alike was false.
     - Wrong specification
     - Only the crosspoint that holds word 0 decides, and the specification
       says so instead of claiming that the slices agree.
     - ``test_marking`` (``test_gangs``), ``test_marking_load``
       (``test_gang_drained``), ``xp_mark_gang``
   * - 55
     - A crosspoint stopped by a descriptor double-bit error holds 17
       unpushed words, and a row drain with discard clears them with no
       discard command. The specification's held words still counted them
       and marked the next packet, while the crosspoint has freed them.
     - Wrong specification
     - Words cleared by a row drain leave the count with the clear.
     - Not tested at the ports; the crosspoint bench checks the clear
       (``xp_gang_stopped_clear``) with marking off
   * - 56
     - The threshold product is built from the command's class by five
       shifted adds and a rounding add in the cycle before the read. The
       command class of a gang member's column comes from the leader column
       through a multiplexer that drives all 32 crosspoints, and the review
       estimated the path at 1.3 to 3.6 ns against a 2.22 ns period.
     - Timing miss
     - ``make synth`` at 32 ports confirmed it: -374 ps in the column and
       -94 ps at the top. Each crosspoint now keeps one registered limit per
       class, built from the settings alone, and the command's class only
       selects one from the crosspoint's own command register. The column
       then has 373 ps and the crosspoint 764 ps.
     - ``make synth``, the crosspoint bench (``xp_mark_boundary``,
       ``xp_mark_setting_change``), ``test_marking_load``
       (``test_commit_mid_traffic``)

Rows 57 to 62 came from a reading of the reset paths, the constraints and the
synthesis flow against the specification and the requirements, and from a
review of the fix by a reader who had no part in it, working cases through
the RTL in simulation. The fixes of rows 57 to 59 are in the RTL and the flow,
and rows 60 to 62 changed the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 57
     - ``link_rst_n`` falls a few picoseconds before a ``link_clk`` edge
       while ingress port 0 moves word 3 of a 10-word packet with its FIFO
       write pointer at 7. The pin was ANDed into every port handshake, so it
       reached the FIFO pointer and entry enables and the framing flops
       through paths of different delay. Some flops take the word as moved
       and others do not, the binary pointer can become 5, 9 or 15 while its
       Gray copy holds 7 or 8, and the link reset keeps the torn pointer. The
       egress and credit read pointers tear in the same way.
     - Data corruption, credit loss
     - The pins reach only their synchronizers. ``mcq_top`` gates both
       halves of every port handshake with ``link_port_hold``, a link
       register of ``mcq_reset`` that is high exactly while ``link_rst`` or
       ``link_core_rst`` is. The ports now run until the reset takes effect,
       as *Resets* in *Memmingen-CICQ interface* states.
     - ``make elab`` (the reset pin fan-out check fails on the old RTL with
       the FIFO pointer, entry and framing flops of every port),
       ``test_reset_phase``, ``test_resets``
   * - 58
     - ``link_core_rst`` resets link-clock flops only, but no link port
       pattern of the constraints matched it, so the layouts of the ingress,
       the column reader and the credit unit timed it on the core clock,
       with setup as a clock crossing and no hold check.
     - Timing not signed off
     - ``link_core_rst`` is a link-clock port. The reset pins keep both port
       delays and have no timed path, because they reach only their
       synchronizers. The timing of a routed unit now reports setup and hold
       from every reset port at both corners and fails on one with no timed
       path, and the synthesis timing fails on a unit port that reaches
       flops of the other clock.
     - ``make pnr`` of ``mcq_ingress``, ``mcq_colread`` and ``mcq_credit``,
       ``make synth``
   * - 59
     - A synthesis run with the top at -1,808 ps and 48,545 failing
       endpoints ended with ``make synth`` passing.
     - Flow
     - ``make synth`` fails on a negative setup or hold slack at either
       corner, on a missing figure, and on a unit with less than a tenth of
       the core period as setup slack.
     - ``make synth``
   * - 60
     - ``core_rst_n`` falls while ``m_credit_tready`` is high. The credit
       port sends two more words in the cycles before the reset takes
       effect, which carry the counts from before it. An adapter restarted
       at the pin fall takes them as departures and later overruns the
       crosspoints.
     - Wrong specification
     - *Core reset* requires the adapter to ignore sideband words from the
       fall of ``core_rst_n`` until the release.
     - ``test_reset_phase`` (``test_core_reset_phases``)
   * - 61
     - Only ``core_rst_n`` is asserted at power-up. The egress port register
       is not reset by the core reset alone, so ``m_axis_tvalid`` can be
       unknown after the core reset ends.
     - Wrong specification
     - *Resets* requires both inputs asserted together at power-up.
     - ``test_reset_phase`` (``test_power_up_reset``), ``make gate``
   * - 62
     - A ``core_rst_n`` pulse of 1,500 ps is sampled by one link edge.
       ``link_core_rst`` rises and falls before ``core_rst`` rises, so the
       link half of an egress FIFO leaves reset with its read pointer at 0
       while the core half still holds its write pointer, and the port sends
       delivered packets again.
     - Outside the specification
     - *Resets* states that a pulse below the minimum width is outside the
       specification and what it can do. No RTL change was made.
     - Not tested; listed in the known issues

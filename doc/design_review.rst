Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the
plan. They worked concrete cases through it and reported faults they could show. A second
reading of the plan added the cases R-1 to R-5. The later change that cut the TMR cost (parity
on registers rewritten every cycle, one copy of output ownership) and registered the APB response
was reviewed the same way before it landed, which added R-6 to R-10. The protection rule
(held header under parity, disagreement pairs joined over the block) was reviewed after it was
written and before it landed, which added R-11 to R-15. Each row gives the failing case, its
severity, the fix and the test or run that covers it. The plan of the dual-network interface was
reviewed the same way before its RTL, which gave DN-1 to DN-5, and its specification again while
the RTL was written, which gave DN-6 to DN-16. The protocol models found DN-17 to DN-20. DN-21 and DN-22 were found by reasoning about upsets of the
aging counts, the second while the first was fixed. The fix of DN-21 was read by a reviewer who
had no part in it. The plan of the payload EDAC controller was reviewed the same way before its
RTL, which gave ED-1 to ED-5, and its specification again while the RTL was written, which gave
ED-6 to ED-16. ED-17 was found by a reviewer who read the RTL against the specification. EDAC
test names are modules and functions under ``dv/edac/tests``, the proof tasks are described in
``formal/README.rst`` and the protocol model in ``formal/murphi/README.rst``. Test
names of the interface are modules and functions under ``dv/dn/tests`` and ``dv/dn/sys``, and
the protocol models are described in ``formal/murphi/README.rst``. Test names are cocotb test functions under
``dv/tests`` unless another bench is named.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - High
     - Input 3 forwards a packet to a slow output 5 while the next packet's path-7 header is
       decoded. Granting port 7 at once gave input 3 two outputs, and the tail of the first
       packet could go to port 7.
     - The next request joins the wait list only after the previous end marker has left the
       input. Decode and lookup still overlap. The crossbar writes an output only from its owner.
     - ``test_dr1_back_to_back``, top-level assertion that an input owns at most one output
   * - DR-2
     - High
     - Input 3 times out while codec 5 holds ready low. The output stayed owned by input 3, so
       its next pop could land where the EEP belonged.
     - Abandon makes the output closing in the same cycle. It writes EEP when it has room and
       is released then.
     - ``test_dr2_timeout_with_queued_packet``, ``test_timeout_ready_low``
   * - DR-3
     - High
     - Output 5 holds the tail of a finished packet when its link drops. Without a flush the far
       end sees a stray packet; with "drop until end marker" the next packet was eaten whole.
     - On link loss the output always flushes. It drops characters only if it is owned at that
       moment, until the owner's end marker. A closing output drops its EEP and is released.
     - ``test_dr3_stale_tail``, ``test_dr3_owned``, ``test_dr3_closing``,
       ``test_output_link_loss``
   * - DR-4
     - High
     - Port 5 disabled, a path-5 packet arrives (or a cleared table entry, or a command that
       disables its own reply port). The request waited for ever with the timeout off.
     - The effective mask is the mask AND the enables, without port 0 for replies. An empty mask
       is an invalid destination. A disable that empties a waiting mask withdraws the request.
     - ``test_disabled_ports`` (also a command that disables its own reply port),
       ``test_disable_while_waiting``
   * - DR-5
     - High
     - A timeout withdrew input 3 in the cycle the select stage registered it, and the grant
       stage still granted a port to a discarded packet. A list position in the select register
       moved the grant to another input under compaction.
     - The select stage registers the input index. The grant stage grants only a slot still
       valid. Withdrawn entries are excluded from selection. No withdrawal or new lookup while a
       lookup is in flight.
     - ``test_dr5_timeouts_on_one_tick``, ``test_grant_race``, allocator bench
       ``test_withdraw_stages``, allocator assertions
   * - DR-6
     - Medium
     - Inputs 1 and 2 send back-to-back high-priority packets to port 5 and input 3 a
       low-priority one, which was never granted.
     - Aging promotes waiting low-priority requests (see R-3).
     - ``test_dr6_low_priority_not_starved``, ``test_low_priority_bound``, allocator bench
       ``test_aging``
   * - DR-7
     - Medium
     - A scrub read or a configuration table access pushed an idle-router lookup back a cycle,
       giving 9 cycles to the first character.
     - Lookups have first call on the RAM. Other accesses that waited 16 cycles go first once. A
       lookup racing a write gets the whole old or the whole new entry.
     - ``test_latency``, ``test_table_write_race``, routing table bench
       ``test_idle_lookup_not_delayed`` and ``test_wait_bound_under_lookups``
   * - DR-8
     - Medium
     - The plan's list of protected bits came to about 1,050 bits, so TMR would add about 28 %.
     - Slot masks use parity with re-request, fairness pointers are not triplicated, state held
       twice is held once, and the specification keeps a table of protected bits per unit.
     - ``make synth`` cell report, ``test_upset`` slot-mask flip
   * - DR-9
     - Low
     - After a grant of port 5 the select stage still saw port 5 free and chose a request that
       could only use it, wasting the next grant cycle.
     - The port being granted is masked out of the select stage's free vector.
     - ``test_dr9_distinct_ports``, allocator bench ``test_one_grant_per_cycle``
   * - DR-10
     - Low
     - Last count 5, and in one cycle port 2 presents 9 and port 6 presents 6. Taking the lowest
       port dropped the in-sequence code.
     - Every code presented is compared. The lowest-numbered in-sequence code is forwarded.
     - ``test_timecodes``
   * - DR-11
     - Low
     - The plan quoted about 3 idle cycles between an input's packets. At full rate with a
       4-entry buffer it is 4.
     - Figure corrected. About 97 % is expected for 0 to 300 byte packets.
     - ``test_group_busy``
   * - R-1
     - High
     - An upset clears the flag of a buffered EOP. The receive side has already paired the next
       header with the next packet, so every later packet of the input leaves with its
       predecessor's header.
     - The flag bit of every input and output buffer entry is triplicated.
     - ``test_upset`` (sweep over the flag replicas of an input and an output buffer)
   * - R-2
     - High
     - A port disable or a slot parity failure meets the grant of the same request. The input
       discarded its packet while owning the output, which then stayed owned until reset.
     - A grant wins over every removal of the same slot in the same cycle, and the packet is
       forwarded normally.
     - allocator bench ``test_disable_invalid`` (disable in the grant cycle),
       ``test_slot_mask_upset_races`` (mask upsets around the grant), allocator assertions
   * - R-3
     - Medium
     - The oldest low-priority request waits for a down port, so the aging count never moves,
       and a second low-priority request is starved by high-priority traffic.
     - Grants to high-priority requests are counted while any low-priority request waits. At
       the limit every waiting low-priority request is promoted, keeping its age.
     - ``test_low_priority_bound``, allocator bench ``test_aging``
   * - R-4
     - Medium
     - A link-error pulse with the link still up cut a packet on the wire and then let the next
       packet join it into one good packet at the far end.
     - The interface states that a link-error pulse is followed by link-up low, so the codec
       restarts the link. The router treats the pulse as a link loss. The top level asserts
       the rule and the codec model follows it.
     - top-level assertion, ``test_links_under_traffic``
   * - R-5
     - Low
     - An upset of an unprotected pointer takes it out of range (a scrub index above 223, a
       rotation pointer above 16), so the scrubber reads unwritten words or a search never
       advances.
     - The table's pointers are treated as 0 when out of range. The allocator's rotation
       pointers are held as port masks, for which every value is legal.
     - routing table bench ``test_pointer_upsets``
   * - R-6
     - High
     - Input 3 is selected for port 5 in cycle t and a port disable (or a slot-mask upset) empties
       its mask at the end of t. The grant of t+1 reaches the input in t+2, but a withdrawal
       decoded combinationally from the slot would reach it in t+1, so the input dropped the
       packet while port 5 became owned by it.
     - Grant, invalid and retry stay registered. They are held for one cycle in the spare codes
       of the emptied slot, written at the same edge as the ownership, and the grant wins.
     - allocator bench ``test_disable_invalid``, ``test_slot_mask_upset_races``,
       ``test_parity_upsets``
   * - R-7
     - High
     - Input 3 times out on output 5 while codec 5 holds ready low, and is granted output 7 for
       its next packet. If the crossbar decoded a closing output as still selected by its last
       owner, input 3 would write both outputs.
     - Ownership is one code per output, and a closing output carries no owner index, so the
       crossbar selects nothing for it.
     - ``test_dr2_timeout_with_queued_packet``, top-level assertions that an input owns at most
       one output and keeps it until its end marker or abandon
   * - R-8
     - Medium
     - Reset falls between the setup and access cycles of an APB transfer from a master that is
       not reset with the router. With a transfer started only in a setup cycle, PREADY never
       rises and the master waits for ever.
     - An access cycle that finds no answer pending offers its transfer again, so it completes
       one cycle later. This adds no path from ``apb_req_i`` to ``apb_rsp_o``.
     - ``test_reset_mid_apb_table`` (reset while a table access waits),
       ``test_reset_mid_apb_register`` (register reads and writes, unmapped addresses among
       them, from a master outside the reset: setup before the reset with the access held
       through it, setup in the last reset cycle, setup in the first cycle after it)
   * - R-9
     - Medium
     - A command table write waits in the single staged slot behind lookups, and an APB
       table read is set up two cycles later. Either the APB request overwrote the staged write
       or it was lost and PREADY never rose.
     - An APB table request waits while a command's table request is staged, and the other way
       round. The interface states the order.
     - ``test_apb_and_command_race`` (the APB setup swept from 7 cycles before to 13 after the
       command's end, on registers and table entries)
   * - R-10
     - Medium
     - An ``rx_ready_o`` decoded from the voted state is high in the reset state (receive idle,
       buffer empty), so every input would take a character during reset.
     - The buffer's fill register resets to all zeros, which reads as not ready, and leaves it
       at the first edge after reset.
     - the testbench's reset check in every test (control outputs low while ``rst_ni`` is
       low), ``test_command_after_reset`` (headers offered during reset are taken after it),
       gate-level ``test_gl_reset`` from X
   * - R-11
     - Medium
     - The held header is upset at the edge before the cycle in which the lookup arbiter picks
       the input. If only the registered failure mark stopped the request, the flipped byte
       would become the RAM address and the packet would be misrouted. If the strip bit were
       set only from a lookup's delete bit, a header never looked up would not be found queued,
       and one upset would discard the packet.
     - The parity check gates the lookup request in the cycle it fails. The strip bit is set at
       decode for every logical header and cleared only by a lookup whose entry keeps the
       header. The design notes state both.
     - ``test_held_header_upset`` (160 flips, at least 40 of them while a lookup waits, every
       packet exact), input-port assertion that a lookup is held until its grant unless the
       header failed
   * - R-12
     - Medium
     - A held packet's EOP is in, so ready is low. If ready read the held header, its failure
       mark could raise ready, and a second header would take the input's one slot.
     - ``rx_ready_o`` is decoded from the voted receive and request states only, as before. The
       design notes now say so.
     - ``test_held_header_upset``, input-port assertion that no second header is taken while
       one is held
   * - R-13
     - Medium
     - SCRUB_PERIOD resets to 1024, a single set bit. One flip gives 0, which stops the
       scrubber until software writes the register, and single-bit table upsets then pile up
       into uncorrectable ones.
     - A scrub period that fails its check takes its reset value at the next edge and is
       counted. A write in the same cycle wins.
     - ``test_scrub_period_upset``, ``test_parity_sweep``
   * - R-14
     - Low
     - The rule said that no single upset alters a packet, but a flip in an input or output
       buffer's character data does, uncounted. The lookup answer register and the fault
       manager's registered pair signals were in no class.
     - The rule is stated for control state, and data is said to be unprotected. Both
       registers are classed as data with their reasons.
     - none, a change of the design notes
   * - R-15
     - Low
     - The class table puts the slot masks under parity, but the protected-bit table leaves
       their 17 parity bits out of its total.
     - The protected-bit table says that it counts what the TMR build adds, and that the slot
       masks carry parity in both builds.
     - none, a change of the design notes
   * - DN-1
     - High
     - X sends a 300-byte packet and both copies reach R a few cycles apart. If receiver B waited
       on A's delivery, network B backed up to X, whose lockstep fork stopped copy A too, and A's
       delivery never ended. With two sources and opposite orders the host port itself deadlocked,
       broken only by a timeout.
     - The receive side is store-and-forward into a buffer per network and the verdict is taken at
       EOP. A twin is rewound, a copy cut by EEP is discarded whole, and no receiver waits on the
       other. Copies longer than the buffer are discarded and counted.
     - ``test_rx.test_long_overlapping_copies`` (timeout off), the protocol model's deadlock check,
       ``test_system.test_system_link_drops``
   * - DN-2
     - High
     - The aging period is set to 50,000 packet times of X. An orphan tag inserted just after an
       aging step lives nearly two periods, so X's sequence comes round and R drops a new packet as
       a twin.
     - The integrator rule bounds several maximum aging periods, not one, against 65,536 packets
       (see DN-7).
     - protocol model variants with a small sequence space, ``test_rx.test_sequence_wrap_receive``,
       ``test_wrap.test_sequence_wrap_transmit``
   * - DN-3
     - High
     - X is reset. Its quiet time counted its own reset-default aging period, shorter than R's
       programmed one, or a copy still in the network is inserted at R after the reset, and X's new
       packet 0 is dropped as a twin.
     - AGE_PERIOD is clamped to a build-time maximum, and the quiet time is three maximum aging
       periods, counted in aging ticks of a fixed number of cycles.
     - ``test_tx.test_quiet_time``, protocol model variants without the quiet time and with two
       periods
   * - DN-4
     - High
     - R is reset while the twin of a packet it delivered is still in network B. The empty filter
       lets the twin through, and the host gets the packet twice.
     - Stated as the behaviour of a receiver reset. The packet keeps its tag so software can
       recognise it.
     - ``test_rx.test_receiver_reset_between_twins``, protocol model
   * - DN-5
     - Medium
     - Back-to-back empty packets: the host gives 2 characters and each network carries 5, so host
       transmit cannot run at one character a cycle.
     - The targets are one character a cycle within a packet, and the per-packet overhead is
       measured and stated.
     - ``test_perf.test_throughput_and_overhead``, ``test_tx.test_header_latency_and_rate``
   * - DN-6
     - High
     - K = 4 with insertion into the first free entry from a pointer. After two twins free entries
       and two new tags fill them, a full filter evicts a tag whose twin is 3 commits away, fewer
       than K, while an older orphan stays, and the twin is delivered twice.
     - Insertion is a ring: every miss writes the entry at the pointer, which moves on by one, so
       an entry is replaced only after K later insertions. EVICTIONS counts a replaced valid entry.
     - ``test_rx.test_filter_full_and_eviction``, ``test_rx.test_eviction_next_cycle``, protocol
       model variant with the first-free rule
   * - DN-7
     - High
     - The wrap rule asked for two periods against 65,536 packets and ignored transit. An old tag
       inserted after 0.9 periods of transit lives to 2.9 periods, and a new packet with the same
       sequence number after 2.1 periods is dropped.
     - The rule asks for three maximum aging periods, two of lifetime and one of transit, below
       65,536 packets of the fastest source.
     - protocol model variant with transit
   * - DN-8
     - High
     - R is built with AgeMax 255 and X with AgeMax 63. X's quiet time does not cover R's lifetime,
       and X's new packet 0 is dropped at R after a reset.
     - Every interface of a network is built with the same AgeMax and AgeTickCycles and runs on the
       same clock. BUILD shows both.
     - ``test_regs.test_reset_values_and_map`` (BUILD)
   * - DN-9
     - High
     - Parity was checked only on a hit, and a failing hit freed its entry. An upset turns tag
       (X,5) into (X,7): the twin of (X,5) is delivered twice, and so is the twin of (X,7), whose
       first copy freed the entry without writing its tag.
     - Parity covers valid, age, source and sequence. A failing hit commits the copy and writes the
       entry again with the copy's tag. A good hit wins over a failing one.
     - ``test_upset.test_filter_entry_parity``, protocol model (one duplicate per upset, with
       variants)
   * - DN-10
     - Medium
     - With the defaults, 65,536 empty packets at full rate take fewer cycles than three maximum
       aging periods, so the block could break its own rule at its specified rate.
     - The specification gives the minimum average packet time for the defaults (12 cycles).
     - none, a rule of the specification
   * - DN-11
     - Medium
     - R's host stops reading, so copies wait in network A beyond one aging period, and after a
       reset of X a stale tag commits at R just before X's quiet time ends.
     - Transit includes the time a copy is held back by the receiving interface, and the host must
       read within that bound.
     - ``test_rx.test_host_backpressure`` (what the host holds back), a rule of the specification
   * - DN-12
     - Medium
     - Read as restarting the period at every write, software rewriting AGE_PERIOD often would stop
       aging.
     - The tick count restarts only at an aging step, and a new period is used from the step after
       the write.
     - ``test_aging.test_aging_schedule``
   * - DN-13
     - Medium
     - An aging counter that restarts from zero on a failed check lengthens a lifetime past the
       quiet time, and a restarted sequence counter reuses tags that receivers still hold.
     - The sequence counter is in TMR. A failed aging count takes the step at once. The quiet-time
       count may restart, which only lengthens the quiet time.
     - ``test_upset.test_tmr_upsets``, ``test_upset.test_parity_upsets``
   * - DN-14
     - Medium
     - A link-error pulse comes in the cycle of a copy's EOP with link-up still high. Whether the
       copy is cut or judged was open.
     - An end marker taken in the cycle of the pulse completes its copy.
     - ``test_rx.test_end_marker_in_error_pulse``
   * - DN-15
     - Low
     - The quiet time was described as two lifetimes plus one period, which is five periods, not
       three.
     - Reworded as the longest lifetime (two periods) plus one period for transit.
     - none, a change of wording
   * - DN-16
     - Low
     - With BufChars of 1022, a copy of 1021 characters needs 1024 once rounded up to words and
       never fits, so ready stays low for ever.
     - BufChars must be a multiple of 4, checked at elaboration.
     - elaboration check in the receiver, ``test_rx.test_buffer_limits``
   * - DN-17
     - High
     - Found by the protocol model. A verdict frees or replaces an entry, and the next check,
       compared in the same cycle, still matches the old entry, so a hit frees an entry it no
       longer matches.
     - The compare of a check masks every entry that the previous verdict or aging step freed or
       replaced, and it sees the tag that verdict wrote.
     - protocol model (insertion-only bypass variant), ``test_rx.test_eviction_next_cycle``,
       ``test_rx.test_twin_eop_same_and_adjacent_cycles``
   * - DN-18
     - Medium
     - Found by the protocol model. A verdict and an aging step in one cycle were to act in that
       order, yet the entry written by the verdict was to start with its age bit clear.
     - The aging step skips the entry that the verdict writes in its cycle.
     - ``test_aging.test_verdict_and_step_same_cycle``, protocol model variant
   * - DN-19
     - Low
     - Found by the protocol model. A check that hits a good entry and a failing one at once had no
       stated outcome.
     - The good entry wins: the copy is dropped, and the failing entry is freed and counted.
     - protocol model
   * - DN-20
     - Low
     - Found by the protocol model. The order of delivered packets was not stated, and a slower
       network reorders packets of one source.
     - The specification states order per network only.
     - ``test_rx.test_merge_alternation``, ``test_system.test_system_link_drops`` (order per
       network)
   * - DN-21
     - High
     - Found by reasoning after release. One upset of the filter's aging count, then a parity
       register, took the aging step at once and freed every entry with its age bit set. Twins
       of several first copies, each within one aging period, then reached the host, against
       the rule of at most one duplicate per upset. Restarting the period instead keeps entries
       past two periods, beyond what the integrator rule on sequence numbers allows.
     - The aging count is a TMR register, and the step is taken only when the voted count
       runs out.
     - ``test_upset_filter.test_aging_count_upset``
   * - DN-22
     - High
     - Found by reasoning while DN-21 was fixed. An upset of the registers' count of cycles
       between aging ticks, then a parity register, ticked at once. With AGE_PERIOD at 1 tick the
       next aging step came up to a tick early and freed every entry with its age bit set, so
       several twins within one aging period reached the host, as in DN-21.
     - The aging-tick count is a TMR register, and a tick comes only when the voted count runs
       out.
     - ``test_upset_filter.test_aging_tick_upset``
   * - ED-1
     - High
     - A partial write with strobe 0001 and byte 0x5A is held encoded, and an upset flips a data
       bit of the held word before the merge. The merge takes the flipped byte unchecked and
       encodes it again, so a valid codeword of 0x58 is stored, and every later read returns it
       with no error and no count.
     - The held word of a partial write is checked and corrected by its own check bits in
       parallel with the decode of the stored word, before the merge. A double error there fails
       the write. The optional extra stage may register raw words only.
     - ``test_held`` (all three tests), protocol model variant ``edac_held_unchecked``
   * - ED-2
     - High
     - With all seven check bits stored inverted, a word of all zeros gives syndrome 1111111,
       which a plain Hsiao decoder takes as a single error. The read returns zeros marked
       corrected and the scrubber writes a valid word back, hiding a macro that lost its content.
     - A syndrome is a single error only when it equals a column. Check bits 0 and 1 are stored
       inverted, so that the all-zero and the all-ones raw words both decode as uncorrectable.
     - ``secded-test`` (``test_raw_words``, every single and double error), ``test_errors.test_stuck_words``, the proof task ``code``
   * - ED-3
     - High
     - A host read loads a write-back that waits behind host traffic, and software starts the
       init sweep, which outranks write-backs. After the sweep the stale write-back writes the
       word's old data. A scrub read in flight at the start does the same.
     - An init start stops the request port and the scrubber at once, waits until the taken
       requests and the scrub reads in flight have finished, then empties every write-back
       register (counted as cancelled) in the first cycle of the sweep.
     - ``test_init.test_init_with_write_back_waiting``, ``test_init.test_init_with_scrub_reads``, protocol model variant ``edac_init_no_clear``
   * - ED-4
     - High
     - The priority list had no place for a starving scrubber, so a host at full rate in one bank
       starved it for ever. With partial writes at full rate, reserved slots push a starving
       write-back and scrubber past ScrubStarve, and a read behind a partial write to its bank
       misses the 3-cycle response.
     - A starving scrub read comes after a starving write-back and before the host. The
       specification states the bounds with the reserved slots (ScrubStarve + 3 for a write-back,
       + 4 for a scrub read) and the 3-cycle latency with no partial write in flight to the bank.
     - ``test_perf.test_starvation``, ``test_perf.test_wait_bounds``, the proof tasks ``wb1`` and ``wb2`` (``writeback_in_time``, ``scrub_in_time``), protocol model variant ``edac_scrub_not_first``
   * - ED-5
     - Medium
     - With injection armed, a partial write to bank 0 taken at cycle 0 is stored at cycle 3 and
       a full write to bank 1 taken at cycle 1 is stored at cycle 2, so "the next write stored"
       hits the younger request. With a write-back in the same cycle both are hit.
     - The first host write taken after arming is marked in the input register (TMR) and the arm
       clears at that edge. The mark travels with the request, and the masks are applied where
       its word is stored.
     - ``test_inject.test_inject_across_banks``, ``test_inject.test_arm_and_write_in_one_cycle``, protocol model variant ``edac_inject_next_stored``
   * - ED-6
     - High
     - Software starts the init sweep while a write-back waits behind a host that holds its
       responses. The write-back is no longer written, starves, and then holds back a taken read
       of its bank for ever, while the sweep waits for that read: the drain never ends.
     - During a started init, write-backs are not written, do not starve and hold no host request
       back. The init stops only the taking of new requests.
     - protocol model variant ``edac_init_waits_for_write_back``. In the testbench a write-back
       waits through the drain in ``test_init.test_init_with_write_back_waiting``, but no test
       holds the drain longer than ScrubStarve.
   * - ED-7
     - Medium
     - A partial write taken in the setup cycle of an init start issues after it. Its merged write
       could land after the sweep has written its word, and a read taken then could load a
       write-back in the cycle the registers are emptied.
     - The sweep starts at edge d + 1, where d is the first cycle with no request waiting, no
       access or scrub read in decode and no reserved write pending. Word i is written at edge
       d + 1 + i.
     - ``test_reset.test_init_start_mid_traffic``, ``test_init.test_init_with_partial_writes_in_flight``, protocol model variant ``edac_init_no_drain``
   * - ED-8
     - Medium
     - INIT_BUSY during the drain, a second INIT_START during the drain and the scrubber during
       the drain were not stated.
     - INIT_BUSY is high from the edge of the setup cycle and covers the drain, a start while it
       is high does nothing, and the scrubber is stopped throughout.
     - ``test_perf.test_init_time``, ``test_reset.test_init_start_mid_traffic``
   * - ED-9
     - Medium
     - A starving scrub read held by the hazard of a partial write, then by two reserved cycles and
       a starving write-back, issued ScrubStarve + 4 cycles after it was raised, against a stated
       ScrubStarve + 3.
     - The bounds are stated apart with their edges: ScrubStarve + 3 for a write-back from the edge
       that loads it, ScrubStarve + 4 for a scrub read from the edge that raises it. A starving
       scrub read held by the hazard also holds the host back.
     - ``test_perf.test_starvation``, protocol model, ``test_murphi.test_scrub_held_by_hazard``, the proof tasks ``wb1`` and ``wb2``, protocol model run ``edac_scrub_bound``
   * - ED-10
     - Medium
     - ScrubStarve 0 with one bank and SCRUB_PERIOD 1 makes every scrub read starve at once, and
       the host never issues. BUILD holds ScrubStarve in 8 bits.
     - ScrubStarve must lie in 2 to 255, BankWords is a power of two from 2, and Banks x
       BankWords is at most 65,536. The top refuses other builds at elaboration.
     - elaboration of a build with ScrubStarve 1 and 256 fails (checked by hand, not in CI)
   * - ED-11
     - Medium
     - A correction arriving in the cycle its bank's write-back register is written or cancelled
       had two readings (skipped or loaded).
     - The specification gives the order: the same word is dropped without a count, a register
       that still holds another word at the end of the cycle skips it, and a host write issuing in
       that cycle cancels it.
     - ``test_writeback``, ``test_murphi.test_repeat_meets_cancel``, ``test_murphi.test_correction_when_register_written``, ``test_writeback``
   * - ED-12
     - Low
     - IRQ bit 2 "found by a read" disagreed with the error table for scrub and partial-write
       single errors, and held-data errors fell under bit 3.
     - Bit 2 is a host read's single error, bit 3 a double error of a stored word, held-data
       errors set bit 1 only.
     - ``test_regs.test_injection_and_partial_errors``, ``test_errors.test_error_table``
   * - ED-13
     - Low
     - The ``corrected`` bit of a partial write whose held data was corrected was not stated.
     - ``corrected`` reports the stored word only.
     - ``test_held.test_held_partial_in_decode``
   * - ED-14
     - Low
     - Injection armed, a write to an address past the memory is taken first: marking it would
       hit no word.
     - Such a write is never marked and leaves the arm set. Its response edge is stated.
     - ``test_inject.test_inject_skips_write_past_memory``, ``test_random`` (requests past the memory)
   * - ED-15
     - Low
     - ERROR_LOG was marked "W clears" while its field text said only bit 31 clears.
     - The log is W1C on bit 31, the other bits are read-only.
     - ``test_regs.test_read_write_and_lanes``
   * - ED-16
     - Low
     - The full-rate figure left out a write-back that starves behind full-rate reads and takes a
       cycle.
     - The figure is stated with no write-back waiting, and the cost of one is given.
     - ``test_perf.test_starving_costs_one_cycle``
   * - ED-17
     - Medium
     - Found by reading the RTL. A write to CTRL or SCRUB_PERIOD in the cycle of a failed parity
       check merged its unstrobed bits from the upset value, so the upset stayed for good.
     - The write merges into the reloaded reset value. An assertion checks the reload rule.
     - assertions ``ctrl_reload_a`` and ``scrub_period_reload_a`` in every simulation. The case of
       a write in the cycle of the failed check was run on a directed bench outside the testbench
       only.

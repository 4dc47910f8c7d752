Wewak-RTR design
================

The router is built around 17 input ports, one shared routing table, one allocator, a
crossbar and 17 output ports. Port 0 is internal: output 0 feeds the command parser of the
configuration port, and the parser's replies enter input 0. A time-code distributor and a
fault manager sit beside the packet path.

.. code-block:: text

    codec rx 1..16 -> input port x17 --lookup--> routing table (RAM behind wwk_sram_sp)
    replies -------->     |  <------result------'
                          | request (mask, priority)
                          v
                      allocator (age-ordered wait list, one grant per cycle)
                          | owner of each output
                          v
                      crossbar 17x17 -> output port x17 -> codec tx 1..16
                                                 '-> output 0 -> configuration port
    APB4 ----------------------------------------------------> configuration port
    time-codes 1..16 -> time-code distributor -> time-codes 1..16
    TMR, ECC, timeout events -> fault manager -> irq_o

Units
-----

=======================  ======================  ==========================================
Unit                     Module                  Job
=======================  ======================  ==========================================
Package                  wwk_pkg                 configuration struct, character, request
                                                 and response types
Input port (x17)         wwk_input_port          4-character buffer, header decode at entry,
                                                 lookup, request, forwarding, spill, timeout
Routing table            wwk_route_table         lookup arbitration, RAM port order,
                                                 reset-time clear, configuration access
RAM wrapper              wwk_sram_sp             behavioral model, or the ASAP7
                                                 fakeram7_256x32 macro in synthesis
Allocator                wwk_allocator           request slots, age-ordered list, select and
                                                 grant stages, output ownership
Crossbar                 wwk_crossbar            17 character multiplexers by owner
Output port (x17)        wwk_output_port         2-character buffer, EEP on abandon, flush on
                                                 link loss
Configuration port       wwk_config_port         register file, APB4 slave, command parser
                                                 and reply builder
Time-code distributor    wwk_timecode            sequence check and fan-out
Fault manager            wwk_fault_manager       counters, sticky flags, interrupt
TMR register             wwk_tmr_reg             three replicas, vote, write-back, flags
Parity register          wwk_parity_reg          value and one parity bit, check
Top                      wwk_router              wiring
=======================  ======================  ==========================================

Pipeline
--------

Cycle 0 is the cycle in which a header is accepted on rx. The header is decoded from the rx
pins in that cycle, so the SDC gives the rx inputs a realistic input delay.

=====  ================================================  =========================================
Cycle  Path address                                      Logical address
=====  ================================================  =========================================
0      header decoded, allocator slot loaded             header decoded, lookup request registered
1      slot joins the wait list                          lookup arbitration, RAM address captured
2      select stage registers input and candidates       RAM read, result registered
3      grant stage registers the owner                   result seen, allocator slot loaded
4      first character through the crossbar              slot joins the wait list
5      first character valid on tx                       select
6                                                        grant
7                                                        crossbar
8                                                        first character valid on tx
=====  ================================================  =========================================

The crossbar has no register of its own. Its multiplexers write the output buffers, so a
character popped by an input in cycle t is in its output buffer at the end of cycle t. The
output buffer's room flag is a register that means "fewer than two entries", which sustains one
character per cycle without a path from ``tx_ready_i`` back into the inputs.

Input port
----------

The receive side writes accepted characters into the 4-entry buffer and decodes each header as
it arrives. Path headers are not stored. A logical header is stored as the first character of
its packet and is dropped at the head if its entry has the delete bit. The receive side holds one
decoded header at a time, and after an end marker it lowers ready until the held header is
granted or disposed of.

The buffer shifts toward entry 0, which drives the crossbar, so no read pointer is needed. One
register holds the fill level and the entry flags: its highest set bit marks the level and the
bits below it are the flags of the stored entries, so four entries take five bits. All zeros is
the reset value. It reads as empty and not ready, and it is left at the first edge after reset,
so ``rx_ready_o`` is low while ``rst_ni`` is low. ``rx_ready_o`` is decoded from the voted
receive state, fill level and held header, so no input pin reaches it.

The forward side owns at most one output. It presents the allocator request for the next packet
(``arm``) only after the previous end marker has been popped or discarded, because an input that
owned two outputs at once could send a tail to the wrong port (DR-1). The slot itself is loaded
as soon as the header is decoded or looked up, so the mask is stored only in the allocator.

The input keeps no copy of the output it owns. The allocator's owner codes are the only record.
The crossbar decodes them into a select matrix and gives each input two bits, ``owned_i`` (it
owns an output) and ``room_i`` (that output has room). The owner code is written at the same
edge as the grant that the input sees, so the room is valid in the grant cycle. The input itself
holds only a drop flag for a packet that it pops through its end marker without writing.

Allocator
---------

Each input has one slot (valid, listed, priority, and a mask with one parity bit). Intake appends
at most one slot per cycle to the age-ordered list. The select stage computes eligibility per
input, muxes it to list positions and runs a tree find-first for the oldest eligible
high-priority entry, else the oldest eligible low-priority entry. It registers the chosen input
index and its candidate vector. The grant stage picks the first candidate port that is still
free and up, cyclically from the port after the last grant, and removes the entry.

The select stage sees the list as the grant stage leaves it. The entry being granted and entries
withdrawn in the same cycle are excluded, and the port being granted is masked out of the free
vector (DR-5, DR-9). A grant wins over any removal of the same slot in that cycle.

The grant, invalid and retry responses are held for one cycle in the spare codes of the emptied
slot's listed and priority bits, written at the same edge as the ownership. A withdrawal is
therefore seen by the input no earlier than a grant of the same slot would be, and the grant
wins (R-2, R-6).

Ownership of each output is one 5-bit code: the owner's index (0 to 16), free or closing. An
owned output is released when its owner's end marker is written, and a closing output when its
EEP is written. A closing output has no owner index, so the crossbar never selects it (R-7).

Output port
-----------

The output writes EEP after what it holds when its owner abandons the packet (closing), and it
is released once the EEP is written. On link loss it always flushes its buffer. If it is owned
at that moment, it drops the owner's characters until the end marker or the abandon (DR-3).
``tx_valid_o`` comes from the fill count alone, so no link pin reaches it. In the cycle of the
loss the head character is still offered, and the flush clears it at the next edge.

TMR
---

Protection rule
~~~~~~~~~~~~~~~

We protect each register by what an upset of it could cause, under the single-upset
assumption:

* No single upset of control state, at any time, loses or alters a packet, duplicates one, or
  changes the owner of an output. Character data in the buffers is not protected, so an upset
  there alters its packet and is not counted.
* Every upset of a protected register is counted.
* A register is triplicated only where one upset of it alone could do one of the above.
* A register that is read only to recover from an upset of another register needs
  detection, not correction, because using it then already takes a second upset.
* Two independent upsets may lose a packet only where that is detected, counted and stated
  here.

All three replicas of a ``wwk_tmr_reg`` load the same next value, computed once from the voted
value, so a single upset is repaired at the next edge. The wrapper marks the replicas to be
kept, because synthesis would merge registers with identical inputs. It also keeps the per-bit
differences of the replicas, so that each maps to one XOR cell.

A ``wwk_parity_reg`` holds its value in plain flops and one parity bit formed from the next
value. A failed check is reported to the fault manager in the cycle it is seen and counted in
PARITY_ERRORS. The parity bit is formed again from whatever the register loads, so a register
that is written back every cycle fails its check in exactly one cycle per upset.

Protection by class
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - State
     - Protection
     - Reason under the rule
   * - Receive and request states, fill level and entry flags, strip and drop bits, slots, wait
       list, ownership, candidates, port enable, prescale, timeout limit, interrupt enable,
       staged table request, command parser, PREADY, interrupt state, last time-code
     - TMR
     - one upset would lose, split, misroute or duplicate a packet, or change an owner
   * - Held header of each input
     - one parity bit, copied back or discarded
     - read by the first lookup, where a logical header is copied back from the buffer, and
       otherwise only by a retry, which already takes a slot-mask upset
   * - Registers rewritten every cycle from other state (select valid and input, sampled link
       state)
     - one parity bit, the cycle is skipped
     - the decision is made again next cycle, so nothing is lost
   * - Counters and indices whose restart is harmless (timeout tick counts, prescaler, clear
       index, table age, scrub write-back index)
     - one parity bit, restart from zero
     - a restart can only delay an event (a timeout, a tick, the clear, a waiting access) or
       cancel a write-back
   * - Slot masks
     - one parity bit, withdraw and re-request
     - the input issues the request again from its held header
   * - Scrub period
     - one parity bit, reload of the reset value
     - it sets only how often the table is swept, and the reset value keeps the sweep going (a
       flip of the reset value could read as 0 and stop it)
   * - Fairness pointers, scrub pointer and timer
     - none
     - an upset only changes which party goes first
   * - Character data, counters, sticky flags, the staged table word, the lookup answer between
       the RAM and the input, the fault manager's registered pair signals
     - none
     - data, not control. The lookup answer is the corrected table word and is used once. A
       pair signal only feeds a counter, so an upset there only adds a count

The staged table word is held already encoded with the table's check bits, so an upset there is
corrected by the table's own code when the word is read. In a skipped cycle the allocator grants
nothing and selects nothing from the failed value, and the entry stays in the list. The
candidate vector of the select stage stays in TMR, because a parity flop behind it would sit at
the end of the slowest path of the block.

Held header
~~~~~~~~~~~

A path header is read again only when a slot-mask failure makes the allocator ask for a
retry. A logical header is also read by its lookup, which may wait several cycles while other
inputs look up, and an upset there would misroute the packet. The header byte of a logical
packet is stored in the input buffer as well, and it stays there until it is deleted or sent,
so we take the recovery from there rather than triplicate the held copy:

* A failed check overwrites the held header with 0xFF, a byte that no waiting request holds.
  The failure is thus counted once and remembered.
* A lookup is not issued while the held header has failed. The check gates the input's lookup
  request in the cycle it fails, so a flipped byte never reaches the RAM address. The strip bit
  is set at decode for every logical header and cleared only by a lookup whose entry keeps the
  header, so a header that was never looked up is always found queued. Once the input's previous packet
  has left, the head of the buffer is the held packet's first character, and a logical header
  that is still queued (its strip bit is set) is copied back from there. The lookup then goes
  ahead, later than it would have.
* A retry, or a lookup whose header is no longer queued, meets a failed header only after a
  second upset (a slot mask, or a header upset that followed the first lookup). The packet is
  then discarded through its end marker. It was already counted in PARITY_ERRORS, which sets
  IRQ_STATUS bit 6, and INVALID_FLAGS is not set.
* ``rx_ready_o`` is decoded from the voted receive and request states, never from the held
  header, so a failed header cannot let a second header in.

Disagreement flags
~~~~~~~~~~~~~~~~~~

Each ``wwk_tmr_reg`` reports two pair signals: replicas a and b differ in some bit, and
replicas b and c differ in some bit. The units OR them, the top level ORs the units, and the
fault manager registers the two bits and names the replica once: a for the first pair alone,
c for the second alone and b for both. Under a single upset this names the odd replica
exactly. Upsets of different replicas in one cycle, in one register or in several, lie outside
the assumption. They are still counted, but the cycle is charged to the one replica that the
joined pairs name, which the interface specification states.

Protected bits
~~~~~~~~~~~~~~

Measured by ``make synth``, from the runs that keep each unit as its own module (all instances
together). The ratio is the unit's cells in the TMR build over its cells in the build without
TMR. The parity column counts the bits that the TMR build adds a check to. The allocator's
slot masks (17 by 17 bits, one parity bit each) carry their parity in both builds and are not
in it.

=====================  ====  ======  =====  ==================================================
Unit                   TMR   Parity  Ratio  Contents
=====================  ====  ======  =====  ==================================================
Input port (x17)       204   204     1.29   12 TMR bits each: receive state 2, fill and flags 5,
                                            request state 3, strip 1, drop 1. Parity: tick
                                            count 4 and held header 8 each
Allocator              257   23      1.20   slots 51, wait list 102, owner codes 85,
                                            candidates 17, aging 2. Parity: select valid and
                                            input 6, link sample 17
Output port (x17)      84    0       1.28   count and drop mode, entry flags
Configuration port     68    32      1.28   port enable, prescale, timeout limit, interrupt
                                            enable, staged table request, PREADY, command
                                            parser. Parity: prescaler count, scrub period
Routing table          18    21      1.18   access and answer stages, clear done, write-back
                                            pending. Parity: clear index, table age,
                                            write-back index
Time-code distributor  6     0       1.05   last count
Fault manager          8     0       1.57   interrupt status and ``irq_o``
Total                  645   280
=====================  ====  ======  =====  ==================================================

The whole TMR build is 1.243 times the plain build (24,042 against 19,346 cells) against a
limit of 1.20, so the budget is still missed (see the known issues in the README). The
fault manager's ratio is high because its disagreement counters are constant without TMR and
are removed there.

Link state in the allocator
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The codec pins reach the allocator late in the cycle, so the select stage and the grant
stage's port choice read link state sampled one cycle earlier. The live link only qualifies
the grant. A port whose link has just gone down is therefore never granted. If the chosen port
went down in the grant cycle, nothing is granted and nothing is selected in that cycle, so that
a younger request cannot take a port that the stopped older request lists.

Dual-network interface
----------------------

The interface (``wwk_dual_net``) is a separate top level in the same repository. It reuses the
router's character type, APB types, TMR and parity wrappers and RAM wrapper, and it has its own
package (``wwk_dn_pkg``) with its configuration struct.

.. code-block:: text

    host tx -> transmitter -> link out A -> network A        network A -> receiver A --.
                           -> link out B -> network B        network B -> receiver B --+
                                                   twin filter <-- check at EOP -------+
                                host rx <- host merge <-- committed packets -----------'
    APB4 -> registers -> control, ticks, counters, irq_o

=====================  ======================  =============================================
Unit                   Module                  Job
=====================  ======================  =============================================
Transmitter            wwk_dn_tx               header check, copy choice, tag insertion,
                                               lockstep fork, copy timeouts, quiet time
Link out (x2)          wwk_dn_link_out         2-character buffer, EEP on abandon, out of
                                               service, flush on link loss
Receiver (x2)          wwk_dn_rx               receive buffer control, copy checks, twin
                                               check, commit and rewind, read stream
Twin filter            wwk_dn_filter           tag entries with parity, one check a cycle,
                                               ring insertion, aging
Host merge             wwk_dn_merge            whole packets to the host, EOP appended
Registers              wwk_dn_regs             APB4 slave, control, ticks, counters, interrupt
Top                    wwk_dual_net            wiring
=====================  ======================  =============================================

Transmit
~~~~~~~~

The transmitter judges a host header in the cycle after its transfer and chooses the copies
then. It holds one host character, so the first data byte is taken while the tag is written
and the host is held for exactly three cycles a packet. The header is valid on both networks
two cycles after its transfer. A copy counts timeout ticks whenever a character, the tag, a
held character or an offered host character, waits for its buffer. Counting only held
characters would let a stall that starts as the host pauses wait for ever.

The link out follows the router's output port, but it is written on its own. The router's
drop mode after a link loss waits for the owner's end marker, and the transmitter sends none
after a loss.

Receive
~~~~~~~

Each receiver owns one RAM behind ``wwk_sram_sp``, four data characters to a 32-bit word (256
words for the default 1,024 characters, one fakeram7_256x32 macro). Received characters are
assembled into a word, which is written in the cycle after its last character, and a partial
last word in the cycle after the EOP. Writes are never back to back, so they always win the
single port, and the read side takes the other cycles. A two-word prefetch runs ahead of the
read pointer up to the last word written, also into the copy still arriving, so the first
word of a packet is already fetched when its verdict comes. A discard cuts the prefetch back to
the copy's start.

A copy is written from a word boundary. The write pointer moves back to the copy's start on a
twin, a bad copy or a cut. A commit pushes the position of the packet's last character into a
queue of CommitDepth entries, which the read side uses to mark the last character of each
packet on its stream to the host merge.

With the host idle, the read stream is valid one cycle after the verdict, three cycles after
the EOP's transfer, and the host merge adds one register, so the first character reaches the
host in the fourth cycle.

Twin filter
~~~~~~~~~~~

A check granted in cycle G is answered in G+1. Its compare in G sees every verdict answered up
to G and every aging step taken up to G: the compare masks the entries that the verdict of G
frees, rewrites or replaces and the entries that the aging step of G frees, and it matches the
tag that the verdict of G writes. The aging step is taken in the cycle after the tick that
completes the period, and in a cycle with a verdict it acts after it, skipping the entry the
verdict writes. Both receivers are arbitrated round robin, network A first after reset.

Entries hold valid, source, sequence number and age in plain flops with one parity bit each.
Entry sources reset to 0, which no legal tag carries, so an entry that was never written cannot
match even if an upset sets its valid bit. Sequence numbers are not reset, which saves about a
tenth of the filter's area. A hit is checked for parity through the tag's own parity, because
a hit entry holds exactly the checked tag. When more than one entry matches, a good one wins,
and every matching entry is freed.

The count of ticks left in the aging period is held in TMR, because an early step would free
aged entries before their twins arrive and a restart would keep entries past the three periods
that the integrator's sequence rule allows. An upset of one replica therefore moves no step and
is counted in DISAGREE.

The hit vector is loaded in every cycle, and its check is reported in every cycle whether or not
a verdict reads it. A flip of any of its bits, the parity bit included, fails the check from the
upset until the next edge loads the vector again, so it is counted exactly once.

Protection of the interface
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rule of the router applies. The classes of state are:

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - State
     - Protection
     - Reason under the rule
   * - Transmitter state, held-character flags, active copies, sequence number; link-out count,
       flags and service state; receiver state, ready, pointers, tag, prefetch control and
       commit queue; filter verdict stage, insertion pointer and aging count; merge phase,
       network and buffer; control registers, aging-tick count, interrupt state, PREADY
     - TMR
     - one upset would split, lose, misroute or duplicate a packet. A restarted sequence number
       would reuse tags that receivers still hold. An early aging tick or step would free
       filter entries before their twins arrive, and a late one would keep them past the
       three periods that the sequence numbers allow
   * - Copy timeout counts, quiet-time count, timeout prescaler
     - one parity bit, restart from zero
     - a restart only delays an abandon, lengthens the quiet time or delays a timeout tick
   * - Filter arbitration pointer
     - one parity bit, nobody granted for a cycle
     - the requests are held and granted in the next cycle
   * - Filter entries and staged tag
     - one parity bit each, checked on a hit
     - a failing hit commits the copy and writes the entry again, so one upset lets at most one
       duplicate through and never drops a first copy
   * - Filter hit vector
     - one parity bit, reported only
     - a wrong hit frees or rewrites one entry, as an upset in the entry itself would
   * - Receive buffers, assembly word, prefetch, characters in the link outs and the merge,
       counters
     - none
     - data, not control. The receive buffers are payload SRAM

Protected bits, measured by ``make synth`` (``build/syn/report_dn.txt``) from the run that keeps
each unit as its own module:

=====================  ====  ======  =====  =================================================
Unit                   TMR   Parity  Ratio  Contents
=====================  ====  ======  =====  =================================================
Transmitter            23    26      1.55   state 3, hold flags 2, active copies 2, sequence
                                            16. Parity: timeout counts, quiet count
Link out (x2)          12    0       1.36   count 2, flags 2, service state 2 each
Receiver (x2)          214   0       1.58   107 each, see above
Twin filter            16    33      1.13   verdict stage 3, insertion pointer 5, aging
                                            count 8. Parity: arbitration pointer, hit vector
Host merge             7     0       1.36   phase 2, network 1, buffer count 2 and flags 2
Registers              68    16      1.53   CTRL, NODE_ADDR, prescale, limit, AGE_PERIOD,
                                            aging-tick count, interrupt enable and state,
                                            ``irq_o``, PREADY. Parity: prescaler count
=====================  ====  ======  =====  =================================================

The parity column counts the value bits of ``wwk_parity_reg`` registers. The 33 parity bits of
the filter entries and the staged tag are not in it. The whole interface is 1.35 times its
plain build (11,506 against 8,541 cells), above the router's 1.20. The receivers and the
registers carry most of the cost: the receivers' 107 TMR bits each, and the disagreement
counters, which are constant without TMR and are removed there.

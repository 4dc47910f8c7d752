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
APB front end            wwk_apb_slave           APB4 slave timing, PREADY in TMR. Shared by
                                                 the configuration port, the interface's
                                                 registers and the EDAC controller's registers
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

The whole TMR build is 1.244 times the plain build (24,099 against 19,371 cells) against a
limit of 1.20, so the budget is still missed (see the known issues in the README). The
fault manager's ratio is high because its disagreement counters are constant without TMR and
are removed there.

Link state in the allocator
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top forms one usable link state per port, link up with no error pulse, and every unit
that decides whether a port is up reads it, so a pulse is a loss in its own cycle. The codec
pins reach the allocator late in the cycle, so the select stage and the grant stage's port
choice read that state sampled one cycle earlier. The live state only qualifies the grant. A
port whose link has just gone down is therefore never granted. If the chosen port went down in
the grant cycle, nothing is granted and nothing is selected in that cycle, so that a younger
request cannot take a port that the stopped older request lists.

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

Payload EDAC controller
-----------------------

The EDAC controller (``wwk_edac``) is a third top level in the same repository. Each bank is
one RAM behind ``wwk_sram_sp`` (one fakeram7_2048x39 macro in the default build), and every
word is held there with seven check bits. The controller reuses the router's APB types, TMR and
parity wrappers, RAM wrapper and APB front end. Its own package (``wwk_edac_pkg``) holds the
configuration struct, the host types and the structs passed between the units, and the code
itself is in ``wwk_secded_pkg`` beside the routing table's code.

.. code-block:: text

    host req -> issue: input register (encode), hazards, port schedule -> bank ports
                  ^        write-back registers, reservations               |
                  |  scrub read, init write                                 v
              scrubber and init sweep                 banks 0 .. Banks-1 (wwk_sram_sp)
                  ^  idle                                                   | read data
                  |                                                         v
    host rsp <- response buffer <-- response -- decode: syndrome, correction, merge
                                 corrections, merged word --> issue
    APB4 -> registers: control, counters, error log, injection arm, interrupt -> irq_o

=====================  ======================  =============================================
Unit                   Module                  Job
=====================  ======================  =============================================
Package                wwk_edac_pkg            configuration struct, host and internal types
SECDED code            wwk_secded_pkg          Hsiao encode and decode, init word, over the
                                               generated check matrix of ``wwk_hsiao_pkg``
Issue stage            wwk_edac_issue          input register, encode on entry, hazards,
                                               reservations, port schedule, write-back
                                               registers, injection of full writes
Decode                 wwk_edac_decode         three decoders, responses, corrections, error
                                               reports, merge of partial writes
Response buffer        wwk_edac_rsp            four in-order entries, slots promised at issue
Scrubber               wwk_edac_scrub          scrub timer, position and request, init sweep
Registers              wwk_edac_regs           register map, counters, error log, injection
                                               arm, interrupt
Top                    wwk_edac                wiring, one ``wwk_sram_sp`` per bank
=====================  ======================  =============================================

Pipeline of the controller
~~~~~~~~~~~~~~~~~~~~~~~~~~

Cycle 0 is the cycle at whose end a request is taken into the input register.

=====  ===========================================  ===========================================
Cycle  Read or full write                           Partial write
=====  ===========================================  ===========================================
0      taken, operation decided, write data         taken, operation decided, write data
       encoded                                      encoded
1      issues, word read or written                 issues, old word read
2      decode, response pushed, a read's single     old and held words decoded and merged,
       error offered to the write-back register     merged code registered, response pushed
3      ``rsp_valid_o`` high                         merged word written in the reserved slot,
                                                    ``rsp_valid_o`` high
=====  ===========================================  ===========================================

Every bank port signal is driven combinationally from flops through the schedule, so the macro
inputs see a short path: the voted registers, an address compare for the hazard, the
priority chain and the multiplexer of the port's users. The results of decode arrive late in
the cycle. They load the response buffer, the write-back registers, the merge register and the
counters, and never reach a port in the same cycle.

Issue stage
~~~~~~~~~~~

Input register
^^^^^^^^^^^^^^

The input register has two entries and shifts toward entry 0, the head, which drives the ports,
so no read pointer is needed. A request is decoded as it enters:

* the operation: ``OpRange`` for an address past the memory, ``OpWrite`` for a write with every
  strobe set, ``OpPartial`` for any other write, and ``OpRead``;
* the address within the memory (12 bits in the default build). The past-memory check is kept
  in the operation, so the bits above the memory are not held here or in the stage registers;
* the write data, encoded with the payload code and held in plain flops;
* the injection mark, set for a write in the memory taken while INJECT_ARM is set. The same
  edge raises ``inject_taken_o``, which clears the arm.

A write past the memory is not marked, because it stores no word and would spend the injection
without hitting one. ``req_ready_o`` is high while entry 1 is empty and ``init_stop_i`` is low,
both from flops. While one request leaves each cycle, entry 1 stays empty and the port takes one
request a cycle. When the head waits, the next request fills entry 1 and ready falls in the
following cycle.

Port schedule
^^^^^^^^^^^^^

Each bank port has one user a cycle, the first in this order:

#. the merged word of the partial write that issued two cycles before (its reserved slot);
#. the init sweep, which writes ``HsiaoZero`` at its index in every bank;
#. a starving write-back;
#. a starving scrub read;
#. the head of the input register;
#. a write-back;
#. a scrub read.

A reserved slot stays closed to every other user even when the partial write failed and decode
writes nothing. The head issues when a response slot is free (``slot_free_i``) and its bank's
port falls to it, and ``slot_take_o`` is high for every issue. A request past the memory uses no
port and issues as soon as a slot is free.

The head also waits while a starving scrub read of its bank waits, also in a cycle in which a
hazard holds that scrub read back. A write-back that is not starving may use such a cycle. If
the head took it instead, a partial write could reserve one more slot ahead of the scrub read.

Write-backs are held while ``init_stop_i`` is high. They then neither starve nor block the host,
so the requests still in the input register drain before the sweep.

Hazards and reservations
^^^^^^^^^^^^^^^^^^^^^^^^

A partial write reads its word in its issue cycle and writes the merged word two cycles later.
In the cycle after its issue it is in ``host_stage`` (TMR), and a host access or scrub read of
the same word waits in that cycle, because it would read the old word. Its bank is then loaded
one-hot into the reservation register (TMR), which closes the port in the write cycle.

A request to the word of a partial write issued just before it therefore waits two cycles.
Partial writes to different words of one bank can issue in two consecutive cycles and reserve
the next two, so at most two consecutive cycles of a bank are reserved, and partial writes to
one bank issue at one every two cycles.

Write-back registers
^^^^^^^^^^^^^^^^^^^^

Each bank has one write-back register: valid and word index in TMR, the corrected codeword in
plain flops, and a wait count under parity. A correction (a host read with CTRL.WB_EN set, or a
scrub read) goes to the register of its bank. At most one correction reaches a bank in a cycle,
because the host read and the scrub read that found them used different ports.

The register is judged as it leaves the cycle, so it is free when it is empty or when its word
is written or cancelled in that cycle. A correction is handled as follows, first row first:

===========================================================  ==================  ============
Case                                                         Register            Count
===========================================================  ==================  ============
same word as the waiting write-back, also if written now     unchanged           none
register still holds another word at the end of the cycle    unchanged           WB_SKIPPED
a host write to the corrected word issues in this cycle      not loaded          WB_CANCELLED
otherwise                                                    loaded, wait 0      none
===========================================================  ==================  ============

A waiting write-back is cancelled (WB_CANCELLED) when a host write, full or partial, to its word
issues. Every host write that issues after the load, or in the load cycle, issued after the read
that found the error, so a write-back never overwrites newer data. ``wb_clear_i`` empties every
register and counts each valid one in WB_CANCELLED. No correction can arrive in that cycle,
because the sweep starts only after the stage registers are empty.

The wait count is 0 in the first cycle after the load, counts every cycle the write-back waits
and saturates at ScrubStarve, where the write-back starves. It then goes before the host, and
only reserved slots can still hold it, so a write-back loaded at edge L is written by edge
L + ScrubStarve + 3 unless the init sweep stops the port. The parity check of the wait count is
kept off the port path. An upset that raises a count lets its write-back go before the host
once at most, and the failed check restarts the count at the next edge.

Injection
^^^^^^^^^

A marked full write is stored as its encoded word XORed with {INJECT_CHECK, INJECT_DATA} at the
port, in its issue cycle. A marked partial write carries the mark to decode, which applies the
masks to the merged word in the decode cycle, one cycle before the write. The masks are read in
those cycles.

Decode
~~~~~~

Decode works in the cycle after issue, with the macros' read data on its inputs. It selects the
word of the issued bank twice by the low address bits, once for the host access in
``host_stage`` and once for the scrub read in ``scrub_stage``. The issue stage never sends both
to one bank in the same cycle. Three decoders run side by side, on the host word, on the held
write word of a partial write (``held_code``) and on the scrub word. Every output except the
merge register is combinational and is taken at the end of the decode cycle.

===================  ==================================  =======================================
Host access          Response                            Other outputs
===================  ==================================  =======================================
read                 corrected data, ``corrected`` on a  report on any error, correction on a
                     single error, stored data and       single error with CTRL.WB_EN
                     ``error`` on a double error
full write           rdata 0, no flags                   none, the read data is ignored
partial write        rdata 0, ``corrected`` on a single  merged write unless it fails, report on
                     error of the old word, ``error``    an error of the old word, parity error
                     when it fails                       on an error of the held word
past memory          rdata 0, ``error``                  none
===================  ==================================  =======================================

A scrub read produces no response. Its single error offers the corrected word to the write-back
register of its bank whatever CTRL.WB_EN holds, and any error is reported with the scrubber as
source. Host reads report with ``partial`` clear and partial writes with it set.

Partial write
^^^^^^^^^^^^^

The held word is corrected with its own check bits before the merge, because the merge forms a
new codeword and would otherwise make an upset of the held bytes permanent. The strobed bytes
come from the corrected held word and the others from the corrected old word. The merged data is
encoded, the injection masks are XORed onto a marked write, and the result is registered for the
reserved slot of the next cycle. The valid bit and the word index go to a TMR register and the
code to plain flops, which load in every cycle so that no enable from the late error flags sits
in front of them. The index is enough, because the write goes to the bank reserved at issue.

A partial write fails when the old word or the held word has a double error. It then writes
nothing and answers with ``error``. An error of the held word raises ``parity_err_o`` only, so it
counts in PARITY_ERRORS and never in UNCORRECTABLE or CORRECTED_HOST, and a single error there
does not set ``corrected``. A single error of the old word sets ``corrected`` even when the held
word fails the write.

The deepest path inside decode runs from the macro output (read data 218 ps after the clock)
through the bank multiplexer, the decoder, the merge, the encoder and the injection into the
merge code flops. It is not the block's worst path. The worst paths start at the bank bit of the
access in decode and end in the write-back registers and the counters (see the synthesis
notes).

Response buffer
~~~~~~~~~~~~~~~

The response buffer holds RspDepth (4) responses in order. The issue stage takes a slot
(``slot_take``) for every host access it issues, accesses past the memory included, and decode
pushes the response in the next cycle. The buffer counts held responses (``fill``) and promised
slots (``promised``), and ``slot_free`` is set while their sum is below RspDepth. The flag is
formed from the next counts and registered, so the issue stage reads a flop, and the pop of the
current cycle is not counted. With ``rsp_ready_i`` high an entry is promised, pushed and popped
in three consecutive cycles, so two slots are in use when the flag is formed and a request can
issue in every cycle. A host that holds ``rsp_ready_i`` low stops the host accesses after four
slots.

``rsp_valid_o`` is decoded from the voted fill count and ``rsp_o`` is read from the head entry,
so no input reaches an output in the same cycle. In simulation every push carries a sequence
number, and an assertion requires the head entry to carry the number of the next pop.

Scrubber
~~~~~~~~

The scrubber (``wwk_edac_scrub``) raises one scrub read at a time for the word at
SCRUB_POSITION and holds it until the issue stage grants it. It runs while CTRL.SCRUB_EN is set,
SCRUB_PERIOD is not 0 and the init state is Idle.

The timer counts the cycles since the last request fell due. In a cycle in which the count plus
one reaches SCRUB_PERIOD, the request register is set and the count restarts, so with a steady
period a request falls due every SCRUB_PERIOD cycles and the issue stage sees it in the
following cycle. We compare with >= rather than ==, so a period lowered below the count ends the
wait in the first cycle that sees the new value. A request that still waits when the next one
falls due absorbs it. The count runs while the request waits, so a read held back by the host
does not stretch the next period.

SCRUB_POSITION is a counter of log2(Banks x BankWords) bits that steps when the read is granted.
Banks and BankWords are powers of two, so it wraps from the last word to word 0 by itself and no
upset can point it past the memory. ``sweep_done_o`` is high in the cycle in which the read of
the last word is granted, and the registers count it in SWEEPS.

A waiting request counts its waiting cycles up to ScrubStarve. Once the count has reached
ScrubStarve, in the cycle after the request has waited ScrubStarve cycles, ``starving`` is set
and the issue stage ranks the read after a starving write-back and ahead of the host. The count
restarts at the grant and while no request waits.

When the scrubber stops (SCRUB_EN cleared, SCRUB_PERIOD written to 0, or an init start), the
request output is gated off in the first cycle that sees the stop, the request register is
cleared and the count restarts. SCRUB_POSITION is kept. The output is gated combinationally from
the control registers and the voted init state, so no scrub read issues after the cycle in which
SCRUB_EN reads as cleared. A read granted in the APB setup cycle that starts an init sweep has
already issued, and the drain waits for it.

Init sweep
~~~~~~~~~~

The init state and the word index are held in one voted register. The state is one-hot:

=========  ===========  ===========  ==============  ========================================
State      INIT_BUSY,   Sweep write  ``wb_clear_o``  Next
           port stop
=========  ===========  ===========  ==============  ========================================
Idle       low          none         low             Drain on ``init_start``
Drain      high         none         low             Clear, index 0, in the cycle after
                                                     ``idle_i`` is seen
Clear      high         index 0      high            Sweep, index 1
Sweep      high         index        low             Idle after index BankWords - 1
=========  ===========  ===========  ==============  ========================================

Reset leaves the register in Sweep at index 0, so the sweep after reset has no drain and does
not empty the write-back registers, which the reset has emptied already. Word i of every bank is
written at edge r + i, the last write and ``init_done_o`` fall in the cycle that ends at edge
r + BankWords - 1, and the state is Idle from that edge, so the first request can be taken at
edge r + BankWords.

A start by software arrives as ``init_start`` in the APB setup cycle of the CTRL write. The
state is Drain from the next cycle, which lowers ``req_ready_o``, withdraws the scrub request
and holds the write-backs. Drain lasts until the issue stage reports ``idle_i``, which it raises
when the input register is empty, nothing is in ``host_stage`` or ``scrub_stage`` and no
reservation is pending. The first sweep cycle (Clear) writes word 0 and pulses ``wb_clear_o``,
which empties every write-back register. BankWords sweep cycles follow in all, and
``init_done_o`` is high in the last. A start while the state is not Idle, also in the cycle of
the last write, is ignored.

The sweep holds every bank port in every sweep cycle, so no write-back or host access can meet
it. Nothing is in decode during Clear, because nothing issued in the last drain cycle.

Registers
~~~~~~~~~

The registers sit behind the shared APB front end (``wwk_apb_slave``). The register file answers
every access in the cycle it is offered, so a transfer is performed in its setup cycle.

CTRL and SCRUB_PERIOD carry one parity bit each. A failed check counts in PARITY_ERRORS and
reloads the reset value, which keeps the scrubber and the write-backs running.

The error reports reach the counters late in the cycle, so every sum of a counter is formed from
its flops alone and the cycle's step only selects one. A clear that meets an event leaves the
event's count. The error log is cleared before the cycle's errors are logged, and the host goes
before the scrubber.

The replica pairs of the other units are registered on entry and joined with the registers' own
pairs, and the replica is named once for the block as in the router, so DISAGREE counts one
cycle after the upset.

SECDED code
~~~~~~~~~~~

Every payload word is stored as 39 bits, the 32 data bits in bits 31:0 and the 7 check bits in
bits 38:32. The code is a Hsiao SECDED code. Each data bit has a column of weight 3, and each
check bit has a unit vector as its column. There are 35 vectors of weight 3 in 7 bits, and we
use the 32 that leave out 0000111, 0001011 and 1110000, so that the rows of the data part hold
13 or 14 ones (13 in rows 0 and 1, 14 in rows 2 to 6). Every column has odd weight and no two
are equal, so a single-bit error gives the column of that bit and a double-bit error gives a
non-zero syndrome of even weight.

The column of each bit is given below, check bit 6 on the left. Bit r of a column is set when
check bit r covers that word bit.

=====  =====  =======  =====  =====  =======  =====  =====  =======
Bit    Name   Column   Bit    Name   Column   Bit    Name   Column
=====  =====  =======  =====  =====  =======  =====  =====  =======
0      d0     0001101  13     d13    0101100  26     d26    1010100
1      d1     0001110  14     d14    0110001  27     d27    1011000
2      d2     0010011  15     d15    0110010  28     d28    1100001
3      d3     0010101  16     d16    0110100  29     d29    1100010
4      d4     0010110  17     d17    0111000  30     d30    1100100
5      d5     0011001  18     d18    1000011  31     d31    1101000
6      d6     0011010  19     d19    1000101  32     c0     0000001
7      d7     0011100  20     d20    1000110  33     c1     0000010
8      d8     0100011  21     d21    1001001  34     c2     0000100
9      d9     0100101  22     d22    1001010  35     c3     0001000
10     d10    0100110  23     d23    1001100  36     c4     0010000
11     d11    0101001  24     d24    1010001  37     c5     0100000
12     d12    0101010  25     d25    1010010  38     c6     1000000
=====  =====  =======  =====  =====  =======  =====  =====  =======

The table and the inverted subset below are generated into the constants-only package
``wwk_hsiao_pkg`` by ``rtl/gen/hsiao_table.py``. The generator takes the first balanced set of
32 columns in numeric order, so its output is fixed, and ``make secded-test`` fails when the
committed package differs from it. ``wwk_secded_pkg`` holds the functions (``hsiao_encode``,
``hsiao_decode``) and the init word ``HsiaoZero``.

Encode and decode
^^^^^^^^^^^^^^^^^

Check bit r is the XOR of the data bits whose column has bit r set, and it is stored inverted
where the inverted subset says so. Decode forms each syndrome bit with one XOR tree over its 13
or 14 data bits, its stored check bit and the inversion constant, then compares the syndrome
with the column of each of the 39 bits. The result is:

* Zero syndrome: the word is clean.
* Syndrome equal to a column: a single-bit error, and that bit is flipped in the returned word
  (``single_error``).
* Any other non-zero syndrome: uncorrectable (``double_error``), and the word and its data bits
  are returned as stored.

Note that the odd-weight syndromes that are not columns (the three unused weight-3 vectors,
every weight-5 vector and 1111111) are uncorrectable too. A plain Hsiao decoder would take any
odd-weight syndrome as a single error, and the all-ones raw word below would then be corrected
into a valid word.

Inverted check bits
^^^^^^^^^^^^^^^^^^^

Check bits 0 and 1 (word bits 32 and 33) are stored inverted. These are the two rows of odd
weight, so the check bits of all-ones data are 0000011 and are stored as 0000000. The subset is
chosen so that the two raw words that a macro which lost its content or a stuck bus would give
are both uncorrectable:

================  ========  ===============================================
Raw word          Syndrome  Result
================  ========  ===============================================
39'h00_0000_0000  0000011   uncorrectable, even weight (a double error)
39'h7F_FFFF_FFFF  1111111   uncorrectable, odd weight but not a column
================  ========  ===============================================

Neither read is corrected, so neither is written back. The read returns the raw data bits with
its error flag, and the scrubber counts the word as uncorrectable.

The data rows hold 96 ones, an even number, so whichever subset is inverted the two syndromes
differ in an odd number of bits and one of them has odd weight. We give the odd weight to the
all-ones word, with syndrome 1111111, because it differs from every column in at least four
bits. One more flipped bit in an all-ones word therefore still leaves a syndrome of even
weight, which is uncorrectable.

The all-zero word is two bits from 14 codewords, the init word among them, so it does not have
that margin. One more flipped bit in an all-zero word can read as a corrected single error (28
of the 39 such words). No subset gives both raw words the margin.

For reference, zero data encodes to 39'h03_0000_0000 (``HsiaoZero``, the init word) and all-ones
data to 39'h00_FFFF_FFFF.

Verification
^^^^^^^^^^^^

``make secded-test`` checks the functions in the simulator against a Python model that is built
from the check matrix alone (column sums and a lookup of the syndrome among the columns). It
runs 42 data words (zero, all ones, 32 walking ones, 8 random), each clean, with each of its 39
single-bit errors and with each of its 741 double-bit errors, the two raw words above, 4,000
random raw words and 4,042 encodes. ``make secded-coverage`` runs the same tests under
Verilator.

Shared register pieces
~~~~~~~~~~~~~~~~~~~~~~

The register files of the dual-network interface and the EDAC controller are built from the
same three pieces, placed beside the shared APB4 front end. Each register file keeps its own
map, control registers, event mapping and read multiplexer, and hands the pieces the decoded
word, the write lanes and its events.

=====================  ====================================================================
Module                 Job
=====================  ====================================================================
wwk_reg_disagree       joins the block's pair signals, registers them and names the odd
                       replica (the three DISAGREE events)
wwk_reg_counters       saturating counters, each cleared and read at its own word
wwk_reg_irq            IRQ_STATUS with write-one-to-clear, IRQ_ENABLE and the registered
                       interrupt output, all in TMR
=====================  ====================================================================

The DISAGREE events are one cycle late, because the pairs arrive through an OR tree that
spans the block and are registered on entry. Every counter forms each sum it can take from its
own flops, and the cycle's step only selects one, because several events arrive late in the
cycle. A counter whose step comes from a flop (EXPIRIES of the interface) adds it instead. The
three DISAGREE counters of each block share one adder, since at most one of them steps in a
cycle. A clear that meets an event leaves the event's count, so the event is not lost. The
counters are data and stay in plain flops, while the interrupt status, enable and output are
voted because they decide whether software is called.

The router's fault manager registers and decodes its pairs in the same way and holds the same
interrupt state, but its IRQ_ENABLE lives in the configuration register file and its counters
are cleared by separate strobes. The router does not use these pieces yet.

Protection of the controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rule of the router applies. For the controller, no single upset may write a wrong word or
a word to the wrong place, lose, duplicate or reorder a host access or its response, or leave
a word uninitialized. Words that wait for their write are held encoded, so an upset there
becomes a single-bit error of the stored word, which a later read corrects. The classes of state
are:

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - State
     - Protection
     - Reason under the rule
   * - Input register valid bits and accesses, host and scrub stages, reservations, write-back
       valid and index, merge write valid and index, response buffer head, fill, promised and
       free, init state and index
     - TMR
     - one upset would lose, duplicate, retarget or reorder a request or a response, write a
       word that no partial write asked for or drop one, write a corrected word to another
       word, promise a slot that does not exist, or leave a word uninitialized
   * - INJECT_ARM, IRQ_ENABLE, interrupt state and ``irq_o``, PREADY
     - TMR
     - a flip of INJECT_ARM would mark a host write and store a wrong word. The interrupt
       registers decide whether software is called, and PREADY when the host's transfer ends
   * - CTRL, SCRUB_PERIOD
     - one parity bit, reload of the reset value
     - they only decide when words are read and repaired, so an upset cannot write a wrong
       word. The reset value keeps the scrubber and the write-backs running
   * - Input codes, ``held_code``, write-back codes, merge code
     - encoded
     - an upset becomes a single-bit error that the code corrects. The held word of a partial
       write is checked by decode before the merge
   * - Write-back wait counts, scrub wait count
     - one parity bit, restart from zero
     - a restart only delays a starving write-back or scrub read
   * - Scrub timer, request register and position
     - none
     - an upset only changes which word is scrubbed next or when
   * - Response entries, injection masks, counters, error log
     - none
     - data, not control. The masks only shape the error of the marked word, which is wrong by
       intent

Protected bits, measured by ``make synth-edac`` (``build/syn/report_edac.txt``) from the run that
keeps each unit as its own module, in the default configuration (two banks of 2,048 words,
ScrubStarve 64):

=================  ====  ======  =====  ====================================================
Unit               TMR   Parity  Ratio  Contents
=================  ====  ======  =====  ====================================================
Issue stage        99    14      1.40   input register 40 (valid 2, access 19 an entry),
                                        host stage 20, scrub stage 13, reservations 2,
                                        write-back valid and index 12 a bank. Parity: wait
                                        count 7 a bank
Decode             12    0       1.07   merge write valid 1 and index 11
Scrubber           15    7       1.34   init state 4, word index 11. Parity: scrub wait
                                        count
Response buffer    9     0       1.09   head 2, fill 3, promised 3, free 1
Registers          13    18      1.24   INJECT_ARM 1, IRQ_ENABLE 5, interrupt state and
                                        ``irq_o`` 6, PREADY 1. Parity: CTRL 2, SCRUB_PERIOD
                                        16
=================  ====  ======  =====  ====================================================

The parity column counts the value bits of ``wwk_parity_reg`` registers. The encoded words (2 x 39
in the input register, 39 held, 2 x 39 in the write-back registers and 39 in the merge register)
are in neither column. The whole controller is 1.263 times its plain build (5,607 against 4,441
cells), above the router's 1.20. The three DISAGREE counters, which are constant without TMR and
are removed there, share one adder, because at most one of them steps in a cycle.
